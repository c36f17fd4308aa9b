// Slots that failed the last start-up sweep pass

interface atc_sweep_hold_if #(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);

  // One slot whose INVALIDATE failed in every pass the sweep followed it, to be kept as used by
  // the free map
  logic              valid;
  logic              ready;
  logic [SLOT_W-1:0] slot;

  // The last pass failed on more slots than the sweep follows, so it cannot tell which are valid
  logic              lost;

  modport sweep(output valid, output slot, output lost, input ready);
  modport map(input valid, input slot, input lost, output ready);

endinterface
