// Free map checker

module atc_free_chk
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT    = atc_pkg::SLOT_COUNT,
    parameter  int RELEASE_DELAY = atc_pkg::QUARANTINE_CYCLES,
    parameter  int QUEUE_DEPTH   = atc_pkg::QUARANTINE_DEPTH,
    localparam int SLOT_W        = $clog2(SLOT_COUNT),
    localparam int COUNT_W       = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                          plan_req_valid,
    input logic                          plan_req_ready,
    input atc_free_op_e                  plan_req_op,
    input logic         [    SLOT_W-1:0] plan_req_lo,
    input logic         [    SLOT_W-1:0] plan_req_hi,
    input logic                          plan_req_first,
    input logic                          plan_req_used,
    input logic         [    SLOT_W-1:0] plan_req_slot,
    input logic         [  REGION_W-1:0] plan_req_region,
    input logic         [PRIORITY_W-1:0] plan_req_priority,
    input logic                          plan_rsp_valid,
    input logic                          plan_rsp_found,
    input logic         [    SLOT_W-1:0] plan_rsp_slot,

    input logic                          shuf_req_valid,
    input logic                          shuf_req_ready,
    input atc_free_op_e                  shuf_req_op,
    input logic         [    SLOT_W-1:0] shuf_req_lo,
    input logic         [    SLOT_W-1:0] shuf_req_hi,
    input logic                          shuf_req_first,
    input logic                          shuf_req_used,
    input logic         [    SLOT_W-1:0] shuf_req_slot,
    input logic         [  REGION_W-1:0] shuf_req_region,
    input logic         [PRIORITY_W-1:0] shuf_req_priority,
    input logic                          shuf_rsp_valid,
    input logic                          shuf_rsp_found,
    input logic         [    SLOT_W-1:0] shuf_rsp_slot,

    input logic [SLOT_W-1:0] plan_q_slot,
    input logic              plan_q_busy,
    input logic [SLOT_W-1:0] shuf_q_slot,
    input logic              shuf_q_busy,

    input logic                                      q_full,
    input logic                                      queue_pop,
    input logic         [      SLOT_W-1:0]           queue_pop_slot,
    input logic         [     COUNT_W-1:0]           queue_count,
    input logic                                      stage_valid,
    input atc_free_op_e                              stage_op,
    input logic         [    REGION_W-1:0]           stage_region,
    input logic         [      SLOT_W-1:0]           stage_slot,
    input logic                                      stage_slot_used,
    input logic         [REGION_COUNT-1:0][SLOT_W:0] used_count,

    input logic                           walk_req_valid,
    input logic                           walk_req_ready,
    input atc_walk_ram_e                  walk_req_ram,
    input logic          [WALK_ROW_W-1:0] walk_req_row,
    input logic                           walk_rsp_valid,
    input logic                           walk_rsp_corrected,
    input logic                           walk_rsp_uncorrectable,
    input logic                           walk_rsp_dropped
);

  localparam int PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int TIME_W = 32;
  localparam int PENDING_W = 8;

  logic                               plan_accept;
  logic                               shuf_accept;
  logic                               release_accept;
  logic [     SLOT_W-1:0]             release_slot;
  logic [     TIME_W-1:0]             now;
  logic [QUEUE_DEPTH-1:0]             model_valid;
  logic [QUEUE_DEPTH-1:0][SLOT_W-1:0] model_slot;
  logic [QUEUE_DEPTH-1:0][TIME_W-1:0] model_time;
  logic [      PTR_W-1:0]             model_write;
  logic [      PTR_W-1:0]             model_read;
  logic [  PENDING_W-1:0]             plan_pending;
  logic [  PENDING_W-1:0]             shuf_pending;
  logic                               walk_pending;

  assign plan_accept = plan_req_valid && plan_req_ready;
  assign shuf_accept = shuf_req_valid && shuf_req_ready;
  assign release_accept = (plan_accept && ((plan_req_op == FREE_RELEASE) ||
      (plan_req_op == FREE_FLUSH_SLOT))) || (shuf_accept && ((shuf_req_op == FREE_RELEASE) ||
      (shuf_req_op == FREE_FLUSH_SLOT)));
  assign release_slot = plan_accept ? plan_req_slot : shuf_req_slot;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(QUEUE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Keep a timestamped copy of the quarantine and the outstanding requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      model_valid <= '0;
      model_slot <= '0;
      model_time <= '0;
      model_write <= '0;
      model_read <= '0;
      plan_pending <= '0;
      shuf_pending <= '0;
      walk_pending <= 1'b0;
    end else begin
      now <= now + 1'b1;
      if (queue_pop) begin
        model_valid[model_read] <= 1'b0;
        model_read <= next_ptr(model_read);
      end
      if (release_accept) begin
        model_valid[model_write] <= 1'b1;
        model_slot[model_write] <= release_slot;
        model_time[model_write] <= now;
        model_write <= next_ptr(model_write);
      end
      plan_pending <= plan_pending + PENDING_W'(plan_accept) - PENDING_W'(plan_rsp_valid);
      shuf_pending <= shuf_pending + PENDING_W'(shuf_accept) - PENDING_W'(shuf_rsp_valid);
      if (walk_req_valid && walk_req_ready) begin
        walk_pending <= 1'b1;
      end else if (walk_rsp_valid) begin
        walk_pending <= 1'b0;
      end
    end
  end

  // Ports
  a_ports_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(plan_req_valid && shuf_req_valid))
  else $error("free: plan and shuf requests at once");

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !plan_req_ready && !shuf_req_ready)
  else $error("free: ready during reset");

  a_plan_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_req_valid && !plan_req_ready |=> plan_req_valid && $stable(
      plan_req_op
  ) && $stable(
      plan_req_lo
  ) && $stable(
      plan_req_hi
  ) && $stable(
      plan_req_first
  ) && $stable(
      plan_req_used
  ) && $stable(
      plan_req_slot
  ) && $stable(
      plan_req_region
  ) && $stable(
      plan_req_priority
  ))
  else $error("free: plan request changed while waiting");

  a_shuf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      shuf_req_valid && !shuf_req_ready |=> shuf_req_valid && $stable(
      shuf_req_op
  ) && $stable(
      shuf_req_lo
  ) && $stable(
      shuf_req_hi
  ) && $stable(
      shuf_req_first
  ) && $stable(
      shuf_req_used
  ) && $stable(
      shuf_req_slot
  ) && $stable(
      shuf_req_region
  ) && $stable(
      shuf_req_priority
  ))
  else $error("free: shuf request changed while waiting");

  a_plan_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) plan_rsp_valid |-> plan_pending != '0)
  else $error("free: plan response with nothing outstanding");

  a_shuf_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) shuf_rsp_valid |-> shuf_pending != '0)
  else $error("free: shuf response with nothing outstanding");

  // Quarantine
  a_release_waits_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) release_accept |-> !q_full)
  else $error("free: release taken into a full quarantine");

  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= COUNT_W'(QUEUE_DEPTH))
  else $error("free: quarantine overflow");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count != '0)
  else $error("free: quarantine underflow");

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop |-> model_valid[model_read] && (model_slot[model_read] == queue_pop_slot))
  else $error("free: quarantine released a slot out of order");

  a_hold_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop |-> (now - model_time[model_read]) == TIME_W'(RELEASE_DELAY))
  else $error("free: slot released at the wrong time");

  a_held_until_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_valid[model_read] && ((now - model_time[model_read]) == TIME_W'(RELEASE_DELAY)) |->
      queue_pop)
  else $error("free: slot held past its release");

  // Map and counts
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_ALLOC) |-> !stage_slot_used)
  else $error("free: allocation of a used slot");

  a_release_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_RELEASE) |-> stage_slot_used)
  else $error("free: release of a free slot");

  a_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_RELEASE) && stage_slot_used |->
      used_count[stage_region] != '0)
  else $error("free: used count underflow");

  // Keep a map of used slots with the region that allocated each, from the requests alone
  logic [  SLOT_COUNT-1:0]               model_used;
  logic [  SLOT_COUNT-1:0][REGION_W-1:0] model_owner;
  logic [REGION_COUNT-1:0][    SLOT_W:0] model_count;
  logic                                  model_busy_plan;
  logic                                  model_busy_shuf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_used  <= '0;
      model_owner <= '0;
      model_count <= '0;
    end else if (stage_valid) begin
      if ((stage_op == FREE_ALLOC) && !model_used[stage_slot]) begin
        model_used[stage_slot] <= 1'b1;
        model_owner[stage_slot] <= stage_region;
        model_count[stage_region] <= model_count[stage_region] + 1'b1;
      end else if (((stage_op == FREE_RELEASE) || (stage_op == FREE_FLUSH_SLOT)) &&
                   model_used[stage_slot]) begin
        model_used[stage_slot] <= 1'b0;
        model_count[model_owner[stage_slot]] <= model_count[model_owner[stage_slot]] - 1'b1;
      end
    end
  end

  // Find the queried slots among the held releases
  always_comb begin
    model_busy_plan = 1'b0;
    model_busy_shuf = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      model_busy_plan |= model_valid[entry] && (model_slot[entry] == plan_q_slot);
      model_busy_shuf |= model_valid[entry] && (model_slot[entry] == shuf_q_slot);
    end
  end

  a_map_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> stage_slot_used == model_used[stage_slot])
  else $error("free: map differs from the allocations and releases");

  a_release_own_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && ((stage_op == FREE_RELEASE) || (stage_op == FREE_FLUSH_SLOT)) &&
      model_used[stage_slot] |-> stage_region == model_owner[stage_slot])
  else $error("free: slot released in a region that did not allocate it");

  a_used_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) used_count == model_count)
  else $error("free: used count differs from the used slots");

  // Every map operation is answered on its own port five cycles after it was taken
  a_plan_map_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_accept && ((plan_req_op == FREE_FIND) || (plan_req_op == FREE_ALLOC) ||
      (plan_req_op == FREE_RELEASE) || (plan_req_op == FREE_FLUSH_SLOT)) |-> ##5 plan_rsp_valid)
  else $error("free: plan map operation not answered in time");

  a_shuf_map_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      shuf_accept && ((shuf_req_op == FREE_FIND) || (shuf_req_op == FREE_ALLOC) ||
      (shuf_req_op == FREE_RELEASE) || (shuf_req_op == FREE_FLUSH_SLOT)) |-> ##5 shuf_rsp_valid)
  else $error("free: shuf map operation not answered in time");

  // Work out each FIND from the model map as the search stage sees it
  localparam int FIND_DELAY = 4;

  logic                                    find_stage_q;
  logic                                    find_plan_q;
  logic [    SLOT_W-1:0]                   find_lo_q;
  logic [    SLOT_W-1:0]                   find_hi_q;
  logic                                    find_first_q;
  logic                                    find_used_q;
  logic                                    find_expect_found;
  logic [    SLOT_W-1:0]                   find_expect_slot;
  logic [FIND_DELAY-1:0]                   find_due_q;
  logic [FIND_DELAY-1:0]                   find_due_plan_q;
  logic [FIND_DELAY-1:0]                   find_due_found_q;
  logic [FIND_DELAY-1:0][      SLOT_W-1:0] find_due_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      find_stage_q <= 1'b0;
      find_due_q   <= '0;
    end else begin
      find_stage_q <= (plan_accept && (plan_req_op == FREE_FIND)) ||
          (shuf_accept && (shuf_req_op == FREE_FIND));
      find_due_q   <= {find_due_q[FIND_DELAY-2:0], find_stage_q};
    end
    find_plan_q <= plan_accept;
    find_lo_q <= plan_accept ? plan_req_lo : shuf_req_lo;
    find_hi_q <= plan_accept ? plan_req_hi : shuf_req_hi;
    find_first_q <= plan_accept ? plan_req_first : shuf_req_first;
    find_used_q <= plan_accept ? plan_req_used : shuf_req_used;
    find_due_plan_q <= {find_due_plan_q[FIND_DELAY-2:0], find_plan_q};
    find_due_found_q <= {find_due_found_q[FIND_DELAY-2:0], find_expect_found};
    find_due_slot_q <= {find_due_slot_q[FIND_DELAY-2:0], find_expect_slot};
  end

  // Scan the bounds for the nearest matching slot, from the low end or the high end
  always_comb begin
    find_expect_found = 1'b0;
    find_expect_slot  = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if ((slot >= 32'(find_lo_q)) && (slot <= 32'(find_hi_q)) &&
          (model_used[slot] == find_used_q) && (!find_expect_found || !find_first_q)) begin
        find_expect_found = 1'b1;
        find_expect_slot  = SLOT_W'(slot);
      end
    end
  end

  // A FIND answers the nearest slot inside the bounds that is used or free as asked, or none
  a_plan_find_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      find_due_q[FIND_DELAY-1] && find_due_plan_q[FIND_DELAY-1] |->
      plan_rsp_valid && (plan_rsp_found == find_due_found_q[FIND_DELAY-1]) &&
      (!plan_rsp_found || (plan_rsp_slot == find_due_slot_q[FIND_DELAY-1])))
  else $error("free: plan FIND result is not the nearest matching slot");

  a_shuf_find_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      find_due_q[FIND_DELAY-1] && !find_due_plan_q[FIND_DELAY-1] |->
      shuf_rsp_valid && (shuf_rsp_found == find_due_found_q[FIND_DELAY-1]) &&
      (!shuf_rsp_found || (shuf_rsp_slot == find_due_slot_q[FIND_DELAY-1])))
  else $error("free: shuf FIND result is not the nearest matching slot");

  // A released slot is busy from the cycle after its release until it is due
  a_plan_busy_window :
  assert property (@(posedge clk) disable iff (!rst_n) plan_q_busy == model_busy_plan)
  else $error("free: plan quarantine query wrong");

  a_shuf_busy_window :
  assert property (@(posedge clk) disable iff (!rst_n) shuf_q_busy == model_busy_shuf)
  else $error("free: shuf quarantine query wrong");

  a_count_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_ALLOC) && !stage_slot_used |->
      used_count[stage_region] != (SLOT_W + 1)'(SLOT_COUNT))
  else $error("free: used count overflow");

  // ECC walk, one band row at a time
  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && !walk_req_ready |=> walk_req_valid && $stable(
      {walk_req_ram, walk_req_row}
  ))
  else $error("free: walk request changed while waiting");

  a_walk_band_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid |-> (walk_req_ram == WALK_BAND) &&
      (32'(walk_req_row) < REGION_COUNT * PRIORITY_COUNT))
  else $error("free: walk of a row outside the band table");

  a_walk_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) walk_pending |-> !walk_req_ready)
  else $error("free: second walk request taken");

  a_walk_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid |-> walk_pending)
  else $error("free: walk response with nothing outstanding");

  a_walk_rsp_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_rsp_valid |-> !(walk_rsp_corrected && walk_rsp_uncorrectable) && !walk_rsp_dropped)
  else $error("free: walk response with conflicting outcomes");

  a_walk_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !walk_req_ready)
  else $error("free: walk ready during reset");

endmodule
