// Trie subtree maxima

module atc_trie_maxima
  import atc_pkg::*;
#(
    parameter  int  SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter  type node_t     = logic,
    localparam int  SLOT_W     = $clog2(SLOT_COUNT)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot fields of the node count here
    input  node_t              node,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               subtree_valid,
    output logic  [SLOT_W-1:0] subtree,
    output logic               below_valid,
    output logic  [SLOT_W-1:0] below
);

  logic higher_child;

  // Pick the child subtree with the higher maximum
  assign higher_child = node.max_valid[1] &&
      (!node.max_valid[0] || (node.child_max[1] > node.child_max[0]));
  assign below_valid = |node.max_valid;
  assign below = node.child_max[higher_child];

  // Take the node's own slot when it is a prefix above both children
  always_comb begin
    subtree_valid = below_valid;
    subtree = below;
    if (node.is_prefix && (!below_valid || (node.slot > below))) begin
      subtree_valid = 1'b1;
      subtree = node.slot;
    end
  end

endmodule
