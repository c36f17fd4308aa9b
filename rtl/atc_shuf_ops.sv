// Update engine device op sequencer

module atc_shuf_ops
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH  = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W     = $clog2(SLOT_COUNT),
    localparam int DEV_WORD_W = KEY_WIDTH + TABLE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Jobs, one at a time
    input logic install_start,
    input logic invalidate_start,
    input logic action_start,
    input logic move_start,
    input logic rewrite_start,
    input logic probe_start,
    input logic [SLOT_W-1:0] slot,
    // A pair job works on the aligned pair whose head slot is slot (and source_slot)
    input logic pair,
    // An install's WRITE_MASK_VALID waits for mask_allow; mask_abort takes the data word back
    input logic mask_allow,
    input logic mask_abort,
    // Flush INVALIDATEs, issued at slot while source_slot names the oldest one out
    input logic sweep_active,
    input logic sweep_issue,
    output logic sweep_taken,
    output logic sweep_answer_valid,
    output logic sweep_answer_error,
    input logic [SLOT_W-1:0] source_slot,
    // A move's source INVALIDATE waits for source_allow
    input logic source_allow,
    input logic [DEV_WORD_W-1:0] data_word,
    input logic [DEV_WORD_W-1:0] mask_word,
    input logic [DEV_WORD_W-1:0] tail_data_word,
    input logic [DEV_WORD_W-1:0] tail_mask_word,
    input logic [ACTION_W-1:0] action_value,
    input logic q_busy,
    output logic q_pair,

    // Job outcome, one cycle
    output logic done,
    output logic succeeded,
    output logic invalidate_failed,
    output logic failed_on_source,
    output logic failed_on_tail,
    output logic aborted,

    // Slot words read by a probe, held until the next probe
    output logic [DEV_WORD_W-1:0] probe_data,
    output logic [DEV_WORD_W-1:0] probe_mask,
    output logic probe_entry_valid,
    output logic probe_error,

    // Failed op, one cycle
    output logic error_valid,
    output atc_tcam_op_e error_op,
    output logic error_missing,
    output logic [SLOT_W-1:0] error_slot,

    atc_dev_if.requester dev,
    atc_action_if.writer action,
    atc_held_if.marker   held
);

  localparam int ATTEMPT_W = $clog2(INVALIDATE_ATTEMPTS + 1);
  localparam int HOLD_W = $clog2(QUARANTINE_CYCLES + 1);

  typedef enum logic [3:0] {
    OPS_IDLE,
    OPS_QUARANTINE,
    OPS_DATA_REQ,
    OPS_DATA_RSP,
    OPS_MASK_REQ,
    OPS_MASK_RSP,
    OPS_READ_REQ,
    OPS_READ_RSP,
    OPS_INVALIDATE_REQ,
    OPS_INVALIDATE_RSP,
    OPS_HOLD,
    OPS_PROBE_REQ,
    OPS_PROBE_RSP,
    OPS_SWEEP
  } ops_state_e;

  ops_state_e state_q;
  ops_state_e state_d;
  logic action_only_q;
  logic action_only_d;
  logic rollback_q;
  logic rollback_d;
  logic abort_q;
  logic abort_d;
  logic hold_q;
  logic hold_d;
  logic move_q;
  logic move_d;
  logic on_source_q;
  logic on_source_d;
  logic then_install_q;
  logic then_install_d;
  logic probe_mask_q;
  logic probe_mask_d;
  logic pair_q;
  logic pair_d;
  logic tail_q;
  logic tail_d;
  logic other_owed_q;
  logic other_owed_d;
  logic stuck_q;
  logic stuck_d;
  logic last_attempt;
  logic [ATTEMPT_W-1:0] attempts_q;
  logic [ATTEMPT_W-1:0] attempts_d;
  logic [HOLD_W-1:0] hold_count_q;
  logic [HOLD_W-1:0] hold_count_d;
  logic done_d;
  logic succeeded_d;
  logic invalidate_failed_d;
  logic error_d;
  logic mask_matches;
  logic request_taken;
  logic [SLOT_W-1:0] op_slot;

  // Head slot of an install whose WRITE_MASK_VALID is out or failed
  logic mark_q;
  logic [SLOT_W-1:0] mark_slot_q;
  logic target_start;
  logic target_start_q;
  logic mark_set;
  logic mark_settled;
  logic mark_overlap;

  // The source of a move is touched only by its INVALIDATE. The tail of a pair is the odd slot.
  assign op_slot = (on_source_q ? source_slot : slot) | SLOT_W'(tail_q);
  assign q_pair = pair_q;
  assign last_attempt = (attempts_q == ATTEMPT_W'(INVALIDATE_ATTEMPTS));

  // Device request from the state
  always_comb begin
    dev.req_valid = 1'b0;
    dev.req_op = TCAM_WRITE_DATA;
    dev.req_data = '0;
    dev.req_word_sel = WORD_SEL_DATA;
    unique case (state_q)
      OPS_DATA_REQ: begin
        dev.req_valid = rst_n;
        dev.req_op = TCAM_WRITE_DATA;
        dev.req_data = tail_q ? tail_data_word : data_word;
      end
      OPS_MASK_REQ: begin
        dev.req_valid = rst_n && (move_q || mask_allow);
        dev.req_op = TCAM_WRITE_MASK_VALID;
        dev.req_data = tail_q ? tail_mask_word : mask_word;
      end
      OPS_READ_REQ: begin
        dev.req_valid = rst_n;
        dev.req_op = TCAM_READ;
        dev.req_word_sel = WORD_SEL_MASK;
      end
      OPS_PROBE_REQ: begin
        dev.req_valid = rst_n;
        dev.req_op = TCAM_READ;
        dev.req_word_sel = probe_mask_q ? WORD_SEL_MASK : WORD_SEL_DATA;
      end
      OPS_INVALIDATE_REQ: begin
        dev.req_valid = rst_n && (source_allow || !on_source_q);
        dev.req_op = TCAM_INVALIDATE;
      end
      OPS_SWEEP: begin
        dev.req_valid = rst_n && sweep_issue;
        dev.req_op = TCAM_INVALIDATE;
      end
      default: begin
        dev.req_valid = 1'b0;
      end
    endcase
  end

  assign dev.req_index = op_slot;
  assign request_taken = dev.req_valid && dev.req_ready;

  // Hand the flush its bus grants and answers
  assign sweep_taken = (state_q == OPS_SWEEP) && request_taken;
  assign sweep_answer_valid = (state_q == OPS_SWEEP) && dev.rsp_valid;
  assign sweep_answer_error = dev.rsp_error;

  // Write the action once the slot is out of quarantine
  assign action.wr_valid = (state_q == OPS_QUARANTINE) && !q_busy && rst_n;
  assign action.wr_slot = slot;
  assign action.wr_action = action_value;

  // Compare the read-back mask word
  assign mask_matches = dev.rsp_entry_valid && (dev.rsp_data == mask_word);

  // Sequence the ops of a job
  always_comb begin
    state_d = state_q;
    action_only_d = action_only_q;
    rollback_d = rollback_q;
    abort_d = abort_q;
    hold_d = hold_q;
    move_d = move_q;
    on_source_d = on_source_q;
    then_install_d = then_install_q;
    probe_mask_d = probe_mask_q;
    pair_d = pair_q;
    tail_d = tail_q;
    other_owed_d = other_owed_q;
    stuck_d = stuck_q;
    attempts_d = attempts_q;
    hold_count_d = hold_count_q;
    done_d = 1'b0;
    succeeded_d = 1'b0;
    invalidate_failed_d = 1'b0;
    error_d = 1'b0;
    target_start = 1'b0;
    unique case (state_q)
      OPS_IDLE: begin
        rollback_d = 1'b0;
        abort_d = 1'b0;
        attempts_d = '0;
        move_d = 1'b0;
        on_source_d = 1'b0;
        then_install_d = 1'b0;
        probe_mask_d = 1'b0;
        pair_d = 1'b0;
        tail_d = 1'b0;
        other_owed_d = 1'b0;
        stuck_d = 1'b0;
        if (install_start || move_start) begin
          target_start = 1'b1;
          state_d = OPS_QUARANTINE;
          action_only_d = 1'b0;
          hold_d = 1'b1;
          move_d = move_start;
          pair_d = pair;
        end else if (action_start) begin
          state_d = OPS_QUARANTINE;
          action_only_d = 1'b1;
          hold_d = 1'b0;
        end else if (invalidate_start) begin
          state_d = OPS_INVALIDATE_REQ;
          hold_d = 1'b0;
          pair_d = pair;
          other_owed_d = pair;
        end else if (rewrite_start) begin
          target_start = 1'b1;
          state_d = OPS_INVALIDATE_REQ;
          hold_d = 1'b1;
          then_install_d = 1'b1;
          pair_d = pair;
          other_owed_d = pair;
        end else if (probe_start) begin
          state_d = OPS_PROBE_REQ;
        end else if (sweep_active) begin
          state_d = OPS_SWEEP;
        end
      end

      // Let the flush issue while earlier INVALIDATEs are still out, each failure reported
      OPS_SWEEP: begin
        error_d = dev.rsp_valid && dev.rsp_error;
        if (!sweep_active) begin
          state_d = OPS_IDLE;
        end
      end

      OPS_QUARANTINE: begin
        if (!q_busy) begin
          if (action_only_q) begin
            state_d = OPS_IDLE;
            done_d = 1'b1;
            succeeded_d = 1'b1;
          end else begin
            tail_d  = pair_q;
            state_d = OPS_DATA_REQ;
          end
        end
      end

      OPS_DATA_REQ: begin
        if (request_taken) begin
          state_d = OPS_DATA_RSP;
        end
      end

      OPS_DATA_RSP: begin
        if (dev.rsp_valid) begin
          if (dev.rsp_error) begin
            error_d = 1'b1;
            rollback_d = 1'b1;
            tail_d = pair_q;
            other_owed_d = pair_q;
            state_d = OPS_INVALIDATE_REQ;
          end else begin
            state_d = OPS_MASK_REQ;
          end
        end
      end

      // Invalidate and quarantine the target when the install may not go on
      OPS_MASK_REQ: begin
        if (request_taken) begin
          state_d = OPS_MASK_RSP;
        end else if (!move_q && mask_abort) begin
          rollback_d = 1'b1;
          abort_d = 1'b1;
          tail_d = pair_q;
          other_owed_d = pair_q;
          state_d = OPS_INVALIDATE_REQ;
        end
      end

      // A move takes its copy back at once, an insert reads the slot to learn the outcome. Only
      // the head's mask write commits a pair, so a failed tail is taken back at once too.
      OPS_MASK_RSP: begin
        if (dev.rsp_valid) begin
          if (dev.rsp_error) begin
            error_d = 1'b1;
            if (move_q || tail_q) begin
              rollback_d = 1'b1;
              tail_d = pair_q;
              other_owed_d = pair_q;
              state_d = OPS_INVALIDATE_REQ;
            end else begin
              state_d = OPS_READ_REQ;
            end
          end else if (tail_q) begin
            tail_d  = 1'b0;
            state_d = OPS_DATA_REQ;
          end else if (move_q) begin
            on_source_d = 1'b1;
            hold_d = 1'b0;
            other_owed_d = pair_q;
            state_d = OPS_INVALIDATE_REQ;
          end else begin
            state_d = OPS_IDLE;
            done_d = 1'b1;
            succeeded_d = 1'b1;
          end
        end
      end

      OPS_READ_REQ: begin
        if (request_taken) begin
          state_d = OPS_READ_RSP;
        end
      end

      // Decide whether the failed mask write took effect
      OPS_READ_RSP: begin
        if (dev.rsp_valid) begin
          if (dev.rsp_error) begin
            error_d = 1'b1;
            rollback_d = 1'b1;
            tail_d = pair_q;
            other_owed_d = pair_q;
            state_d = OPS_INVALIDATE_REQ;
          end else if (mask_matches) begin
            state_d = OPS_IDLE;
            done_d = 1'b1;
            succeeded_d = 1'b1;
          end else if (!dev.rsp_entry_valid && !pair_q) begin
            state_d = OPS_IDLE;
            done_d  = 1'b1;
          end else begin
            // An invalid head still leaves a valid tail behind it
            rollback_d = 1'b1;
            tail_d = pair_q;
            other_owed_d = pair_q;
            state_d = OPS_INVALIDATE_REQ;
          end
        end
      end

      OPS_INVALIDATE_REQ: begin
        if (request_taken) begin
          state_d = OPS_INVALIDATE_RSP;
          attempts_d = attempts_q + 1'b1;
        end
      end

      // Reissue a failed invalidate up to the attempt limit. A pair goes on to its other slot
      // after a clean response; a rollback goes on to it even after the last failure.
      OPS_INVALIDATE_RSP: begin
        if (dev.rsp_valid) begin
          if (dev.rsp_error) begin
            error_d = 1'b1;
            if (last_attempt && other_owed_q && rollback_q) begin
              stuck_d = 1'b1;
              other_owed_d = 1'b0;
              tail_d = !tail_q;
              attempts_d = '0;
              state_d = OPS_INVALIDATE_REQ;
            end else if (last_attempt) begin
              state_d = OPS_IDLE;
              done_d = 1'b1;
              invalidate_failed_d = 1'b1;
            end else begin
              state_d = OPS_INVALIDATE_REQ;
            end
          end else if (other_owed_q) begin
            other_owed_d = 1'b0;
            tail_d = !tail_q;
            attempts_d = '0;
            state_d = OPS_INVALIDATE_REQ;
          end else if (stuck_q) begin
            state_d = OPS_IDLE;
            done_d = 1'b1;
            invalidate_failed_d = 1'b1;
          end else if (hold_q) begin
            state_d = OPS_HOLD;
            hold_count_d = HOLD_W'(QUARANTINE_CYCLES);
          end else begin
            state_d = OPS_IDLE;
            done_d = 1'b1;
            succeeded_d = !rollback_q;
          end
        end
      end

      // Keep the slot unwritten while earlier searches may still read its action
      OPS_HOLD: begin
        hold_count_d = hold_count_q - 1'b1;
        if (hold_count_q == HOLD_W'(1)) begin
          if (then_install_q) begin
            then_install_d = 1'b0;
            action_only_d = 1'b0;
            tail_d = 1'b0;
            attempts_d = '0;
            state_d = OPS_QUARANTINE;
          end else begin
            state_d = OPS_IDLE;
            done_d = 1'b1;
            succeeded_d = !rollback_q;
          end
        end
      end

      // Read the data word, then the mask word
      OPS_PROBE_REQ: begin
        if (request_taken) begin
          state_d = OPS_PROBE_RSP;
        end
      end

      // Report only a missing response of a probe. The parity flag is the corruption under repair,
      // and the repair counts it as a mismatch.
      OPS_PROBE_RSP: begin
        if (dev.rsp_valid) begin
          error_d = dev.rsp_error && dev.rsp_missing;
          if (probe_mask_q) begin
            state_d = OPS_IDLE;
            done_d = 1'b1;
            succeeded_d = 1'b1;
          end else begin
            probe_mask_d = 1'b1;
            state_d = OPS_PROBE_REQ;
          end
        end
      end

      default: begin
        state_d = OPS_IDLE;
      end
    endcase
  end

  // State registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= OPS_IDLE;
      action_only_q <= 1'b0;
      rollback_q <= 1'b0;
      abort_q <= 1'b0;
      hold_q <= 1'b0;
      move_q <= 1'b0;
      on_source_q <= 1'b0;
      then_install_q <= 1'b0;
      probe_mask_q <= 1'b0;
      pair_q <= 1'b0;
      tail_q <= 1'b0;
      other_owed_q <= 1'b0;
      stuck_q <= 1'b0;
      attempts_q <= '0;
      hold_count_q <= '0;
      done <= 1'b0;
      succeeded <= 1'b0;
      invalidate_failed <= 1'b0;
      failed_on_source <= 1'b0;
      failed_on_tail <= 1'b0;
      aborted <= 1'b0;
      error_valid <= 1'b0;
      error_op <= TCAM_WRITE_DATA;
      error_missing <= 1'b0;
      error_slot <= '0;
    end else begin
      state_q <= state_d;
      action_only_q <= action_only_d;
      rollback_q <= rollback_d;
      abort_q <= abort_d;
      hold_q <= hold_d;
      move_q <= move_d;
      on_source_q <= on_source_d;
      then_install_q <= then_install_d;
      probe_mask_q <= probe_mask_d;
      pair_q <= pair_d;
      tail_q <= tail_d;
      other_owed_q <= other_owed_d;
      stuck_q <= stuck_d;
      attempts_q <= attempts_d;
      hold_count_q <= hold_count_d;
      done <= done_d;
      succeeded <= succeeded_d;
      invalidate_failed <= invalidate_failed_d;
      failed_on_source <= on_source_q;
      failed_on_tail <= tail_q;
      aborted <= done_d && abort_q;
      error_valid <= error_d;
      if (error_d) begin
        error_op <= dev_op_of(state_q);
        error_missing <= dev.rsp_missing;
        error_slot <= (state_q == OPS_SWEEP) ? source_slot : op_slot;
      end
    end
  end

  // Keep the probed words for the repair's compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_data <= '0;
      probe_mask <= '0;
      probe_entry_valid <= 1'b0;
      probe_error <= 1'b0;
    end else if ((state_q == OPS_PROBE_RSP) && dev.rsp_valid) begin
      if (probe_mask_q) begin
        probe_mask <= dev.rsp_data;
        probe_entry_valid <= dev.rsp_entry_valid;
        probe_error <= probe_error || dev.rsp_error;
      end else begin
        probe_data  <= dev.rsp_data;
        probe_error <= dev.rsp_error;
      end
    end
  end

  // Mark an install's head slot from its WRITE_MASK_VALID until a clean response, or a read-back
  // that shows the rule in place. A failed write may have taken effect, so searches that hit the
  // slot meanwhile must fail closed. The mark outlives the job, to cover the searches in flight
  // when a stuck rollback closes the region, and it is dropped when a later job writes the slot.
  assign mark_set = (state_q == OPS_MASK_REQ) && request_taken && !move_q && !tail_q;
  assign mark_settled = dev.rsp_valid && !dev.rsp_error && !move_q && !tail_q && (
      (state_q == OPS_MASK_RSP) || ((state_q == OPS_READ_RSP) && mask_matches));
  assign mark_overlap = pair_q ? (slot[SLOT_W-1:1] == mark_slot_q[SLOT_W-1:1]) :
      (slot == mark_slot_q);

  // Compare a new job's target in its second cycle, since its slot may follow the start by one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_start_q <= 1'b0;
      mark_q <= 1'b0;
      mark_slot_q <= '0;
    end else begin
      target_start_q <= target_start;
      if (mark_set) begin
        mark_q <= 1'b1;
        mark_slot_q <= slot;
      end else if (mark_settled || (target_start_q && mark_overlap)) begin
        mark_q <= 1'b0;
      end
    end
  end

  assign held.mark_valid = mark_q;
  assign held.mark_slot  = mark_slot_q;

  // Op whose response a state waits for
  function automatic atc_tcam_op_e dev_op_of(ops_state_e state);
    unique case (state)
      OPS_MASK_RSP: dev_op_of = TCAM_WRITE_MASK_VALID;
      OPS_READ_RSP, OPS_PROBE_RSP: dev_op_of = TCAM_READ;
      OPS_INVALIDATE_RSP, OPS_SWEEP: dev_op_of = TCAM_INVALIDATE;
      default: dev_op_of = TCAM_WRITE_DATA;
    endcase
  endfunction

  logic unused_rsp;
  assign unused_rsp = ^{dev.rsp_hit, dev.rsp_index};

endmodule
