// Table map changes and batch-error events from the update engine

interface atc_swap_if
  import atc_pkg::*;
();

  // commit: install table_map in this cycle, the swap point of a SWAP
  logic                              commit;
  atc_table_map_t                    table_map;
  logic           [REGION_COUNT-1:0] batch_set;
  logic           [REGION_COUNT-1:0] batch_clear;

  modport shuf(output commit, output table_map, output batch_set, output batch_clear);
  modport csr(input commit, input table_map, input batch_set, input batch_clear);

endinterface
