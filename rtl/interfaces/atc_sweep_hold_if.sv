// Slots that failed the last start-up sweep pass

interface atc_sweep_hold_if #(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);

  // One slot whose INVALIDATE failed in the last pass, to be kept as used by the free map
  logic              valid;
  logic              ready;
  logic [SLOT_W-1:0] slot;

  modport sweep(output valid, output slot, input ready);
  modport map(input valid, input slot, output ready);

endinterface
