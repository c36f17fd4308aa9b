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
    atc_held_if.marker   held,
    atc_override_if.shuf override,
    atc_repair_if.shuf   repair,
    atc_swap_if.shuf     swap,
    atc_fault_if.source  fault
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int PREFIX_W = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);

  // Searches accepted before a command entered execute have read their action after this many
  // cycles; the margin over the device latency is the lookup pipeline's
  localparam int LOOKUP_WAIT = DEVICE_LATENCY_MAX + (LOOKUP_LATENCY_MAX - atc_pkg::DEVICE_LATENCY_MAX);
  localparam int WAIT_W = $clog2(LOOKUP_WAIT + 1);

  typedef enum logic [3:0] {
    SHUF_IDLE,
    SHUF_FETCH,
    SHUF_FETCH_TAIL,
    SHUF_MOVES,
    SHUF_INSTALL,
    SHUF_INVALIDATE,
    SHUF_MODIFY_WAIT,
    SHUF_ACTION,
    SHUF_COMMIT,
    SHUF_FENCE_WAIT,
    SHUF_FLUSH,
    SHUF_REPAIR,
    SHUF_STUCK_RECORD,
    SHUF_ROLLBACK,
    SHUF_KEEP_TARGET,
    SHUF_COMPLETE
  } shuf_state_e;

  shuf_state_e state_q;
  shuf_state_e state_d;

  // Command registers
  atc_opcode_e opcode_q;
  logic [REGION_W-1:0] region_q;
  logic acl_q;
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
  logic wide_q;
  logic wide_now;
  logic extended_q;
  logic [KEY_WIDTH-1:0] rule_tail_key_q;
  logic [KEY_WIDTH-1:0] rule_tail_mask_q;

  // Completion registers
  atc_reason_e reason_q;
  atc_reason_e reason_d;
  logic cpl_slot_valid_q;
  logic cpl_slot_valid_d;
  logic cpl_rule_q;
  logic cpl_rule_d;
  logic moves_valid_q;
  logic moves_valid_d;
  logic cpl_extension_q;
  logic cpl_extension_d;
  logic cpl_last;

  logic [WAIT_W-1:0] wait_count_q;
  logic wait_over;
  logic busy_q;
  logic busy_d;
  logic exec_done_q;
  logic plan_start;
  logic plan_moves;
  logic cpl_taken;
  logic repair_taken;
  logic repair_allow;

  // Trie insert of a route rule, answered while the moves and install run
  logic rollback_sent_q;
  logic stuck_q;
  logic keep_target_q;
  shuf_state_e rollback_next;
  logic trie_seen;
  logic trie_good;
  logic trie_full;
  logic mask_allow;
  logic mask_abort;

  // Sub-sequencer controls
  logic ops_install_start;
  logic ops_invalidate_start;
  logic ops_action_start;
  logic ops_done;
  logic ops_succeeded;
  logic ops_invalidate_failed;
  logic ops_aborted;
  logic ops_error_valid;
  atc_tcam_op_e ops_error_op;
  logic ops_error_missing;
  logic [SLOT_W-1:0] ops_error_slot;
  logic commit_fetch_start;
  logic commit_fetch_tail;
  logic commit_trie_start;
  logic commit_insert_start;
  logic commit_rollback_start;
  logic commit_keep_start;
  logic commit_trie_answer;
  logic commit_trie_uncorrectable;
  logic commit_delete_start;
  logic commit_modify_start;
  logic commit_done;
  logic commit_uncorrectable;
  logic commit_trie_full;
  logic commit_fetch_capture;

  // Move, flush and repair loops
  logic move_start;
  logic move_done;
  logic move_device_error;
  logic move_stuck;
  logic move_ecc_error;
  logic move_moved;
  logic [MOVE_COUNT_W-1:0] moves_done;
  logic flush_start;
  logic flush_done;
  logic flush_clean;
  logic repair_active;
  logic repair_post_request;

  // Table swap
  logic swap_commit;
  logic swap_unchanged;

  // Fault source
  logic stuck_post;
  logic record_busy;
  logic [SLOT_W-1:0] stuck_slot;
  logic [REGION_W-1:0] stuck_region;
  logic stuck_region_valid;
  logic stuck_record;

  assign plan_start = (state_q == SHUF_IDLE) && plan.valid && rst_n;
  assign plan_moves = (plan.opcode == OPC_INSERT) && (plan.reason == RSN_OK) && (plan.move_count != '0);
  assign cpl_taken = cpl.valid && cpl.ready;
  assign cpl_last = !extended_q || cpl_extension_q;
  assign repair_taken = repair.req_valid && repair.req_ready;
  assign wait_over = (wait_count_q == WAIT_W'(LOOKUP_WAIT));

  // Start a plan only in idle. The move list is read while the plan is offered, so a plan with
  // moves is taken once its last move is done.
  assign plan.ready = rst_n && ((plan_start && !plan_moves) || ((state_q == SHUF_MOVES) && move_done));

  // Command sequence
  always_comb begin
    state_d = state_q;
    reason_d = reason_q;
    cpl_slot_valid_d = cpl_slot_valid_q;
    cpl_rule_d = cpl_rule_q;
    moves_valid_d = moves_valid_q;
    cpl_extension_d = cpl_extension_q;
    busy_d = busy_q;
    ops_install_start = 1'b0;
    ops_invalidate_start = 1'b0;
    ops_action_start = 1'b0;
    commit_fetch_start = 1'b0;
    commit_trie_start = 1'b0;
    commit_insert_start = 1'b0;
    commit_rollback_start = 1'b0;
    commit_delete_start = 1'b0;
    commit_modify_start = 1'b0;
    move_start = 1'b0;
    flush_start = 1'b0;
    stuck_post = 1'b0;
    unique case (state_q)
      SHUF_IDLE: begin
        reason_d = RSN_OK;
        cpl_slot_valid_d = 1'b0;
        cpl_rule_d = 1'b0;
        moves_valid_d = 1'b0;
        cpl_extension_d = 1'b0;
        busy_d = 1'b0;
        if (repair_taken) begin
          state_d = SHUF_REPAIR;
        end else if (plan_start) begin
          if (plan.reason != RSN_OK) begin
            reason_d = plan.reason;
            state_d  = SHUF_COMPLETE;
          end else begin
            unique case (plan.opcode)
              OPC_INSERT: begin
                commit_trie_start = !plan.acl;
                if (plan.move_count != '0) begin
                  move_start = 1'b1;
                  moves_valid_d = 1'b1;
                  state_d = SHUF_MOVES;
                end else begin
                  ops_install_start = 1'b1;
                  busy_d = 1'b1;
                  state_d = SHUF_INSTALL;
                end
              end
              OPC_DELETE, OPC_MODIFY_ACTION, OPC_READ: begin
                commit_fetch_start = 1'b1;
                cpl_slot_valid_d = 1'b1;
                state_d = SHUF_FETCH;
              end
              OPC_FENCE, OPC_SWAP: begin
                state_d = SHUF_FENCE_WAIT;
              end
              OPC_FLUSH_REGION: begin
                flush_start = 1'b1;
                state_d = SHUF_FLUSH;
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
          end else if (wide_q) begin
            commit_fetch_start = 1'b1;
            state_d = SHUF_FETCH_TAIL;
          end else begin
            cpl_rule_d = 1'b1;
            state_d = SHUF_COMPLETE;
          end
        end
      end

      // Tail entry of a pair READ
      SHUF_FETCH_TAIL: begin
        if (commit_done) begin
          if (commit_uncorrectable) begin
            reason_d = RSN_ECC_ERROR;
          end else begin
            cpl_rule_d = 1'b1;
          end
          state_d = SHUF_COMPLETE;
        end
      end

      // Open the target slot, then write the new rule where the last move left
      SHUF_MOVES: begin
        if (move_done) begin
          if (move_stuck || move_device_error || move_ecc_error) begin
            reason_d = move_ecc_error ? RSN_ECC_ERROR : RSN_DEVICE_ERROR;
            state_d  = SHUF_ROLLBACK;
          end else begin
            ops_install_start = 1'b1;
            busy_d = 1'b1;
            state_d = SHUF_INSTALL;
          end
        end
      end

      // The new rule's WRITE_MASK_VALID waits for a good trie answer. A failed install takes
      // the node back in the rollback, and a trie that could not insert leaves the target
      // invalidated with nothing committed.
      SHUF_INSTALL: begin
        if (ops_done) begin
          if (ops_succeeded) begin
            commit_insert_start = 1'b1;
            state_d = SHUF_COMMIT;
          end else if (ops_aborted && !ops_invalidate_failed) begin
            reason_d = trie_full ? RSN_TRIE_FULL : RSN_ECC_ERROR;
            state_d  = SHUF_ROLLBACK;
          end else begin
            reason_d = RSN_DEVICE_ERROR;
            state_d  = SHUF_ROLLBACK;
          end
        end
      end

      // Take back the new rule's trie node, once the trie has answered, after a failed move
      // or install
      SHUF_ROLLBACK: begin
        if (!rollback_sent_q && trie_seen) begin
          if (trie_good && !acl_q) begin
            commit_rollback_start = 1'b1;
          end else begin
            state_d = rollback_next;
          end
        end else if (rollback_sent_q && commit_done) begin
          state_d = rollback_next;
        end
      end

      SHUF_KEEP_TARGET: begin
        if (commit_done) begin
          state_d = SHUF_STUCK_RECORD;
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
          cpl_slot_valid_d = 1'b1;
          state_d = SHUF_COMPLETE;
        end
      end

      // A SWAP waits here from its commit, or completes at once when it changes nothing
      SHUF_FENCE_WAIT: begin
        if (wait_over || swap_unchanged) begin
          state_d = SHUF_COMPLETE;
        end
      end

      SHUF_FLUSH: begin
        if (flush_done) begin
          if (flush_clean) begin
            state_d = SHUF_COMPLETE;
          end else begin
            reason_d = RSN_DEVICE_ERROR;
            state_d  = SHUF_STUCK_RECORD;
          end
        end
      end

      // A failed repair closes its region before the scrub hears the outcome
      SHUF_REPAIR: begin
        if (repair.done_valid) begin
          state_d = SHUF_IDLE;
        end else if (repair_post_request) begin
          state_d = SHUF_STUCK_RECORD;
        end
      end

      // Degrade the region once the last update error record has gone out
      SHUF_STUCK_RECORD: begin
        if (!record_busy) begin
          stuck_post = 1'b1;
          state_d = repair_active ? SHUF_REPAIR : SHUF_COMPLETE;
        end
      end

      // An extended command completes twice, itself first and then its EXTENSION
      SHUF_COMPLETE: begin
        busy_d = 1'b0;
        if (cpl_taken && cpl_last) begin
          state_d = SHUF_IDLE;
        end else if (cpl_taken) begin
          cpl_extension_d = 1'b1;
        end
      end

      default: begin
        state_d = SHUF_IDLE;
      end
    endcase
  end

  // Sequence registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SHUF_IDLE;
      reason_q <= RSN_OK;
      cpl_slot_valid_q <= 1'b0;
      cpl_rule_q <= 1'b0;
      moves_valid_q <= 1'b0;
      cpl_extension_q <= 1'b0;
      busy_q <= 1'b0;
      wait_count_q <= '0;
      exec_done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      reason_q <= reason_d;
      cpl_slot_valid_q <= cpl_slot_valid_d;
      cpl_rule_q <= cpl_rule_d;
      moves_valid_q <= moves_valid_d;
      cpl_extension_q <= cpl_extension_d;
      busy_q <= busy_d;
      exec_done_q <= cpl_taken && cpl_last;
      if (plan_start || swap_commit) begin
        wait_count_q <= WAIT_W'(1);
      end else if (!wait_over) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end
  end

  // Command and rule registers
  atc_shuf_cmd #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_cmd (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .plan_start               (plan_start),
      .plan_index               (plan.index),
      .plan_opcode              (plan.opcode),
      .plan_region              (plan.region),
      .plan_acl                 (plan.acl),
      .region_acl               (region.cfg[plan.region].acl),
      .plan_handle_field        (plan.handle_field),
      .plan_handle              (plan.handle),
      .plan_prefix              (plan.prefix),
      .plan_prefix_len          (plan.prefix_len),
      .plan_target              (plan.target),
      .plan_slot                (plan.slot),
      .plan_priority            (plan.rule_priority),
      .plan_action              (plan.action),
      .plan_key                 (plan.key),
      .plan_mask                (plan.mask),
      .plan_wide                (plan.wide),
      .region_wide              (region.cfg[plan.region].acl && region.cfg[plan.region].wide),
      .plan_extended            (plan.extended),
      .plan_ext_index           (plan.ext_index),
      .plan_tail_key            (plan.tail_key),
      .plan_tail_mask           (plan.tail_mask),
      .entry_capture            (commit_fetch_capture && (state_q == SHUF_FETCH)),
      .entry_priority           (shadow.entry_rsp_priority),
      .entry_action             (shadow.entry_rsp_action),
      .entry_key                (shadow.entry_rsp_key),
      .entry_mask               (shadow.entry_rsp_mask),
      .entry_node               (shadow.entry_rsp_node),
      .tail_capture             (commit_fetch_capture && (state_q == SHUF_FETCH_TAIL)),
      .trie_start               (commit_trie_start),
      .trie_answer              (commit_trie_answer),
      .trie_answer_full         (commit_trie_full),
      .trie_answer_uncorrectable(commit_trie_uncorrectable),
      .trie_seen                (trie_seen),
      .trie_good                (trie_good),
      .trie_full                (trie_full),
      .opcode                   (opcode_q),
      .region                   (region_q),
      .acl                      (acl_q),
      .handle                   (handle_q),
      .prefix                   (prefix_q),
      .prefix_len               (prefix_len_q),
      .work_slot                (work_slot_q),
      .rule_priority            (rule_priority_q),
      .rule_action              (rule_action_q),
      .rule_key                 (rule_key_q),
      .rule_mask                (rule_mask_q),
      .rule_node                (rule_node_q),
      .wide                     (wide_q),
      .wide_now                 (wide_now),
      .extended                 (extended_q),
      .rule_tail_key            (rule_tail_key_q),
      .rule_tail_mask           (rule_tail_mask_q),
      .reason                   (reason_q),
      .cpl_slot_valid           (cpl_slot_valid_q),
      .cpl_rule                 (cpl_rule_q),
      .moves_valid              (moves_valid_q),
      .moves_done               (moves_done),
      .cpl_extension            (cpl_extension_q),
      .record                   (cpl.cpl)
  );

  // Read the tail entry of a pair at the odd slot
  assign commit_fetch_tail = (state_q == SHUF_FETCH_TAIL);

  // Gate the install's WRITE_MASK_VALID on the trie answer; other jobs write the mask freely
  assign mask_allow = (state_q != SHUF_INSTALL) || (trie_seen && trie_good);
  assign mask_abort = (state_q == SHUF_INSTALL) && trie_seen && !trie_good;

  // Remember a stuck slot and the sent take-back across the rollback
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rollback_sent_q <= 1'b0;
      stuck_q <= 1'b0;
      keep_target_q <= 1'b0;
    end else begin
      if (state_q != SHUF_ROLLBACK) begin
        rollback_sent_q <= 1'b0;
        stuck_q <= (state_q == SHUF_MOVES) ? move_stuck : ops_invalidate_failed;
        keep_target_q <= (state_q == SHUF_INSTALL) && ops_invalidate_failed;
      end else if (commit_rollback_start) begin
        rollback_sent_q <= 1'b1;
      end
    end
  end

  // Hold an install target that failed its last INVALIDATE in the free map, as a move holds its
  // target, because the device may still hold part of the rule there
  assign rollback_next = keep_target_q ? SHUF_KEEP_TARGET
      : (stuck_q ? SHUF_STUCK_RECORD : SHUF_COMPLETE);
  assign commit_keep_start = (state_q == SHUF_ROLLBACK) && (state_d == SHUF_KEEP_TARGET);

  // Move, flush and repair loops
  atc_shuf_route #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_route (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .move_start               (move_start),
      .move_count               (plan.move_count),
      .first_dst                (plan.first_dst),
      .move_index               (plan.move_index),
      .move_src                 (plan.move_src),
      .flush_start              (flush_start),
      .flush_region             (plan.region),
      .repair_allow             (repair_allow),
      .stuck_post               (stuck_post),
      .cmd_busy                 (busy_q),
      .work_slot                (work_slot_q),
      .cmd_region               (region_q),
      .cmd_acl                  (acl_q),
      .cmd_handle               (handle_q),
      .cmd_priority             (rule_priority_q),
      .cmd_action               (rule_action_q),
      .cmd_key                  (rule_key_q),
      .cmd_mask                 (rule_mask_q),
      .cmd_prefix               (prefix_q),
      .cmd_prefix_len           (prefix_len_q),
      .cmd_node                 (rule_node_q),
      .cmd_wide                 (wide_now),
      .cmd_tail_key             (rule_tail_key_q),
      .cmd_tail_mask            (rule_tail_mask_q),
      .cmd_fetch_tail           (commit_fetch_tail),
      .ops_install_start        (ops_install_start),
      .ops_invalidate_start     (ops_invalidate_start),
      .ops_action_start         (ops_action_start),
      .mask_allow               (mask_allow),
      .mask_abort               (mask_abort),
      .ops_done                 (ops_done),
      .ops_succeeded            (ops_succeeded),
      .ops_invalidate_failed    (ops_invalidate_failed),
      .ops_aborted              (ops_aborted),
      .ops_error_valid          (ops_error_valid),
      .ops_error_op             (ops_error_op),
      .ops_error_missing        (ops_error_missing),
      .ops_error_slot           (ops_error_slot),
      .commit_fetch_start       (commit_fetch_start),
      .commit_trie_start        (commit_trie_start),
      .insert_region            (plan.region),
      .insert_prefix            (plan.prefix),
      .insert_len               (plan.prefix_len),
      .insert_slot              (plan.target),
      .commit_insert_start      (commit_insert_start),
      .commit_rollback_start    (commit_rollback_start),
      .commit_keep_start        (commit_keep_start),
      .commit_delete_start      (commit_delete_start),
      .commit_modify_start      (commit_modify_start),
      .commit_done              (commit_done),
      .commit_trie_answer       (commit_trie_answer),
      .commit_trie_uncorrectable(commit_trie_uncorrectable),
      .commit_uncorrectable     (commit_uncorrectable),
      .commit_trie_full         (commit_trie_full),
      .commit_fetch_capture     (commit_fetch_capture),
      .move_done                (move_done),
      .move_device_error        (move_device_error),
      .move_stuck               (move_stuck),
      .move_ecc_error           (move_ecc_error),
      .move_moved               (move_moved),
      .moves_done               (moves_done),
      .flush_done               (flush_done),
      .flush_clean              (flush_clean),
      .repair_active            (repair_active),
      .repair_post_request      (repair_post_request),
      .stuck_slot               (stuck_slot),
      .stuck_region             (stuck_region),
      .stuck_region_valid       (stuck_region_valid),
      .stuck_record             (stuck_record),
      .region                   (region),
      .repair                   (repair),
      .override                 (override),
      .dev                      (dev),
      .shadow                   (shadow),
      .action                   (action),
      .trie                     (trie),
      .free                     (free),
      .held                     (held)
  );

  assign cpl.valid = (state_q == SHUF_COMPLETE) && rst_n;
  assign exec.done = exec_done_q;

  // Keep the next command out of the execute stage while a repair waits or runs. The planner
  // and the repair share the free map, so a repair starts only once the stage is empty and no
  // plan is offered. Region enables and disables are refused until the repair's outcome, so the
  // owner of its slot cannot change between its start and the free map's hold or release.
  assign exec.hold = repair.req_valid || repair_active;
  assign exec.repair = repair_active || repair.done_valid;
  assign repair_allow = (state_q == SHUF_IDLE) && !exec.busy && !plan.valid;

  // Fault records, events and region closing
  atc_shuf_report #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .cpl_taken         (cpl_taken),
      .reason            (reason_q),
      .moved             (move_moved),
      .error_valid       (ops_error_valid),
      .error_op          (ops_error_op),
      .error_missing     (ops_error_missing),
      .error_slot        (ops_error_slot),
      .error_region      (stuck_region),
      .error_region_valid(stuck_region_valid),
      .stuck_capture     (state_q != SHUF_STUCK_RECORD),
      .stuck_slot        (stuck_slot),
      .stuck_region      (stuck_region),
      .stuck_record      (stuck_record),
      .stuck_post        (stuck_post),
      .record_busy       (record_busy),
      .recover_valid     (flush_done && flush_clean),
      .recover_region    (region_q),
      .fault             (fault)
  );

  // Table swap and batch-error events
  atc_shuf_swap u_swap (
      .clk             (clk),
      .rst_n           (rst_n),
      .plan_start      (plan_start),
      .plan_opcode     (plan.opcode),
      .plan_reason     (plan.reason),
      .plan_batch_named(plan.batch_named),
      .plan_table_map  (plan.table_map),
      .current_map     (region.table_map),
      .opcode          (opcode_q),
      .reason          (reason_q),
      .region          (region_q),
      .completing      (state_q == SHUF_COMPLETE),
      .commit          (swap_commit),
      .unchanged       (swap_unchanged),
      .table_map       (swap.table_map),
      .batch_set       (swap.batch_set),
      .batch_clear     (swap.batch_clear)
  );

  assign swap.commit = swap_commit;

endmodule
