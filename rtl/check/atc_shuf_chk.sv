// Update engine checker

module atc_shuf_chk
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT         = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH          = atc_pkg::KEY_WIDTH,
    parameter  int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX,
    localparam int SLOT_W             = $clog2(SLOT_COUNT),
    localparam int DEV_WORD_W         = KEY_WIDTH + TABLE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Plan
    input logic                           plan_valid,
    input logic                           plan_ready,
    input logic        [ CMD_INDEX_W-1:0] plan_index,
    input atc_opcode_e                    plan_opcode,
    input logic                           plan_acl,
    input atc_reason_e                    plan_reason,
    input logic        [      SLOT_W-1:0] plan_target,
    input logic        [      SLOT_W-1:0] plan_slot,
    input logic        [MOVE_COUNT_W-1:0] plan_move_count,
    input logic                           plan_extended,
    input logic        [ CMD_INDEX_W-1:0] plan_ext_index,

    // Completion and execute stage
    input logic     cpl_valid,
    input logic     cpl_ready,
    input atc_cpl_t cpl_record,
    input logic     exec_done,

    // Device ops
    input logic                          dev_req_valid,
    input logic                          dev_req_ready,
    input atc_tcam_op_e                  dev_req_op,
    input logic         [    SLOT_W-1:0] dev_req_index,
    input logic         [DEV_WORD_W-1:0] dev_req_data,
    input logic                          dev_req_word_sel,
    input logic                          dev_rsp_valid,
    input logic                          dev_rsp_error,

    // Action bank writes
    input logic                action_wr_valid,
    input logic [ACTION_W-1:0] action_wr_action,

    // Shadow entry and handle map
    input logic                shadow_entry_req_valid,
    input logic                shadow_entry_req_ready,
    input logic                shadow_entry_req_write,
    input logic [  SLOT_W-1:0] shadow_entry_req_slot,
    input logic                shadow_entry_rsp_valid,
    input logic                shadow_entry_rsp_uncorrectable,
    input logic                shadow_entry_wr_valid,
    input logic [ACTION_W-1:0] shadow_entry_wr_action,
    input logic                shadow_handle_req_valid,
    input logic                shadow_handle_req_ready,
    input logic                shadow_handle_req_write,
    input logic [HANDLE_W-1:0] shadow_handle_req_handle,
    input logic                shadow_handle_wr_mapped,
    input logic [  SLOT_W-1:0] shadow_handle_wr_slot,

    // Trie
    input logic                      trie_req_valid,
    input logic                      trie_req_ready,
    input atc_trie_op_e              trie_req_op,
    input logic         [SLOT_W-1:0] trie_req_slot,
    input logic         [NODE_W-1:0] trie_req_node,
    input logic                      trie_rsp_valid,
    input logic                      trie_rsp_full,
    input logic                      trie_rsp_uncorrectable,

    // Free map and quarantine
    input logic                          free_req_valid,
    input logic                          free_req_ready,
    input atc_free_op_e                  free_req_op,
    input logic         [    SLOT_W-1:0] free_req_slot,
    input logic         [  REGION_W-1:0] free_req_region,
    input logic         [PRIORITY_W-1:0] free_req_priority,
    input logic                          free_req_pair,

    // Overrides
    input logic [             1:0]       busy_valid,
    input logic [             1:0][11:0] busy_slot,
    input logic [             1:0]       busy_pair,
    input logic [REGION_COUNT-1:0]       override_flush,
    input logic [REGION_COUNT-1:0]       override_repair,
    input logic                          flush_active,

    // Region settings and state
    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg,
    input logic            [REGION_COUNT-1:0] region_degraded,

    // Scrub repairs
    input logic                     repair_req_valid,
    input logic                     repair_req_ready,
    input logic        [SLOT_W-1:0] repair_req_slot,
    input logic                     repair_done_valid,
    input atc_repair_e              repair_done_result,

    // Move under work, from the move loop
    input logic move_active,

    // Op sequencer state, by its code, and the slot it names
    input logic [       3:0] ops_state,
    input logic [SLOT_W-1:0] ops_slot,
    input logic [SLOT_W-1:0] quarantine_slot,

    // Op sequencer jobs, and the mark of an install's head slot
    input logic                  ops_move,
    input logic                  ops_tail,
    input logic                  ops_install_start,
    input logic                  ops_move_start,
    input logic                  ops_rewrite_start,
    input logic                  ops_other_start,
    input logic [    SLOT_W-1:0] ops_job_slot,
    input logic                  ops_job_pair,
    input logic [DEV_WORD_W-1:0] dev_rsp_data,
    input logic                  dev_rsp_entry_valid,
    input logic                  mark_valid,
    input logic [    SLOT_W-1:0] mark_slot,

    // Fault source
    input logic       fault_rec_valid,
    input logic       fault_rec_ready,
    input atc_fault_t fault_rec
);

  localparam int BUSY_SLOT_W = 12;
  localparam int LOOKUP_WAIT = DEVICE_LATENCY_MAX + (LOOKUP_LATENCY_MAX - atc_pkg::DEVICE_LATENCY_MAX);
  localparam int AGE_W = $clog2(LOOKUP_WAIT + 1);

  // Failed assertions, read by testbenches before they report a pass
  int unsigned failures = 0;

  logic plan_taken;
  logic cpl_taken;
  logic dev_taken;

  // Command tracking
  logic cmd_open_q;
  logic cmd_rejected_q;
  atc_reason_e cmd_reason_q;
  logic [CMD_INDEX_W-1:0] cmd_index_q;
  atc_opcode_e cmd_opcode_q;
  logic done_owed_q;
  logic [AGE_W-1:0] cmd_age_q;
  logic cmd_aged;

  // Device ops in flight, oldest first; only a flush has two out
  localparam int DEV_DEPTH = 2;
  atc_tcam_op_e [DEV_DEPTH-1:0] dev_fifo_op_q;
  logic [DEV_DEPTH-1:0][SLOT_W-1:0] dev_fifo_slot_q;
  logic dev_head_q;
  logic [1:0] dev_count_q;
  logic dev_outstanding_q;
  atc_tcam_op_e dev_op_q;
  logic [SLOT_W-1:0] dev_slot_q;
  logic [SLOT_W-1:0] dev_next_slot;

  // Commands and repairs
  logic [MOVE_COUNT_W-1:0] cmd_move_count_q;
  logic repair_open_q;

  // The EXTENSION completion owed after an extended command's own
  logic cmd_ext_q;
  logic [CMD_INDEX_W-1:0] cmd_ext_index_q;
  logic ext_owed_q;
  atc_cpl_t first_cpl_q;
  logic cpl_last;

  assign cpl_last = cpl_taken && (!cmd_ext_q || ext_owed_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_ext_q <= 1'b0;
      cmd_ext_index_q <= '0;
      ext_owed_q <= 1'b0;
      first_cpl_q <= '0;
    end else begin
      if (plan_taken) begin
        cmd_ext_q <= plan_extended;
        cmd_ext_index_q <= plan_ext_index;
      end
      if (cpl_taken && !ext_owed_q) begin
        first_cpl_q <= cpl_record;
      end
      if (cpl_taken) begin
        ext_owed_q <= cmd_ext_q && !ext_owed_q;
      end
    end
  end

  assign plan_taken = plan_valid && plan_ready;
  assign cpl_taken  = cpl_valid && cpl_ready;
  assign dev_taken  = dev_req_valid && dev_req_ready;

  // Track the open command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_open_q <= 1'b0;
      cmd_rejected_q <= 1'b0;
      cmd_reason_q <= RSN_OK;
      cmd_index_q <= '0;
      cmd_opcode_q <= OPC_NONE;
      cmd_move_count_q <= '0;
      done_owed_q <= 1'b0;
    end else begin
      if (plan_taken) begin
        cmd_open_q <= 1'b1;
        cmd_rejected_q <= (plan_reason != RSN_OK);
        cmd_reason_q <= plan_reason;
        cmd_index_q <= plan_index;
        cmd_opcode_q <= plan_opcode;
        cmd_move_count_q <= plan_move_count;
      end else if (cpl_last) begin
        cmd_open_q <= 1'b0;
      end
      if (cpl_last) begin
        done_owed_q <= 1'b1;
      end else if (exec_done) begin
        done_owed_q <= 1'b0;
      end
    end
  end

  // Count cycles since the plan was accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_age_q <= '0;
    end else if (plan_taken) begin
      cmd_age_q <= AGE_W'(1);
    end else if (!cmd_aged) begin
      cmd_age_q <= cmd_age_q + 1'b1;
    end
  end

  assign cmd_aged = (cmd_age_q == AGE_W'(LOOKUP_WAIT));

  // Track the device ops in flight
  assign dev_outstanding_q = (dev_count_q != '0);
  assign dev_op_q = dev_fifo_op_q[dev_head_q];
  assign dev_slot_q = dev_fifo_slot_q[dev_head_q];
  assign dev_next_slot = dev_fifo_slot_q[!dev_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dev_fifo_op_q <= {DEV_DEPTH{TCAM_WRITE_DATA}};
      dev_fifo_slot_q <= '0;
      dev_head_q <= 1'b0;
      dev_count_q <= '0;
    end else begin
      if (dev_taken) begin
        dev_fifo_op_q[dev_head_q^dev_count_q[0]]   <= dev_req_op;
        dev_fifo_slot_q[dev_head_q^dev_count_q[0]] <= dev_req_index;
      end
      if (dev_rsp_valid && dev_outstanding_q) begin
        dev_head_q <= !dev_head_q;
      end
      dev_count_q <= dev_count_q + 2'(dev_taken) - 2'(dev_rsp_valid && dev_outstanding_q);
    end
  end

  // One repair outstanding
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_open_q <= 1'b0;
    end else if (repair_req_valid && repair_req_ready) begin
      repair_open_q <= 1'b1;
    end else if (repair_done_valid) begin
      repair_open_q <= 1'b0;
    end
  end

  // Handshakes hold valid and payload until ready
  a_plan_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && !plan_ready |=> plan_valid
      && $stable(
      {plan_index, plan_opcode, plan_reason, plan_target, plan_slot}
  ))
  else begin
    failures++;
    $error("plan valid dropped or payload changed before ready");
  end

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_record
  ))
  else begin
    failures++;
    $error("completion valid dropped or payload changed before ready");
  end

  a_dev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_req_valid && !dev_req_ready |=> dev_req_valid
      && $stable(
      {dev_req_op, dev_req_index, dev_req_data, dev_req_word_sel}
  ))
  else begin
    failures++;
    $error("device op valid dropped or payload changed before ready");
  end

  a_entry_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_entry_req_valid && !shadow_entry_req_ready |=> shadow_entry_req_valid
      && $stable(
      {shadow_entry_req_write, shadow_entry_req_slot, shadow_entry_wr_valid, shadow_entry_wr_action}
  ))
  else begin
    failures++;
    $error("shadow entry request dropped or changed before ready");
  end

  a_handle_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_handle_req_valid && !shadow_handle_req_ready |=> shadow_handle_req_valid
      && $stable(
      {shadow_handle_req_write, shadow_handle_req_handle, shadow_handle_wr_mapped,
                  shadow_handle_wr_slot}
  ))
  else begin
    failures++;
    $error("handle map request dropped or changed before ready");
  end

  a_trie_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trie_req_valid && !trie_req_ready |=> trie_req_valid
      && $stable(
      {trie_req_op, trie_req_slot, trie_req_node}
  ))
  else begin
    failures++;
    $error("trie request dropped or changed before ready");
  end

  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_req_valid && !free_req_ready |=> free_req_valid
      && $stable(
      {free_req_op, free_req_slot, free_req_region, free_req_priority}
  ))
  else begin
    failures++;
    $error("free map request dropped or changed before ready");
  end

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_rec_valid && !fault_rec_ready |=> fault_rec_valid && $stable(
      fault_rec
  ))
  else begin
    failures++;
    $error("fault record dropped or changed before ready");
  end

  // Nothing offered while in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !plan_ready && !cpl_valid && !dev_req_valid && !action_wr_valid
      && !shadow_entry_req_valid && !shadow_handle_req_valid && !trie_req_valid
      && !free_req_valid && !fault_rec_valid)
  else begin
    failures++;
    $error("handshake offered during reset");
  end

  // One device op outstanding, two only for the INVALIDATEs of a flush
  a_dev_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_req_valid |-> !dev_outstanding_q || ((dev_count_q == 2'd1) && flush_active
      && (dev_req_op == TCAM_INVALIDATE) && (dev_op_q == TCAM_INVALIDATE)))
  else begin
    failures++;
    $error("device op issued while another is outstanding");
  end

  a_dev_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dev_rsp_valid |-> dev_outstanding_q)
  else begin
    failures++;
    $error("device response with no op outstanding");
  end

  // The op sequencer waits for a response exactly while its own op is the one outstanding. The
  // states are named by their codes, because the sequencer's enum is local to it.
  localparam logic [3:0] OPS_QUARANTINE = 4'd1;
  localparam logic [3:0] OPS_DATA_RSP = 4'd3;
  localparam logic [3:0] OPS_MASK_RSP = 4'd5;
  localparam logic [3:0] OPS_READ_RSP = 4'd7;
  localparam logic [3:0] OPS_INVALIDATE_RSP = 4'd9;
  localparam logic [3:0] OPS_PROBE_RSP = 4'd12;
  localparam logic [3:0] OPS_SWEEP = 4'd13;

  logic         ops_waiting;
  atc_tcam_op_e ops_wait_op;

  assign ops_waiting = (ops_state == OPS_DATA_RSP) || (ops_state == OPS_MASK_RSP)
      || (ops_state == OPS_READ_RSP) || (ops_state == OPS_INVALIDATE_RSP)
      || (ops_state == OPS_PROBE_RSP);

  always_comb begin
    unique case (ops_state)
      OPS_DATA_RSP: ops_wait_op = TCAM_WRITE_DATA;
      OPS_MASK_RSP: ops_wait_op = TCAM_WRITE_MASK_VALID;
      OPS_INVALIDATE_RSP: ops_wait_op = TCAM_INVALIDATE;
      default: ops_wait_op = TCAM_READ;
    endcase
  end

  a_ops_wait_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ops_state != OPS_SWEEP) |-> (dev_outstanding_q == ops_waiting) && (!ops_waiting
      || ((dev_count_q == 2'd1) && (dev_op_q == ops_wait_op) && (dev_slot_q == ops_slot))))
  else begin
    failures++;
    $error("device op outstanding does not match the op sequencer's wait");
  end

  // The quarantine query names the slot the op sequencer waits to write
  a_quarantine_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ops_state == OPS_QUARANTINE) |-> (quarantine_slot == ops_slot))
  else begin
    failures++;
    $error("quarantine query slot %0d is not the op sequencer's slot %0d", quarantine_slot,
           ops_slot);
  end

  // One completion per accepted plan, then exec done
  a_plan_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) plan_taken |-> !cmd_open_q)
  else begin
    failures++;
    $error("plan accepted while a command is still open");
  end

  a_cpl_owed :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cmd_open_q)
  else begin
    failures++;
    $error("completion with no open command");
  end

  a_cpl_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_taken && !ext_owed_q
      |-> (cpl_record.index == cmd_index_q) && (cpl_record.opcode == cmd_opcode_q))
  else begin
    failures++;
    $error("completion index or opcode differs from its plan");
  end

  // An extended command's completion is followed by its EXTENSION's, which repeats it
  a_ext_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_taken && ext_owed_q
      |-> (cpl_record.index == cmd_ext_index_q) && (cpl_record.opcode == OPC_EXTENSION)
      && (cpl_record.reason == first_cpl_q.reason) && (cpl_record.handle == first_cpl_q.handle)
      && (cpl_record.slot == first_cpl_q.slot) && (cpl_record.moves == first_cpl_q.moves)
      && (cpl_record.rule_priority == '0) && (cpl_record.action == '0))
  else begin
    failures++;
    $error("EXTENSION completion missing or differs from its command's");
  end

  a_ext_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) exec_done |-> !ext_owed_q)
  else begin
    failures++;
    $error("exec done before the EXTENSION completion");
  end

  a_cpl_rejected_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_taken && cmd_rejected_q |-> cpl_record.reason == cmd_reason_q)
  else begin
    failures++;
    $error("rejected command completed with another reason");
  end

  a_done_after_cpl :
  assert property (@(posedge clk) disable iff (!rst_n) exec_done |-> done_owed_q)
  else begin
    failures++;
    $error("exec done without an accepted completion");
  end

  a_done_follows_cpl :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_last |=> exec_done)
  else begin
    failures++;
    $error("exec done missing after the completion");
  end

  // A rejected command touches nothing
  a_rejected_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_open_q && cmd_rejected_q
      |-> !dev_req_valid && !action_wr_valid && !shadow_entry_req_valid
      && !shadow_handle_req_valid && !trie_req_valid && !free_req_valid)
  else begin
    failures++;
    $error("rejected command changed state");
  end

  // Publish the slot of every op in flight or offered. The busy entries are arguments, so the
  // assertion reads their sampled values.
  function automatic logic published(logic [SLOT_W-1:0] slot, logic [1:0] valid,
                                     logic [1:0][BUSY_SLOT_W-1:0] slots, logic [1:0] pairs);
    logic [BUSY_SLOT_W-1:0] wide_slot;
    wide_slot = BUSY_SLOT_W'(slot);
    return (valid[0] && ((slots[0] == wide_slot) || (pairs[0] && (slots[0][BUSY_SLOT_W-1:1]
        == wide_slot[BUSY_SLOT_W-1:1]))))
        || (valid[1] && ((slots[1] == wide_slot) || (pairs[1] && (slots[1][BUSY_SLOT_W-1:1]
        == wide_slot[BUSY_SLOT_W-1:1]))));
  endfunction

  a_busy_published :
  assert property (@(posedge clk) disable iff (!rst_n) (!dev_req_valid || published(
      dev_req_index, busy_valid, busy_slot, busy_pair
  )) && (!dev_outstanding_q || published(
      dev_slot_q, busy_valid, busy_slot, busy_pair
  )) && ((dev_count_q != 2'd2) || published(
      dev_next_slot, busy_valid, busy_slot, busy_pair
  )))
  else begin
    failures++;
    $error("device op in flight without the busy slot published");
  end

  // An insert that completes OK ran its whole move list, a failed one no more
  a_moves_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_taken && !cmd_rejected_q && (cmd_opcode_q == OPC_INSERT) && (cpl_record.reason == RSN_OK)
      |-> cpl_record.moves == 16'(cmd_move_count_q))
  else begin
    failures++;
    $error("insert completed OK without every move of its plan");
  end

  a_moves_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_taken |-> cpl_record.moves <= 16'(cmd_move_count_q))
  else begin
    failures++;
    $error("completion reports more moves than planned");
  end

  // Repairs run one at a time and only between commands
  a_repair_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_req_valid && repair_req_ready |-> !cmd_open_q && !repair_open_q)
  else begin
    failures++;
    $error("repair taken inside a command or behind another repair");
  end

  a_repair_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) repair_done_valid |-> repair_open_q)
  else begin
    failures++;
    $error("repair done with no repair outstanding");
  end

  a_plan_not_in_repair :
  assert property (@(posedge clk) disable iff (!rst_n) plan_taken |-> !repair_open_q)
  else begin
    failures++;
    $error("plan accepted while a repair runs");
  end

  // A flush invalidates only behind its override
  a_flush_override :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_taken && cmd_open_q && !cmd_rejected_q && (cmd_opcode_q == OPC_FLUSH_REGION)
      |-> override_flush != '0)
  else begin
    failures++;
    $error("flush INVALIDATE issued without the flush override");
  end

  // Searches issued before a modify or fence have returned first
  a_modify_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      action_wr_valid && cmd_open_q && (cmd_opcode_q == OPC_MODIFY_ACTION) |-> cmd_aged)
  else begin
    failures++;
    $error("action of a MODIFY_ACTION written before the lookup latency passed");
  end

  a_fence_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cmd_rejected_q && (cmd_opcode_q == OPC_FENCE) |-> cmd_aged)
  else begin
    failures++;
    $error("FENCE completed before the lookup latency passed");
  end

  // Follow the answer to a route insert's TRIE_INSERT. Trie requests go out one at a time, so
  // the first response after the request is its answer.
  logic              route_insert_q;
  logic [SLOT_W-1:0] route_target_q;
  logic              insert_asked_q;
  logic              insert_answered_q;
  logic              insert_failed_q;
  logic              route_mask_offered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      route_insert_q <= 1'b0;
      route_target_q <= '0;
      insert_asked_q <= 1'b0;
      insert_answered_q <= 1'b0;
      insert_failed_q <= 1'b0;
    end else begin
      if (plan_taken) begin
        route_insert_q <= (plan_opcode == OPC_INSERT) && !plan_acl && (plan_reason == RSN_OK);
        route_target_q <= plan_target;
      end
      if (cpl_taken) begin
        insert_asked_q <= 1'b0;
        insert_answered_q <= 1'b0;
        insert_failed_q <= 1'b0;
      end else if (trie_req_valid && trie_req_ready && (trie_req_op == TRIE_INSERT)) begin
        insert_asked_q <= 1'b1;
      end else if (trie_rsp_valid && insert_asked_q && !insert_answered_q) begin
        insert_answered_q <= 1'b1;
        insert_failed_q   <= trie_rsp_full || trie_rsp_uncorrectable;
      end
    end
  end

  assign route_mask_offered = dev_req_valid && (dev_req_op == TCAM_WRITE_MASK_VALID)
      && cmd_open_q && route_insert_q && !move_active && (dev_req_index == route_target_q);

  // A route rule becomes valid only after a good answer to its TRIE_INSERT
  a_route_mask_after_trie :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_mask_offered |-> insert_answered_q && !insert_failed_q)
  else begin
    failures++;
    $error("route insert's WRITE_MASK_VALID offered before a good TRIE_INSERT answer");
  end

  // Follow the repair under work: its slot, the enabled region that held the slot when the
  // repair took it, whether it rewrites a live rule, and whether a shadow entry read came back
  // uncorrectable or the slot's region was degraded while it ran
  logic [SLOT_W-1:0] repair_slot_q;
  logic repair_locate_q;
  logic repair_in_region_q;
  logic [REGION_W-1:0] repair_region_q;
  logic repair_rewrite_q;
  logic repair_unreadable_q;
  logic repair_degraded_q;

  // Enabled region whose range holds the slot, -1 for none
  function automatic int region_holding(logic [SLOT_W-1:0] slot,
                                        atc_region_cfg_t [REGION_COUNT-1:0] cfg);
    int region_id;
    region_id = -1;
    for (int r = 0; r < REGION_COUNT; r++) begin
      if (cfg[r].enable && (int'(slot) >= int'(cfg[r].base))
          && (int'(slot) < int'(cfg[r].base) + int'(cfg[r].size))) begin
        region_id = r;
      end
    end
    return region_id;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_slot_q <= '0;
      repair_locate_q <= 1'b0;
      repair_in_region_q <= 1'b0;
      repair_region_q <= '0;
      repair_rewrite_q <= 1'b0;
      repair_unreadable_q <= 1'b0;
      repair_degraded_q <= 1'b0;
    end else begin
      repair_locate_q <= repair_req_valid && repair_req_ready;
      if (repair_req_valid && repair_req_ready) begin
        repair_slot_q <= repair_req_slot;
        repair_rewrite_q <= 1'b0;
        repair_unreadable_q <= 1'b0;
        repair_degraded_q <= 1'b0;
      end
      if (repair_locate_q) begin
        repair_in_region_q <= (region_holding(repair_slot_q, region_cfg) >= 0);
        repair_region_q <= REGION_W'(region_holding(repair_slot_q, region_cfg));
      end
      if (repair_open_q && (override_repair != '0)) begin
        repair_rewrite_q <= 1'b1;
      end
      if (repair_open_q && shadow_entry_rsp_valid && shadow_entry_rsp_uncorrectable) begin
        repair_unreadable_q <= 1'b1;
      end
      if (repair_open_q && !repair_locate_q && repair_in_region_q
          && region_degraded[repair_region_q]) begin
        repair_degraded_q <= 1'b1;
      end
    end
  end

  // A repair is skipped only for an unreadable shadow entry or a degraded region, so a slot
  // outside every region is skipped only when its shadow entry cannot be read
  a_repair_skip_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_done_valid && repair_open_q && (repair_done_result == REPAIR_SKIPPED)
      |-> repair_unreadable_q || repair_degraded_q)
  else begin
    failures++;
    $error("repair of slot %0d skipped with its shadow entry read and %s", repair_slot_q,
           repair_in_region_q ? "its region not degraded" : "no region holding it");
  end

  // Follow the INVALIDATEs of a flush, and of a repair of a slot that should be free. A slot
  // whose INVALIDATE failed every attempt owes a HOLD of itself alone before that flush or
  // repair ends. A flush works on two slots at a time, so four entries are enough.
  localparam int STUCK_DEPTH = 4;
  localparam int ATTEMPT_W = $clog2(INVALIDATE_ATTEMPTS + 1);
  logic [STUCK_DEPTH-1:0] stuck_valid_q;
  logic [STUCK_DEPTH-1:0] stuck_owed_q;
  logic [STUCK_DEPTH-1:0][SLOT_W-1:0] stuck_slot_q;
  logic [STUCK_DEPTH-1:0][ATTEMPT_W-1:0] stuck_fails_q;
  logic stuck_overflow_q;
  logic flush_open;
  logic invalidate_watch;
  logic invalidate_answer;
  logic hold_taken;
  logic hold_owed;
  logic stuck_end;
  int stuck_hit;
  int stuck_room;

  assign flush_open = cmd_open_q && !cmd_rejected_q && (cmd_opcode_q == OPC_FLUSH_REGION);
  assign invalidate_watch = flush_open
      || (repair_open_q && !repair_rewrite_q && (override_repair == '0));
  assign invalidate_answer = invalidate_watch && dev_rsp_valid && dev_outstanding_q
      && (dev_op_q == TCAM_INVALIDATE);
  assign hold_taken = free_req_valid && free_req_ready && (free_req_op == FREE_HOLD);
  assign stuck_end = (flush_open && cpl_taken) || repair_done_valid;

  // Entry of the answered slot, a free entry, and whether the HOLD's slot is owed one
  always_comb begin
    stuck_hit  = -1;
    stuck_room = -1;
    hold_owed  = 1'b0;
    for (int i = 0; i < STUCK_DEPTH; i++) begin
      if (stuck_valid_q[i] && (stuck_slot_q[i] == dev_slot_q)) begin
        stuck_hit = i;
      end
      if (!stuck_valid_q[i] && (stuck_room < 0)) begin
        stuck_room = i;
      end
      if (stuck_valid_q[i] && stuck_owed_q[i] && (stuck_slot_q[i] == free_req_slot)) begin
        hold_owed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || plan_taken || (repair_req_valid && repair_req_ready)) begin
      stuck_valid_q <= '0;
      stuck_owed_q <= '0;
      stuck_slot_q <= '0;
      stuck_fails_q <= '0;
      stuck_overflow_q <= 1'b0;
    end else begin
      stuck_overflow_q <= 1'b0;

      // Count the failures of each slot, and forget a slot at its clean answer
      if (invalidate_answer && !dev_rsp_error) begin
        if (stuck_hit >= 0) begin
          stuck_valid_q[stuck_hit] <= 1'b0;
        end
      end else if (invalidate_answer && (stuck_hit >= 0)) begin
        stuck_fails_q[stuck_hit] <= stuck_fails_q[stuck_hit] + 1'b1;
        if (stuck_fails_q[stuck_hit] == ATTEMPT_W'(INVALIDATE_ATTEMPTS - 1)) begin
          stuck_owed_q[stuck_hit] <= 1'b1;
        end
      end else if (invalidate_answer && (stuck_room >= 0)) begin
        stuck_valid_q[stuck_room] <= 1'b1;
        stuck_owed_q[stuck_room]  <= (INVALIDATE_ATTEMPTS == 1);
        stuck_slot_q[stuck_room]  <= dev_slot_q;
        stuck_fails_q[stuck_room] <= ATTEMPT_W'(1);
      end else if (invalidate_answer) begin
        stuck_overflow_q <= 1'b1;
      end

      // Settle an owed slot with its HOLD
      if (hold_taken) begin
        for (int i = 0; i < STUCK_DEPTH; i++) begin
          if (stuck_valid_q[i] && stuck_owed_q[i] && (stuck_slot_q[i] == free_req_slot)) begin
            stuck_valid_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  a_stuck_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) !stuck_overflow_q)
  else begin
    failures++;
    $error("more slots failing their INVALIDATE at once than the checker follows");
  end

  a_stuck_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stuck_end |-> ((stuck_owed_q & stuck_valid_q) == '0))
  else begin
    failures++;
    $error("flush or repair ended before a HOLD of every slot whose INVALIDATE stuck");
  end

  // A flush, or a repair of a slot that should be free, holds only a slot it owes, and alone
  a_stuck_hold_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_taken && invalidate_watch |-> hold_owed && !free_req_pair)
  else begin
    failures++;
    $error("HOLD of slot %0d (pair %0d) that no stuck INVALIDATE asked for", free_req_slot,
           free_req_pair);
  end

  // Records name a region unless a repair works on a slot that no enabled region held. The
  // context is taken in the cycle of the failed op, the one before its record is offered.
  logic rec_region_expected_q;
  logic rec_offered_q;
  logic rec_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_region_expected_q <= 1'b1;
      rec_offered_q <= 1'b0;
    end else begin
      rec_region_expected_q <= !repair_open_q || repair_in_region_q || repair_rewrite_q
          || (override_repair != '0);
      rec_offered_q <= fault_rec_valid && !fault_rec_ready;
    end
  end

  assign rec_new = fault_rec_valid && !rec_offered_q;

  a_rec_region_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_new && (fault_rec.code == FLT_UPDATE_DEVICE_ERROR)
      |-> (fault_rec.region_valid == rec_region_expected_q))
  else begin
    failures++;
    $error("UPDATE_DEVICE_ERROR record at slot %0d with region valid %0d, expected %0d",
           fault_rec.slot, fault_rec.region_valid, rec_region_expected_q);
  end

  a_rec_stuck_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_new && (fault_rec.code == FLT_INVALIDATE_FAILED) |-> fault_rec.region_valid)
  else begin
    failures++;
    $error("INVALIDATE_FAILED record without a region");
  end

  // Follow the mark of an install's head slot. It is set when the head's WRITE_MASK_VALID is
  // taken, kept when that write fails, and dropped by a clean answer, by a read-back that finds
  // the expected mask, and by a later install, move or rewrite of the slot or its pair.
  localparam logic [3:0] OPS_IDLE = 4'd0;
  logic                  model_mark_q;
  logic [    SLOT_W-1:0] model_mark_slot_q;
  logic [DEV_WORD_W-1:0] model_mark_word_q;
  logic                  mark_write_out_q;
  logic                  mark_read_out_q;
  logic                  head_mask_taken;
  logic                  target_start;
  logic                  target_start_q;
  logic                  target_pair_q;
  logic                  target_overlap;

  assign head_mask_taken = dev_taken && (dev_req_op == TCAM_WRITE_MASK_VALID) && !ops_move &&
      !ops_tail;
  assign target_start = (ops_state == OPS_IDLE) && (ops_install_start || ops_move_start ||
      (ops_rewrite_start && !ops_other_start));
  // A job's slot is compared in its second cycle, a command's own slot being loaded at its start
  assign target_overlap = target_pair_q ?
      (ops_job_slot[SLOT_W-1:1] == model_mark_slot_q[SLOT_W-1:1]) :
      (ops_job_slot == model_mark_slot_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_mark_q <= 1'b0;
      model_mark_slot_q <= '0;
      model_mark_word_q <= '0;
      mark_write_out_q <= 1'b0;
      mark_read_out_q <= 1'b0;
      target_start_q <= 1'b0;
      target_pair_q <= 1'b0;
    end else begin
      target_start_q <= target_start;
      target_pair_q  <= ops_job_pair;
      if (head_mask_taken) begin
        model_mark_q <= 1'b1;
        model_mark_slot_q <= dev_req_index;
        model_mark_word_q <= dev_req_data;
        mark_write_out_q <= 1'b1;
      end
      if (dev_rsp_valid && mark_write_out_q) begin
        mark_write_out_q <= 1'b0;
        mark_read_out_q  <= dev_rsp_error;
        if (!dev_rsp_error) begin
          model_mark_q <= 1'b0;
        end
      end
      if (dev_rsp_valid && mark_read_out_q) begin
        mark_read_out_q <= 1'b0;
        if (!dev_rsp_error && dev_rsp_entry_valid && (dev_rsp_data == model_mark_word_q)) begin
          model_mark_q <= 1'b0;
        end
      end
      if (target_start_q && target_overlap) begin
        model_mark_q <= 1'b0;
      end
    end
  end

  a_mark_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mark_valid == model_mark_q) && (!mark_valid || (mark_slot == model_mark_slot_q)))
  else begin
    failures++;
    $error("mark %0d at slot %0d, expected %0d at slot %0d", mark_valid, mark_slot, model_mark_q,
           model_mark_slot_q);
  end

  // A failed head WRITE_MASK_VALID of an install leaves its slot marked in the next cycle
  a_mark_after_failed_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_rsp_valid && mark_write_out_q && dev_rsp_error |=> mark_valid && (mark_slot == $past(
      model_mark_slot_q
  )))
  else begin
    failures++;
    $error("failed head WRITE_MASK_VALID left its slot unmarked");
  end

  // The mark falls only at a clean head answer, a read-back of the expected mask, a job on its
  // slot or a reset
  a_mark_fall_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid && !head_mask_taken && !(dev_rsp_valid && (mark_write_out_q || mark_read_out_q))
      && !target_start_q |=> mark_valid && $stable(
      mark_slot
  ))
  else begin
    failures++;
    $error("mark changed without a head answer, read-back or job start");
  end

  // Nothing is marked out of reset
  a_mark_reset :
  assert property (@(posedge clk) !rst_n |=> !mark_valid)
  else begin
    failures++;
    $error("mark set in the cycle after reset");
  end

  logic unused_inputs;
  assign unused_inputs = ^{action_wr_action};

endmodule
