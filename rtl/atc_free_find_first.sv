// Find-first bit

module atc_free_find_first #(
    parameter  int WIDTH   = 64,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] bits,
    input  logic               lowest,
    output logic               found,
    output logic [INDEX_W-1:0] index,
    output logic [  WIDTH-1:0] onehot
);

  logic [  WIDTH-1:0] seen_below;
  logic [  WIDTH-1:0] seen_above;
  logic [  WIDTH-1:0] lowest_hot;
  logic [  WIDTH-1:0] highest_hot;
  logic [INDEX_W-1:0] lowest_index;
  logic [INDEX_W-1:0] highest_index;

  // Mark every position with a set bit below it, and every one with a set bit
  // above it, as log-depth prefix ORs. Both directions are searched and the
  // direction picks only the result, so it reaches no more than the last select.
  always_comb begin
    seen_below = bits << 1;
    seen_above = bits >> 1;
    for (int span = 1; span < WIDTH; span = span * 2) begin
      seen_below = seen_below | (seen_below << span);
      seen_above = seen_above | (seen_above >> span);
    end
    lowest_hot  = bits & ~seen_below;
    highest_hot = bits & ~seen_above;
  end

  // Encode both one-hot positions
  always_comb begin
    lowest_index  = '0;
    highest_index = '0;
    for (int position = 0; position < WIDTH; position++) begin
      if (lowest_hot[position]) begin
        lowest_index = lowest_index | INDEX_W'(position);
      end
      if (highest_hot[position]) begin
        highest_index = highest_index | INDEX_W'(position);
      end
    end
  end

  assign onehot = lowest ? lowest_hot : highest_hot;
  assign index  = lowest ? lowest_index : highest_index;
  assign found  = |bits;

endmodule
