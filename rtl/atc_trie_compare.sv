// Trie prefix compare

module atc_trie_compare #(
    parameter  int PREFIX_W     = 128,
    localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1)
) (
    input  logic [    PREFIX_W-1:0] node_prefix,
    input  logic [PREFIX_LEN_W-1:0] node_len,
    input  logic [    PREFIX_W-1:0] key_prefix,
    input  logic [PREFIX_LEN_W-1:0] key_len,
    input  logic [PREFIX_LEN_W-1:0] probe_position,
    output logic                    match,
    output logic [PREFIX_LEN_W-1:0] first_diff,
    output logic                    node_shorter,
    output logic                    node_equal,
    output logic                    key_bit_at_node_len,
    output logic                    node_bit_at_key_len,
    output logic                    key_bit_at_probe,
    output logic [    PREFIX_W-1:0] key_prefix_at_probe
);

  localparam int GROUP_W = 8;
  localparam int GROUP_COUNT = (PREFIX_W + GROUP_W - 1) / GROUP_W;
  localparam int PADDED_W = GROUP_COUNT * GROUP_W;
  localparam int GROUP_INDEX_W = $clog2(GROUP_W);

  logic [PREFIX_W-1:0] node_mask;
  logic [PREFIX_W-1:0] key_mask;
  logic [PREFIX_W-1:0] diff;
  logic [PADDED_W-1:0] diff_padded;
  logic [GROUP_COUNT-1:0] group_any;
  logic [GROUP_COUNT-1:0][GROUP_INDEX_W-1:0] group_first;

  // Top-aligned mask of the first len bits
  function automatic logic [PREFIX_W-1:0] leading_mask(logic [PREFIX_LEN_W-1:0] len);
    logic [PREFIX_W-1:0] mask;
    for (int position = 0; position < PREFIX_W; position++) begin
      mask[PREFIX_W-1-position] = position < int'(len);
    end
    return mask;
  endfunction

  // Walk bit at a position counted from the top
  function automatic logic walk_bit(logic [PREFIX_W-1:0] value, logic [PREFIX_LEN_W-1:0] position);
    logic selected;
    selected = 1'b0;
    for (int index = 0; index < PREFIX_W; index++) begin
      selected |= value[PREFIX_W-1-index] && (int'(position) == index);
    end
    return selected;
  endfunction

  // Mask the difference to both lengths
  assign node_mask = leading_mask(node_len);
  assign key_mask = leading_mask(key_len);
  assign diff = (node_prefix ^ key_prefix) & node_mask & key_mask;
  assign diff_padded = PADDED_W'(diff) << (PADDED_W - PREFIX_W);
  assign match = diff == '0;

  // Find the first differing bit per group of eight
  always_comb begin
    for (int group = 0; group < GROUP_COUNT; group++) begin
      logic [GROUP_W-1:0] bits;
      bits = diff_padded[PADDED_W-1-group*GROUP_W-:GROUP_W];
      group_any[group] = |bits;
      group_first[group] = '0;
      for (int index = GROUP_W - 1; index >= 0; index--) begin
        if (bits[GROUP_W-1-index]) begin
          group_first[group] = GROUP_INDEX_W'(index);
        end
      end
    end
  end

  // Pick the first group with a difference
  always_comb begin
    first_diff = '0;
    for (int group = GROUP_COUNT - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        first_diff = PREFIX_LEN_W'(group * GROUP_W + int'(group_first[group]));
      end
    end
  end

  // Compare lengths and take the branch bits
  assign node_shorter = node_len < key_len;
  assign node_equal = node_len == key_len;
  assign key_bit_at_node_len = walk_bit(key_prefix, node_len);
  assign node_bit_at_key_len = walk_bit(node_prefix, key_len);

  // Cut the key at a registered position for a new branch node
  assign key_bit_at_probe = walk_bit(key_prefix, probe_position);
  assign key_prefix_at_probe = key_prefix & leading_mask(probe_position);

endmodule
