// Free map, quarantine and band table access

interface atc_free_if
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);

  logic                          req_valid;
  logic                          req_ready;
  atc_free_op_e                  req_op;
  logic         [    SLOT_W-1:0] req_lo;
  logic         [    SLOT_W-1:0] req_hi;
  logic                          req_first;
  logic                          req_used;
  logic         [    SLOT_W-1:0] req_slot;
  logic         [  REGION_W-1:0] req_region;
  logic         [PRIORITY_W-1:0] req_priority;

  // req_pair: FIND answers head slots of aligned pairs with both slots free (or both used),
  // ALLOC takes req_slot and req_slot + 1 together; RELEASE stays one slot at a time
  logic                          req_pair;

  // FIND: found/slot; BAND_WINDOW: exclusive bounds, lo_valid/hi_valid low means the region's end
  logic                          rsp_valid;
  logic                          rsp_found;
  logic         [    SLOT_W-1:0] rsp_slot;
  logic                          rsp_lo_valid;
  logic         [    SLOT_W-1:0] rsp_lo;
  logic                          rsp_hi_valid;
  logic         [    SLOT_W-1:0] rsp_hi;
  logic                          rsp_uncorrectable;
  logic         [PRIORITY_W-1:0] rsp_priority;

  // Quarantine query, combinational
  logic         [    SLOT_W-1:0] q_slot;
  logic                          q_pair;
  logic                          q_busy;
  logic                          q_full;

  // HOLD and FLUSH_SLOT take their region from the region registers, not req_region. A held
  // slot that no enabled region holds is kept as a stray slot; q_stray says q_slot is one.
  logic                          q_stray;
  logic                          stray_full;


  modport client(
      output req_valid,
      input req_ready,
      output req_op,
      output req_lo,
      output req_hi,
      output req_first,
      output req_used,
      output req_slot,
      output req_region,
      output req_priority,
      output req_pair,
      input rsp_valid,
      input rsp_found,
      input rsp_slot,
      input rsp_lo_valid,
      input rsp_lo,
      input rsp_hi_valid,
      input rsp_hi,
      input rsp_uncorrectable,
      input rsp_priority,
      output q_slot,
      output q_pair,
      input q_busy,
      input q_full,
      input q_stray,
      input stray_full
  );

  modport server(
      input req_valid,
      output req_ready,
      input req_op,
      input req_lo,
      input req_hi,
      input req_first,
      input req_used,
      input req_slot,
      input req_region,
      input req_priority,
      input req_pair,
      output rsp_valid,
      output rsp_found,
      output rsp_slot,
      output rsp_lo_valid,
      output rsp_lo,
      output rsp_hi_valid,
      output rsp_hi,
      output rsp_uncorrectable,
      output rsp_priority,
      input q_slot,
      input q_pair,
      output q_busy,
      output q_full,
      output q_stray,
      output stray_full
  );

endinterface
