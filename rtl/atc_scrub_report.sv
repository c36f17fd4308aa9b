// Scrub repair requests, fault records and events

module atc_scrub_report
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    // Finished comparisons
    input logic                     mismatch_valid,
    input logic                     report_valid,
    input logic                     report_unreadable,
    input logic [       SLOT_W-1:0] mismatch_slot,
    input logic [     REGION_W-1:0] mismatch_region,
    input logic                     mismatch_region_known,
    input logic [SCRUB_CAUSE_W-1:0] mismatch_cause,
    input logic                     mismatch_repair,
    input logic                     pass_done,
    input logic                     read_issued,

    output logic record_free,
    output logic repair_free,

    atc_repair_if.scrub repair,
    atc_fault_if.source fault
);

  // Repair request and its outcome
  logic                           request_valid_q;
  logic                           wait_done_q;
  logic       [       SLOT_W-1:0] request_slot_q;
  logic       [SCRUB_CAUSE_W-1:0] request_cause_q;
  logic       [     REGION_W-1:0] request_region_q;
  logic                           request_region_known_q;
  logic                           request_accept;
  logic                           repair_done;
  logic                           repair_counted;

  // Records waiting for the fault queue
  logic                           mismatch_held_q;
  atc_fault_t                     mismatch_record_q;
  logic                           repair_held_q;
  atc_fault_t                     repair_record_q;
  logic                           mismatch_shown_q;
  logic                           show_repair;

  // Event strobes, registered
  logic       [  EVENT_COUNT-1:0] event_q;

  assign request_accept = repair.req_valid && repair.req_ready;
  assign repair_done = wait_done_q && repair.done_valid;
  assign repair_counted = repair_done &&
      (repair.done_result == REPAIR_REWRITTEN || repair.done_result == REPAIR_INVALIDATED);

  // Take a new repair only once the last outcome has been queued
  assign repair_free = !request_valid_q && !wait_done_q && !repair_held_q;
  assign record_free = !mismatch_held_q;

  // Hold the request until taken, then wait for its outcome
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q        <= 1'b0;
      wait_done_q            <= 1'b0;
      request_slot_q         <= '0;
      request_cause_q        <= '0;
      request_region_q       <= '0;
      request_region_known_q <= 1'b0;
    end else begin
      if (request_accept) begin
        request_valid_q <= 1'b0;
        wait_done_q     <= 1'b1;
      end
      if (repair_done) begin
        wait_done_q <= 1'b0;
      end
      if (report_valid && mismatch_repair) begin
        request_valid_q        <= 1'b1;
        request_slot_q         <= mismatch_slot;
        request_cause_q        <= mismatch_cause;
        request_region_q       <= mismatch_region;
        request_region_known_q <= mismatch_region_known;
      end
    end
  end

  // Keep the request low in reset
  assign repair.req_valid = rst_n && request_valid_q;
  assign repair.req_slot  = request_slot_q;
  assign repair.req_cause = request_cause_q;

  // Show the repair record first, unless a mismatch record is already waiting on the queue. A
  // shown record stays until it is taken.
  assign show_repair = repair_held_q && !mismatch_shown_q;

  // Queue one mismatch record and one repair record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mismatch_held_q   <= 1'b0;
      mismatch_record_q <= '0;
      repair_held_q     <= 1'b0;
      repair_record_q   <= '0;
      mismatch_shown_q  <= 1'b0;
    end else begin
      mismatch_shown_q <= fault.rec_valid && !fault.rec_ready && !show_repair;
      if (fault.rec_valid && fault.rec_ready) begin
        if (show_repair) begin
          repair_held_q <= 1'b0;
        end else begin
          mismatch_held_q <= 1'b0;
        end
      end

      if (report_valid) begin
        mismatch_held_q <= 1'b1;
        mismatch_record_q <= '0;
        mismatch_record_q.code <= report_unreadable ? FLT_SCRUB_UNREADABLE : FLT_SCRUB_MISMATCH;
        mismatch_record_q.region <= mismatch_region;
        mismatch_record_q.region_valid <= mismatch_region_known;
        mismatch_record_q.slot <= 12'(mismatch_slot);
        mismatch_record_q.detail <= FAULT_DETAIL_W'(mismatch_cause);
      end

      if (repair_done) begin
        repair_held_q                <= 1'b1;
        repair_record_q              <= '0;
        repair_record_q.code         <= FLT_SCRUB_REPAIR;
        repair_record_q.region       <= request_region_q;
        repair_record_q.region_valid <= request_region_known_q;
        repair_record_q.slot         <= 12'(request_slot_q);
        repair_record_q.detail       <= FAULT_DETAIL_W'(repair.done_result);
      end
    end
  end

  assign fault.rec_valid = rst_n && (mismatch_held_q || repair_held_q);
  assign fault.rec = show_repair ? repair_record_q : mismatch_record_q;
  assign fault.rec_drop = 1'b0;

  // Strobe each event once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q                      <= '0;
      event_q[EV_SCRUB_READS]      <= read_issued;
      event_q[EV_SCRUB_MISMATCHES] <= mismatch_valid;
      event_q[EV_SCRUB_REPAIRS]    <= repair_counted;
      event_q[EV_SCRUB_PASSES]     <= pass_done;
    end
  end

  assign fault.event_strobe = rst_n ? event_q : '0;
  assign fault.degrade = '0;
  assign fault.fail_close = '0;
  assign fault.recover = '0;

endmodule
