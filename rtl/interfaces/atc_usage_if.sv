// Region occupancy and trie node supply

interface atc_usage_if
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);

  logic [REGION_COUNT-1:0][SLOT_W:0] used_count;
  logic [        NODE_W:0]           free_nodes;

  // A slot kept as used outside every enabled region found the stray list full, or the start-up
  // sweep lost track of its failed slots, so the count of some region may miss a kept slot and
  // no region may be enabled again before reset
  logic                              stray_lost;

  modport free(output used_count, output stray_lost);
  modport trie(output free_nodes);
  modport sink(input used_count, input free_nodes, input stray_lost);

endinterface
