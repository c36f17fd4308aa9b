// Update engine sequencers and loops

module atc_shuf_route
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT   = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH    = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W       = $clog2(SLOT_COUNT),
    localparam int DEV_WORD_W   = KEY_WIDTH + TABLE_W + 1,
    localparam int PREFIX_W     = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX,
    localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1),
    localparam int MOVE_INDEX_W = $clog2(MOVE_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Loop starts from the command sequencer
    input  logic                    move_start,
    input  logic [MOVE_COUNT_W-1:0] move_count,
    input  logic [      SLOT_W-1:0] first_dst,
    output logic [MOVE_INDEX_W-1:0] move_index,
    input  logic [      SLOT_W-1:0] move_src,
    input  logic                    flush_start,
    input  logic [    REGION_W-1:0] flush_region,
    input  logic                    repair_allow,
    input  logic                    stuck_post,

    // Command operands
    input logic                    cmd_busy,
    input logic [      SLOT_W-1:0] work_slot,
    input logic [    REGION_W-1:0] cmd_region,
    input logic                    cmd_acl,
    input logic [    HANDLE_W-1:0] cmd_handle,
    input logic [  PRIORITY_W-1:0] cmd_priority,
    input logic [    ACTION_W-1:0] cmd_action,
    input logic [   KEY_WIDTH-1:0] cmd_key,
    input logic [   KEY_WIDTH-1:0] cmd_mask,
    input logic [    PREFIX_W-1:0] cmd_prefix,
    input logic [PREFIX_LEN_W-1:0] cmd_prefix_len,
    input logic [      NODE_W-1:0] cmd_node,
    input logic                    cmd_wide,
    input logic [   KEY_WIDTH-1:0] cmd_tail_key,
    input logic [   KEY_WIDTH-1:0] cmd_tail_mask,
    input logic                    cmd_fetch_tail,

    // Command sequencer jobs
    input  logic                            ops_install_start,
    input  logic                            ops_invalidate_start,
    input  logic                            ops_action_start,
    input  logic                            mask_allow,
    input  logic                            mask_abort,
    output logic                            ops_done,
    output logic                            ops_succeeded,
    output logic                            ops_invalidate_failed,
    output logic                            ops_aborted,
    output logic                            ops_error_valid,
    output atc_tcam_op_e                    ops_error_op,
    output logic                            ops_error_missing,
    output logic         [      SLOT_W-1:0] ops_error_slot,
    input  logic                            commit_fetch_start,
    input  logic                            commit_trie_start,
    input  logic         [    REGION_W-1:0] insert_region,
    input  logic         [    PREFIX_W-1:0] insert_prefix,
    input  logic         [PREFIX_LEN_W-1:0] insert_len,
    input  logic         [      SLOT_W-1:0] insert_slot,
    input  logic                            commit_insert_start,
    input  logic                            commit_rollback_start,
    input  logic                            commit_keep_start,
    input  logic                            commit_delete_start,
    input  logic                            commit_modify_start,
    output logic                            commit_done,
    output logic                            commit_trie_answer,
    output logic                            commit_trie_uncorrectable,
    output logic                            commit_uncorrectable,
    output logic                            commit_trie_full,
    output logic                            commit_fetch_capture,

    // Loop outcomes
    output logic                    move_done,
    output logic                    move_device_error,
    output logic                    move_stuck,
    output logic                    move_ecc_error,
    output logic                    move_moved,
    output logic [MOVE_COUNT_W-1:0] moves_done,
    output logic                    flush_done,
    output logic                    flush_clean,
    output logic                    repair_active,
    output logic                    repair_post_request,

    // Slot and region that a failed op or a closing post names
    output logic [  SLOT_W-1:0] stuck_slot,
    output logic [REGION_W-1:0] stuck_region,
    output logic                stuck_region_valid,
    output logic                stuck_record,

    atc_region_if.unit   region,
    atc_repair_if.shuf   repair,
    atc_override_if.shuf override,
    atc_dev_if.requester dev,
    atc_shadow_if.client shadow,
    atc_action_if.writer action,
    atc_trie_if.client   trie,
    atc_free_if.client   free,
    atc_held_if.marker   held
);

  localparam int WORD_FLAG_W = DEV_WORD_W - KEY_WIDTH;
  localparam int BUSY_SLOT_W = 12;

  // Op sequencer
  logic ops_move_start;
  logic ops_rewrite_start;
  logic ops_probe_start;
  logic ops_source_allow;
  logic ops_sweep_active;
  logic ops_sweep_issue;
  logic ops_sweep_taken;
  logic ops_sweep_answer_valid;
  logic ops_sweep_answer_error;
  logic ops_failed_on_source;
  logic [DEV_WORD_W-1:0] probe_data;
  logic [DEV_WORD_W-1:0] probe_mask;
  logic probe_entry_valid;
  logic probe_error;
  logic [SLOT_W-1:0] ops_slot;
  logic [SLOT_W-1:0] ops_source;
  logic [DEV_WORD_W-1:0] ops_data_word;
  logic [DEV_WORD_W-1:0] ops_mask_word;
  logic ops_pair;
  logic [DEV_WORD_W-1:0] ops_tail_data_word;
  logic [DEV_WORD_W-1:0] ops_tail_mask_word;
  logic [ACTION_W-1:0] ops_action;

  // Commit sequencer
  logic commit_move_start;
  logic commit_copy_start;
  logic commit_hold_start;
  logic commit_hold_any;
  logic commit_keep_tail;
  logic ops_failed_on_tail;
  logic commit_released;
  logic commit_flush_slot_start;
  logic commit_flush_tables_start;
  logic [SLOT_W-1:0] commit_slot;
  logic [SLOT_W-1:0] commit_source;
  logic [REGION_W-1:0] commit_region;
  logic commit_acl;
  logic [HANDLE_W-1:0] commit_handle;
  logic [PRIORITY_W-1:0] commit_priority;
  logic [ACTION_W-1:0] commit_action;
  logic [KEY_WIDTH-1:0] commit_key;
  logic [KEY_WIDTH-1:0] commit_mask;
  logic commit_pair;
  logic [KEY_WIDTH-1:0] commit_tail_key;
  logic [KEY_WIDTH-1:0] commit_tail_mask;
  logic [PREFIX_W-1:0] commit_prefix;
  logic [PREFIX_LEN_W-1:0] commit_prefix_len;
  logic [NODE_W-1:0] commit_node;

  // Move loop
  logic move_fetch_start;
  logic move_running;
  // The move in the op sequencer is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic move_active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] move_busy;
  logic [1:0][SLOT_W-1:0] move_busy_slot;
  logic [SLOT_W-1:0] move_target;
  logic [SLOT_W-1:0] move_source;
  logic [KEY_WIDTH-1:0] move_key;
  logic [KEY_WIDTH-1:0] move_mask;
  logic [KEY_WIDTH-1:0] move_tail_key;
  logic [KEY_WIDTH-1:0] move_tail_mask;
  logic [ACTION_W-1:0] move_action;
  logic [SLOT_W-1:0] move_commit_target;
  logic [SLOT_W-1:0] move_commit_source;
  logic [KEY_WIDTH-1:0] move_commit_key;
  logic [KEY_WIDTH-1:0] move_commit_mask;
  logic [KEY_WIDTH-1:0] move_commit_tail_key;
  logic [KEY_WIDTH-1:0] move_commit_tail_mask;
  logic [ACTION_W-1:0] move_commit_action;
  logic [HANDLE_W-1:0] move_handle;
  logic [PRIORITY_W-1:0] move_priority;
  logic [NODE_W-1:0] move_node;
  logic [PREFIX_W-1:0] move_prefix;
  logic [PREFIX_LEN_W-1:0] move_prefix_len;

  // Region flush
  logic flush_slot_start;
  logic flush_hold_start;
  logic flush_active;
  logic [1:0] flush_busy;
  logic [1:0][SLOT_W-1:0] flush_busy_slot;
  logic [SLOT_W-1:0] flush_issue_slot;
  logic [SLOT_W-1:0] flush_answer_slot;
  logic [SLOT_W-1:0] flush_release_slot;
  logic [SLOT_W-1:0] flush_stuck_slot;
  logic [REGION_COUNT-1:0] flush_override_q;
  logic flush_failed_q;

  // Scrub repair
  logic repair_invalidate_start;
  logic repair_fetch_start;
  logic repair_release_start;
  logic repair_hold_start;
  logic repair_busy;
  logic [SLOT_W-1:0] repair_slot;
  logic [SLOT_W-1:0] repair_work_slot;
  logic [SLOT_W-1:0] repair_fetch_slot;
  logic repair_pair;
  logic [DEV_WORD_W-1:0] repair_data_word;
  logic [DEV_WORD_W-1:0] repair_mask_word;
  logic [DEV_WORD_W-1:0] repair_tail_data_word;
  logic [DEV_WORD_W-1:0] repair_tail_mask_word;
  logic [ACTION_W-1:0] repair_action;
  logic [REGION_COUNT-1:0] repair_override;
  logic repair_close;
  logic repair_stuck;
  logic [REGION_W-1:0] repair_region;
  logic repair_region_valid;
  logic repair_posted_q;
  logic repair_active_q;
  logic [SLOT_W-1:0] quarantine_slot;

  // Device op sequencer
  atc_shuf_ops #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_ops (
      .clk               (clk),
      .rst_n             (rst_n),
      .install_start     (ops_install_start),
      .invalidate_start  (ops_invalidate_start || repair_invalidate_start),
      .action_start      (ops_action_start),
      .move_start        (ops_move_start),
      .rewrite_start     (ops_rewrite_start),
      .probe_start       (ops_probe_start),
      .slot              (ops_slot),
      .pair              (ops_pair),
      .mask_allow        (mask_allow),
      .mask_abort        (mask_abort),
      .sweep_active      (ops_sweep_active),
      .sweep_issue       (ops_sweep_issue),
      .sweep_taken       (ops_sweep_taken),
      .sweep_answer_valid(ops_sweep_answer_valid),
      .sweep_answer_error(ops_sweep_answer_error),
      .source_slot       (ops_source),
      .source_allow      (ops_source_allow),
      .data_word         (ops_data_word),
      .mask_word         (ops_mask_word),
      .tail_data_word    (ops_tail_data_word),
      .tail_mask_word    (ops_tail_mask_word),
      .action_value      (ops_action),
      .q_busy            (free.q_busy),
      .q_pair            (free.q_pair),
      .done              (ops_done),
      .succeeded         (ops_succeeded),
      .invalidate_failed (ops_invalidate_failed),
      .failed_on_source  (ops_failed_on_source),
      .failed_on_tail    (ops_failed_on_tail),
      .aborted           (ops_aborted),
      .probe_data        (probe_data),
      .probe_mask        (probe_mask),
      .probe_entry_valid (probe_entry_valid),
      .probe_error       (probe_error),
      .error_valid       (ops_error_valid),
      .error_op          (ops_error_op),
      .error_missing     (ops_error_missing),
      .error_slot        (ops_error_slot),
      .dev               (dev),
      .action            (action),
      .held              (held)
  );

  // Hold a stuck move or insert target, or a slot that a flush or repair could not invalidate
  assign commit_hold_any = commit_hold_start || commit_keep_start || flush_hold_start
      || repair_hold_start;

  // State access and commit sequencer
  atc_shuf_commit #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .fetch_start       (commit_fetch_start || move_fetch_start || repair_fetch_start),
      .trie_insert_start (commit_trie_start),
      .insert_region     (insert_region),
      .insert_prefix     (insert_prefix),
      .insert_len        (insert_len),
      .insert_slot       (insert_slot),
      .insert_start      (commit_insert_start),
      .rollback_start    (commit_rollback_start),
      .delete_start      (commit_delete_start),
      .modify_start      (commit_modify_start),
      .move_start        (commit_move_start),
      .copy_start        (commit_copy_start),
      .hold_start        (commit_hold_any),
      .keep_source_tail  (commit_keep_tail),
      .flush_slot_start  (commit_flush_slot_start),
      .flush_tables_start(commit_flush_tables_start),
      .slot              (commit_slot),
      .source            (commit_source),
      .region            (commit_region),
      .acl               (commit_acl),
      .handle            (commit_handle),
      .rule_priority     (commit_priority),
      .rule_action       (commit_action),
      .key               (commit_key),
      .mask              (commit_mask),
      .pair              (commit_pair),
      .tail_key          (commit_tail_key),
      .tail_mask         (commit_tail_mask),
      .prefix            (commit_prefix),
      .prefix_len        (commit_prefix_len),
      .node              (commit_node),
      .done              (commit_done),
      .released          (commit_released),
      .trie_answer       (commit_trie_answer),
      .trie_uncorrectable(commit_trie_uncorrectable),
      .uncorrectable     (commit_uncorrectable),
      .trie_full         (commit_trie_full),
      .fetch_capture     (commit_fetch_capture),
      .shadow            (shadow),
      .trie              (trie),
      .free              (free)
  );

  // Ask about quarantine for the slot the op sequencer writes. The repair's select comes a cycle
  // late here, to keep its widely fanned-out decode off the path through the action write to
  // the shadow RAMs. The op sequencer waits on quarantine only inside a repair's rewrite, never
  // in the first or the last cycle of a repair, and never for a flush, which only sweeps, so
  // this names the same slot as the op route below.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_active_q <= 1'b0;
    end else begin
      repair_active_q <= repair_active;
    end
  end

  always_comb begin
    quarantine_slot = work_slot;
    if (move_running) begin
      quarantine_slot = move_target;
    end else if (repair_active_q) begin
      quarantine_slot = repair_work_slot;
    end
  end

  assign free.q_slot = quarantine_slot;

  // A repaired slot that should be free may already be free in the map, so it is released the way
  // a flush releases its slots
  assign commit_flush_slot_start = flush_slot_start || repair_release_start;

  // Move loop
  atc_shuf_move #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_move (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (move_start),
      .move_count           (move_count),
      .first_dst            (first_dst),
      .move_index           (move_index),
      .move_src             (move_src),
      .key_width            (region.cfg[cmd_region].key_width),
      .pair                 (cmd_wide),
      .fetch_start          (move_fetch_start),
      .fetch_capture        (commit_fetch_capture),
      .fetch_uncorrectable  (shadow.entry_rsp_uncorrectable),
      .ops_start            (ops_move_start),
      .ops_done             (ops_done),
      .ops_succeeded        (ops_succeeded),
      .ops_invalidate_failed(ops_invalidate_failed),
      .ops_failed_on_source (ops_failed_on_source),
      .ops_failed_on_tail   (ops_failed_on_tail),
      .ops_source_allow     (ops_source_allow),
      .commit_move_start    (commit_move_start),
      .commit_copy_start    (commit_copy_start),
      .commit_hold_start    (commit_hold_start),
      .commit_keep_tail     (commit_keep_tail),
      .commit_released      (commit_released),
      .commit_done          (commit_done),
      .entry_key            (shadow.entry_rsp_key),
      .entry_mask           (shadow.entry_rsp_mask),
      .entry_action         (shadow.entry_rsp_action),
      .entry_handle         (shadow.entry_rsp_handle),
      .entry_priority       (shadow.entry_rsp_priority),
      .entry_node           (shadow.entry_rsp_node),
      .running              (move_running),
      .active               (move_active),
      .target               (move_target),
      .source               (move_source),
      .rule_key             (move_key),
      .rule_mask            (move_mask),
      .rule_tail_key        (move_tail_key),
      .rule_tail_mask       (move_tail_mask),
      .rule_action          (move_action),
      .commit_target        (move_commit_target),
      .commit_source        (move_commit_source),
      .commit_key           (move_commit_key),
      .commit_mask          (move_commit_mask),
      .commit_tail_key      (move_commit_tail_key),
      .commit_tail_mask     (move_commit_tail_mask),
      .commit_action        (move_commit_action),
      .commit_handle        (move_handle),
      .commit_priority      (move_priority),
      .commit_node          (move_node),
      .commit_prefix        (move_prefix),
      .commit_prefix_len    (move_prefix_len),
      .busy                 (move_busy),
      .busy_slot            (move_busy_slot),
      .done                 (move_done),
      .device_error         (move_device_error),
      .stuck                (move_stuck),
      .ecc_error            (move_ecc_error),
      .moved                (move_moved),
      .moves_done           (moves_done)
  );

  // Region flush
  atc_shuf_flush #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_flush (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (flush_start),
      .base               (SLOT_W'(region.cfg[flush_region].base)),
      .size               (region.cfg[flush_region].size),
      .sweep_active       (ops_sweep_active),
      .issue_valid        (ops_sweep_issue),
      .issue_slot         (flush_issue_slot),
      .issue_taken        (ops_sweep_taken),
      .answer_slot        (flush_answer_slot),
      .answer_valid       (ops_sweep_answer_valid),
      .answer_error       (ops_sweep_answer_error),
      .commit_slot_start  (flush_slot_start),
      .commit_hold_start  (flush_hold_start),
      .release_slot       (flush_release_slot),
      .commit_tables_start(commit_flush_tables_start),
      .commit_done        (commit_done),
      .active             (flush_active),
      .busy               (flush_busy),
      .busy_slot          (flush_busy_slot),
      .done               (flush_done),
      .clean              (flush_clean),
      .stuck_slot         (flush_stuck_slot)
  );

  // Scrub repair, between commands
  atc_shuf_repair #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_repair (
      .clk                  (clk),
      .rst_n                (rst_n),
      .allow                (repair_allow),
      .repair               (repair),
      .cfg                  (region.cfg),
      .degraded             (region.degraded),
      .fail_closed          (region.fail_closed),
      .probe_start          (ops_probe_start),
      .invalidate_start     (repair_invalidate_start),
      .rewrite_start        (ops_rewrite_start),
      .ops_done             (ops_done),
      .ops_succeeded        (ops_succeeded),
      .ops_invalidate_failed(ops_invalidate_failed),
      .probe_data           (probe_data),
      .probe_mask           (probe_mask),
      .probe_entry_valid    (probe_entry_valid),
      .probe_error          (probe_error),
      .fetch_start          (repair_fetch_start),
      .fetch_capture        (commit_fetch_capture),
      .fetch_done           (commit_done),
      .fetch_uncorrectable  (commit_uncorrectable),
      .quarantine_start     (repair_release_start),
      .hold_start           (repair_hold_start),
      .commit_done          (commit_done),
      .entry_valid          (shadow.entry_rsp_entry_valid),
      .entry_region         (shadow.entry_rsp_region),
      .entry_key            (shadow.entry_rsp_key),
      .entry_mask           (shadow.entry_rsp_mask),
      .entry_action         (shadow.entry_rsp_action),
      .entry_tail           (shadow.entry_rsp_tail),
      .active               (repair_active),
      .busy                 (repair_busy),
      .slot                 (repair_slot),
      .work_slot            (repair_work_slot),
      .fetch_slot           (repair_fetch_slot),
      .pair                 (repair_pair),
      .data_word            (repair_data_word),
      .mask_word            (repair_mask_word),
      .tail_data_word       (repair_tail_data_word),
      .tail_mask_word       (repair_tail_mask_word),
      .action_value         (repair_action),
      .override_repair      (repair_override),
      .post_request         (repair_close),
      .post_stuck           (repair_stuck),
      .post_region          (repair_region),
      .post_region_valid    (repair_region_valid)
  );

  // Post a failed repair's region once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_posted_q <= 1'b0;
    end else if (!repair_active) begin
      repair_posted_q <= 1'b0;
    end else if (stuck_post) begin
      repair_posted_q <= 1'b1;
    end
  end

  assign repair_post_request = repair_close && !repair_posted_q;

  // Route the shared sequencers to the loop that runs
  always_comb begin
    ops_slot = work_slot;
    ops_source = work_slot;
    ops_data_word = {WORD_HEAD, TABLE_W'(cmd_region), cmd_key};
    ops_mask_word = {{WORD_FLAG_W{1'b1}}, cmd_mask};
    ops_pair = cmd_wide;
    ops_tail_data_word = {WORD_TAIL, TABLE_W'(cmd_region), cmd_tail_key};
    ops_tail_mask_word = {{WORD_FLAG_W{1'b1}}, cmd_tail_mask};
    ops_action = cmd_action;
    commit_slot = work_slot;
    commit_source = work_slot | SLOT_W'(cmd_fetch_tail);
    commit_pair = cmd_wide;
    commit_tail_key = cmd_tail_key;
    commit_tail_mask = cmd_tail_mask;
    commit_region = cmd_region;
    commit_acl = cmd_acl;
    commit_handle = cmd_handle;
    commit_priority = cmd_priority;
    commit_action = cmd_action;
    commit_key = cmd_key;
    commit_mask = cmd_mask;
    commit_prefix = cmd_prefix;
    commit_prefix_len = cmd_prefix_len;
    commit_node = cmd_node;
    if (move_running) begin
      ops_slot = move_target;
      ops_source = move_source;
      ops_data_word = {WORD_HEAD, TABLE_W'(cmd_region), move_key};
      ops_mask_word = {{WORD_FLAG_W{1'b1}}, move_mask};
      ops_tail_data_word = {WORD_TAIL, TABLE_W'(cmd_region), move_tail_key};
      ops_tail_mask_word = {{WORD_FLAG_W{1'b1}}, move_tail_mask};
      ops_action = move_action;
      commit_slot = move_commit_target;
      commit_source = move_commit_source;
      commit_handle = move_handle;
      commit_priority = move_priority;
      commit_action = move_commit_action;
      commit_key = move_commit_key;
      commit_mask = move_commit_mask;
      commit_tail_key = move_commit_tail_key;
      commit_tail_mask = move_commit_tail_mask;
      commit_prefix = move_prefix;
      commit_prefix_len = move_prefix_len;
      commit_node = move_node;
    end else if (flush_active) begin
      ops_slot = flush_issue_slot;
      ops_source = flush_answer_slot;
      ops_pair = 1'b0;
      commit_slot = flush_release_slot;
      commit_pair = 1'b0;
    end else if (repair_active) begin
      ops_slot = repair_work_slot;
      ops_data_word = repair_data_word;
      ops_mask_word = repair_mask_word;
      ops_pair = repair_pair;
      ops_tail_data_word = repair_tail_data_word;
      ops_tail_mask_word = repair_tail_mask_word;
      ops_action = repair_action;
      commit_slot = repair_slot;
      commit_source = repair_fetch_slot;
      commit_region = repair_region;
      commit_pair = 1'b0;
    end
  end

  // A flush names its own stuck slot, a repair its slot, anything else the last failed op
  always_comb begin
    stuck_slot         = ops_error_slot;
    stuck_region       = cmd_region;
    stuck_region_valid = 1'b1;
    stuck_record       = 1'b1;
    if (flush_done) begin
      stuck_slot = flush_stuck_slot;
    end else if (repair_active) begin
      stuck_slot         = repair_slot;
      stuck_region       = repair_region;
      stuck_region_valid = repair_region_valid;
      stuck_record       = repair_stuck;
    end
  end

  // Hold the flush override until the flush is clean or the region's fail-closed bit took over
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_override_q <= '0;
      flush_failed_q   <= 1'b0;
    end else if (flush_start) begin
      flush_override_q <= REGION_COUNT'(1) << flush_region;
      flush_failed_q   <= 1'b0;
    end else if (flush_done) begin
      if (flush_clean) begin
        flush_override_q <= '0;
      end else begin
        flush_failed_q <= 1'b1;
      end
    end else if (flush_failed_q && ((flush_override_q & region.fail_closed) != '0)) begin
      flush_override_q <= '0;
      flush_failed_q   <= 1'b0;
    end
  end

  // Publish the slots with ops in flight or state not yet committed, a pair as its head
  always_comb begin
    override.busy_valid = '0;
    override.busy_slot  = '0;
    override.busy_pair  = '0;
    if (move_running) begin
      override.busy_valid = move_busy;
      override.busy_slot  = {BUSY_SLOT_W'(move_busy_slot[1]), BUSY_SLOT_W'(move_busy_slot[0])};
      override.busy_pair  = {cmd_wide, cmd_wide};
    end else if (flush_active) begin
      override.busy_valid = flush_busy;
      override.busy_slot  = {BUSY_SLOT_W'(flush_busy_slot[1]), BUSY_SLOT_W'(flush_busy_slot[0])};
    end else if (repair_active) begin
      override.busy_valid = {1'b0, repair_busy};
      override.busy_slot  = {BUSY_SLOT_W'(0), BUSY_SLOT_W'(repair_slot)};
      override.busy_pair  = {1'b0, repair_pair};
    end else begin
      override.busy_valid = {1'b0, cmd_busy};
      override.busy_slot  = {BUSY_SLOT_W'(0), BUSY_SLOT_W'(work_slot)};
      override.busy_pair  = {1'b0, cmd_wide};
    end
  end

  assign override.flush  = flush_override_q;
  assign override.repair = repair_override;

  logic unused_free;
  assign unused_free = ^{free.q_full, free.q_stray, free.stray_full};

  logic unused_region;
  assign unused_region = ^{
    region.global_fail_action,
    region.device_latency,
    region.started,
    region.scrub_enable
  };

endmodule
