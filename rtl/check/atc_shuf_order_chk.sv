// Update engine ordering checker

module atc_shuf_order_chk
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    // Plan, region settings and completions
    input logic                               plan_valid,
    input logic                               plan_ready,
    input atc_opcode_e                        plan_opcode,
    input logic            [    REGION_W-1:0] plan_region,
    input logic                               plan_wide,
    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg,
    input logic                               cpl_valid,
    input logic                               cpl_ready,
    input atc_cpl_t                           cpl_record,

    // Device ops
    input logic                      dev_req_valid,
    input logic                      dev_req_ready,
    input atc_tcam_op_e              dev_req_op,
    input logic         [SLOT_W-1:0] dev_req_index,
    input logic                      dev_rsp_valid,
    input logic                      dev_rsp_error,

    // Action bank writes
    input logic              action_wr_valid,
    input logic [SLOT_W-1:0] action_wr_slot,

    // Free map and quarantine
    input logic                      free_req_valid,
    input logic                      free_req_ready,
    input atc_free_op_e              free_req_op,
    input logic         [SLOT_W-1:0] free_req_slot,
    input logic         [SLOT_W-1:0] free_q_slot,
    input logic                      free_q_pair,
    input logic                      free_q_busy,

    // Scrub repairs, and the pair a repair rewrites
    input logic              repair_req_valid,
    input logic              repair_req_ready,
    input logic [SLOT_W-1:0] repair_req_slot,
    input logic              repair_done_valid,
    input logic              repair_pair,

    // Move under work, from the move loop
    input logic              move_active,
    input logic [SLOT_W-1:0] move_target,
    input logic [SLOT_W-1:0] move_source
);

  localparam int HOLD_W = $clog2(QUARANTINE_CYCLES + 1);

  // Failed assertions, read by testbenches before they report a pass
  int unsigned failures = 0;

  logic plan_taken;
  logic cpl_taken;
  logic dev_taken;
  logic dev_write_taken;
  logic free_release_taken;
  logic invalidate_clean;

  // Open command, from plan hand-over to its first completion
  logic cmd_open_q;
  atc_opcode_e cmd_opcode_q;
  logic repair_open_q;

  // Device ops in flight, oldest first; only a flush has two out
  localparam int DEV_DEPTH = 2;
  atc_tcam_op_e [DEV_DEPTH-1:0] dev_fifo_op_q;
  logic [DEV_DEPTH-1:0][SLOT_W-1:0] dev_fifo_slot_q;
  logic dev_head_q;
  logic [1:0] dev_count_q;
  logic dev_outstanding_q;
  atc_tcam_op_e dev_op_q;
  logic [SLOT_W-1:0] dev_slot_q;
  logic clean_data_q;
  logic [SLOT_W-1:0] clean_data_slot_q;

  // Slots released into quarantine or cleanly invalidated, each with its remaining cycles
  logic [QUARANTINE_DEPTH-1:0] released_valid_q;
  logic [QUARANTINE_DEPTH-1:0][SLOT_W-1:0] released_slot_q;
  logic [QUARANTINE_DEPTH-1:0][HOLD_W-1:0] released_hold_q;
  localparam int RELEASED_PTR_W = $clog2(QUARANTINE_DEPTH);
  logic [RELEASED_PTR_W-1:0] released_ptr_q;
  logic [RELEASED_PTR_W-1:0] released_next;
  logic action_hits_released;
  logic dev_hits_released;

  // Slots a move left or took back, each held until its quarantine release
  localparam int MOVED_DEPTH = 8;
  logic [MOVED_DEPTH-1:0] moved_valid_q;
  logic [MOVED_DEPTH-1:0] moved_pushed_q;
  logic [MOVED_DEPTH-1:0][SLOT_W-1:0] moved_slot_q;
  logic [MOVED_DEPTH-1:0][HOLD_W-1:0] moved_hold_q;
  logic [$clog2(MOVED_DEPTH)-1:0] moved_ptr_q;
  logic move_invalidate_clean;
  logic move_source_hit;
  logic move_target_hit;
  logic action_hits_moved;
  logic dev_hits_moved;


  // Pair commands: a rule of an ACL_WIDE region is a pair, whatever the command but a flush
  logic plan_pair;
  logic pair_cmd_q;
  logic pair_job;

  // Slots of one aligned pair
  function automatic logic same_pair(logic [SLOT_W-1:0] a, logic [SLOT_W-1:0] b);
    return a[SLOT_W-1:1] == b[SLOT_W-1:1];
  endfunction

  // The quarantine query covers the slot, alone or as part of its pair
  function automatic logic queried(logic [SLOT_W-1:0] slot);
    return (free_q_slot == slot) || (free_q_pair && same_pair(free_q_slot, slot));
  endfunction

  assign plan_taken = plan_valid && plan_ready;
  assign cpl_taken = cpl_valid && cpl_ready;
  assign dev_taken = dev_req_valid && dev_req_ready;
  assign dev_write_taken = dev_taken
      && ((dev_req_op == TCAM_WRITE_DATA) || (dev_req_op == TCAM_WRITE_MASK_VALID));
  assign free_release_taken = free_req_valid && free_req_ready
      && ((free_req_op == FREE_RELEASE) || (free_req_op == FREE_FLUSH_SLOT));
  assign invalidate_clean = dev_rsp_valid && !dev_rsp_error && dev_outstanding_q
      && (dev_op_q == TCAM_INVALIDATE);
  assign plan_pair = plan_wide || (region_cfg[plan_region].acl && region_cfg[plan_region].wide
      && (plan_opcode != OPC_FLUSH_REGION));
  assign pair_job = repair_open_q ? repair_pair : pair_cmd_q;

  // Track the open command and repair. A plan with moves is offered through its moves, so its
  // pair kind is taken from the offer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_open_q <= 1'b0;
      cmd_opcode_q <= OPC_NONE;
      pair_cmd_q <= 1'b0;
      repair_open_q <= 1'b0;
    end else begin
      if (plan_taken) begin
        cmd_open_q   <= 1'b1;
        cmd_opcode_q <= plan_opcode;
      end else if (cpl_taken) begin
        cmd_open_q <= 1'b0;
      end
      if (plan_valid && !cmd_open_q) begin
        pair_cmd_q <= plan_pair;
      end
      if (repair_req_valid && repair_req_ready) begin
        repair_open_q <= 1'b1;
      end else if (repair_done_valid) begin
        repair_open_q <= 1'b0;
      end
    end
  end

  // Track the device ops in flight and the last clean data write
  assign dev_outstanding_q = (dev_count_q != '0);
  assign dev_op_q = dev_fifo_op_q[dev_head_q];
  assign dev_slot_q = dev_fifo_slot_q[dev_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dev_fifo_op_q <= {DEV_DEPTH{TCAM_WRITE_DATA}};
      dev_fifo_slot_q <= '0;
      dev_head_q <= 1'b0;
      dev_count_q <= '0;
      clean_data_q <= 1'b0;
      clean_data_slot_q <= '0;
    end else begin
      if (dev_taken) begin
        dev_fifo_op_q[dev_head_q^dev_count_q[0]]   <= dev_req_op;
        dev_fifo_slot_q[dev_head_q^dev_count_q[0]] <= dev_req_index;
      end
      if (dev_rsp_valid && dev_outstanding_q) begin
        dev_head_q <= !dev_head_q;
      end
      dev_count_q <= dev_count_q + 2'(dev_taken) - 2'(dev_rsp_valid && dev_outstanding_q);
      if (plan_taken) begin
        clean_data_q <= 1'b0;
      end else if (dev_rsp_valid && dev_outstanding_q && (dev_op_q == TCAM_WRITE_DATA)) begin
        clean_data_q <= !dev_rsp_error;
        clean_data_slot_q <= dev_slot_q;
      end else if (dev_taken && (dev_req_op == TCAM_INVALIDATE)
                   && (dev_req_index == clean_data_slot_q)) begin
        clean_data_q <= 1'b0;
      end
    end
  end

  // Track released slots for their quarantine time
  assign released_next = released_ptr_q + RELEASED_PTR_W'(free_release_taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_valid_q <= '0;
      released_slot_q  <= '0;
      released_hold_q  <= '0;
      released_ptr_q   <= '0;
    end else begin
      for (int i = 0; i < QUARANTINE_DEPTH; i++) begin
        if (released_valid_q[i]) begin
          released_hold_q[i] <= released_hold_q[i] - 1'b1;
          if (released_hold_q[i] == HOLD_W'(1)) begin
            released_valid_q[i] <= 1'b0;
          end
        end
      end
      // A flush can release one slot in the cycle another one's INVALIDATE comes back
      if (free_release_taken) begin
        released_valid_q[released_ptr_q] <= 1'b1;
        released_slot_q[released_ptr_q]  <= free_req_slot;
        released_hold_q[released_ptr_q]  <= HOLD_W'(QUARANTINE_CYCLES);
      end
      if (invalidate_clean) begin
        released_valid_q[released_next] <= 1'b1;
        released_slot_q[released_next]  <= dev_slot_q;
        released_hold_q[released_next]  <= HOLD_W'(QUARANTINE_CYCLES);
      end
      released_ptr_q <= released_next + RELEASED_PTR_W'(invalidate_clean);
    end
  end

  always_comb begin
    action_hits_released = 1'b0;
    dev_hits_released = 1'b0;
    for (int i = 0; i < QUARANTINE_DEPTH; i++) begin
      if (released_valid_q[i] && (released_slot_q[i] == action_wr_slot)) begin
        action_hits_released = 1'b1;
      end
      if (released_valid_q[i] && (released_slot_q[i] == dev_req_index)) begin
        dev_hits_released = 1'b1;
      end
    end
  end

  // Track move slots: a source waits for its quarantine push, a taken-back target holds at once
  assign move_source_hit = pair_cmd_q ? same_pair(
      dev_slot_q, move_source
  ) : (dev_slot_q == move_source);
  assign move_target_hit = pair_cmd_q ? same_pair(
      dev_slot_q, move_target
  ) : (dev_slot_q == move_target);
  assign move_invalidate_clean = invalidate_clean && move_active
      && (move_source_hit || move_target_hit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moved_valid_q  <= '0;
      moved_pushed_q <= '0;
      moved_slot_q   <= '0;
      moved_hold_q   <= '0;
      moved_ptr_q    <= '0;
    end else begin
      for (int i = 0; i < MOVED_DEPTH; i++) begin
        if (moved_valid_q[i] && moved_pushed_q[i]) begin
          moved_hold_q[i] <= moved_hold_q[i] - 1'b1;
          if (moved_hold_q[i] == HOLD_W'(1)) begin
            moved_valid_q[i] <= 1'b0;
          end
        end else if (moved_valid_q[i] && free_release_taken && (free_req_slot == moved_slot_q[i])) begin
          moved_pushed_q[i] <= 1'b1;
        end
      end
      if (move_invalidate_clean) begin
        moved_valid_q[moved_ptr_q] <= 1'b1;
        moved_pushed_q[moved_ptr_q] <= !move_source_hit;
        moved_slot_q[moved_ptr_q] <= dev_slot_q;
        moved_hold_q[moved_ptr_q] <= HOLD_W'(QUARANTINE_CYCLES);
        moved_ptr_q <= moved_ptr_q + 1'b1;
      end
    end
  end

  always_comb begin
    action_hits_moved = 1'b0;
    dev_hits_moved = 1'b0;
    for (int i = 0; i < MOVED_DEPTH; i++) begin
      if (moved_valid_q[i] && (moved_slot_q[i] == action_wr_slot)) begin
        action_hits_moved = 1'b1;
      end
      if (moved_valid_q[i] && (moved_slot_q[i] == dev_req_index)) begin
        dev_hits_moved = 1'b1;
      end
    end
  end


  // Mask and valid only over a clean data word of the same command
  a_mask_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_taken && (dev_req_op == TCAM_WRITE_MASK_VALID)
      |-> clean_data_q && (clean_data_slot_q == dev_req_index))
  else begin
    failures++;
    $error("WRITE_MASK_VALID without a clean WRITE_DATA to the slot");
  end

  // No write to a quarantined slot
  a_action_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) action_wr_valid |-> queried(
      action_wr_slot
  ) && !free_q_busy)
  else begin
    failures++;
    $error("action bank written at a slot not cleared by quarantine");
  end

  a_dev_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dev_write_taken |-> queried(
      dev_req_index
  ) && !free_q_busy)
  else begin
    failures++;
    $error("device write at a slot not cleared by quarantine");
  end

  a_action_not_released :
  assert property (@(posedge clk) disable iff (!rst_n) action_wr_valid |-> !action_hits_released)
  else begin
    failures++;
    $error("action bank written within the quarantine time of a release");
  end

  a_dev_not_released :
  assert property (@(posedge clk) disable iff (!rst_n) dev_write_taken |-> !dev_hits_released)
  else begin
    failures++;
    $error("device write within the quarantine time of a release");
  end


  // No slot moved from or into is written before its quarantine release
  a_move_dev_released :
  assert property (@(posedge clk) disable iff (!rst_n) dev_write_taken |-> !dev_hits_moved)
  else begin
    failures++;
    $error("device write at a moved slot before its quarantine release");
  end

  a_move_action_released :
  assert property (@(posedge clk) disable iff (!rst_n) action_wr_valid |-> !action_hits_moved)
  else begin
    failures++;
    $error("action bank written at a moved slot before its quarantine release");
  end


  // Follow the clean WRITE_MASK_VALID that completes a move's copy
  logic              mask_pending_q;
  logic [SLOT_W-1:0] mask_slot_q;
  logic              copy_clean_q;
  logic [SLOT_W-1:0] copy_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_pending_q <= 1'b0;
      mask_slot_q <= '0;
      copy_clean_q <= 1'b0;
      copy_slot_q <= '0;
    end else if (dev_taken) begin
      mask_pending_q <= (dev_req_op == TCAM_WRITE_MASK_VALID);
      mask_slot_q <= dev_req_index;
      if (dev_req_op == TCAM_WRITE_DATA) begin
        copy_clean_q <= 1'b0;
      end
    end else if (dev_rsp_valid) begin
      if (mask_pending_q && !dev_rsp_error) begin
        copy_clean_q <= 1'b1;
        copy_slot_q  <= mask_slot_q;
      end
      mask_pending_q <= 1'b0;
    end
  end

  // A move's source is invalidated only after its copy at the target is valid
  a_copy_before_invalidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_taken && (dev_req_op == TCAM_INVALIDATE) && move_active &&
      (dev_req_index == move_source) && (move_source != move_target)
      |-> copy_clean_q && (copy_slot_q == move_target))
  else begin
    failures++;
    $error("move source invalidated before its copy was valid");
  end

  // Follow a write of an insert that failed; its rollback touches only that slot. A plan with
  // moves is taken once its last move is done, so a move's write counts by move_active.
  logic              write_failed_q;
  logic [SLOT_W-1:0] write_failed_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_failed_q <= 1'b0;
      write_failed_slot_q <= '0;
    end else if (cpl_taken) begin
      write_failed_q <= 1'b0;
    end else if (dev_rsp_valid && dev_outstanding_q && dev_rsp_error && !write_failed_q
                 && ((cmd_open_q && (cmd_opcode_q == OPC_INSERT)) || move_active)
                 && ((dev_op_q == TCAM_WRITE_DATA) || (dev_op_q == TCAM_WRITE_MASK_VALID))) begin
      write_failed_q <= 1'b1;
      write_failed_slot_q <= dev_slot_q;
    end
  end

  // A failed move or install is rolled back on its own target, so the move's source stays valid
  a_rollback_keeps_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_taken && write_failed_q
      |-> ((dev_req_index == write_failed_slot_q)
      || (pair_cmd_q && same_pair(
      dev_req_index, write_failed_slot_q
  ))) && ((dev_req_op == TCAM_INVALIDATE) || (dev_req_op == TCAM_READ)))
  else begin
    failures++;
    $error("device op other than the rollback of the failed write");
  end


  // Follow a pair's writes: the last clean tail WRITE_MASK_VALID, the last clean head INVALIDATE,
  // and the target slots invalidated since a failed write
  logic              tail_valid_q;
  logic [SLOT_W-1:0] tail_slot_q;
  logic              head_gone_q;
  logic [SLOT_W-1:0] head_gone_slot_q;
  logic [       1:0] rollback_inv_q;
  logic              partner_write_released;
  logic              partner_action_released;
  logic [SLOT_W-1:0] partner_dev_slot;
  logic [SLOT_W-1:0] partner_action_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid_q <= 1'b0;
      tail_slot_q <= '0;
      head_gone_q <= 1'b0;
      head_gone_slot_q <= '0;
      rollback_inv_q <= '0;
    end else begin
      if (plan_taken || (repair_req_valid && repair_req_ready)) begin
        tail_valid_q <= 1'b0;
      end else if (dev_rsp_valid && dev_outstanding_q && !dev_rsp_error && dev_slot_q[0]
                   && (dev_op_q == TCAM_WRITE_MASK_VALID)) begin
        tail_valid_q <= 1'b1;
        tail_slot_q  <= dev_slot_q;
      end else if (dev_taken && (dev_req_index == tail_slot_q)
                   && ((dev_req_op == TCAM_WRITE_DATA) || (dev_req_op == TCAM_INVALIDATE))) begin
        tail_valid_q <= 1'b0;
      end
      if (invalidate_clean && !dev_slot_q[0]) begin
        head_gone_q <= 1'b1;
        head_gone_slot_q <= dev_slot_q;
      end else if (dev_taken && !((dev_req_op == TCAM_INVALIDATE)
                   && (dev_req_index == (head_gone_slot_q | SLOT_W'(1))))) begin
        head_gone_q <= 1'b0;
      end
      if (!write_failed_q) begin
        rollback_inv_q <= '0;
      end else if (dev_taken && (dev_req_op == TCAM_INVALIDATE) && same_pair(
              dev_req_index, write_failed_slot_q
          )) begin
        rollback_inv_q[dev_req_index[0]] <= 1'b1;
      end
    end
  end

  assign partner_dev_slot = dev_req_index ^ SLOT_W'(1);
  assign partner_action_slot = action_wr_slot ^ SLOT_W'(1);

  always_comb begin
    partner_write_released  = 1'b0;
    partner_action_released = 1'b0;
    for (int i = 0; i < QUARANTINE_DEPTH; i++) begin
      if (released_valid_q[i] && (released_slot_q[i] == partner_dev_slot)) begin
        partner_write_released = 1'b1;
      end
      if (released_valid_q[i] && (released_slot_q[i] == partner_action_slot)) begin
        partner_action_released = 1'b1;
      end
    end
    for (int i = 0; i < MOVED_DEPTH; i++) begin
      if (moved_valid_q[i] && (moved_slot_q[i] == partner_dev_slot)) begin
        partner_write_released = 1'b1;
      end
      if (moved_valid_q[i] && (moved_slot_q[i] == partner_action_slot)) begin
        partner_action_released = 1'b1;
      end
    end
  end

  // Slots of the last clean INVALIDATEs; a slot is released only after its own clean one
  localparam int CLEANED_DEPTH = 4;
  logic [CLEANED_DEPTH-1:0][SLOT_W-1:0] cleaned_slot_q;
  logic [CLEANED_DEPTH-1:0]             cleaned_valid_q;
  logic                                 release_cleaned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleaned_slot_q  <= '0;
      cleaned_valid_q <= '0;
    end else if (invalidate_clean) begin
      cleaned_slot_q  <= {cleaned_slot_q[CLEANED_DEPTH-2:0], dev_slot_q};
      cleaned_valid_q <= {cleaned_valid_q[CLEANED_DEPTH-2:0], 1'b1};
    end
  end

  always_comb begin
    release_cleaned = 1'b0;
    for (int i = 0; i < CLEANED_DEPTH; i++) begin
      if (cleaned_valid_q[i] && (cleaned_slot_q[i] == free_req_slot)) begin
        release_cleaned = 1'b1;
      end
    end
  end

  a_release_after_invalidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_req_valid && free_req_ready && (free_req_op == FREE_RELEASE) |-> release_cleaned)
  else begin
    failures++;
    $error("slot released without a clean INVALIDATE of its own");
  end

  // A pair is written only while neither of its slots is in quarantine
  a_pair_quarantine :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_write_taken && pair_job
      |-> free_q_pair && same_pair(
      free_q_slot, dev_req_index
  ) && !free_q_busy && !partner_write_released)
  else begin
    failures++;
    $error("pair written while a slot of it is in quarantine");
  end

  a_pair_action_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      action_wr_valid && pair_job && (cmd_opcode_q != OPC_MODIFY_ACTION)
      |-> !action_wr_slot[0] && free_q_pair && !partner_action_released)
  else begin
    failures++;
    $error("pair action written off its head or while its tail is in quarantine");
  end

  // The tail is written and valid before the head is written, so the head's mask write is the
  // last write of the pair
  a_pair_tail_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_write_taken && pair_job && !dev_req_index[0]
      |-> tail_valid_q && (tail_slot_q == (dev_req_index | SLOT_W'(1))))
  else begin
    failures++;
    $error("pair head written before its tail was valid");
  end

  // A pair move's source goes only after the whole copy is valid, head first
  a_pair_copy_before_invalidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_taken && (dev_req_op == TCAM_INVALIDATE) && move_active && pair_job
      && (dev_req_index == move_source) && (move_source != move_target)
      |-> copy_clean_q && (copy_slot_q == move_target) && tail_valid_q
      && (tail_slot_q == (move_target | SLOT_W'(1))))
  else begin
    failures++;
    $error("pair source invalidated before the whole copy was valid");
  end

  a_pair_source_tail_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_taken && (dev_req_op == TCAM_INVALIDATE) && pair_job && dev_req_index[0]
      && ((move_active && same_pair(
      dev_req_index, move_source
  ) && (move_source != move_target)) || (cmd_open_q && (cmd_opcode_q == OPC_DELETE))) |->
      head_gone_q && (head_gone_slot_q == (dev_req_index ^ SLOT_W'(1))))
  else begin
    failures++;
    $error("pair tail invalidated before a clean INVALIDATE of its head");
  end

  // Follow the slot a repair was asked for, and a failed write of the repair until its rollback
  // has invalidated the head
  logic [SLOT_W-1:0] repair_slot_q;
  logic              repair_rollback_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_slot_q <= '0;
      repair_rollback_q <= 1'b0;
    end else if (repair_req_valid && repair_req_ready) begin
      repair_slot_q <= repair_req_slot;
      repair_rollback_q <= 1'b0;
    end else if (repair_open_q && dev_rsp_valid && dev_outstanding_q && dev_rsp_error
                 && ((dev_op_q == TCAM_WRITE_DATA) || (dev_op_q == TCAM_WRITE_MASK_VALID))) begin
      repair_rollback_q <= 1'b1;
    end else if (invalidate_clean && !dev_slot_q[0]) begin
      repair_rollback_q <= 1'b0;
    end
  end

  // A repair touches only its own slot, or the other slot of its pair when it rewrites the pair
  a_repair_own_pair :
  assert property (@(posedge clk) disable iff (!rst_n) dev_taken && repair_open_q |-> same_pair(
      dev_req_index, repair_slot_q
  ) && (repair_pair || (dev_req_index == repair_slot_q)))
  else begin
    failures++;
    $error("repair op outside the slot or pair under repair");
  end

  // A repair takes a pair out head first, except in the rollback of a failed write
  a_repair_pair_head_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_taken && (dev_req_op == TCAM_INVALIDATE) && repair_open_q && repair_pair
      && dev_req_index[0] && !repair_rollback_q
      |-> head_gone_q && (head_gone_slot_q == (dev_req_index ^ SLOT_W'(1))))
  else begin
    failures++;
    $error("repair invalidated a pair's tail before a clean INVALIDATE of its head");
  end

  // Pairs whose head WRITE_MASK_VALID has gone out in this command, until they are invalidated.
  // A command starts when its plan is first offered, since a plan with moves is taken after them.
  localparam int PAIR_COUNT = SLOT_COUNT / 2;
  logic [PAIR_COUNT-1:0] head_set_q;
  logic                  offered_q;
  logic                  cmd_start;

  assign cmd_start = plan_valid && !cmd_open_q && !offered_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= plan_valid && !cmd_open_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cmd_start) begin
      head_set_q <= '0;
    end else if (dev_taken && (dev_req_op == TCAM_WRITE_MASK_VALID) && !dev_req_index[0]
                 && pair_job) begin
      head_set_q[dev_req_index[SLOT_W-1:1]] <= 1'b1;
    end else if (dev_taken && (dev_req_op == TCAM_INVALIDATE)) begin
      head_set_q[dev_req_index[SLOT_W-1:1]] <= 1'b0;
    end
  end

  // The head's WRITE_MASK_VALID is the last write of a pair until the pair is invalidated, its
  // action write included
  a_pair_head_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_job |-> !(dev_write_taken && head_set_q[dev_req_index[SLOT_W-1:1]])
      && !(action_wr_valid && head_set_q[action_wr_slot[SLOT_W-1:1]]))
  else begin
    failures++;
    $error("pair written after its head WRITE_MASK_VALID");
  end

  // Only the head of a failed pair is read back
  a_pair_read_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_taken && (dev_req_op == TCAM_READ) && write_failed_q && pair_cmd_q
      |-> (dev_req_index == write_failed_slot_q) && !dev_req_index[0])
  else begin
    failures++;
    $error("pair read back at a slot other than its failed head");
  end

  // A failed pair write is taken back on both target slots
  a_pair_rollback_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_taken && write_failed_q && pair_cmd_q && (cpl_record.reason != RSN_OK)
      |-> rollback_inv_q == 2'b11)
  else begin
    failures++;
    $error("failed pair write not taken back on both slots");
  end

  // Follow a rollback INVALIDATE that fails every attempt, and the HOLD that keeps its target
  localparam int ATTEMPT_W = $clog2(INVALIDATE_ATTEMPTS + 1);
  logic [ATTEMPT_W-1:0] rollback_fails_q;
  logic [   SLOT_W-1:0] rollback_fail_slot_q;
  logic                 rollback_stuck_q;
  logic [   SLOT_W-1:0] rollback_stuck_slot_q;
  logic                 target_kept_q;
  logic                 rollback_fail;
  logic                 rollback_fail_again;

  assign rollback_fail = write_failed_q && dev_rsp_valid && dev_outstanding_q && dev_rsp_error
      && (dev_op_q == TCAM_INVALIDATE);
  assign rollback_fail_again = rollback_fail && (dev_slot_q == rollback_fail_slot_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rollback_fails_q <= '0;
      rollback_fail_slot_q <= '0;
      rollback_stuck_q <= 1'b0;
      rollback_stuck_slot_q <= '0;
      target_kept_q <= 1'b0;
    end else if (cpl_taken || !write_failed_q) begin
      rollback_fails_q <= '0;
      rollback_stuck_q <= 1'b0;
      target_kept_q <= 1'b0;
    end else begin
      if (rollback_fail) begin
        rollback_fails_q <= rollback_fail_again ? rollback_fails_q + 1'b1 : ATTEMPT_W'(1);
        rollback_fail_slot_q <= dev_slot_q;
      end else if (invalidate_clean) begin
        rollback_fails_q <= '0;
      end
      if (rollback_fail_again && (rollback_fails_q == ATTEMPT_W'(INVALIDATE_ATTEMPTS - 1))) begin
        rollback_stuck_q <= 1'b1;
        rollback_stuck_slot_q <= dev_slot_q;
      end
      if (free_req_valid && free_req_ready && (free_req_op == FREE_HOLD) && rollback_stuck_q
          && ((free_req_slot == rollback_stuck_slot_q) || (pair_cmd_q && same_pair(
              free_req_slot, rollback_stuck_slot_q
          )))) begin
        target_kept_q <= 1'b1;
      end
    end
  end

  // A target that the rollback could not invalidate is held as used, its whole pair for a pair
  a_rollback_stuck_kept :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_taken && rollback_stuck_q |-> target_kept_q)
  else begin
    failures++;
    $error("target left free after its rollback INVALIDATE failed every attempt");
  end


endmodule
