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
    input logic rsp_valid,
    input logic rsp_error,

    // Responses before the first sweep op are stale
    output logic discard,

    output logic              issue_valid,
    output logic [SLOT_W-1:0] issue_index,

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

  typedef enum logic [2:0] {
    SWEEP_IDLE,
    SWEEP_WAIT,
    SWEEP_ISSUE,
    SWEEP_DRAIN,
    SWEEP_DONE
  } state_e;

  state_e              state_q;
  logic   [WAIT_W-1:0] wait_q;
  logic   [SLOT_W-1:0] index_q;
  logic   [PASS_W-1:0] pass_q;
  logic                pass_error_q;
  logic   [  SLOT_W:0] failed_q;
  logic                error_q;
  logic                fault_valid_q;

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
            end else if (pass_q == PASS_LAST) begin
              state_q       <= SWEEP_DONE;
              error_q       <= 1'b1;
              fault_valid_q <= 1'b1;
            end else begin
              state_q      <= SWEEP_ISSUE;
              pass_q       <= pass_q + 1'b1;
              pass_error_q <= 1'b0;
              failed_q     <= '0;
              index_q      <= '0;
            end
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

  assign discard = (state_q == SWEEP_IDLE) || (state_q == SWEEP_WAIT);
  assign issue_valid = (state_q == SWEEP_ISSUE);
  assign issue_index = index_q;
  assign done = (state_q == SWEEP_DONE);
  assign error = error_q;
  assign fault_valid = fault_valid_q;
  assign failed_count = failed_q;

endmodule
