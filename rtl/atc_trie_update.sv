// Trie node words for inserts, deletes and path updates

module atc_trie_update
  import atc_pkg::*;
#(
    parameter  int  SLOT_COUNT   = atc_pkg::SLOT_COUNT,
    parameter  int  PREFIX_W     = ROUTE_KEY_MAX,
    parameter  int  NODE_COUNT   = atc_pkg::NODE_COUNT,
    parameter  type node_t       = logic,
    localparam int  SLOT_W       = $clog2(SLOT_COUNT),
    localparam int  PREFIX_LEN_W = $clog2(PREFIX_W + 1),
    localparam int  NODE_ID_W    = $clog2(NODE_COUNT)
) (
    // Request and walk state
    input  atc_trie_op_e                    op,
    input  logic                            end_above,
    input  logic                            end_add_leaf,
    input  logic         [    REGION_W-1:0] region,
    input  logic         [    PREFIX_W-1:0] key,
    input  logic         [PREFIX_LEN_W-1:0] key_len,
    input  logic         [      SLOT_W-1:0] slot,
    input  node_t                           node,
    input  logic         [   NODE_ID_W-1:0] node_id,
    input  logic                            key_bit,
    input  logic                            node_bit,
    input  logic                            branch_bit,
    input  logic         [PREFIX_LEN_W-1:0] branch_len,
    input  logic         [    PREFIX_W-1:0] branch_prefix,
    input  logic         [   NODE_ID_W-1:0] leaf_id,
    // Ancestor update
    input  logic                            remove,
    input  logic                            replace,
    input  logic         [   NODE_ID_W-1:0] replace_id,
    input  logic                            update_max_valid,
    input  logic         [      SLOT_W-1:0] update_max,
    input  logic                            direction,
    input  node_t                           climb_node,
    // Results
    output node_t                           leaf_node,
    output node_t                           branch_node,
    output node_t                           term_node,
    output logic                            term_max_valid,
    output logic         [      SLOT_W-1:0] term_max,
    output node_t                           up_node,
    output logic                            up_max_valid,
    output logic         [      SLOT_W-1:0] up_max,
    output logic                            up_unchanged,
    output logic         [      SLOT_W-1:0] above_max
);

  logic              node_max_valid;
  logic [SLOT_W-1:0] node_max;
  logic              unused_below_valid;
  logic [SLOT_W-1:0] unused_below;
  logic              unused_term_below_valid;
  logic [SLOT_W-1:0] unused_term_below;
  logic              unused_up_below_valid;
  logic [SLOT_W-1:0] unused_up_below;

  // Maxima of the node where the walk stopped, and of the changed nodes
  atc_trie_maxima #(
      .SLOT_COUNT(SLOT_COUNT),
      .node_t    (node_t)
  ) u_node_max (
      .node         (node),
      .subtree_valid(node_max_valid),
      .subtree      (node_max),
      .below_valid  (unused_below_valid),
      .below        (unused_below)
  );

  atc_trie_maxima #(
      .SLOT_COUNT(SLOT_COUNT),
      .node_t    (node_t)
  ) u_term_max (
      .node         (term_node),
      .subtree_valid(term_max_valid),
      .subtree      (term_max),
      .below_valid  (unused_term_below_valid),
      .below        (unused_term_below)
  );

  atc_trie_maxima #(
      .SLOT_COUNT(SLOT_COUNT),
      .node_t    (node_t)
  ) u_up_max (
      .node         (up_node),
      .subtree_valid(up_max_valid),
      .subtree      (up_max),
      .below_valid  (unused_up_below_valid),
      .below        (unused_up_below)
  );

  assign above_max = (node_max_valid && (node_max > slot)) ? node_max : slot;

  // Build the new prefix node
  always_comb begin
    leaf_node = '0;
    leaf_node.region = region;
    leaf_node.is_prefix = 1'b1;
    leaf_node.len = key_len;
    leaf_node.slot = slot;
    leaf_node.prefix = key;
    if (end_above) begin
      leaf_node.child_valid[node_bit] = 1'b1;
      leaf_node.child[node_bit] = node_id;
      leaf_node.max_valid[node_bit] = node_max_valid;
      leaf_node.child_max[node_bit] = node_max;
    end
  end

  // Build the branch node over the new leaf and the walked node
  always_comb begin
    branch_node = '0;
    branch_node.region = region;
    branch_node.len = branch_len;
    branch_node.prefix = branch_prefix;
    branch_node.child_valid = '1;
    branch_node.child[branch_bit] = leaf_id;
    branch_node.max_valid[branch_bit] = 1'b1;
    branch_node.child_max[branch_bit] = slot;
    branch_node.child[!branch_bit] = node_id;
    branch_node.max_valid[!branch_bit] = node_max_valid;
    branch_node.child_max[!branch_bit] = node_max;
  end

  // Change the node where the walk stopped
  always_comb begin
    term_node = node;
    unique case (op)
      TRIE_INSERT: begin
        if (end_add_leaf) begin
          term_node.child_valid[key_bit] = 1'b1;
          term_node.child[key_bit] = leaf_id;
          term_node.max_valid[key_bit] = 1'b1;
          term_node.child_max[key_bit] = slot;
        end else begin
          term_node.is_prefix = 1'b1;
          term_node.slot = slot;
        end
      end
      TRIE_SET_SLOT: begin
        term_node.slot = slot;
      end
      default: begin
        term_node.is_prefix = 1'b0;
        term_node.slot = '0;
      end
    endcase
  end

  // Update one ancestor on the way back to the root
  always_comb begin
    up_node = climb_node;
    if (remove) begin
      up_node.child_valid[direction] = 1'b0;
      up_node.child[direction] = '0;
      up_node.max_valid[direction] = 1'b0;
      up_node.child_max[direction] = '0;
    end else begin
      if (replace) begin
        up_node.child_valid[direction] = 1'b1;
        up_node.child[direction] = replace_id;
      end
      up_node.max_valid[direction] = update_max_valid;
      up_node.child_max[direction] = update_max_valid ? update_max : '0;
    end
  end

  // An ancestor that would not change ends the path update, since nothing above it changes
  assign up_unchanged = !remove && !replace && (up_node == climb_node);

endmodule
