// Per-region search overrides from the update engine

interface atc_override_if
  import atc_pkg::*;
();

  logic [REGION_COUNT-1:0] flush;
  logic [REGION_COUNT-1:0] repair;
  localparam int BUSY_COUNT = 2;

  // Slots the update engine is working on, source and target of a move; busy_pair covers
  // both slots of the aligned pair that holds busy_slot
  logic [BUSY_COUNT-1:0]       busy_valid;
  logic [BUSY_COUNT-1:0][11:0] busy_slot;
  logic [BUSY_COUNT-1:0]       busy_pair;

  modport shuf(output flush, output repair, output busy_valid, output busy_slot, output busy_pair);
  modport unit(input flush, input repair, input busy_valid, input busy_slot, input busy_pair);

endinterface
