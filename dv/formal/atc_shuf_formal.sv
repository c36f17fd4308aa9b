// Update engine formal harness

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
  // t+2: the engine waits for each response and counts no latency on the move path, so the
  // shorter answer only shortens the traces.
`ifdef MOVE_ENV
  localparam int RSP_DELAY = 2;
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
  atc_override_if override ();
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
      .override(override.shuf),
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
  // every search before the release has finished with.
  logic                  release_taken;
  logic [SLOT_COUNT-1:0] cleared_q;

  assign release_taken = free.req_valid && free.req_ready &&
      ((free.req_op == FREE_RELEASE) || (free.req_op == FREE_FLUSH_SLOT));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_q <= '1;
    end else begin
      if (!free.q_busy) begin
        cleared_q[free.q_slot] <= 1'b1;
      end
      if (release_taken) begin
        cleared_q[free.req_slot] <= 1'b0;
      end
    end
  end

  function automatic logic cleared(logic [SLOT_W-1:0] slot);
    return cleared_q[slot] || ((free.q_slot == slot) && !free.q_busy);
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

  // The planner holds its offer until it is taken, and its move list with it
  logic                               plan_wait_q;
  atc_opcode_e                        plan_opcode_q;
  atc_reason_e                        plan_reason_q;
  logic        [        REGION_W-1:0] plan_region_q;
  logic                               plan_acl_q;
  logic        [          SLOT_W-1:0] plan_slot_q;
  logic        [          SLOT_W-1:0] plan_target_q;
  logic        [    MOVE_COUNT_W-1:0] plan_move_count_q;
  logic        [          SLOT_W-1:0] plan_first_dst_q;
  logic        [$clog2(MOVE_MAX)-1:0] plan_move_index_q;
  logic        [          SLOT_W-1:0] plan_move_src_q;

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
  end

  always_comb begin
    if (rst_n && plan_wait_q) begin
      assume (plan.valid && (plan.opcode == plan_opcode_q) && (plan.reason == plan_reason_q) &&
              (plan.region == plan_region_q) && (plan.acl == plan_acl_q) &&
              (plan.slot == plan_slot_q) && (plan.target == plan_target_q) &&
              (plan.move_count == plan_move_count_q) && (plan.first_dst == plan_first_dst_q));
      if (plan.move_index == plan_move_index_q) begin
        assume (plan.move_src == plan_move_src_q);
      end
    end
  end

`ifdef MOVE_ENV
  // Run inserts with moves only, and let the neighbours answer at once: the shadow, trie and
  // free map take every request and answer the cycle after, completions and fault records are
  // taken at once, the region settings hold, and no repair is asked for. The bus grants,
  // device errors, q_busy and the rest of the plan stay free. These inputs are driven rather
  // than assumed, so that synthesis removes the flush and repair logic before the proof.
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

  assign repair.req_valid = 1'b0;
  assign plan.opcode = OPC_INSERT;
  assign plan.reason = RSN_OK;
  assign plan.acl = 1'b0;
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
      assume ((plan.move_count != '0) && (plan.move_count <= MOVE_COUNT_W'(2)));
`ifdef COVER
      // Let the covers grant the bus at once, with no slot in quarantine and one move a command
      assume (dev.req_ready && !free.q_busy && (plan.move_count == MOVE_COUNT_W'(1)));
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
  logic                      source_valid_q;
  logic         [SLOT_W-1:0] source_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_q <= 1'b0;
      written_valid_q <= 1'b0;
      written_slot_q <= '0;
      last_op_q <= TCAM_SEARCH;
      last_slot_q <= '0;
      last_clean_q <= 1'b0;
      committed_q <= 1'b0;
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

  // Properties
  always_comb begin
    if (!first_cycle && rst_n) begin
      // No device write or action write reaches a slot in quarantine
      if (dev_taken && ((dev.req_op == TCAM_WRITE_DATA) ||
                        (dev.req_op == TCAM_WRITE_MASK_VALID))) begin
        a_dev_write_released : assert (cleared(dev.req_index));
      end
      if (action.wr_valid) begin
        a_action_write_released : assert (cleared(action.wr_slot));
      end

      // A slot is set valid only right after a clean WRITE_DATA of the same slot
      if (dev_taken && (dev.req_op == TCAM_WRITE_MASK_VALID)) begin
        a_mask_after_data :
        assert ((last_op_q == TCAM_WRITE_DATA) && (last_slot_q == dev.req_index) && last_clean_q);
      end

      // Within an insert, a slot other than the one written is invalidated only as a move's
      // source, after the clean WRITE_MASK_VALID of its copy
      if (dev_taken && (dev.req_op == TCAM_INVALIDATE) && insert_q &&
          !(written_valid_q && (dev.req_index == written_slot_q))) begin
        a_copy_before_invalidate :
        assert (committed_q && (!source_valid_q || (dev.req_index == source_slot_q)));
      end

      // After a failed write of an insert, only the failed slot is read or invalidated, so a
      // rollback leaves the move's source valid
      if (dev_taken && insert_q && write_failed_q) begin
        a_rollback_keeps_source :
        assert ((dev.req_index == write_failed_slot_q) &&
                ((dev.req_op == TCAM_INVALIDATE) || (dev.req_op == TCAM_READ)));
      end

`ifdef COVER
      // Reach a WRITE_MASK_VALID and a move's source INVALIDATE within an insert
      c_mask_write : cover (dev_taken && (dev.req_op == TCAM_WRITE_MASK_VALID) && insert_q);
      c_move_source :
      cover (dev_taken && (dev.req_op == TCAM_INVALIDATE) && insert_q &&
                             written_valid_q && (dev.req_index != written_slot_q));

`ifdef MOVE_ENV
      // Complete an insert whose move failed on a write of its target, after every INVALIDATE
      // attempt of the rollback
      c_rollback_every_retry :
      cover (cpl.valid && insert_q && write_failed_q && u_dut.moves_valid_q &&
             (u_dut.moves_done == '0) && (rollback_attempts_q == ATTEMPT_W'(INVALIDATE_ATTEMPTS)));
`endif
`endif
    end
  end

endmodule
