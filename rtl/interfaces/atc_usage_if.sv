// Region occupancy and trie node supply

interface atc_usage_if
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);

  logic [REGION_COUNT-1:0][SLOT_W:0] used_count;
  logic [        NODE_W:0]           free_nodes;

  modport free(output used_count);
  modport trie(output free_nodes);
  modport sink(input used_count, input free_nodes);

endinterface
