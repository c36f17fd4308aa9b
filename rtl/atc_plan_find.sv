// Nearest free slots around a base slot

module atc_plan_find
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter  int BOUND_W    = 14,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    // Searches of one command, from base up to the region end and from base - 1 down
    input logic               clear,
    input logic               cancel,
    input logic               start,
    input logic [BOUND_W-1:0] start_base,
    input logic [BOUND_W-1:0] region_first,
    input logic [BOUND_W-1:0] region_end,

    // Free map search requests, in order, and their responses
    output logic              req_valid,
    input  logic              req_ready,
    output logic [SLOT_W-1:0] req_lo,
    output logic [SLOT_W-1:0] req_hi,
    output logic              req_first,
    input  logic              rsp_valid,
    input  logic              rsp_found,
    input  logic [SLOT_W-1:0] rsp_slot,
    input  logic              rsp_uncorrectable,

    // Both results, held until the next start or clear
    output logic               busy,
    output logic               done,
    output logic [BOUND_W-1:0] base,
    output logic               up_found,
    output logic [ SLOT_W-1:0] up_slot,
    output logic               down_found,
    output logic [ SLOT_W-1:0] down_slot,
    output logic               uncorrectable
);

  logic               up_want_q;
  logic               up_wait_q;
  logic               down_want_q;
  logic               down_wait_q;
  logic               started_q;
  logic               held_q;
  logic [BOUND_W-1:0] base_q;
  logic               taken;

  assign taken = req_valid && req_ready;

  // Send the upward search first, so its response comes first; once cancelled, send only a
  // request already offered
  assign req_valid = rst_n && (up_want_q || down_want_q) && (!cancel || held_q);
  assign req_first = up_want_q;
  assign req_lo = up_want_q ? SLOT_W'(base_q) : SLOT_W'(region_first);
  assign req_hi = up_want_q ? SLOT_W'(region_end - 1'b1) : SLOT_W'(base_q - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      up_want_q <= 1'b0;
      up_wait_q <= 1'b0;
      down_want_q <= 1'b0;
      down_wait_q <= 1'b0;
      started_q <= 1'b0;
      held_q <= 1'b0;
    end else if (start) begin
      up_want_q <= start_base < region_end;
      down_want_q <= start_base > region_first;
      started_q <= 1'b1;
      held_q <= 1'b0;
    end else begin
      held_q <= req_valid && !req_ready;

      // Track the two searches
      if (taken) begin
        if (up_want_q) begin
          up_want_q <= 1'b0;
          up_wait_q <= 1'b1;
        end else begin
          down_want_q <= 1'b0;
          down_wait_q <= 1'b1;
        end
      end
      if (rsp_valid) begin
        if (up_wait_q) begin
          up_wait_q <= 1'b0;
        end else begin
          down_wait_q <= 1'b0;
        end
      end

      // Send no more once cancelled
      if (cancel && !req_valid) begin
        up_want_q   <= 1'b0;
        down_want_q <= 1'b0;
      end
    end
  end

  // Keep the results, none found until a search answers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q <= '0;
      up_found <= 1'b0;
      up_slot <= '0;
      down_found <= 1'b0;
      down_slot <= '0;
      uncorrectable <= 1'b0;
    end else if (start) begin
      base_q <= start_base;
      up_found <= 1'b0;
      down_found <= 1'b0;
      uncorrectable <= 1'b0;
    end else if (rsp_valid && (up_wait_q || down_wait_q)) begin
      if (up_wait_q) begin
        up_found <= rsp_found;
        up_slot  <= rsp_slot;
      end else begin
        down_found <= rsp_found;
        down_slot  <= rsp_slot;
      end
      if (rsp_uncorrectable) begin
        uncorrectable <= 1'b1;
      end
    end
  end

  assign busy = up_want_q || up_wait_q || down_want_q || down_wait_q;
  assign done = started_q && !busy;
  assign base = base_q;

endmodule
