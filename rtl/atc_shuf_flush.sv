// Update engine region flush

module atc_shuf_flush
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W     = $clog2(SLOT_COUNT),
    localparam int SIZE_W     = 13
) (
    input logic clk,
    input logic rst_n,

    // Region range, sampled at start
    input logic              start,
    input logic [SLOT_W-1:0] base,
    input logic [SIZE_W-1:0] size,

    // INVALIDATEs through the op sequencer, answered in issue order
    output logic              sweep_active,
    output logic              issue_valid,
    output logic [SLOT_W-1:0] issue_slot,
    input  logic              issue_taken,
    output logic [SLOT_W-1:0] answer_slot,
    input  logic              answer_valid,
    input  logic              answer_error,

    // Releases, holds and table clears through the commit sequencer
    output logic              commit_slot_start,
    output logic              commit_hold_start,
    output logic [SLOT_W-1:0] release_slot,
    output logic              commit_tables_start,
    input  logic              commit_done,

    // Slots under work
    output logic                   active,
    output logic [1:0]             busy,
    output logic [1:0][SLOT_W-1:0] busy_slot,

    // Outcome, one cycle; stuck_slot is the last slot that kept failing
    output logic              done,
    output logic              clean,
    output logic [SLOT_W-1:0] stuck_slot
);

  // Slots in work at once, enough to use every reserved bus cycle at the longest device latency
  localparam int WORK_MAX = 2;
  localparam int PTR_W = $clog2(WORK_MAX);
  localparam int COUNT_W = $clog2(WORK_MAX + 1);
  localparam int ATTEMPT_W = $clog2(INVALIDATE_ATTEMPTS + 1);

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_SWEEP,
    FLUSH_TABLES
  } flush_state_e;

  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [ATTEMPT_W-1:0] attempts;
  } work_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              hold;
  } release_t;

  flush_state_e state_q;
  logic [SIZE_W-1:0] left_q;
  logic [SLOT_W-1:0] next_slot_q;
  logic failed_q;

  // Slots waiting to issue, waiting for their answer, and waiting for their release or hold
  work_t [WORK_MAX-1:0] issue_q;
  logic [PTR_W-1:0] issue_head_q;
  logic [COUNT_W-1:0] issue_count_q;
  work_t [WORK_MAX-1:0] answer_q;
  logic [PTR_W-1:0] answer_head_q;
  logic [COUNT_W-1:0] answer_count_q;
  release_t [WORK_MAX-1:0] release_q;
  logic [PTR_W-1:0] release_head_q;
  logic [COUNT_W-1:0] release_count_q;
  logic release_pending_q;

  logic [COUNT_W+1:0] in_work;
  work_t answer_head;
  logic take_new;
  logic retry;
  logic give_up;
  logic finished;
  logic release_issue;
  logic release_done;

  // Advance a ring pointer
  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(WORK_MAX - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Ring slot behind the last entry
  function automatic logic [PTR_W-1:0] tail_ptr(logic [PTR_W-1:0] head, logic [COUNT_W-1:0] count);
    return (int'(head) + int'(count) >= WORK_MAX) ?
        PTR_W'(int'(head) + int'(count) - WORK_MAX) : PTR_W'(int'(head) + int'(count));
  endfunction

  assign in_work = (COUNT_W + 2)'(issue_count_q) + (COUNT_W + 2)'(answer_count_q)
      + (COUNT_W + 2)'(release_count_q);
  assign answer_head = answer_q[answer_head_q];
  assign answer_slot = answer_head.slot;

  // Take the next slot down while there is room, but not beside a retry
  assign take_new = (state_q == FLUSH_SWEEP) && (left_q != '0)
      && (in_work < (COUNT_W + 2)'(WORK_MAX)) && !answer_valid;

  // Reissue a failed INVALIDATE up to the attempt limit, then leave the slot
  assign retry = answer_valid && answer_error
      && (answer_head.attempts != ATTEMPT_W'(INVALIDATE_ATTEMPTS));
  assign give_up = answer_valid && answer_error
      && (answer_head.attempts == ATTEMPT_W'(INVALIDATE_ATTEMPTS));
  assign finished = answer_valid && !retry;

  assign sweep_active = (state_q == FLUSH_SWEEP);
  assign issue_valid = (state_q == FLUSH_SWEEP) && (issue_count_q != '0);
  assign issue_slot = issue_q[issue_head_q].slot;

  // Quarantine each cleanly invalidated slot and hold each slot given up, one job at a time
  assign release_issue = (release_count_q != '0) && !release_pending_q;
  assign release_done = release_pending_q && commit_done;
  assign commit_slot_start = release_issue && !release_q[release_head_q].hold;
  assign commit_hold_start = release_issue && release_q[release_head_q].hold;
  assign release_slot = release_q[release_head_q].slot;

  assign active = (state_q != FLUSH_IDLE);

  // Work rings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= '0;
      issue_head_q <= '0;
      issue_count_q <= '0;
      answer_q <= '0;
      answer_head_q <= '0;
      answer_count_q <= '0;
      release_q <= '0;
      release_head_q <= '0;
      release_count_q <= '0;
      release_pending_q <= 1'b0;
    end else begin
      // Issue ring: a new slot or a retry in, the head out when the bus takes it
      if (take_new) begin
        issue_q[tail_ptr(issue_head_q, issue_count_q)] <= '{slot: next_slot_q, attempts: '0};
      end else if (retry) begin
        issue_q[tail_ptr(issue_head_q, issue_count_q)] <= answer_head;
      end
      if (issue_valid && issue_taken) begin
        issue_head_q <= next_ptr(issue_head_q);
      end
      issue_count_q <= issue_count_q + COUNT_W'(take_new || retry)
          - COUNT_W'(issue_valid && issue_taken);

      // Answer ring: the taken op in, the head out with its response
      if (issue_valid && issue_taken) begin
        answer_q[tail_ptr(answer_head_q, answer_count_q)] <=
            '{slot: issue_q[issue_head_q].slot, attempts: issue_q[issue_head_q].attempts + 1'b1};
      end
      if (answer_valid) begin
        answer_head_q <= next_ptr(answer_head_q);
      end
      answer_count_q <= answer_count_q + COUNT_W'(issue_valid && issue_taken)
          - COUNT_W'(answer_valid);

      // Release ring: a finished slot in, the head out when the free map took it. A slot given
      // up is held as used, because the device may still hold it valid.
      if (finished) begin
        release_q[tail_ptr(release_head_q, release_count_q)] <=
            '{slot: answer_head.slot, hold: give_up};
      end
      if (release_done) begin
        release_head_q <= next_ptr(release_head_q);
      end
      release_count_q <= release_count_q + COUNT_W'(finished) - COUNT_W'(release_done);
      if (release_issue) begin
        release_pending_q <= 1'b1;
      end else if (release_done) begin
        release_pending_q <= 1'b0;
      end
    end
  end

  // Publish every slot in work, at most two
  always_comb begin
    logic [3*WORK_MAX-1:0] candidate_valid;
    logic [3*WORK_MAX-1:0][SLOT_W-1:0] candidate_slot;
    for (int i = 0; i < WORK_MAX; i++) begin
      candidate_valid[i] = (COUNT_W'(i) < answer_count_q);
      candidate_slot[i] = answer_q[tail_ptr(answer_head_q, COUNT_W'(i))].slot;
      candidate_valid[WORK_MAX+i] = (COUNT_W'(i) < issue_count_q);
      candidate_slot[WORK_MAX+i] = issue_q[tail_ptr(issue_head_q, COUNT_W'(i))].slot;
      candidate_valid[2*WORK_MAX+i] = (COUNT_W'(i) < release_count_q);
      candidate_slot[2*WORK_MAX+i] = release_q[tail_ptr(release_head_q, COUNT_W'(i))].slot;
    end
    busy = '0;
    busy_slot = '0;
    for (int i = 0; i < 3 * WORK_MAX; i++) begin
      if (candidate_valid[i] && !busy[0]) begin
        busy[0] = 1'b1;
        busy_slot[0] = candidate_slot[i];
      end else if (candidate_valid[i] && !busy[1]) begin
        busy[1] = 1'b1;
        busy_slot[1] = candidate_slot[i];
      end
    end
  end

  // Invalidate from the highest slot down, then clear the tables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FLUSH_IDLE;
      left_q <= '0;
      next_slot_q <= '0;
      failed_q <= 1'b0;
      stuck_slot <= '0;
      commit_tables_start <= 1'b0;
      done <= 1'b0;
      clean <= 1'b0;
    end else begin
      commit_tables_start <= 1'b0;
      done <= 1'b0;
      clean <= 1'b0;
      if (take_new) begin
        left_q <= left_q - 1'b1;
        next_slot_q <= next_slot_q - 1'b1;
      end

      // Keep the region degraded after a slot that stays valid
      if (give_up) begin
        failed_q   <= 1'b1;
        stuck_slot <= answer_head.slot;
      end

      unique case (state_q)
        FLUSH_IDLE: begin
          if (start) begin
            failed_q <= 1'b0;
            left_q <= size;
            next_slot_q <= SLOT_W'(base + SLOT_W'(size) - 1'b1);
            state_q <= FLUSH_SWEEP;
          end
        end

        FLUSH_SWEEP: begin
          if ((left_q == '0) && (in_work == '0)) begin
            commit_tables_start <= 1'b1;
            state_q <= FLUSH_TABLES;
          end
        end

        FLUSH_TABLES: begin
          if (commit_done) begin
            done <= 1'b1;
            clean <= !failed_q;
            state_q <= FLUSH_IDLE;
          end
        end

        default: begin
          state_q <= FLUSH_IDLE;
        end
      endcase
    end
  end

endmodule
