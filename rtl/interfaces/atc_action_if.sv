// Action bank ports

interface atc_action_if
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);

  // Write port, always accepted
  logic                wr_valid;
  logic [  SLOT_W-1:0] wr_slot;
  logic [ACTION_W-1:0] wr_action;

  // Lookup read port, decoded data one cycle after rd_valid
  logic                rd_valid;
  logic [  SLOT_W-1:0] rd_slot;
  logic [ACTION_W-1:0] rd_action;
  logic                rd_uncorrectable;

  modport writer(output wr_valid, output wr_slot, output wr_action);
  modport reader(output rd_valid, output rd_slot, input rd_action, input rd_uncorrectable);
  modport bank(
      input wr_valid,
      input wr_slot,
      input wr_action,
      input rd_valid,
      input rd_slot,
      output rd_action,
      output rd_uncorrectable
  );

endinterface
