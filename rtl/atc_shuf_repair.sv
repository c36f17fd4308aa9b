// Update engine scrub repair

module atc_shuf_repair
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT  = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH   = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W      = $clog2(SLOT_COUNT),
    localparam int DEV_WORD_W  = KEY_WIDTH + TABLE_W + 1,
    localparam int WORD_FLAG_W = DEV_WORD_W - KEY_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // Requests from the scrub, taken only while allowed
    input logic                                 allow,
          atc_repair_if.shuf                    repair,
    input atc_region_cfg_t   [REGION_COUNT-1:0] cfg,
    input logic              [REGION_COUNT-1:0] degraded,
    input logic              [REGION_COUNT-1:0] fail_closed,

    // Shared sequencers
    output logic                  probe_start,
    output logic                  invalidate_start,
    output logic                  rewrite_start,
    input  logic                  ops_done,
    input  logic                  ops_succeeded,
    input  logic                  ops_invalidate_failed,
    input  logic [DEV_WORD_W-1:0] probe_data,
    input  logic [DEV_WORD_W-1:0] probe_mask,
    input  logic                  probe_entry_valid,
    input  logic                  probe_error,
    output logic                  fetch_start,
    input  logic                  fetch_capture,
    input  logic                  fetch_done,
    input  logic                  fetch_uncorrectable,
    output logic                  quarantine_start,
    output logic                  hold_start,
    input  logic                  commit_done,

    // Shadow entry of the slot
    input logic                 entry_valid,
    input logic [ REGION_W-1:0] entry_region,
    input logic [KEY_WIDTH-1:0] entry_key,
    input logic [KEY_WIDTH-1:0] entry_mask,
    input logic [ ACTION_W-1:0] entry_action,
    input logic                 entry_tail,

    // Repair under work
    output logic                    active,
    output logic                    busy,
    output logic [      SLOT_W-1:0] slot,
    // A live pair is rewritten whole from its head; its other entry is fetched at fetch_slot
    output logic [      SLOT_W-1:0] work_slot,
    output logic [      SLOT_W-1:0] fetch_slot,
    output logic                    pair,
    output logic [  DEV_WORD_W-1:0] data_word,
    output logic [  DEV_WORD_W-1:0] mask_word,
    output logic [  DEV_WORD_W-1:0] tail_data_word,
    output logic [  DEV_WORD_W-1:0] tail_mask_word,
    output logic [    ACTION_W-1:0] action_value,
    output logic [REGION_COUNT-1:0] override_repair,

    // A failed repair asks for its region to be closed, with a record when an INVALIDATE stuck.
    // A slot that no enabled region holds names no region.
    output logic                post_request,
    output logic                post_stuck,
    output logic [REGION_W-1:0] post_region,
    output logic                post_region_valid
);

  localparam int END_W = 14;
  localparam int ATTEMPT_W = $clog2(INVALIDATE_ATTEMPTS + 1);

  typedef enum logic [3:0] {
    REPAIR_IDLE,
    REPAIR_LOCATE,
    REPAIR_PROBE,
    REPAIR_FETCH,
    REPAIR_DECIDE,
    REPAIR_PARTNER,
    REPAIR_PAIR_DECIDE,
    REPAIR_INVALIDATE,
    REPAIR_QUARANTINE,
    REPAIR_REWRITE,
    REPAIR_CLOSE,
    REPAIR_HOLD
  } repair_state_e;

  repair_state_e state_q;
  logic in_region_q;
  logic [REGION_W-1:0] region_q;
  logic shadow_valid_q;
  logic shadow_bad_q;
  logic [REGION_W-1:0] shadow_region_q;
  logic [KEY_WIDTH-1:0] key_q;
  logic [KEY_WIDTH-1:0] mask_q;
  logic tail_q;
  logic wide_region_q;
  logic partner_valid_q;
  logic partner_bad_q;
  logic [KEY_WIDTH-1:0] partner_key_q;
  logic [KEY_WIDTH-1:0] partner_mask_q;
  logic wide_region;
  logic stuck_q;
  logic [ATTEMPT_W-1:0] attempts_q;
  logic start_pending_q;
  logic in_region;
  logic [REGION_W-1:0] region_of_slot;
  logic agree;
  logic finish;
  logic request_taken;

  assign request_taken = repair.req_valid && repair.req_ready;
  assign repair.req_ready = (state_q == REPAIR_IDLE) && allow && rst_n;
  assign active = (state_q != REPAIR_IDLE);
  assign busy = active;

  // Find the region that holds the slot
  always_comb begin
    in_region = 1'b0;
    region_of_slot = '0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      if (cfg[r].enable && (END_W'(slot) >= END_W'(cfg[r].base))
          && (END_W'(slot) < END_W'(cfg[r].base) + END_W'(cfg[r].size))) begin
        in_region = 1'b1;
        region_of_slot = REGION_W'(r);
      end
    end
  end

  assign wide_region = in_region && cfg[region_of_slot].acl && cfg[region_of_slot].wide;

  // Words the slot should hold: its own for the compare, then by position in a pair
  logic [DEV_WORD_W-1:0] own_data_word;
  logic [DEV_WORD_W-1:0] own_mask_word;
  logic [DEV_WORD_W-1:0] partner_data_word;
  logic [DEV_WORD_W-1:0] partner_mask_word;

  assign own_data_word = {tail_q, TABLE_W'(shadow_region_q), key_q};
  assign own_mask_word = {{WORD_FLAG_W{1'b1}}, mask_q};
  assign partner_data_word = {!slot[0], TABLE_W'(shadow_region_q), partner_key_q};
  assign partner_mask_word = {{WORD_FLAG_W{1'b1}}, partner_mask_q};
  assign data_word = (pair && slot[0]) ? partner_data_word : own_data_word;
  assign mask_word = (pair && slot[0]) ? partner_mask_word : own_mask_word;
  assign tail_data_word = slot[0] ? own_data_word : partner_data_word;
  assign tail_mask_word = slot[0] ? own_mask_word : partner_mask_word;
  assign work_slot = pair ? {slot[SLOT_W-1:1], 1'b0} : slot;
  assign fetch_slot = (state_q == REPAIR_PARTNER) ? {slot[SLOT_W-1:1], !slot[0]} : slot;

  assign agree = !probe_error && (shadow_valid_q ?
      probe_entry_valid && (probe_data == own_data_word) && (probe_mask == own_mask_word) :
      !probe_entry_valid);

  assign probe_start = (state_q == REPAIR_PROBE) && start_pending_q;
  assign fetch_start = ((state_q == REPAIR_FETCH) || (state_q == REPAIR_PARTNER)) && start_pending_q;

  // Step through the repair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= REPAIR_IDLE;
      slot <= '0;
      in_region_q <= 1'b0;
      region_q <= '0;
      shadow_valid_q <= 1'b0;
      shadow_bad_q <= 1'b0;
      shadow_region_q <= '0;
      key_q <= '0;
      mask_q <= '0;
      tail_q <= 1'b0;
      wide_region_q <= 1'b0;
      partner_valid_q <= 1'b0;
      partner_bad_q <= 1'b0;
      partner_key_q <= '0;
      partner_mask_q <= '0;
      pair <= 1'b0;
      action_value <= '0;
      stuck_q <= 1'b0;
      attempts_q <= '0;
      start_pending_q <= 1'b0;
      invalidate_start <= 1'b0;
      rewrite_start <= 1'b0;
      quarantine_start <= 1'b0;
      hold_start <= 1'b0;
      override_repair <= '0;
      finish <= 1'b0;
      repair.done_result <= REPAIR_AGREED;
    end else begin
      start_pending_q <= 1'b0;
      invalidate_start <= 1'b0;
      rewrite_start <= 1'b0;
      quarantine_start <= 1'b0;
      hold_start <= 1'b0;
      finish <= 1'b0;

      unique case (state_q)
        REPAIR_IDLE: begin
          stuck_q <= 1'b0;
          pair <= 1'b0;
          if (request_taken) begin
            slot <= repair.req_slot;
            state_q <= REPAIR_LOCATE;
          end
        end

        REPAIR_LOCATE: begin
          in_region_q <= in_region;
          region_q <= region_of_slot;
          wide_region_q <= wide_region;
          start_pending_q <= 1'b1;
          state_q <= REPAIR_PROBE;
        end

        // Read the slot's data and mask words again
        REPAIR_PROBE: begin
          if (ops_done) begin
            start_pending_q <= 1'b1;
            state_q <= REPAIR_FETCH;
          end
        end

        REPAIR_FETCH: begin
          if (fetch_capture) begin
            shadow_valid_q <= entry_valid;
            shadow_region_q <= entry_region;
            key_q <= entry_key;
            mask_q <= entry_mask;
            tail_q <= entry_tail;
            action_value <= entry_action;
          end
          if (fetch_done) begin
            shadow_bad_q <= fetch_uncorrectable;
            state_q <= REPAIR_DECIDE;
          end
        end

        // Rewrite a live rule with its region closed, invalidate anything else
        REPAIR_DECIDE: begin
          if (shadow_bad_q || (in_region_q && degraded[region_q])) begin
            repair.done_result <= REPAIR_SKIPPED;
            finish <= 1'b1;
            state_q <= REPAIR_IDLE;
          end else if (agree) begin
            repair.done_result <= REPAIR_AGREED;
            finish <= 1'b1;
            state_q <= REPAIR_IDLE;
          end else if (shadow_valid_q && wide_region_q) begin
            start_pending_q <= 1'b1;
            state_q <= REPAIR_PARTNER;
          end else if (shadow_valid_q) begin
            override_repair[shadow_region_q] <= 1'b1;
            region_q <= shadow_region_q;
            in_region_q <= 1'b1;
            attempts_q <= ATTEMPT_W'(1);
            rewrite_start <= 1'b1;
            state_q <= REPAIR_REWRITE;
          end else begin
            invalidate_start <= 1'b1;
            state_q <= REPAIR_INVALIDATE;
          end
        end

        // Read the other entry of the pair; the head holds the action
        REPAIR_PARTNER: begin
          if (fetch_capture) begin
            partner_valid_q <= entry_valid;
            partner_key_q   <= entry_key;
            partner_mask_q  <= entry_mask;
            if (slot[0]) begin
              action_value <= entry_action;
            end
          end
          if (fetch_done) begin
            partner_bad_q <= fetch_uncorrectable;
            state_q <= REPAIR_PAIR_DECIDE;
          end
        end

        // Rewrite a live pair whole, with its region closed. A half whose other entry is free
        // matches nothing, and it is rewritten alone as the shadow holds it.
        REPAIR_PAIR_DECIDE: begin
          if (partner_bad_q) begin
            repair.done_result <= REPAIR_SKIPPED;
            finish <= 1'b1;
            state_q <= REPAIR_IDLE;
          end else begin
            override_repair[shadow_region_q] <= 1'b1;
            region_q <= shadow_region_q;
            in_region_q <= 1'b1;
            attempts_q <= ATTEMPT_W'(1);
            pair <= partner_valid_q;
            rewrite_start <= 1'b1;
            state_q <= REPAIR_REWRITE;
          end
        end

        REPAIR_INVALIDATE: begin
          if (ops_done) begin
            if (ops_succeeded) begin
              quarantine_start <= 1'b1;
              state_q <= REPAIR_QUARANTINE;
            end else begin
              stuck_q <= 1'b1;
              repair.done_result <= REPAIR_FAILED;
              hold_start <= 1'b1;
              state_q <= REPAIR_HOLD;
            end
          end
        end

        // Hold the slot that stayed valid as used before the region is closed
        REPAIR_HOLD: begin
          if (commit_done) begin
            state_q <= in_region_q ? REPAIR_CLOSE : REPAIR_IDLE;
            finish  <= !in_region_q;
          end
        end

        REPAIR_QUARANTINE: begin
          if (commit_done) begin
            repair.done_result <= REPAIR_INVALIDATED;
            finish <= 1'b1;
            state_q <= REPAIR_IDLE;
          end
        end

        // Start the rewrite again after a rolled-back attempt, with the region still closed; an
        // INVALIDATE that stuck has used its own retries, so the region is closed at once
        REPAIR_REWRITE: begin
          if (ops_done) begin
            if (ops_succeeded) begin
              override_repair <= '0;
              repair.done_result <= REPAIR_REWRITTEN;
              finish <= 1'b1;
              state_q <= REPAIR_IDLE;
            end else if (!ops_invalidate_failed &&
                         attempts_q != ATTEMPT_W'(INVALIDATE_ATTEMPTS)) begin
              attempts_q <= attempts_q + 1'b1;
              rewrite_start <= 1'b1;
            end else begin
              stuck_q <= ops_invalidate_failed;
              repair.done_result <= REPAIR_FAILED;
              state_q <= REPAIR_CLOSE;
            end
          end
        end

        // Keep the override until the region's own fail-closed bit has taken over
        REPAIR_CLOSE: begin
          if (fail_closed[region_q]) begin
            override_repair <= '0;
            finish <= 1'b1;
            state_q <= REPAIR_IDLE;
          end
        end

        default: begin
          state_q <= REPAIR_IDLE;
        end
      endcase
    end
  end

  assign repair.done_valid = finish;
  assign post_request = (state_q == REPAIR_CLOSE);
  assign post_stuck = stuck_q;
  assign post_region = region_q;
  assign post_region_valid = in_region_q;

  logic unused_inputs;
  assign unused_inputs = ^{repair.req_cause};

endmodule
