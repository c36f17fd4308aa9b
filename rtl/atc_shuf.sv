// Update engine

module atc_shuf
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT         = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH          = atc_pkg::KEY_WIDTH,
    parameter int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX
) (
    input logic clk,
    input logic rst_n,

    atc_plan_if.sink     plan,
    atc_cpl_if.source    cpl,
    atc_exec_if.shuf     exec,
    atc_region_if.unit   region,
    atc_dev_if.requester dev,
    atc_shadow_if.client shadow,
    atc_action_if.writer action,
    atc_trie_if.client   trie,
    atc_free_if.client   free,
    atc_override_if.shuf override,
    atc_repair_if.shuf   repair,
    atc_fault_if.source  fault
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int DEV_WORD_W = KEY_WIDTH + TABLE_W + 1;
  localparam int WORD_FLAG_W = DEV_WORD_W - KEY_WIDTH;
  localparam int PREFIX_W = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);
  localparam int CPL_SLOT_W = 16;
  localparam int CPL_KEY_W = atc_pkg::KEY_WIDTH;
  localparam int FAULT_SLOT_W = 12;
  localparam int BUSY_SLOT_W = 12;

  // Searches accepted before a command entered execute have read their action after this many
  // cycles; the margin over the device latency is the lookup pipeline's
  localparam int LOOKUP_WAIT = DEVICE_LATENCY_MAX + (LOOKUP_LATENCY_MAX - atc_pkg::DEVICE_LATENCY_MAX);
  localparam int WAIT_W = $clog2(LOOKUP_WAIT + 1);

  // Fault detail layout
  localparam int DETAIL_OP_LSB = 0;
  localparam int DETAIL_MISSING_BIT = 8;

  typedef enum logic [3:0] {
    SHUF_IDLE,
    SHUF_FETCH,
    SHUF_INSTALL,
    SHUF_INVALIDATE,
    SHUF_MODIFY_WAIT,
    SHUF_ACTION,
    SHUF_COMMIT,
    SHUF_WITHDRAW,
    SHUF_FENCE_WAIT,
    SHUF_STUCK_RECORD,
    SHUF_COMPLETE
  } shuf_state_e;

  shuf_state_e state_q;
  shuf_state_e state_d;

  // Command registers
  logic [CMD_INDEX_W-1:0] index_q;
  atc_opcode_e opcode_q;
  logic rejected_q;
  logic [REGION_W-1:0] region_q;
  logic acl_q;
  logic [HANDLE_FIELD_W-1:0] handle_field_q;
  logic [HANDLE_W-1:0] handle_q;
  logic [PREFIX_W-1:0] prefix_q;
  logic [PREFIX_LEN_W-1:0] prefix_len_q;
  logic [SLOT_W-1:0] work_slot_q;

  // Rule under work, from the plan or the shadow entry
  logic [PRIORITY_W-1:0] rule_priority_q;
  logic [ACTION_W-1:0] rule_action_q;
  logic [KEY_WIDTH-1:0] rule_key_q;
  logic [KEY_WIDTH-1:0] rule_mask_q;
  logic [NODE_W-1:0] rule_node_q;

  // Completion registers
  atc_reason_e reason_q;
  atc_reason_e reason_d;
  logic cpl_slot_valid_q;
  logic cpl_slot_valid_d;
  logic cpl_rule_q;
  logic cpl_rule_d;

  logic [WAIT_W-1:0] wait_count_q;
  logic wait_over;
  logic busy_q;
  logic busy_d;
  logic exec_done_q;
  logic plan_taken;
  logic cpl_taken;

  // Sub-sequencer controls
  logic ops_install_start;
  logic ops_invalidate_start;
  logic ops_withdraw_start;
  logic ops_action_start;
  logic ops_done;
  logic ops_succeeded;
  logic ops_invalidate_failed;
  logic ops_error_valid;
  atc_tcam_op_e ops_error_op;
  logic ops_error_missing;
  logic commit_fetch_start;
  logic commit_insert_start;
  logic commit_delete_start;
  logic commit_modify_start;
  logic commit_done;
  logic commit_uncorrectable;
  logic commit_trie_full;
  logic commit_fetch_capture;

  // Fault source registers
  logic rec_valid_q;
  atc_fault_t rec_q;
  logic stuck_post;
  logic record_pending;
  logic rec_drop_q;
  logic [EVENT_COUNT-1:0] event_q;
  logic [EVENT_COUNT-1:0] event_d;
  logic [REGION_COUNT-1:0] stuck_region_q;
  logic [DEV_WORD_W-1:0] data_word;
  logic [DEV_WORD_W-1:0] mask_word;

  assign plan_taken = plan.valid && plan.ready;
  assign cpl_taken = cpl.valid && cpl.ready;
  assign wait_over = (wait_count_q == WAIT_W'(LOOKUP_WAIT));

  // Build the device words
  assign data_word = {1'b0, TABLE_W'(region_q), rule_key_q};
  assign mask_word = {{WORD_FLAG_W{1'b1}}, rule_mask_q};

  // Accept a plan only in idle
  assign plan.ready = (state_q == SHUF_IDLE) && rst_n;

  // Moves are not executed, so the move list stays at its first entry
  assign plan.move_index = '0;

  // Command sequence
  always_comb begin
    state_d = state_q;
    reason_d = reason_q;
    cpl_slot_valid_d = cpl_slot_valid_q;
    cpl_rule_d = cpl_rule_q;
    busy_d = busy_q;
    ops_install_start = 1'b0;
    ops_invalidate_start = 1'b0;
    ops_withdraw_start = 1'b0;
    ops_action_start = 1'b0;
    commit_fetch_start = 1'b0;
    commit_insert_start = 1'b0;
    commit_delete_start = 1'b0;
    commit_modify_start = 1'b0;
    stuck_post = 1'b0;
    unique case (state_q)
      SHUF_IDLE: begin
        reason_d = RSN_OK;
        cpl_slot_valid_d = 1'b0;
        cpl_rule_d = 1'b0;
        busy_d = 1'b0;
        if (plan_taken) begin
          if (plan.reason != RSN_OK) begin
            reason_d = plan.reason;
            state_d  = SHUF_COMPLETE;
          end else begin
            unique case (plan.opcode)
              OPC_INSERT: begin
                ops_install_start = 1'b1;
                busy_d = 1'b1;
                state_d = SHUF_INSTALL;
              end
              OPC_DELETE, OPC_MODIFY_ACTION, OPC_READ: begin
                commit_fetch_start = 1'b1;
                cpl_slot_valid_d = 1'b1;
                state_d = SHUF_FETCH;
              end
              OPC_FENCE: begin
                state_d = SHUF_FENCE_WAIT;
              end
              OPC_FLUSH_REGION: begin
                reason_d = RSN_UNSUPPORTED;
                state_d  = SHUF_COMPLETE;
              end
              default: begin
                reason_d = RSN_UNKNOWN_OPCODE;
                state_d  = SHUF_COMPLETE;
              end
            endcase
          end
        end
      end

      // Shadow entry of the rule named by the handle
      SHUF_FETCH: begin
        if (commit_done) begin
          if (commit_uncorrectable) begin
            reason_d = RSN_ECC_ERROR;
            state_d  = SHUF_COMPLETE;
          end else if (opcode_q == OPC_DELETE) begin
            ops_invalidate_start = 1'b1;
            busy_d = 1'b1;
            state_d = SHUF_INVALIDATE;
          end else if (opcode_q == OPC_MODIFY_ACTION) begin
            state_d = SHUF_MODIFY_WAIT;
          end else begin
            cpl_rule_d = 1'b1;
            state_d = SHUF_COMPLETE;
          end
        end
      end

      SHUF_INSTALL: begin
        if (ops_done) begin
          if (ops_succeeded) begin
            commit_insert_start = 1'b1;
            state_d = SHUF_COMMIT;
          end else if (ops_invalidate_failed) begin
            reason_d = RSN_DEVICE_ERROR;
            state_d  = SHUF_STUCK_RECORD;
          end else begin
            reason_d = RSN_DEVICE_ERROR;
            state_d  = SHUF_COMPLETE;
          end
        end
      end

      SHUF_INVALIDATE: begin
        if (ops_done) begin
          if (ops_succeeded) begin
            commit_delete_start = 1'b1;
            state_d = SHUF_COMMIT;
          end else begin
            reason_d = RSN_DEVICE_ERROR;
            state_d  = SHUF_STUCK_RECORD;
          end
        end
      end

      // Hold the action write until earlier searches have read the old action
      SHUF_MODIFY_WAIT: begin
        if (wait_over) begin
          ops_action_start = 1'b1;
          busy_d = 1'b1;
          state_d = SHUF_ACTION;
        end
      end

      SHUF_ACTION: begin
        if (ops_done) begin
          commit_modify_start = 1'b1;
          state_d = SHUF_COMMIT;
        end
      end

      SHUF_COMMIT: begin
        if (commit_done) begin
          if (commit_trie_full || commit_uncorrectable) begin
            reason_d = commit_trie_full ? RSN_TRIE_FULL : RSN_ECC_ERROR;
            ops_withdraw_start = 1'b1;
            state_d = SHUF_WITHDRAW;
          end else begin
            cpl_slot_valid_d = 1'b1;
            state_d = SHUF_COMPLETE;
          end
        end
      end

      // Take back an installed rule whose state could not be committed
      SHUF_WITHDRAW: begin
        if (ops_done) begin
          if (ops_invalidate_failed) begin
            reason_d = RSN_DEVICE_ERROR;
            state_d  = SHUF_STUCK_RECORD;
          end else begin
            state_d = SHUF_COMPLETE;
          end
        end
      end

      SHUF_FENCE_WAIT: begin
        if (wait_over) begin
          state_d = SHUF_COMPLETE;
        end
      end

      // Degrade the region once the last update error record has gone out
      SHUF_STUCK_RECORD: begin
        if (!rec_valid_q) begin
          stuck_post = 1'b1;
          state_d = SHUF_COMPLETE;
        end
      end

      SHUF_COMPLETE: begin
        busy_d = 1'b0;
        if (cpl_taken) begin
          state_d = SHUF_IDLE;
        end
      end

      default: begin
        state_d = SHUF_IDLE;
      end
    endcase
  end

  // Command and rule registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '0;
      opcode_q <= OPC_NONE;
      rejected_q <= 1'b0;
      region_q <= '0;
      acl_q <= 1'b0;
      handle_field_q <= '0;
      handle_q <= '0;
      prefix_q <= '0;
      prefix_len_q <= '0;
      work_slot_q <= '0;
      rule_priority_q <= '0;
      rule_action_q <= '0;
      rule_key_q <= '0;
      rule_mask_q <= '0;
      rule_node_q <= '0;
    end else if (plan_taken) begin
      index_q <= plan.index;
      opcode_q <= plan.opcode;
      rejected_q <= (plan.reason != RSN_OK);
      region_q <= plan.region;
      acl_q <= plan.acl;
      handle_field_q <= plan.handle_field;
      handle_q <= plan.handle;
      prefix_q <= plan.prefix;
      prefix_len_q <= plan.prefix_len;
      work_slot_q <= (plan.opcode == OPC_INSERT) ? plan.target : plan.slot;
      rule_priority_q <= plan.rule_priority;
      rule_action_q <= plan.action;
      rule_key_q <= plan.key;
      rule_mask_q <= plan.mask;
      rule_node_q <= '0;
    end else if (commit_fetch_capture) begin
      // Keep the new action of a MODIFY_ACTION
      rule_priority_q <= shadow.entry_rsp_priority;
      rule_key_q <= shadow.entry_rsp_key;
      rule_mask_q <= shadow.entry_rsp_mask;
      rule_node_q <= shadow.entry_rsp_node;
      if (opcode_q != OPC_MODIFY_ACTION) begin
        rule_action_q <= shadow.entry_rsp_action;
      end
    end
  end

  // Sequence registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SHUF_IDLE;
      reason_q <= RSN_OK;
      cpl_slot_valid_q <= 1'b0;
      cpl_rule_q <= 1'b0;
      busy_q <= 1'b0;
      wait_count_q <= '0;
      exec_done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      reason_q <= reason_d;
      cpl_slot_valid_q <= cpl_slot_valid_d;
      cpl_rule_q <= cpl_rule_d;
      busy_q <= busy_d;
      exec_done_q <= cpl_taken;
      if (plan_taken) begin
        wait_count_q <= WAIT_W'(1);
      end else if (!wait_over) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end
  end

  // Device op sequencer
  atc_shuf_ops #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_ops (
      .clk              (clk),
      .rst_n            (rst_n),
      .install_start    (ops_install_start),
      .invalidate_start (ops_invalidate_start),
      .withdraw_start   (ops_withdraw_start),
      .action_start     (ops_action_start),
      .slot             (work_slot_q),
      .data_word        (data_word),
      .mask_word        (mask_word),
      .action_value     (rule_action_q),
      .q_busy           (free.q_busy),
      .done             (ops_done),
      .succeeded        (ops_succeeded),
      .invalidate_failed(ops_invalidate_failed),
      .error_valid      (ops_error_valid),
      .error_op         (ops_error_op),
      .error_missing    (ops_error_missing),
      .dev              (dev),
      .action           (action)
  );

  // State access and commit sequencer
  atc_shuf_commit #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch_start  (commit_fetch_start),
      .insert_start (commit_insert_start),
      .delete_start (commit_delete_start),
      .modify_start (commit_modify_start),
      .slot         (work_slot_q),
      .region       (region_q),
      .acl          (acl_q),
      .handle       (handle_q),
      .rule_priority(rule_priority_q),
      .rule_action  (rule_action_q),
      .key          (rule_key_q),
      .mask         (rule_mask_q),
      .prefix       (prefix_q),
      .prefix_len   (prefix_len_q),
      .node         (rule_node_q),
      .done         (commit_done),
      .uncorrectable(commit_uncorrectable),
      .trie_full    (commit_trie_full),
      .fetch_capture(commit_fetch_capture),
      .shadow       (shadow),
      .trie         (trie),
      .free         (free)
  );

  // Ask about quarantine for the slot under work
  assign free.q_slot = work_slot_q;

  // Completion record
  always_comb begin
    cpl.cpl = '0;
    cpl.cpl.index = index_q;
    cpl.cpl.opcode = opcode_q;
    cpl.cpl.reason = reason_q;
    cpl.cpl.handle = handle_field_q;
    cpl.cpl.moves = '0;
    if (cpl_slot_valid_q) begin
      cpl.cpl.slot = CPL_SLOT_W'(work_slot_q);
    end
    if (cpl_rule_q) begin
      cpl.cpl.rule_priority = rule_priority_q;
      cpl.cpl.action = rule_action_q;
      cpl.cpl.key = CPL_KEY_W'(rule_key_q);
      cpl.cpl.mask = CPL_KEY_W'(rule_mask_q);
    end
  end

  assign cpl.valid = (state_q == SHUF_COMPLETE) && rst_n;
  assign exec.done = exec_done_q;

  // Publish the slot with ops in flight or state not yet committed
  assign override.flush = '0;
  assign override.repair = '0;
  assign override.busy_valid = {1'b0, busy_q};
  assign override.busy_slot = {BUSY_SLOT_W'(0), BUSY_SLOT_W'(work_slot_q)};
  assign shadow.flush_req_valid = 1'b0;
  assign shadow.flush_req_region = '0;
  assign trie.req_count = '0;
  // Take no repair until scrub repairs are built
  assign repair.req_ready = 1'b0;
  assign repair.done_valid = 1'b0;
  assign repair.done_result = REPAIR_AGREED;
  logic unused_repair;
  assign unused_repair = ^{repair.req_valid, repair.req_slot, repair.req_cause};

  logic unused_new_fields;
  assign unused_new_fields = ^{shadow.flush_req_ready, shadow.flush_rsp_valid, shadow.flush_rsp_rebuilt, trie.rsp_capped, free.rsp_priority};

  // Count commands and update op errors
  always_comb begin
    event_d = '0;
    event_d[EV_UPDATE_DEVICE_ERROR] = ops_error_valid;
    if (cpl_taken) begin
      if (rejected_q) begin
        event_d[EV_COMMANDS_REJECTED] = 1'b1;
      end else if (reason_q == RSN_OK) begin
        event_d[EV_COMMANDS_OK] = 1'b1;
      end else begin
        event_d[EV_COMMANDS_FAILED] = 1'b1;
      end
    end
  end

  // Hold one fault record until it is taken, and drop one that arrives behind it
  assign record_pending = rec_valid_q && !fault.rec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_q <= '0;
      rec_drop_q <= 1'b0;
      event_q <= '0;
      stuck_region_q <= '0;
    end else begin
      rec_drop_q <= 1'b0;
      event_q <= event_d;
      stuck_region_q <= '0;
      if (fault.rec_ready) begin
        rec_valid_q <= 1'b0;
      end
      if (stuck_post) begin
        rec_valid_q <= 1'b1;
        rec_q <= '0;
        rec_q.code <= FLT_INVALIDATE_FAILED;
        rec_q.region <= region_q;
        rec_q.region_valid <= 1'b1;
        rec_q.slot <= FAULT_SLOT_W'(work_slot_q);
        rec_q.detail <= FAULT_DETAIL_W'(INVALIDATE_ATTEMPTS);
        stuck_region_q[region_q] <= 1'b1;
      end else if (ops_error_valid) begin
        if (record_pending) begin
          rec_drop_q <= 1'b1;
        end else begin
          rec_valid_q <= 1'b1;
          rec_q <= '0;
          rec_q.code <= FLT_UPDATE_DEVICE_ERROR;
          rec_q.region <= region_q;
          rec_q.region_valid <= 1'b1;
          rec_q.slot <= FAULT_SLOT_W'(work_slot_q);
          rec_q.detail[DETAIL_OP_LSB+:TCAM_OP_W] <= ops_error_op;
          rec_q.detail[DETAIL_MISSING_BIT] <= ops_error_missing;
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
  assign fault.recover = '0;

  logic unused_inputs;
  assign unused_inputs = ^{
    plan.move_count,
    plan.first_dst,
    plan.move_src,
    free.q_full,
    region.cfg,
    region.global_fail_action,
    region.device_latency,
    region.started,
    region.scrub_enable,
    region.degraded,
    region.fail_closed,
    shadow.entry_rsp_entry_valid,
    shadow.entry_rsp_region,
    shadow.entry_rsp_handle
  };

endmodule
