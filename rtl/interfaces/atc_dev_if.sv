// Device operation channel to the bus arbiter

interface atc_dev_if
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int WORD_W = KEY_WIDTH + TABLE_W + 1;

  logic                      req_valid;
  logic                      req_ready;
  atc_tcam_op_e              req_op;
  logic         [SLOT_W-1:0] req_index;
  logic         [WORD_W-1:0] req_data;
  logic                      req_word_sel;

  // One response per accepted op, in op order; rsp_error covers the parity flag and a missing response
  logic                      rsp_valid;
  logic                      rsp_error;
  logic                      rsp_missing;
  logic                      rsp_hit;
  logic         [SLOT_W-1:0] rsp_index;
  logic         [WORD_W-1:0] rsp_data;
  logic                      rsp_entry_valid;

  modport requester(
      output req_valid,
      input req_ready,
      output req_op,
      output req_index,
      output req_data,
      output req_word_sel,
      input rsp_valid,
      input rsp_error,
      input rsp_missing,
      input rsp_hit,
      input rsp_index,
      input rsp_data,
      input rsp_entry_valid
  );

  modport arbiter(
      input req_valid,
      output req_ready,
      input req_op,
      input req_index,
      input req_data,
      input req_word_sel,
      output rsp_valid,
      output rsp_error,
      output rsp_missing,
      output rsp_hit,
      output rsp_index,
      output rsp_data,
      output rsp_entry_valid
  );

endinterface
