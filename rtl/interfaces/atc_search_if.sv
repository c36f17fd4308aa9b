// Search channel between the lookup pipeline and the bus arbiter

interface atc_search_if
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int WORD_W = KEY_WIDTH + TABLE_W + 1;

  // A request has no ready: slot_open says the cycle may carry one
  // req_op is TCAM_SEARCH, TCAM_LOAD_KEY or TCAM_SEARCH_WIDE
  logic                      slot_open;
  logic                      req_valid;
  atc_tcam_op_e              req_op;
  logic         [WORD_W-1:0] req_word;

  // Response exactly DEVICE_LATENCY + 2 cycles after req_valid
  logic                      rsp_valid;
  logic                      rsp_hit;
  logic         [SLOT_W-1:0] rsp_index;
  logic                      rsp_parity_error;
  logic                      rsp_missing;

  modport lkp(
      input slot_open,
      output req_valid,
      output req_op,
      output req_word,
      input rsp_valid,
      input rsp_hit,
      input rsp_index,
      input rsp_parity_error,
      input rsp_missing
  );

  modport arb(
      output slot_open,
      input req_valid,
      input req_op,
      input req_word,
      output rsp_valid,
      output rsp_hit,
      output rsp_index,
      output rsp_parity_error,
      output rsp_missing
  );

endinterface
