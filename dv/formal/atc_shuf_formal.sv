// Update engine formal harness

// Pick the properties of a run: the quarantine rule, the source order, the write order or the
// close of a pair. A run that names none of them proves them all. The flush and repair runs of
// pairs name PROVE_UPKEEP alone, the run that proves the device helpers names PROVE_HELPERS, and
// the runs of the hold after a failed INVALIDATE name PROVE_HOLD.
`ifndef PROVE_HOLD
`ifndef PROVE_UPKEEP
`ifndef PROVE_HELPERS
`ifndef PROVE_QUARANTINE
`ifndef PROVE_SOURCE
`ifndef PROVE_WRITES
`ifndef PROVE_CLOSE
`define PROVE_QUARANTINE
`define PROVE_SOURCE
`define PROVE_WRITES
`define PROVE_CLOSE
`endif
`endif
`endif
`endif
`endif
`endif
`endif

module atc_shuf_formal
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT         = 16,
    parameter  int KEY_WIDTH          = 4,
    parameter  int DEVICE_LATENCY_MAX = 2,
    localparam int SLOT_W             = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n
);

  // An op taken in cycle t is answered to its requester in t+2+L. The move tasks answer in
  // t+2 unless MOVE_LATENCY is set: the engine waits for each response and counts no latency on
  // the move path, so the shorter answer only shortens the traces.
`ifdef MOVE_ENV
`ifdef MOVE_LATENCY
  localparam int RSP_DELAY = DEVICE_LATENCY_MAX + 2;
`else
  localparam int RSP_DELAY = 2;
`endif
`else
  localparam int RSP_DELAY = DEVICE_LATENCY_MAX + 2;
`endif

  // Every input of the engine that is not driven here is free in every cycle
  atc_plan_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) plan ();
  atc_cpl_if cpl ();
  atc_exec_if exec ();
  atc_region_if region ();
  atc_dev_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) dev ();
  atc_shadow_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) shadow ();
  atc_action_if #(.SLOT_COUNT(SLOT_COUNT)) action ();
  atc_trie_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) trie ();
  atc_free_if #(.SLOT_COUNT(SLOT_COUNT)) free ();
  atc_held_if #(.SLOT_COUNT(SLOT_COUNT)) held ();
  atc_override_if override ();
  atc_swap_if swap ();
  atc_repair_if #(.SLOT_COUNT(SLOT_COUNT)) repair ();
  atc_fault_if fault ();

  atc_shuf #(
      .SLOT_COUNT        (SLOT_COUNT),
      .KEY_WIDTH         (KEY_WIDTH),
      .DEVICE_LATENCY_MAX(DEVICE_LATENCY_MAX)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .plan    (plan.sink),
      .cpl     (cpl.source),
      .exec    (exec.shuf),
      .region  (region.unit),
      .dev     (dev.requester),
      .shadow  (shadow.client),
      .action  (action.writer),
      .trie    (trie.client),
      .free    (free.client),
      .held    (held.marker),
      .override(override.shuf),
      .swap    (swap.shuf),
      .repair  (repair.shuf),
      .fault   (fault.source)
  );

  // Start from reset
  logic first_cycle;

  atc_formal_start u_start (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle(first_cycle)
  );

  // Leave q_busy free. A slot counts as cleared once the engine has seen it out of quarantine
  // and stays cleared until the engine releases it again. The free map proof shows that q_busy
  // covers RELEASE_DELAY cycles after each release, so a write to a cleared slot is one that
  // every search before the release has finished with. A FREE_HOLD marks a slot used and puts
  // nothing in quarantine, so it is no release here.
  //
  // Leave q_stray and stray_full free as well, since the engine does not read them.
  logic                  release_taken;
  logic [SLOT_COUNT-1:0] cleared_q;

  assign release_taken = free.req_valid && free.req_ready &&
      ((free.req_op == FREE_RELEASE) || (free.req_op == FREE_FLUSH_SLOT));

  // Slots of one aligned pair
  function automatic logic same_pair(logic [SLOT_W-1:0] a, logic [SLOT_W-1:0] b);
    return a[SLOT_W-1:1] == b[SLOT_W-1:1];
  endfunction

  // A pair query covers both slots of the pair that holds q_slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_q <= '1;
    end else begin
      if (!free.q_busy) begin
        cleared_q[free.q_slot] <= 1'b1;
        if (free.q_pair) begin
          cleared_q[free.q_slot^SLOT_W'(1)] <= 1'b1;
        end
      end
      if (release_taken) begin
        cleared_q[free.req_slot] <= 1'b0;
      end
    end
  end

  function automatic logic cleared(logic [SLOT_W-1:0] slot);
    return cleared_q[slot] ||
        (((free.q_slot == slot) || (free.q_pair && same_pair(free.q_slot, slot))) && !free.q_busy);
  endfunction

  // Answer each device op once, after the arbiter's fixed delay
  logic                 dev_taken;
  logic [RSP_DELAY-1:0] dev_due_q;

  assign dev_taken = dev.req_valid && dev.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dev_due_q <= '0;
    end else begin
      dev_due_q <= {dev_due_q[RSP_DELAY-2:0], dev_taken};
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (dev.rsp_valid == dev_due_q[RSP_DELAY-1]);
      if (dev.rsp_valid && !dev.rsp_error) begin
        assume (!dev.rsp_missing);
      end
      if (dev.rsp_missing) begin
        assume (dev.rsp_error);
      end
    end
  end

  // A rule of an ACL_WIDE region is a pair, whatever the command but a flush
  logic region_wide;
  logic plan_pair;

  assign region_wide = region.cfg[plan.region].acl && region.cfg[plan.region].wide;
  assign plan_pair   = plan.wide || (region_wide && (plan.opcode != OPC_FLUSH_REGION));

`ifdef MOVE_WIDE
  // Let pair rules come as the planner gives them: only an ACL region is wide, a wide plan names
  // a wide region and is an ACL plan, and every slot that it names is a head slot
  always_comb begin
    if (rst_n) begin
      for (int r = 0; r < REGION_COUNT; r++) begin
        assume (!region.cfg[r].wide || region.cfg[r].acl);
      end
      if (plan.valid && plan.wide) begin
        assume (region_wide);
      end
      if (plan.valid && plan_pair) begin
        assume (plan.acl && !plan.target[0] && !plan.slot[0] && !plan.first_dst[0] &&
                !plan.move_src[0]);
      end
    end
  end
`else
  // Keep to narrow rules: no pair plan, no extended command, no ACL_WIDE region and no tail entry
  // in the shadow. The MOVE_WIDE runs prove pair moves.
  always_comb begin
    if (rst_n) begin
      assume (!plan.wide && !plan.extended && !shadow.entry_rsp_tail);
      for (int r = 0; r < REGION_COUNT; r++) begin
        assume (!region.cfg[r].wide);
      end
    end
  end
`endif

  // The planner holds its offer until it is taken, and its move list with it
  logic                                  plan_wait_q;
  atc_opcode_e                           plan_opcode_q;
  atc_reason_e                           plan_reason_q;
  logic           [        REGION_W-1:0] plan_region_q;
  logic                                  plan_acl_q;
  logic           [          SLOT_W-1:0] plan_slot_q;
  logic           [          SLOT_W-1:0] plan_target_q;
  logic           [    MOVE_COUNT_W-1:0] plan_move_count_q;
  logic           [          SLOT_W-1:0] plan_first_dst_q;
  logic           [$clog2(MOVE_MAX)-1:0] plan_move_index_q;
  logic           [          SLOT_W-1:0] plan_move_src_q;
  logic                                  plan_batch_named_q;
  atc_table_map_t                        plan_table_map_q;

  always_ff @(posedge clk) begin
    plan_wait_q <= rst_n && plan.valid && !plan.ready;
    plan_opcode_q <= plan.opcode;
    plan_reason_q <= plan.reason;
    plan_region_q <= plan.region;
    plan_acl_q <= plan.acl;
    plan_slot_q <= plan.slot;
    plan_target_q <= plan.target;
    plan_move_count_q <= plan.move_count;
    plan_first_dst_q <= plan.first_dst;
    plan_move_index_q <= plan.move_index;
    plan_move_src_q <= plan.move_src;
    plan_batch_named_q <= plan.batch_named;
    plan_table_map_q <= plan.table_map;
  end

  always_comb begin
    if (rst_n && plan_wait_q) begin
      assume (plan.valid && (plan.opcode == plan_opcode_q) && (plan.reason == plan_reason_q) &&
              (plan.region == plan_region_q) && (plan.acl == plan_acl_q) &&
              (plan.slot == plan_slot_q) && (plan.target == plan_target_q) &&
              (plan.move_count == plan_move_count_q) && (plan.first_dst == plan_first_dst_q) &&
              (plan.batch_named == plan_batch_named_q) && (plan.table_map == plan_table_map_q));
      if (plan.move_index == plan_move_index_q) begin
        assume (plan.move_src == plan_move_src_q);
      end
    end
  end

`ifdef MOVE_ENV
  // Let the neighbours answer at once: the shadow, trie and free map take every request and
  // answer the cycle after, completions and fault records are taken at once, the region
  // settings hold, and no repair is asked for. Every command but FLUSH_REGION may come. The bus
  // grants, device errors, q_busy and the rest of the plan stay free. MOVE_FLUSH adds
  // FLUSH_REGION, and MOVE_REPAIR lets repairs be asked for; with both, PDR did not finish.
  logic entry_taken_q;
  logic trie_taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_taken_q <= 1'b0;
      trie_taken_q  <= 1'b0;
    end else begin
      entry_taken_q <= shadow.entry_req_valid && shadow.entry_req_ready;
      trie_taken_q  <= trie.req_valid && trie.req_ready;
    end
  end

`ifndef MOVE_REPAIR
  assign repair.req_valid = 1'b0;
`endif
  assign cpl.ready = 1'b1;
  assign fault.rec_ready = 1'b1;
  assign shadow.entry_req_ready = 1'b1;
  assign shadow.handle_req_ready = 1'b1;
  assign free.req_ready = 1'b1;
  assign shadow.entry_rsp_valid = entry_taken_q;
  assign trie.req_ready = 1'b1;
  assign trie.rsp_valid = trie_taken_q;

  atc_region_cfg_t [REGION_COUNT-1:0] cfg_q;
  logic [REGION_COUNT-1:0] degraded_q;
  logic [REGION_COUNT-1:0] fail_closed_q;

  // Hold the region settings from the first cycle
  always_ff @(posedge clk) begin
    cfg_q <= region.cfg;
    degraded_q <= region.degraded;
    fail_closed_q <= region.fail_closed;
  end

  always_comb begin
    if (!first_cycle) begin
      assume ((region.cfg == cfg_q) && (region.degraded == degraded_q) &&
              (region.fail_closed == fail_closed_q));
    end
    if (rst_n) begin
      assume (plan.move_count <= MOVE_COUNT_W'(MOVE_MAX));
`ifndef MOVE_FLUSH
      assume (plan.opcode != OPC_FLUSH_REGION);
`endif
`ifdef COVER
      // Let the covers run route inserts alone, grant the bus at once and offer a plan in every
      // cycle, with no slot in quarantine and no ECC error from the shadow or the trie
`ifdef MOVE_WIDE
      assume ((plan.opcode == OPC_INSERT) && (plan.reason == RSN_OK) && plan_pair);
`else
      assume ((plan.opcode == OPC_INSERT) && (plan.reason == RSN_OK) && !plan.acl);
`endif
      assume (dev.req_ready && !free.q_busy && plan.valid && !shadow.entry_rsp_uncorrectable &&
              !trie.rsp_uncorrectable);
`ifdef COVER_LONG
      assume (plan.move_count <= MOVE_COUNT_W'(2));
`elsif MOVE_WIDE
      assume (plan.move_count <= MOVE_COUNT_W'(1));
`else
      assume (plan.move_count == MOVE_COUNT_W'(1));
`endif
`endif
    end
  end
`endif

  // Follow the command in execution, from plan hand-over to completion, and its device ops
  logic                      insert_q;
  logic                      written_valid_q;
  logic         [SLOT_W-1:0] written_slot_q;
  atc_tcam_op_e              last_op_q;
  logic         [SLOT_W-1:0] last_slot_q;
  logic                      last_clean_q;
  logic                      committed_q;
  logic         [SLOT_W-1:0] committed_slot_q;
  logic                      source_valid_q;
  logic         [SLOT_W-1:0] source_slot_q;
  logic                      pair_q;

  // Take the command's pair kind from the engine, which sets it from the plan and the region at
  // the plan's start, as plan_pair does
  assign pair_q = u_dut.wide_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_q <= 1'b0;
      written_valid_q <= 1'b0;
      written_slot_q <= '0;
      last_op_q <= TCAM_SEARCH;
      last_slot_q <= '0;
      last_clean_q <= 1'b0;
      committed_q <= 1'b0;
      committed_slot_q <= '0;
      source_valid_q <= 1'b0;
      source_slot_q <= '0;
    end else begin
      if (u_dut.plan_start) begin
        insert_q <= (plan.opcode == OPC_INSERT);
        written_valid_q <= 1'b0;
      end else if (cpl.valid) begin
        insert_q <= 1'b0;
      end

      // Remember the last op and whether its response came back clean
      if (dev_taken) begin
        last_op_q <= dev.req_op;
        last_slot_q <= dev.req_index;
        last_clean_q <= 1'b0;
        if (dev.req_op == TCAM_WRITE_DATA) begin
          written_valid_q <= 1'b1;
          written_slot_q  <= dev.req_index;
        end

        // Keep the commit only across retries of one INVALIDATE
        if ((dev.req_op == TCAM_INVALIDATE) && committed_q &&
            (!source_valid_q || (dev.req_index == source_slot_q))) begin
          source_valid_q <= 1'b1;
          source_slot_q  <= dev.req_index;
        end else begin
          committed_q <= 1'b0;
          source_valid_q <= 1'b0;
        end
      end else if (dev.rsp_valid) begin
        last_clean_q <= !dev.rsp_error;
        if ((last_op_q == TCAM_WRITE_MASK_VALID) && !dev.rsp_error) begin
          committed_q <= 1'b1;
          committed_slot_q <= last_slot_q;
          source_valid_q <= 1'b0;
        end
      end
    end
  end

  // Follow a write of an insert that failed and the rollback behind it
  localparam int ATTEMPT_W = $clog2(INVALIDATE_ATTEMPTS + 1);

  logic                 write_failed_q;
  logic [   SLOT_W-1:0] write_failed_slot_q;
  logic [ATTEMPT_W-1:0] rollback_attempts_q;

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.plan_start) begin
      write_failed_q <= 1'b0;
      write_failed_slot_q <= '0;
      rollback_attempts_q <= '0;
    end else begin
      if (dev.rsp_valid && dev.rsp_error && insert_q && !write_failed_q &&
          ((last_op_q == TCAM_WRITE_DATA) || (last_op_q == TCAM_WRITE_MASK_VALID))) begin
        write_failed_q <= 1'b1;
        write_failed_slot_q <= last_slot_q;
      end
      if (dev_taken && write_failed_q && (dev.req_op == TCAM_INVALIDATE) &&
          (rollback_attempts_q != ATTEMPT_W'(INVALIDATE_ATTEMPTS))) begin
        rollback_attempts_q <= rollback_attempts_q + 1'b1;
      end
    end
  end

`ifdef MOVE_WIDE
  // Follow a pair's writes: the tail last set valid, the head last invalidated cleanly with only
  // retries of its tail after it, and the slots of a failed pair invalidated by its rollback
  logic              tail_valid_q;
  logic [SLOT_W-1:0] tail_slot_q;
  logic              head_gone_q;
  logic [SLOT_W-1:0] head_gone_slot_q;
  logic [       1:0] rollback_slots_q;

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.plan_start) begin
      tail_valid_q <= 1'b0;
      tail_slot_q <= '0;
      head_gone_q <= 1'b0;
      head_gone_slot_q <= '0;
      rollback_slots_q <= '0;
    end else begin
      if (dev_taken) begin
        if ((dev.req_index == tail_slot_q) &&
            ((dev.req_op == TCAM_WRITE_DATA) || (dev.req_op == TCAM_INVALIDATE))) begin
          tail_valid_q <= 1'b0;
        end
        if (!((dev.req_op == TCAM_INVALIDATE) &&
              (dev.req_index == (head_gone_slot_q | SLOT_W'(1))))) begin
          head_gone_q <= 1'b0;
        end
        if (write_failed_q && (dev.req_op == TCAM_INVALIDATE) && same_pair(
                dev.req_index, write_failed_slot_q
            )) begin
          rollback_slots_q[dev.req_index[0]] <= 1'b1;
        end
      end else if (dev.rsp_valid && !dev.rsp_error) begin
        if ((last_op_q == TCAM_WRITE_MASK_VALID) && last_slot_q[0]) begin
          tail_valid_q <= 1'b1;
          tail_slot_q  <= last_slot_q;
        end
        if ((last_op_q == TCAM_INVALIDATE) && !last_slot_q[0]) begin
          head_gone_q <= 1'b1;
          head_gone_slot_q <= last_slot_q;
        end
      end
    end
  end

`endif

`ifdef PROVE_UPKEEP
  // Follow the job of the op sequencer through flushes and repairs: the open repair and the slot
  // it was asked for, the pair kind of the job, the tail last set valid since the job started,
  // and a failed write of a repair until its rollback has invalidated the head
  logic              repair_taken;
  logic              repair_open_q;
  logic [SLOT_W-1:0] repair_slot_q;
  logic              job_pair;
  logic              job_tail_valid_q;
  logic [SLOT_W-1:0] job_tail_slot_q;
  logic              repair_rollback_q;

  assign repair_taken = repair.req_valid && repair.req_ready;

  // Take a repair's pair kind from the repair unit, as the checker does
  assign job_pair = repair_open_q ? u_dut.u_route.repair_pair : pair_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_open_q <= 1'b0;
      repair_slot_q <= '0;
    end else if (repair_taken) begin
      repair_open_q <= 1'b1;
      repair_slot_q <= repair.req_slot;
    end else if (repair.done_valid) begin
      repair_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.plan_start || repair_taken) begin
      job_tail_valid_q  <= 1'b0;
      job_tail_slot_q   <= '0;
      repair_rollback_q <= 1'b0;
    end else if (dev_taken) begin
      if ((dev.req_index == job_tail_slot_q) &&
          ((dev.req_op == TCAM_WRITE_DATA) || (dev.req_op == TCAM_INVALIDATE))) begin
        job_tail_valid_q <= 1'b0;
      end
    end else if (dev.rsp_valid) begin
      if (!dev.rsp_error && (last_op_q == TCAM_WRITE_MASK_VALID) && last_slot_q[0]) begin
        job_tail_valid_q <= 1'b1;
        job_tail_slot_q  <= last_slot_q;
      end
      if (repair_open_q && dev.rsp_error &&
          ((last_op_q == TCAM_WRITE_DATA) || (last_op_q == TCAM_WRITE_MASK_VALID))) begin
        repair_rollback_q <= 1'b1;
      end else if (!dev.rsp_error && (last_op_q == TCAM_INVALIDATE) && !last_slot_q[0]) begin
        repair_rollback_q <= 1'b0;
      end
    end
  end
`endif

`ifdef HELP_DEVICE
  // Tie the response window to the op sequencer: at most one op is out, exactly while the
  // sequencer waits for its response, and it is the op of that wait at the sequencer's slot. The
  // run that names PROVE_HELPERS proves these; a run that names HELP_ASSUME takes them as proved.
  // The op sequencer's states are named by their codes.
  localparam logic [3:0] OPS_DATA_RSP = 4'd3;
  localparam logic [3:0] OPS_MASK_RSP = 4'd5;
  localparam logic [3:0] OPS_READ_RSP = 4'd7;
  localparam logic [3:0] OPS_INVALIDATE_RSP = 4'd9;
  localparam logic [3:0] OPS_PROBE_RSP = 4'd12;
  localparam logic [3:0] OPS_SWEEP = 4'd13;

  logic [3:0] ops_state;
  logic       ops_waiting;

  assign ops_state = u_dut.u_route.u_ops.state_q;
  assign ops_waiting = (ops_state == OPS_DATA_RSP) || (ops_state == OPS_MASK_RSP) ||
      (ops_state == OPS_READ_RSP) || (ops_state == OPS_INVALIDATE_RSP) ||
      (ops_state == OPS_PROBE_RSP);

  always_comb begin
    if (!first_cycle && rst_n) begin
`ifdef HELP_ASSUME
      assume (((dev_due_q & (dev_due_q - 1'b1)) == '0));
      assume ((ops_state == OPS_SWEEP) || ((dev_due_q != '0) == ops_waiting));
      assume (!ops_waiting || (last_slot_q == u_dut.u_route.u_ops.op_slot));
      assume ((ops_state != OPS_DATA_RSP) || (last_op_q == TCAM_WRITE_DATA));
      assume ((ops_state != OPS_MASK_RSP) || (last_op_q == TCAM_WRITE_MASK_VALID));
      assume (((ops_state != OPS_READ_RSP) && (ops_state != OPS_PROBE_RSP)) ||
              (last_op_q == TCAM_READ));
      assume ((ops_state != OPS_INVALIDATE_RSP) || (last_op_q == TCAM_INVALIDATE));
`else
      h_one_out : assert (((dev_due_q & (dev_due_q - 1'b1)) == '0));
      h_out_while_waiting : assert ((ops_state == OPS_SWEEP) || ((dev_due_q != '0) == ops_waiting));
      h_out_slot : assert (!ops_waiting || (last_slot_q == u_dut.u_route.u_ops.op_slot));
      h_out_data : assert ((ops_state != OPS_DATA_RSP) || (last_op_q == TCAM_WRITE_DATA));
      h_out_mask : assert ((ops_state != OPS_MASK_RSP) || (last_op_q == TCAM_WRITE_MASK_VALID));
      h_out_read :
      assert (((ops_state != OPS_READ_RSP) && (ops_state != OPS_PROBE_RSP)) ||
              (last_op_q == TCAM_READ));
      h_out_invalidate :
      assert ((ops_state != OPS_INVALIDATE_RSP) || (last_op_q == TCAM_INVALIDATE));
`endif
    end
  end
`endif

`ifdef MOVE_WIDE
`ifdef PROVE_CLOSE
  // Watch one pair for the close of a pair, picked freely in reset and then held. Every pair may
  // be the watched one, so a_pair_head_last on it stands for all eight. CLOSE_HEAD or
  // CLOSE_ROLLBACK keeps one of the two close properties in a run.
  logic [SLOT_W-2:0] close_pick;
  logic [SLOT_W-2:0] close_pair_q;
  logic              close_head_q;
  logic              close_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_pair_q <= close_pick;
    end
  end

  // Note the watched pair's head WRITE_MASK_VALID in this command, until an INVALIDATE of the pair
  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.plan_start) begin
      close_head_q <= 1'b0;
    end else if (dev_taken && (dev.req_index[SLOT_W-1:1] == close_pair_q)) begin
      if ((dev.req_op == TCAM_WRITE_MASK_VALID) && !dev.req_index[0] && pair_q) begin
        close_head_q <= 1'b1;
      end else if (dev.req_op == TCAM_INVALIDATE) begin
        close_head_q <= 1'b0;
      end
    end
  end

  // Find any write of the watched pair: action, data or mask
  assign close_write = pair_q && ((dev_taken && (dev.req_index[SLOT_W-1:1] == close_pair_q) &&
      ((dev.req_op == TCAM_WRITE_DATA) || (dev.req_op == TCAM_WRITE_MASK_VALID))) ||
      (action.wr_valid && (action.wr_slot[SLOT_W-1:1] == close_pair_q)));

  // Note an insert whose first failed write is a pair head's WRITE_MASK_VALID, the last write
  logic close_head_failed_q;

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.plan_start) begin
      close_head_failed_q <= 1'b0;
    end else if (dev.rsp_valid && dev.rsp_error && insert_q && !write_failed_q && pair_q &&
                 (last_op_q == TCAM_WRITE_MASK_VALID) && !last_slot_q[0]) begin
      close_head_failed_q <= 1'b1;
    end
  end

  // Let the planner name the last source of a move list as the target, where the new rule goes.
  // The cover run of the close keeps this too, so that its traces lie inside the proof's bound.
`ifndef COVER
  `define CLOSE_TARGET_RULE
`elsif COVER_CLOSE
  `define CLOSE_TARGET_RULE
`endif
`ifdef CLOSE_TARGET_RULE
  always_comb begin
    if (rst_n && plan.valid && (plan.opcode == OPC_INSERT) && (plan.reason == RSN_OK) &&
        (plan.move_count != '0) &&
        (MOVE_COUNT_W'(plan.move_index) == (plan.move_count - MOVE_COUNT_W'(1)))) begin
      assume (plan.move_src == plan.target);
    end
  end
`endif
`endif
`endif

  // The written pair, whose rollback may touch either slot
  function automatic logic in_written(logic [SLOT_W-1:0] slot);
    return written_valid_q &&
        ((slot == written_slot_q) || (pair_q && same_pair(slot, written_slot_q)));
  endfunction

`ifdef COVER
`ifdef MOVE_ENV
  // Sort each run of INVALIDATE attempts by the op that led to it, and count its failures
  typedef enum logic [2:0] {
    CAUSE_SOURCE,
    CAUSE_MOVE_DATA,
    CAUSE_MOVE_MASK,
    CAUSE_DATA,
    CAUSE_ABORT,
    CAUSE_READ_ERROR,
    CAUSE_READ_MISMATCH,
    CAUSE_OTHER
  } cause_e;

  localparam int CAUSE_COUNT = 8;

  logic                     last_move_q;
  logic                     last_matched_q;
  cause_e                   cause_q;
  logic   [  ATTEMPT_W-1:0] fails_q;
  logic   [CAUSE_COUNT-1:0] retried_q;
  logic   [CAUSE_COUNT-1:0] stuck_q;
  logic                     read_matched_q;
  logic                     read_invalid_q;
  logic                     trie_back_q;

  function automatic cause_e cause_of(atc_tcam_op_e op, logic clean, logic move, logic matched);
    if ((op == TCAM_WRITE_MASK_VALID) && clean && move) begin
      return CAUSE_SOURCE;
    end else if ((op == TCAM_WRITE_DATA) && !clean) begin
      return move ? CAUSE_MOVE_DATA : CAUSE_DATA;
    end else if ((op == TCAM_WRITE_MASK_VALID) && !clean && move) begin
      return CAUSE_MOVE_MASK;
    end else if ((op == TCAM_WRITE_DATA) && clean && !move) begin
      return CAUSE_ABORT;
    end else if ((op == TCAM_READ) && !clean) begin
      return CAUSE_READ_ERROR;
    end else if ((op == TCAM_READ) && !matched) begin
      return CAUSE_READ_MISMATCH;
    end
    return CAUSE_OTHER;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.plan_start) begin
      last_move_q <= 1'b0;
      last_matched_q <= 1'b0;
      cause_q <= CAUSE_OTHER;
      fails_q <= '0;
      retried_q <= '0;
      stuck_q <= '0;
      read_matched_q <= 1'b0;
      read_invalid_q <= 1'b0;
      trie_back_q <= 1'b0;
    end else begin
      if (dev_taken) begin
        last_move_q <= u_dut.u_route.move_active;
        if ((dev.req_op == TCAM_INVALIDATE) && (last_op_q != TCAM_INVALIDATE)) begin
          cause_q <= cause_of(last_op_q, last_clean_q, last_move_q, last_matched_q);
          fails_q <= '0;
        end
      end

      // Count the failed attempts of the run, and note how it ended
      if (dev.rsp_valid && (last_op_q == TCAM_INVALIDATE)) begin
        if (dev.rsp_error) begin
          fails_q <= fails_q + 1'b1;
          if (fails_q == ATTEMPT_W'(INVALIDATE_ATTEMPTS - 1)) begin
            stuck_q[cause_q] <= 1'b1;
          end
        end else if (fails_q == ATTEMPT_W'(INVALIDATE_ATTEMPTS - 1)) begin
          retried_q[cause_q] <= 1'b1;
        end
      end

      // Note the read-back of a failed WRITE_MASK_VALID of the new rule
      if (dev.rsp_valid && (last_op_q == TCAM_READ)) begin
        last_matched_q <= dev.rsp_entry_valid && (dev.rsp_data == u_dut.u_route.ops_mask_word);
        if (!dev.rsp_error && dev.rsp_entry_valid &&
            (dev.rsp_data == u_dut.u_route.ops_mask_word)) begin
          read_matched_q <= 1'b1;
        end
        if (!dev.rsp_error && !dev.rsp_entry_valid) begin
          read_invalid_q <= 1'b1;
        end
      end

      // Note the trie take-back of the command rollback
      if (trie.req_valid && trie.req_ready && (trie.req_op == TRIE_DELETE)) begin
        trie_back_q <= 1'b1;
      end
    end
  end

  logic insert_done;
  logic insert_ok;

  assign insert_done = cpl.valid && insert_q;
  assign insert_ok   = insert_done && (cpl.cpl.reason == RSN_OK);
`endif
`endif

  // Follow a SWAP's commit, for its cover
  logic swap_committed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_committed_q <= 1'b0;
    end else if (plan.valid && plan.ready) begin
      swap_committed_q <= 1'b0;
    end else if (swap.commit) begin
      swap_committed_q <= 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (!first_cycle && rst_n) begin
`ifdef PROVE_QUARANTINE
      // No device write or action write reaches a slot in quarantine
      if (dev_taken && ((dev.req_op == TCAM_WRITE_DATA) ||
                        (dev.req_op == TCAM_WRITE_MASK_VALID))) begin
        a_dev_write_released : assert (cleared(dev.req_index));
      end
      if (action.wr_valid) begin
        a_action_write_released : assert (cleared(action.wr_slot));
      end
`endif

`ifdef PROVE_WRITES
      // A slot is set valid only right after a clean WRITE_DATA of the same slot
      if (dev_taken && (dev.req_op == TCAM_WRITE_MASK_VALID)) begin
        a_mask_after_data :
        assert ((last_op_q == TCAM_WRITE_DATA) && (last_slot_q == dev.req_index) && last_clean_q);
      end
`endif

`ifdef PROVE_SOURCE
      // Within an insert, a slot other than the one written is invalidated only as a move's
      // source, after the clean WRITE_MASK_VALID of its copy. A pair's source tail is checked by
      // a_pair_tail_after_head.
      if (dev_taken && (dev.req_op == TCAM_INVALIDATE) && insert_q && !in_written(
              dev.req_index
          ) && !(pair_q && dev.req_index[0])) begin
        a_copy_before_invalidate :
        assert (committed_q && (!source_valid_q || (dev.req_index == source_slot_q)));
      end
`endif

`ifdef PROVE_WRITES
      // After a failed write of an insert, only the failed slot (or pair) is read or invalidated,
      // so a rollback leaves the move's source valid. Only a pair's head is read back.
      if (dev_taken && insert_q && write_failed_q) begin
        a_rollback_keeps_source :
        assert (((dev.req_index == write_failed_slot_q) || (pair_q && same_pair(
            dev.req_index, write_failed_slot_q
        ))) && ((dev.req_op == TCAM_INVALIDATE) ||
                ((dev.req_op == TCAM_READ) && (dev.req_index == write_failed_slot_q) &&
                 !(pair_q && dev.req_index[0]))));
      end
`endif

`ifdef MOVE_WIDE
`ifdef PROVE_QUARANTINE
      // Neither slot of a pair is written, and no action is written at its head, before both
      // slots are out of quarantine
      if (dev_taken && pair_q && ((dev.req_op == TCAM_WRITE_DATA) ||
                                  (dev.req_op == TCAM_WRITE_MASK_VALID))) begin
        a_pair_write_released :
        assert (cleared(dev.req_index) && cleared(dev.req_index ^ SLOT_W'(1)));
      end
      if (action.wr_valid && pair_q && (u_dut.opcode_q != OPC_MODIFY_ACTION)) begin
        a_pair_action_released :
        assert (!action.wr_slot[0] && cleared(
            action.wr_slot
        ) && cleared(
            action.wr_slot | SLOT_W'(1)
        ));
      end
`endif
`endif

`ifdef MOVE_WIDE
`ifdef PROVE_WRITES
      // A pair's head is written only while its tail is valid
      if (dev_taken && pair_q && !dev.req_index[0] &&
          ((dev.req_op == TCAM_WRITE_DATA) || (dev.req_op == TCAM_WRITE_MASK_VALID))) begin
        a_pair_tail_first : assert (tail_valid_q && (tail_slot_q == (dev.req_index | SLOT_W'(1))));
      end
`endif
`endif

`ifdef MOVE_WIDE
`ifdef PROVE_CLOSE

`ifndef CLOSE_ROLLBACK
      // The head's WRITE_MASK_VALID is the last write of a pair until the pair is invalidated
      if (close_write) begin
        a_pair_head_last : assert (!close_head_q);
      end
`endif
`endif
`endif

`ifdef MOVE_WIDE
`ifdef PROVE_SOURCE
      // A pair move's source head is invalidated only after the head WRITE_MASK_VALID of the
      // target came back clean with the target's tail valid
      if (dev_taken && (dev.req_op == TCAM_INVALIDATE) && insert_q && pair_q && !in_written(
              dev.req_index
          ) && !dev.req_index[0]) begin
        a_pair_copy_before_invalidate :
        assert (committed_q && !committed_slot_q[0] && tail_valid_q &&
                (tail_slot_q == (committed_slot_q | SLOT_W'(1))));
      end

      // A pair's tail is invalidated, outside a rollback, only after a clean INVALIDATE of its
      // head, with only retries of the tail since
      if (dev_taken && (dev.req_op == TCAM_INVALIDATE) && pair_q && dev.req_index[0] && !in_written(
              dev.req_index
          )) begin
        a_pair_tail_after_head :
        assert (head_gone_q && (head_gone_slot_q == (dev.req_index ^ SLOT_W'(1))));
      end
`endif
`endif

`ifdef MOVE_WIDE
`ifdef PROVE_CLOSE
`ifndef CLOSE_HEAD
      // A failed pair write is taken back on both slots of its pair
      if (cpl.valid && insert_q && pair_q && write_failed_q && (cpl.cpl.reason != RSN_OK)) begin
        a_pair_rollback_both : assert (rollback_slots_q == 2'b11);
      end
`endif
`endif
`endif

`ifdef COVER
      // Reach a WRITE_MASK_VALID and a move's source INVALIDATE within an insert
      c_mask_write : cover (dev_taken && (dev.req_op == TCAM_WRITE_MASK_VALID) && insert_q);
      c_move_source :
      cover (dev_taken && (dev.req_op == TCAM_INVALIDATE) && insert_q &&
                             written_valid_q && (dev.req_index != written_slot_q));

`ifndef MOVE_ENV
      // Complete a SWAP that changed the map, after its wait from the swap point
      c_swap_complete : cover (cpl.valid && (u_dut.opcode_q == OPC_SWAP) && swap_committed_q);
`endif

`ifdef MOVE_ENV
`ifdef MOVE_WIDE
      // Finish the six device ops of a pair move with a clean INVALIDATE of the source tail, and
      // complete an insert that took back a failed pair write on both slots, of a move target
      // (the source pair stays valid) or of the new rule
      c_pair_source_tail :
      cover (dev.rsp_valid && !dev.rsp_error && (last_op_q == TCAM_INVALIDATE) && insert_q &&
             pair_q && last_slot_q[0] && !in_written(
          last_slot_q
      ));
      c_pair_move_rollback :
      cover (insert_done && pair_q && write_failed_q && (rollback_slots_q == 2'b11) &&
             u_dut.moves_valid_q && (u_dut.moves_done == '0));
      c_pair_install_rollback :
      cover (insert_done && pair_q && write_failed_q && (rollback_slots_q == 2'b11) &&
             !u_dut.moves_valid_q);
`ifdef COVER_CLOSE_DEEP

      // Complete an insert whose pair move sent all four writes of its target, failed on the
      // head's WRITE_MASK_VALID and was taken back on both slots
      c_pair_move_head_rollback :
      cover (insert_done && pair_q && close_head_failed_q && (rollback_slots_q == 2'b11) &&
             u_dut.moves_valid_q && (u_dut.moves_done == '0));
`endif
`else
`ifndef COVER_LONG
      // Complete an insert whose move failed on a write of its target, after every INVALIDATE
      // attempt of the rollback
      c_rollback_every_retry :
      cover (cpl.valid && insert_q && write_failed_q && u_dut.moves_valid_q &&
             (u_dut.moves_done == '0) && (rollback_attempts_q == ATTEMPT_W'(INVALIDATE_ATTEMPTS)));

      // Commit a move whose source INVALIDATE is clean at its last attempt, and complete one
      // whose source INVALIDATE fails at every attempt
      c_source_retried : cover (u_dut.move_moved && retried_q[CAUSE_SOURCE]);
      c_source_stuck : cover (insert_done && stuck_q[CAUSE_SOURCE]);

      // Roll back a move whose WRITE_DATA or WRITE_MASK_VALID failed, with its target clean at
      // the last INVALIDATE attempt or failing at every attempt, and take back the trie node
      c_move_data_retried : cover (insert_done && retried_q[CAUSE_MOVE_DATA] && trie_back_q);
      c_move_data_stuck : cover (insert_done && stuck_q[CAUSE_MOVE_DATA] && trie_back_q);
      c_move_mask_retried : cover (insert_done && retried_q[CAUSE_MOVE_MASK] && trie_back_q);
      c_move_mask_stuck : cover (insert_done && stuck_q[CAUSE_MOVE_MASK] && trie_back_q);
`else

      // Roll back the new rule after its moves: a failed WRITE_DATA, a trie answer that stops
      // the WRITE_MASK_VALID, and a failed WRITE_MASK_VALID whose read-back fails or differs
      c_install_data_retried : cover (insert_done && retried_q[CAUSE_DATA] && trie_back_q);
      c_install_data_stuck : cover (insert_done && stuck_q[CAUSE_DATA] && trie_back_q);
      c_install_abort_retried : cover (insert_done && retried_q[CAUSE_ABORT]);
      c_install_abort_stuck : cover (insert_done && stuck_q[CAUSE_ABORT]);
      c_install_read_error_retried :
      cover (insert_done && retried_q[CAUSE_READ_ERROR] && trie_back_q);
      c_install_read_error_stuck : cover (insert_done && stuck_q[CAUSE_READ_ERROR] && trie_back_q);
      c_install_read_mismatch_retried :
      cover (insert_done && retried_q[CAUSE_READ_MISMATCH] && trie_back_q);
      c_install_read_mismatch_stuck :
      cover (insert_done && stuck_q[CAUSE_READ_MISMATCH] && trie_back_q);

      // Finish a failed WRITE_MASK_VALID of the new rule by its read-back alone
      c_install_read_matched : cover (insert_ok && read_matched_q);
      c_install_read_invalid : cover (insert_done && read_invalid_q && trie_back_q);

`ifdef COVER_LONGEST
      // The longest commands: a first move that uses every retry of its source INVALIDATE, then
      // a second move or the new rule whose write fails, rolled back with every retry
      c_longest_move_retried :
      cover (insert_done && retried_q[CAUSE_SOURCE] && retried_q[CAUSE_MOVE_MASK] && trie_back_q);
      c_longest_move_stuck :
      cover (insert_done && retried_q[CAUSE_SOURCE] && stuck_q[CAUSE_MOVE_MASK] && trie_back_q);
      c_longest_install_retried :
      cover (insert_done && retried_q[CAUSE_SOURCE] && retried_q[CAUSE_READ_MISMATCH] &&
             trie_back_q);
      c_longest_install_stuck :
      cover (insert_done && retried_q[CAUSE_SOURCE] && stuck_q[CAUSE_READ_MISMATCH] && trie_back_q);
`endif
`endif
`endif
`endif
`endif
    end
  end

`ifdef PROVE_UPKEEP
`ifdef COVER_UPKEEP
  // Let the cover reach a flush and a repair quickly: the bus is granted at once, no slot is in
  // quarantine and the shadow reads clean
  always_comb begin
    if (rst_n) begin
      assume (dev.req_ready && !free.q_busy && !shadow.entry_rsp_uncorrectable);
`ifdef MOVE_REPAIR
      // Let the repair cover run repairs alone, with no device error
      assume (!plan.valid && !dev.rsp_error);
`endif
    end
  end
`endif

  // Flush and repair properties of pairs
  always_comb begin
    if (!first_cycle && rst_n) begin
      // A slot is written only once out of quarantine, and a pair only once both of its slots
      // are, whether a command or a repair writes it
      if (dev_taken && ((dev.req_op == TCAM_WRITE_DATA) ||
                        (dev.req_op == TCAM_WRITE_MASK_VALID))) begin
        a_job_write_released :
        assert (cleared(dev.req_index) && (!job_pair || cleared(dev.req_index ^ SLOT_W'(1))));
      end
      if (action.wr_valid) begin
        a_job_action_released :
        assert (cleared(
            action.wr_slot
        ) && (!job_pair || (!repair_open_q && (u_dut.opcode_q == OPC_MODIFY_ACTION)) ||
              (!action.wr_slot[0] && cleared(
            action.wr_slot | SLOT_W'(1)
        ))));
      end

      // A pair's head is written only while its tail is valid
      if (dev_taken && job_pair && !dev.req_index[0] &&
          ((dev.req_op == TCAM_WRITE_DATA) || (dev.req_op == TCAM_WRITE_MASK_VALID))) begin
        a_job_tail_first :
        assert (job_tail_valid_q && (job_tail_slot_q == (dev.req_index | SLOT_W'(1))));
      end

`ifdef MOVE_REPAIR
      // A repair touches only the slot asked for, or the other slot of its pair when it rewrites
      // the pair
      if (dev_taken && repair_open_q) begin
        a_repair_own_pair :
        assert (same_pair(
            dev.req_index, repair_slot_q
        ) && (job_pair || (dev.req_index == repair_slot_q)));
      end

      // A repair invalidates the tail of a pair only after a clean INVALIDATE of its head, with
      // only retries of the tail since, except in the rollback of a failed write
      if (dev_taken && (dev.req_op == TCAM_INVALIDATE) && repair_open_q && job_pair &&
          dev.req_index[0] && !repair_rollback_q) begin
        a_repair_pair_head_first :
        assert (head_gone_q && (head_gone_slot_q == (dev.req_index ^ SLOT_W'(1))));
      end
`endif

`ifdef COVER_UPKEEP
`ifdef MOVE_FLUSH
      // Flush a wide region of at least one pair cleanly
      c_wide_flush :
      cover (u_dut.u_route.flush_done && u_dut.u_route.flush_clean &&
             region.cfg[u_dut.region_q].acl && region.cfg[u_dut.region_q].wide &&
             (region.cfg[u_dut.region_q].size >= 13'd2));
`endif
`ifdef MOVE_REPAIR
      // Rewrite a live pair whole from a repair of its head and from one of its tail
      c_repair_pair_head :
      cover (repair.done_valid && (repair.done_result == REPAIR_REWRITTEN) &&
             u_dut.u_route.repair_pair && !repair_slot_q[0]);
      c_repair_pair_tail :
      cover (repair.done_valid && (repair.done_result == REPAIR_REWRITTEN) &&
             u_dut.u_route.repair_pair && repair_slot_q[0]);
`endif
`endif
    end
  end
`endif

`ifdef PROVE_HOLD
  // Watch one slot, picked freely in reset and then held, so that the properties on it stand
  // for every slot
  logic [SLOT_W-1:0] watch_pick;
  logic [SLOT_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_q <= watch_pick;
    end
  end

  // Follow whether the free map holds the watched slot: FREE_HOLD marks its slot used, or both
  // slots of an aligned pair with req_pair, and only a RELEASE or FLUSH_SLOT of the slot frees it
  // again. Whether the free map counts a held slot in a region or keeps it as a stray slot, it
  // is used either way.
  logic hold_taken;
  logic watch_held;
  logic held_q;

  assign hold_taken = free.req_valid && free.req_ready && (free.req_op == FREE_HOLD);
  assign watch_held = hold_taken && ((free.req_slot == watch_q) || (free.req_pair && same_pair(
      free.req_slot, watch_q
  )));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (watch_held) begin
      held_q <= 1'b1;
    end else if (release_taken && (free.req_slot == watch_q)) begin
      held_q <= 1'b0;
    end
  end

  // Find the watched slot in a slot the plan names, or in its pair for a pair plan
  function automatic logic names_watched(logic [SLOT_W-1:0] slot);
    return (slot == watch_q) || (plan_pair && same_pair(slot, watch_q));
  endfunction

  // Let the planner place rules and actions only where the free map allows. The target of an
  // INSERT and its first move destination are slots that the free map gave as free, and the
  // slot of a MODIFY_ACTION holds a live rule, so none of them is held. A command enters the
  // execute stage only after the one before it has completed, and no repair runs while a
  // command is there, so every hold taken before the command starts is in the map that the
  // planner searched. Move sources are left free, because the engine writes a move's source
  // only after a clean INVALIDATE of it.
  always_comb begin
    if (rst_n && u_dut.plan_start && (plan.reason == RSN_OK) && held_q) begin
      if (plan.opcode == OPC_INSERT) begin
        assume (!names_watched(plan.target));
        if (plan.move_count != '0) begin
          assume (!names_watched(plan.first_dst));
        end
      end
      if (plan.opcode == OPC_MODIFY_ACTION) begin
        assume (!names_watched(plan.slot));
      end
    end
  end

  // Follow the flushes, and the repairs whose shadow entry holds no rule, where an INVALIDATE
  // that fails every attempt leaves a slot that should be free. A repair that rewrites a live
  // rule keeps its slot used by the rule, so it is left out.
  logic              flush_open_q;
  logic              hold_repair_q;
  logic [SLOT_W-1:0] hold_repair_slot_q;
  logic              own_fetch_q;
  logic              repair_free_q;
  logic              upkeep;

  assign upkeep = flush_open_q || (hold_repair_q && repair_free_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_open_q <= 1'b0;
      hold_repair_q <= 1'b0;
      hold_repair_slot_q <= '0;
      own_fetch_q <= 1'b0;
      repair_free_q <= 1'b0;
    end else begin
      if (u_dut.plan_start) begin
        flush_open_q <= (plan.opcode == OPC_FLUSH_REGION);
      end else if (cpl.valid) begin
        flush_open_q <= 1'b0;
      end

      // Note whether the repair's read of its own slot's shadow entry found no rule
      if (repair.req_valid && repair.req_ready) begin
        hold_repair_q <= 1'b1;
        hold_repair_slot_q <= repair.req_slot;
        own_fetch_q <= 1'b0;
        repair_free_q <= 1'b0;
      end else begin
        if (repair.done_valid) begin
          hold_repair_q <= 1'b0;
        end
        if (shadow.entry_req_valid && shadow.entry_req_ready && !shadow.entry_req_write &&
            hold_repair_q && (shadow.entry_req_slot == hold_repair_slot_q)) begin
          own_fetch_q <= 1'b1;
        end else if (shadow.entry_rsp_valid && own_fetch_q) begin
          own_fetch_q   <= 1'b0;
          repair_free_q <= !shadow.entry_rsp_entry_valid;
        end
      end
    end
  end

  // Mark each op that is an INVALIDATE of the watched slot, to find its answer
  logic [RSP_DELAY-1:0] watch_due_q;
  logic                 watch_answer;

  assign watch_answer = dev.rsp_valid && watch_due_q[RSP_DELAY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_due_q <= '0;
    end else begin
      watch_due_q <= {
        watch_due_q[RSP_DELAY-2:0],
        dev_taken && (dev.req_op == TCAM_INVALIDATE) && (dev.req_index == watch_q)
      };
    end
  end

  // Note a failed INVALIDATE of the watched slot in a flush or repair. It owes a hold until a
  // FREE_HOLD of the slot or a clean INVALIDATE of it, and the slot stays stuck until an
  // INVALIDATE of it is answered cleanly. The engine makes four attempts, so a flush or repair
  // that ends with the slot's last answer failed is one whose fourth attempt failed.
  logic hold_owed_q;
  logic stuck_q;
  logic stuck_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_owed_q <= 1'b0;
      stuck_q <= 1'b0;
      stuck_held_q <= 1'b0;
    end else begin
      if (u_dut.plan_start || (repair.req_valid && repair.req_ready)) begin
        stuck_held_q <= 1'b0;
      end
      if (watch_answer && dev.rsp_error && upkeep) begin
        hold_owed_q <= 1'b1;
        stuck_q <= 1'b1;
      end else if (watch_answer && !dev.rsp_error) begin
        hold_owed_q <= 1'b0;
        stuck_q <= 1'b0;
      end else if (watch_held && hold_owed_q) begin
        hold_owed_q  <= 1'b0;
        stuck_held_q <= 1'b1;
      end
    end
  end

`ifdef COVER_HOLD
  // Find whether a slot lies in an enabled region, by the settings held from reset
  localparam int REGION_END_W = 14;

  function automatic logic in_enabled_region(logic [SLOT_W-1:0] slot);
    logic found;
    found = 1'b0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      if (region.cfg[r].enable &&
          (REGION_END_W'(slot) >= REGION_END_W'(region.cfg[r].base)) &&
          (REGION_END_W'(slot) <
           REGION_END_W'(region.cfg[r].base) + REGION_END_W'(region.cfg[r].size))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Let the covers reach a hold quickly: the bus is granted at once, no slot is in quarantine,
  // the shadow reads clean, and the plans are flushes or no plan comes at all
  always_comb begin
    if (rst_n) begin
      assume (dev.req_ready && !free.q_busy && !shadow.entry_rsp_uncorrectable);
`ifdef MOVE_REPAIR
      assume (!plan.valid);
`else
      assume (plan.opcode == OPC_FLUSH_REGION);
`endif
    end
  end
`endif

  // Hold properties
  always_comb begin
    if (!first_cycle && rst_n) begin
      // A flush or repair that leaves a slot after a failed INVALIDATE holds it before it ends
      if ((flush_open_q && cpl.valid) || repair.done_valid) begin
        a_stuck_held : assert (!hold_owed_q || watch_held);
      end

`ifdef HOLD_WRITES
      // Such a slot takes no WRITE_DATA, WRITE_MASK_VALID or action write until an INVALIDATE
      // of it is answered cleanly
      if (stuck_q) begin
        a_stuck_unwritten :
        assert (!(dev_taken && (dev.req_index == watch_q) &&
                  ((dev.req_op == TCAM_WRITE_DATA) || (dev.req_op == TCAM_WRITE_MASK_VALID))) &&
                !(action.wr_valid && (action.wr_slot == watch_q)));
      end
`endif

`ifdef COVER_HOLD
`ifdef MOVE_REPAIR
      // Finish a failed repair that held its slot, inside a region and outside every region
      c_repair_hold_region :
      cover (repair.done_valid && stuck_held_q && in_enabled_region(watch_q));
      c_repair_hold_stray :
      cover (repair.done_valid && stuck_held_q && !in_enabled_region(watch_q));
`else
      // Complete a flush that held a slot given up
      c_flush_hold : cover (flush_open_q && cpl.valid && stuck_held_q);
`endif
`endif
    end
  end
`endif

endmodule
