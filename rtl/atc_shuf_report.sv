// Update engine fault records and events

module atc_shuf_report
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    // Command outcome
    input logic        cpl_taken,
    input atc_reason_e reason,
    input logic        moved,

    // Failed device op, one cycle; a repair outside every region names none
    input logic                        error_valid,
    input atc_tcam_op_e                error_op,
    input logic                        error_missing,
    input logic         [  SLOT_W-1:0] error_slot,
    input logic         [REGION_W-1:0] error_region,
    input logic                        error_region_valid,

    // Region to close, sampled while capture is high and posted by post
    input  logic                stuck_capture,
    input  logic [  SLOT_W-1:0] stuck_slot,
    input  logic [REGION_W-1:0] stuck_region,
    input  logic                stuck_record,
    input  logic                stuck_post,
    output logic                record_busy,

    // Region recovered by a clean flush, one cycle
    input logic                recover_valid,
    input logic [REGION_W-1:0] recover_region,

    atc_fault_if.source fault
);

  localparam int FAULT_SLOT_W = 12;
  localparam int DETAIL_OP_LSB = 0;
  localparam int DETAIL_MISSING_BIT = 8;

  logic rec_valid_q;
  atc_fault_t rec_q;
  logic rec_drop_q;
  logic record_pending;
  logic [EVENT_COUNT-1:0] event_q;
  logic [EVENT_COUNT-1:0] event_d;
  logic [REGION_COUNT-1:0] stuck_region_q;
  logic [REGION_COUNT-1:0] recover_q;
  logic [SLOT_W-1:0] stuck_slot_q;
  logic [REGION_W-1:0] stuck_region_sel_q;
  logic stuck_record_q;

  // Count commands by reason, moves and update op errors. An ECC_ERROR found while planning
  // counts as failed too, and a TRIE_FULL found at commit as rejected.
  always_comb begin
    event_d = '0;
    event_d[EV_UPDATE_DEVICE_ERROR] = error_valid;
    event_d[EV_MOVES] = moved;
    if (cpl_taken) begin
      if (reason == RSN_OK) begin
        event_d[EV_COMMANDS_OK] = 1'b1;
      end else if ((reason == RSN_DEVICE_ERROR) || (reason == RSN_ECC_ERROR)) begin
        event_d[EV_COMMANDS_FAILED] = 1'b1;
      end else begin
        event_d[EV_COMMANDS_REJECTED] = 1'b1;
      end
    end
  end

  // Keep the slot and region that the post will name
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stuck_slot_q <= '0;
      stuck_region_sel_q <= '0;
      stuck_record_q <= 1'b0;
    end else if (stuck_capture) begin
      stuck_slot_q <= stuck_slot;
      stuck_region_sel_q <= stuck_region;
      stuck_record_q <= stuck_record;
    end
  end

  // Hold one fault record until it is taken, and drop one that arrives behind it
  assign record_pending = rec_valid_q && !fault.rec_ready;
  assign record_busy = rec_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_q <= '0;
      rec_drop_q <= 1'b0;
      event_q <= '0;
      stuck_region_q <= '0;
      recover_q <= '0;
    end else begin
      rec_drop_q <= 1'b0;
      event_q <= event_d;
      stuck_region_q <= '0;
      recover_q <= '0;
      if (recover_valid) begin
        recover_q[recover_region] <= 1'b1;
      end
      if (fault.rec_ready) begin
        rec_valid_q <= 1'b0;
      end
      if (stuck_post) begin
        stuck_region_q[stuck_region_sel_q] <= 1'b1;
        if (stuck_record_q) begin
          rec_valid_q <= 1'b1;
          rec_q <= '0;
          rec_q.code <= FLT_INVALIDATE_FAILED;
          rec_q.region <= stuck_region_sel_q;
          rec_q.region_valid <= 1'b1;
          rec_q.slot <= FAULT_SLOT_W'(stuck_slot_q);
          rec_q.detail <= FAULT_DETAIL_W'(INVALIDATE_ATTEMPTS);
        end
      end else if (error_valid) begin
        if (record_pending) begin
          rec_drop_q <= 1'b1;
        end else begin
          rec_valid_q <= 1'b1;
          rec_q <= '0;
          rec_q.code <= FLT_UPDATE_DEVICE_ERROR;
          rec_q.region <= error_region;
          rec_q.region_valid <= error_region_valid;
          rec_q.slot <= FAULT_SLOT_W'(error_slot);
          rec_q.detail[DETAIL_OP_LSB+:TCAM_OP_W] <= error_op;
          rec_q.detail[DETAIL_MISSING_BIT] <= error_missing;
        end
      end
    end
  end

  assign fault.rec_valid = rec_valid_q && rst_n;
  assign fault.rec = rec_q;
  assign fault.rec_drop = rec_drop_q;
  assign fault.event_strobe = event_q;
  assign fault.degrade = stuck_region_q;
  assign fault.fail_close = stuck_region_q;
  assign fault.recover = recover_q;

endmodule
