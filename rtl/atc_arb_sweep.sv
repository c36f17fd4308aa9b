// Start-up INVALIDATE sweep

module atc_arb_sweep
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX,
    localparam int SLOT_W = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    input logic started,
    input logic line_busy,

    // Outcome of a sweep op
    input logic              rsp_valid,
    input logic              rsp_error,
    input logic [SLOT_W-1:0] rsp_index,

    // Responses before the first sweep op are stale
    output logic discard,

    output logic              issue_valid,
    output logic [SLOT_W-1:0] issue_index,

    // Slots that failed every followed pass, for the free map to keep
    output logic              hold_valid,
    output logic [SLOT_W-1:0] hold_slot,
    input  logic              hold_ready,
    output logic              hold_lost,

    output logic            done,
    output logic            error,
    output logic            fault_valid,
    output logic [SLOT_W:0] failed_count
);

  localparam int WAIT_CYCLES = DEVICE_LATENCY_MAX + 2;
  localparam int WAIT_W = $clog2(WAIT_CYCLES);
  localparam int PASS_W = $clog2(SWEEP_PASSES);
  localparam logic [WAIT_W-1:0] WAIT_LAST = WAIT_W'(WAIT_CYCLES - 1);
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(SLOT_COUNT - 1);
  localparam logic [PASS_W-1:0] PASS_LAST = PASS_W'(SWEEP_PASSES - 1);

  // Slots followed from pass to pass
  localparam int FOLLOW_MAX = 16;
  localparam int FOLLOW_INDEX_W = $clog2(FOLLOW_MAX);
  localparam int FOLLOW_COUNT_W = FOLLOW_INDEX_W + 1;
  localparam logic [FOLLOW_COUNT_W-1:0] FOLLOW_FULL = FOLLOW_COUNT_W'(FOLLOW_MAX);

  typedef enum logic [2:0] {
    SWEEP_IDLE,
    SWEEP_WAIT,
    SWEEP_ISSUE,
    SWEEP_DRAIN,
    SWEEP_HOLD,
    SWEEP_DONE
  } state_e;

  state_e                      state_q;
  logic   [        WAIT_W-1:0] wait_q;
  logic   [        SLOT_W-1:0] index_q;
  logic   [        PASS_W-1:0] pass_q;
  logic                        pass_error_q;
  logic   [          SLOT_W:0] failed_q;
  logic                        error_q;
  logic                        fault_valid_q;

  // Followed slots in slot order, and the pass end that commits them
  logic   [        SLOT_W-1:0] follow_q       [FOLLOW_MAX];
  logic   [FOLLOW_COUNT_W-1:0] follow_count_q;
  logic   [FOLLOW_COUNT_W-1:0] keep_count_q;
  logic   [FOLLOW_COUNT_W-1:0] scan_q;
  logic                        open_q;
  logic                        overflow_q;
  logic                        lost_q;
  logic                        last_pass;
  logic                        pass_end;
  logic                        followed;
  logic                        keep;
  logic                        hold_pop;

  assign last_pass = (pass_q == PASS_LAST);
  assign pass_end = (state_q == SWEEP_DRAIN) && !line_busy;

  // Match each outcome against the next followed slot, since both come in slot order
  assign followed = !open_q && (scan_q != follow_count_q) &&
      (follow_q[scan_q[FOLLOW_INDEX_W-1:0]] == rsp_index);

  // Keep a failed slot that this pass follows, or any while the list has room in an open pass
  assign keep = rsp_valid && rsp_error && (open_q ? (keep_count_q != FOLLOW_FULL) : followed);

  assign hold_valid = rst_n && (state_q == SWEEP_HOLD) && (scan_q != follow_count_q);
  assign hold_slot = follow_q[scan_q[FOLLOW_INDEX_W-1:0]];
  assign hold_pop = hold_valid && hold_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= SWEEP_IDLE;
      wait_q        <= '0;
      index_q       <= '0;
      pass_q        <= '0;
      pass_error_q  <= 1'b0;
      failed_q      <= '0;
      error_q       <= 1'b0;
      fault_valid_q <= 1'b0;
    end else begin
      fault_valid_q <= 1'b0;

      // Collect errors of the current pass
      if (rsp_valid && rsp_error) begin
        pass_error_q <= 1'b1;
        failed_q     <= failed_q + 1'b1;
      end

      unique case (state_q)
        SWEEP_IDLE: begin
          if (started) begin
            state_q <= SWEEP_WAIT;
            wait_q  <= '0;
          end
        end

        SWEEP_WAIT: begin
          if (wait_q == WAIT_LAST) begin
            state_q <= SWEEP_ISSUE;
            index_q <= '0;
          end else begin
            wait_q <= wait_q + 1'b1;
          end
        end

        SWEEP_ISSUE: begin
          if (index_q == SLOT_LAST) begin
            state_q <= SWEEP_DRAIN;
          end else begin
            index_q <= index_q + 1'b1;
          end
        end

        // Wait for the last response, then repeat the pass on any error
        SWEEP_DRAIN: begin
          if (!line_busy) begin
            if (!pass_error_q) begin
              state_q <= SWEEP_DONE;
            end else if (last_pass) begin
              state_q <= SWEEP_HOLD;
            end else begin
              state_q      <= SWEEP_ISSUE;
              pass_q       <= pass_q + 1'b1;
              pass_error_q <= 1'b0;
              failed_q     <= '0;
              index_q      <= '0;
            end
          end
        end

        // Finish only once the free map has taken every kept slot
        SWEEP_HOLD: begin
          if (scan_q == follow_count_q) begin
            state_q       <= SWEEP_DONE;
            error_q       <= 1'b1;
            fault_valid_q <= 1'b1;
          end
        end

        SWEEP_DONE: begin
        end

        default: begin
          state_q <= SWEEP_IDLE;
        end
      endcase
    end
  end

  // Follow the slots that failed every pass since the last open pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_count_q <= '0;
      keep_count_q   <= '0;
      scan_q         <= '0;
      open_q         <= 1'b1;
      overflow_q     <= 1'b0;
      lost_q         <= 1'b0;
    end else if (pass_end) begin
      // Follow the slots kept in this pass, or every slot again after an overflow
      follow_count_q <= keep_count_q;
      keep_count_q   <= '0;
      scan_q         <= '0;
      open_q         <= overflow_q;
      overflow_q     <= 1'b0;
      if (last_pass) begin
        lost_q <= overflow_q;
      end
    end else begin
      if (keep) begin
        keep_count_q <= keep_count_q + 1'b1;
      end
      if (rsp_valid && rsp_error && open_q && (keep_count_q == FOLLOW_FULL)) begin
        overflow_q <= 1'b1;
      end
      if ((rsp_valid && followed) || hold_pop) begin
        scan_q <= scan_q + 1'b1;
      end
    end
  end

  // Write kept slots in place, a followed pass never writes past the slot it reads
  always_ff @(posedge clk) begin
    if (keep) begin
      follow_q[keep_count_q[FOLLOW_INDEX_W-1:0]] <= rsp_index;
    end
  end

  assign hold_lost = lost_q;

  assign discard = (state_q == SWEEP_IDLE) || (state_q == SWEEP_WAIT);
  assign issue_valid = (state_q == SWEEP_ISSUE);
  assign issue_index = index_q;
  assign done = (state_q == SWEEP_DONE);
  assign error = error_q;
  assign fault_valid = fault_valid_q;
  assign failed_count = failed_q;

endmodule
