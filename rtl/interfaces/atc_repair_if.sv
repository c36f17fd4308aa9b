// Scrub repair requests to the update engine

interface atc_repair_if
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);

  logic                            req_valid;
  logic                            req_ready;
  logic        [       SLOT_W-1:0] req_slot;
  logic        [SCRUB_CAUSE_W-1:0] req_cause;
  logic                            done_valid;
  atc_repair_e                     done_result;

  modport scrub(
      output req_valid,
      input req_ready,
      output req_slot,
      output req_cause,
      input done_valid,
      input done_result
  );

  modport shuf(
      input req_valid,
      output req_ready,
      input req_slot,
      input req_cause,
      output done_valid,
      output done_result
  );

endinterface
