// Free map checker

module atc_free_chk
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT    = atc_pkg::SLOT_COUNT,
    parameter  int RELEASE_DELAY = atc_pkg::QUARANTINE_CYCLES,
    parameter  int QUEUE_DEPTH   = atc_pkg::QUARANTINE_DEPTH,
    localparam int SLOT_W        = $clog2(SLOT_COUNT),
    localparam int COUNT_W       = $clog2(QUEUE_DEPTH + 1),
    localparam int BAND_ADDR_W   = REGION_W + PRIORITY_W,
    localparam int BAND_DATA_W   = 3 * SLOT_W + 1,
    localparam int BAND_CODE_W   = BAND_DATA_W + atc_secded_check_w(BAND_DATA_W) + 1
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
    input logic                          plan_req_pair,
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
    input logic                          shuf_req_pair,
    input logic                          shuf_rsp_valid,
    input logic                          shuf_rsp_found,
    input logic         [    SLOT_W-1:0] shuf_rsp_slot,

    input logic [SLOT_W-1:0] plan_q_slot,
    input logic              plan_q_pair,
    input logic              plan_q_busy,
    input logic [SLOT_W-1:0] shuf_q_slot,
    input logic              shuf_q_pair,
    input logic              shuf_q_busy,
    input logic              plan_q_stray,
    input logic              shuf_q_stray,
    input logic              plan_stray_full,
    input logic              shuf_stray_full,

    input logic                                         q_full,
    input logic                                         queue_pop,
    input logic            [      SLOT_W-1:0]           queue_pop_slot,
    input logic            [     COUNT_W-1:0]           queue_count,
    input logic                                         stage_valid,
    input atc_free_op_e                                 stage_op,
    input logic            [    REGION_W-1:0]           stage_region,
    input logic            [      SLOT_W-1:0]           stage_slot,
    input logic                                         stage_slot_used,
    input logic                                         stage_pair,
    input logic            [             1:0]           stage_pair_used,
    input logic            [REGION_COUNT-1:0][SLOT_W:0] used_count,
    input atc_region_cfg_t [REGION_COUNT-1:0]           region_cfg,

    input logic                           walk_req_valid,
    input logic                           walk_req_ready,
    input atc_walk_ram_e                  walk_req_ram,
    input logic          [WALK_ROW_W-1:0] walk_req_row,
    input logic                           walk_rsp_valid,
    input logic                           walk_rsp_corrected,
    input logic                           walk_rsp_uncorrectable,
    input logic                           walk_rsp_dropped,

    // Internal: band engine requests, results, searches and RAM writes
    input logic         [ SLOT_COUNT-1:0] used_map,
    input logic                           band_start,
    input atc_free_op_e                   band_op,
    input logic         [   REGION_W-1:0] band_region,
    input logic         [ PRIORITY_W-1:0] band_priority,
    input logic         [     SLOT_W-1:0] band_slot,
    input logic                           band_first,
    input logic                           band_done,
    input logic                           band_lo_valid,
    input logic         [     SLOT_W-1:0] band_lo,
    input logic                           band_hi_valid,
    input logic         [     SLOT_W-1:0] band_hi,
    input logic                           band_uncorrectable,
    input logic                           band_found,
    input logic         [ PRIORITY_W-1:0] band_found_priority,
    input logic                           band_search,
    input logic         [BAND_ADDR_W-1:0] band_search_row,
    input logic                           band_ram_write,
    input logic         [BAND_ADDR_W-1:0] band_ram_addr,
    input logic         [BAND_CODE_W-1:0] band_ram_wdata,

    // Internal: the band engine's own search of the map
    input logic              pipe_empty,
    input logic [SLOT_W-1:0] band_search_lo,
    input logic [SLOT_W-1:0] band_search_hi,
    input logic              band_search_first,
    input logic              band_search_pair,
    input logic              band_search_rsp_valid,
    input logic              band_search_rsp_found,
    input logic [SLOT_W-1:0] band_search_rsp_slot,

    // Internal: the stray list
    input logic [STRAY_MAX-1:0]             stray_valid,
    input logic [STRAY_MAX-1:0][SLOT_W-1:0] stray_slot,

    // Kept slots, their read port, the start-up sweep's holds and the lost stray flag
    input logic [SLOT_COUNT-1:0] held_map,
    input logic                  held_rd_valid,
    input logic [    SLOT_W-1:0] held_rd_slot,
    input logic                  held_rd_held,
    input logic                  held_mark_valid,
    input logic [    SLOT_W-1:0] held_mark_slot,
    input logic                  sweep_valid,
    input logic                  sweep_ready,
    input logic [    SLOT_W-1:0] sweep_slot,
    input logic                  sweep_lost,
    input logic                  stage_sweep,
    input logic                  stray_lost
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
  ) && $stable(
      plan_req_pair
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
  ) && $stable(
      shuf_req_pair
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

  // Model map, counts and stray slots
  localparam int STRAY_COUNT_W = $clog2(STRAY_MAX + 1);

  logic [   SLOT_COUNT-1:0]               model_used;
  logic [   SLOT_COUNT-1:0]               model_held;
  logic                                   model_lost;
  logic [   SLOT_COUNT-1:0]               model_nowhere;
  logic [   SLOT_COUNT-1:0][REGION_W-1:0] model_owner;
  logic [ REGION_COUNT-1:0][    SLOT_W:0] model_count;
  logic [   SLOT_COUNT-1:0]               model_stray;
  logic [STRAY_COUNT_W-1:0]               model_stray_count;
  logic [ REGION_COUNT-1:0]               enable_q;
  logic [ REGION_COUNT-1:0]               model_rise;
  logic [ REGION_COUNT-1:0][    SLOT_W:0] model_merge;
  logic [              1:0]               stage_cover;
  logic                                   model_busy_plan;
  logic                                   model_busy_shuf;

  // Rule slots: used and not kept, in the model and in the map
  logic [   SLOT_COUNT-1:0]               model_rule;
  logic [   SLOT_COUNT-1:0]               rule_map;

  assign model_rule = model_used & ~model_held;
  assign rule_map   = used_map & ~held_map;

  // Map and counts
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_ALLOC) && !stage_pair |-> !stage_slot_used)
  else $error("free: allocation of a used slot");

  // A pair ALLOC names the head of an aligned pair whose two slots are free
  a_alloc_free_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_ALLOC) && stage_pair |->
      !stage_slot[0] && (stage_pair_used == 2'b00))
  else $error("free: pair allocation of a tail slot or of a pair with a used slot");

  // A pair ALLOC leaves both slots used
  a_alloc_pair_marks_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_ALLOC) && stage_pair |=>
      used_map[{$past(
      stage_slot[SLOT_W-1:1]
  ), 1'b0}] && used_map[{$past(
      stage_slot[SLOT_W-1:1]
  ), 1'b1}])
  else $error("free: pair allocation left a slot of the pair free");

  // Keep the staged region and its count for the cycle after, since a select inside $past
  // does not build in the coverage simulator
  logic [REGION_W-1:0] stage_region_q;
  logic [SLOT_W:0] stage_count_q;

  always_ff @(posedge clk) begin
    stage_region_q <= stage_region;
    stage_count_q  <= used_count[stage_region] + model_merge[stage_region];
  end

  // A pair ALLOC of a free pair adds two to its region's used count
  a_alloc_pair_adds_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_ALLOC) && stage_pair && (stage_pair_used == 2'b00) |=>
      used_count[stage_region_q] == stage_count_q + (SLOT_W + 1)'(2))
  else $error("free: pair allocation did not add two to the used count");

  a_release_used_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_RELEASE) |-> stage_slot_used)
  else $error("free: release of a free slot");

  a_release_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && ((stage_op == FREE_RELEASE) || (stage_op == FREE_FLUSH_SLOT)) |->
      !stage_pair)
  else $error("free: release applied to a pair");

  a_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_RELEASE) && stage_slot_used |->
      used_count[stage_region] != '0)
  else $error("free: used count underflow");

  // Keep a map of used slots with the region that counts each, from the requests and the region
  // registers alone. ALLOC and RELEASE count in the request's region, HOLD and FLUSH_SLOT in the
  // enabled region that holds the slot. A held slot that no enabled region holds is a stray
  // slot, counted nowhere until a region is enabled over it, or with the stray list full it is
  // counted nowhere at all. A sweep HOLD, and a HOLD of a slot that no enabled region holds,
  // marks the slot kept until its release. An update engine HOLD inside an enabled region leaves
  // the mark as it is.
  // Enabled region that holds a slot, or -1
  function automatic int owner_of(int slot);
    for (int r = 0; r < REGION_COUNT; r++) begin
      if (region_cfg[r].enable && (slot >= int'(region_cfg[r].base)) &&
          (slot < int'(region_cfg[r].base) + int'(region_cfg[r].size))) begin
        return r;
      end
    end
    return -1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else begin
      for (int r = 0; r < REGION_COUNT; r++) begin
        enable_q[r] <= region_cfg[r].enable;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      model_rise[r] = region_cfg[r].enable && !enable_q[r];
    end
  end

  // Count the stray slots inside each region whose enable rises
  always_comb begin
    int owner;
    owner = -1;
    model_merge = '0;
    if (model_rise != '0) begin
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        owner = owner_of(slot);
        if (model_stray[slot] && (owner >= 0) && model_rise[owner]) begin
          model_merge[owner] = model_merge[owner] + 1'b1;
        end
      end
    end
  end

  assign stage_cover = stage_pair ? 2'b11 : {stage_slot[0], !stage_slot[0]};

  always_ff @(posedge clk) begin
    logic [ REGION_COUNT-1:0][SLOT_W:0] count;
    logic [STRAY_COUNT_W-1:0]           stray_count;
    int                                 room;
    int                                 owner;
    int                                 slot;
    if (!rst_n) begin
      model_used        <= '0;
      model_held        <= '0;
      model_lost        <= 1'b0;
      model_nowhere     <= '0;
      model_owner       <= '0;
      model_count       <= '0;
      model_stray       <= '0;
      model_stray_count <= '0;
    end else begin
      count = model_count;
      stray_count = model_stray_count;
      room = STRAY_MAX - int'(model_stray_count);

      // Count the stray slots of a region whose enable rises in that region from now on
      if (model_rise != '0) begin
        for (int merged = 0; merged < SLOT_COUNT; merged++) begin
          owner = owner_of(merged);
          if (model_stray[merged] && (owner >= 0) && model_rise[owner]) begin
            model_stray[merged] <= 1'b0;
            model_owner[merged] <= REGION_W'(owner);
            stray_count = stray_count - 1'b1;
          end
        end
        for (int r = 0; r < REGION_COUNT; r++) begin
          count[r] = count[r] + model_merge[r];
        end
      end

      // Apply the staged operation, which sees the regions enabled in this cycle
      if (stage_valid) begin
        if ((stage_op == FREE_ALLOC) && stage_pair) begin
          logic [SLOT_W:0] added;
          added = '0;
          for (int half = 0; half < 2; half++) begin
            if (!model_used[{stage_slot[SLOT_W-1:1], half[0]}]) begin
              model_used[{stage_slot[SLOT_W-1:1], half[0]}]  <= 1'b1;
              model_owner[{stage_slot[SLOT_W-1:1], half[0]}] <= stage_region;
              added = added + 1'b1;
            end
          end
          count[stage_region] = count[stage_region] + added;
        end else if ((stage_op == FREE_ALLOC) && !model_used[stage_slot]) begin
          model_used[stage_slot]  <= 1'b1;
          model_owner[stage_slot] <= stage_region;
          count[stage_region] = count[stage_region] + 1'b1;
        end else if ((stage_op == FREE_RELEASE) && model_used[stage_slot]) begin
          model_used[stage_slot] <= 1'b0;
          model_held[stage_slot] <= 1'b0;
          model_nowhere[stage_slot] <= 1'b0;
          count[model_owner[stage_slot]] = count[model_owner[stage_slot]] - 1'b1;
        end else if (stage_op == FREE_HOLD) begin
          for (int half = 0; half < 2; half++) begin
            slot  = int'({stage_slot[SLOT_W-1:1], half[0]});
            owner = owner_of(slot);
            if (!stage_cover[half]) begin
              continue;
            end
            if (stage_sweep || (owner < 0)) begin
              model_held[slot] <= 1'b1;
            end
            if ((owner < 0) && !model_stray[slot]) begin
              model_nowhere[slot] <= room <= 0;
              if (room <= 0) begin
                model_lost <= 1'b1;
              end
            end
            if (owner >= 0) begin
              if (!model_used[slot]) begin
                model_used[slot]  <= 1'b1;
                model_owner[slot] <= REGION_W'(owner);
                count[owner] = count[owner] + 1'b1;
              end
            end else begin
              model_used[slot] <= 1'b1;
              if (!model_stray[slot] && (room > 0)) begin
                model_stray[slot] <= 1'b1;
                stray_count = stray_count + 1'b1;
                room = room - 1;
              end
            end
          end
        end else if (stage_op == FREE_FLUSH_SLOT) begin
          slot  = int'(stage_slot);
          owner = owner_of(slot);
          model_held[slot] <= 1'b0;
          model_nowhere[slot] <= 1'b0;
          if (owner >= 0) begin
            if (model_used[slot]) begin
              model_used[slot] <= 1'b0;
              count[owner] = count[owner] - 1'b1;
            end
          end else begin
            model_used[slot] <= 1'b0;
            if (model_stray[slot]) begin
              model_stray[slot] <= 1'b0;
              stray_count = stray_count - 1'b1;
            end
          end
        end
      end
      if (sweep_lost) begin
        model_lost <= 1'b1;
      end
      model_count <= count;
      model_stray_count <= stray_count;
    end
  end

  // Find the queried slots among the held releases
  always_comb begin
    model_busy_plan = 1'b0;
    model_busy_shuf = 1'b0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      model_busy_plan |= model_valid[entry] && ((model_slot[entry] == plan_q_slot) ||
          (plan_q_pair && (model_slot[entry] == (plan_q_slot ^ SLOT_W'(1)))));
      model_busy_shuf |= model_valid[entry] && ((model_slot[entry] == shuf_q_slot) ||
          (shuf_q_pair && (model_slot[entry] == (shuf_q_slot ^ SLOT_W'(1)))));
    end
  end

  a_map_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid |-> (stage_slot_used == model_used[stage_slot]) &&
      (stage_pair_used == {model_used[{stage_slot[SLOT_W-1:1], 1'b1}],
                           model_used[{stage_slot[SLOT_W-1:1], 1'b0}]}))
  else $error("free: map differs from the allocations and releases");

  a_release_own_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_RELEASE) && model_used[stage_slot] |->
      !model_stray[stage_slot] && !model_nowhere[stage_slot] &&
      (stage_region == model_owner[stage_slot]))
  else $error("free: slot released in a region that did not allocate it");

  // A flushed slot that counts in a region is still inside that region, because a region with
  // used slots keeps its range and its enable
  a_flush_own_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_FLUSH_SLOT) && model_used[stage_slot] &&
      !model_stray[stage_slot] && !model_nowhere[stage_slot] |-> owner_of(
      int'(stage_slot)
  ) == int'(model_owner[stage_slot]))
  else $error("free: flushed slot is outside the region that counts it");

  // A held slot that already counts in a region is still inside that region
  logic stage_hold_moved;

  always_comb begin
    int slot;
    stage_hold_moved = 1'b0;
    for (int half = 0; half < 2; half++) begin
      slot = int'({stage_slot[SLOT_W-1:1], half[0]});
      if (stage_cover[half] && model_used[slot] && !model_stray[slot] && !model_nowhere[slot] &&
          (owner_of(
              slot
          ) != int'(model_owner[slot]))) begin
        stage_hold_moved = 1'b1;
      end
    end
  end

  a_hold_own_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_HOLD) |-> !stage_hold_moved)
  else $error("free: held slot is outside the region that counts it");

  a_used_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) used_count == model_count)
  else $error("free: used count differs from the used slots");

  // Stray slots: every listed slot is used and lies outside every region enabled before this
  // cycle, is listed once, and is a stray slot of the model
  logic                     stray_unused;
  logic                     stray_inside;
  logic                     stray_twice;
  logic                     stray_unknown;
  logic [STRAY_COUNT_W-1:0] stray_listed;

  always_comb begin
    int owner;
    owner = -1;
    stray_unused = 1'b0;
    stray_inside = 1'b0;
    stray_twice = 1'b0;
    stray_unknown = 1'b0;
    stray_listed = '0;
    for (int entry = 0; entry < STRAY_MAX; entry++) begin
      if (stray_valid[entry]) begin
        owner = owner_of(int'(stray_slot[entry]));
        stray_unused |= !used_map[stray_slot[entry]];
        stray_inside |= (owner >= 0) && !model_rise[owner];
        stray_unknown |= !model_stray[stray_slot[entry]];
        stray_listed = stray_listed + 1'b1;
        for (int other = entry + 1; other < STRAY_MAX; other++) begin
          stray_twice |= stray_valid[other] && (stray_slot[other] == stray_slot[entry]);
        end
      end
    end
  end

  a_stray_used :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_unused)
  else $error("free: listed stray slot is free in the map");

  a_stray_outside :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_inside)
  else $error("free: listed stray slot lies inside an enabled region");

  a_stray_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !stray_twice)
  else $error("free: stray slot listed twice");

  a_stray_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stray_unknown && (stray_listed == model_stray_count))
  else $error("free: stray list differs from the held slots outside every region");

  a_stray_query :
  assert property (@(posedge clk) disable iff (!rst_n)
      (plan_q_stray == model_stray[plan_q_slot]) && (shuf_q_stray == model_stray[shuf_q_slot]))
  else $error("free: stray query wrong");

  a_stray_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (plan_stray_full == (32'(model_stray_count) == STRAY_MAX)) &&
      (shuf_stray_full == plan_stray_full))
  else $error("free: stray_full wrong");

  // Kept slots
  a_held_map_matches :
  assert property (@(posedge clk) disable iff (!rst_n) held_map == model_held)
  else $error("free: kept-slot map differs from the holds and releases");

  a_held_used :
  assert property (@(posedge clk) disable iff (!rst_n) (held_map & ~used_map) == '0)
  else $error("free: kept slot is free in the map");

  // An update engine HOLD of a slot inside an enabled region leaves a clear kept bit clear
  logic [       1:0] owned_hold_q;
  logic [SLOT_W-2:0] owned_hold_pair_q;

  always_ff @(posedge clk) begin
    owned_hold_pair_q <= stage_slot[SLOT_W-1:1];
    for (int half = 0; half < 2; half++) begin
      owned_hold_q[half] <= rst_n && stage_valid && (stage_op == FREE_HOLD) && !stage_sweep &&
          stage_cover[half] && (owner_of(int'({stage_slot[SLOT_W-1:1], half[0]})) >= 0) &&
          !held_map[{stage_slot[SLOT_W-1:1], half[0]}];
    end
  end

  a_owned_hold_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (owned_hold_q & {held_map[{owned_hold_pair_q, 1'b1}], held_map[{owned_hold_pair_q, 1'b0}]})
      == 2'b00)
  else $error("free: update engine HOLD inside an enabled region marked its slot kept");

  // A sweep HOLD, and a HOLD outside every enabled region, leaves its slots kept
  logic [1:0] kept_hold_q;

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      kept_hold_q[half] <= rst_n && stage_valid && (stage_op == FREE_HOLD) && stage_cover[half] &&
          (stage_sweep || (owner_of(int'({stage_slot[SLOT_W-1:1], half[0]})) < 0));
    end
  end

  a_kept_hold_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (kept_hold_q & ~{held_map[{owned_hold_pair_q, 1'b1}], held_map[{owned_hold_pair_q, 1'b0}]})
      == 2'b00)
  else $error("free: sweep HOLD or HOLD outside every region left its slot unmarked");

  // A kept slot may still be valid in the device, so no client allocates it
  a_alloc_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_ALLOC) |->
      ((stage_cover & {held_map[{stage_slot[SLOT_W-1:1], 1'b1}],
                       held_map[{stage_slot[SLOT_W-1:1], 1'b0}]}) == 2'b00))
  else $error("free: allocation of a kept slot");

  // A band takes rule slots only, so no client adds a kept slot to one
  a_band_add_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_start && (band_op == FREE_BAND_ADD) |-> !held_map[band_slot] &&
      !(region_cfg[band_region].acl && region_cfg[band_region].wide &&
        held_map[{band_slot[SLOT_W-1:1], 1'b1}]))
  else $error("free: kept slot added to a band");

  // The lost flag rises exactly when a new stray slot finds the list full or the start-up sweep
  // loses track of its failed slots, and only reset clears it
  a_stray_lost_exact :
  assert property (@(posedge clk) disable iff (!rst_n) stray_lost == model_lost)
  else $error("free: stray_lost differs from the holds that found the stray list full");

  a_stray_lost_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) stray_lost |=> stray_lost)
  else $error("free: stray_lost fell without a reset");

  a_stray_lost_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> !stray_lost)
  else $error("free: stray_lost set in the cycle after reset");

  // The kept-slot read answers the map and the update engine's mark as they stood in the cycle
  // of the read
  logic held_rd_due_q;
  logic held_rd_kept_q;
  logic held_rd_marked_q;

  always_ff @(posedge clk) begin
    held_rd_due_q <= rst_n && held_rd_valid;
    held_rd_kept_q <= held_map[held_rd_slot];
    held_rd_marked_q <= held_mark_valid && (held_mark_slot == held_rd_slot);
  end

  a_held_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_rd_due_q |-> held_rd_held == (held_rd_kept_q || held_rd_marked_q))
  else $error("free: kept-slot read differs from the map and the mark a cycle earlier");

  // A read of the marked slot answers kept whatever the map holds
  a_held_read_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_rd_due_q && held_rd_marked_q |-> held_rd_held)
  else $error("free: kept-slot read of the marked slot answered not kept");

  // Start-up sweep holds: one slot at a time, kept on the port until taken, each taken one
  // staged next as a HOLD of that slot alone
  a_sweep_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid && !sweep_ready |=> sweep_valid && $stable(
      sweep_slot
  ))
  else $error("free: sweep hold changed while waiting");

  a_sweep_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !sweep_ready)
  else $error("free: sweep hold ready during reset");

  logic              sweep_taken_q;
  logic [SLOT_W-1:0] sweep_slot_q;

  always_ff @(posedge clk) begin
    sweep_taken_q <= rst_n && sweep_valid && sweep_ready;
    sweep_slot_q  <= sweep_slot;
  end

  a_sweep_hold_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_taken_q |-> stage_valid && stage_sweep && (stage_op == FREE_HOLD) && !stage_pair &&
      (stage_slot == sweep_slot_q))
  else $error("free: taken sweep hold not staged as a HOLD of its slot");

  a_sweep_staged_taken :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid && stage_sweep |-> sweep_taken_q)
  else $error("free: sweep hold staged that was never taken");

  // The free map takes a region's range as fixed while the region is enabled, and enabled
  // regions never overlap, as the register file keeps them
  for (genvar r = 0; r < REGION_COUNT; r++) begin : g_region
    a_range_fixed :
    assert property (@(posedge clk) disable iff (!rst_n) region_cfg[r].enable |-> $stable(
        region_cfg[r].base
    ) && $stable(
        region_cfg[r].size
    ))
    else $error("free: range of enabled region %0d changed", r);
  end

  logic regions_overlap;

  always_comb begin
    regions_overlap = 1'b0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      for (int other = r + 1; other < REGION_COUNT; other++) begin
        if (region_cfg[r].enable && region_cfg[other].enable &&
            (int'(region_cfg[r].base) < int'(region_cfg[other].base) +
             int'(region_cfg[other].size)) &&
            (int'(region_cfg[other].base) <
             int'(region_cfg[r].base) + int'(region_cfg[r].size))) begin
          regions_overlap = 1'b1;
        end
      end
    end
  end

  a_regions_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) !regions_overlap)
  else $error("free: enabled regions overlap");

  // Every map operation is answered on its own port five cycles after it was taken
  a_plan_map_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_accept && ((plan_req_op == FREE_FIND) || (plan_req_op == FREE_ALLOC) ||
      (plan_req_op == FREE_HOLD) || (plan_req_op == FREE_RELEASE) ||
      (plan_req_op == FREE_FLUSH_SLOT)) |-> ##5 plan_rsp_valid)
  else $error("free: plan map operation not answered in time");

  a_shuf_map_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
      shuf_accept && ((shuf_req_op == FREE_FIND) || (shuf_req_op == FREE_ALLOC) ||
      (shuf_req_op == FREE_HOLD) || (shuf_req_op == FREE_RELEASE) ||
      (shuf_req_op == FREE_FLUSH_SLOT)) |-> ##5 shuf_rsp_valid)
  else $error("free: shuf map operation not answered in time");

  // Work out each FIND from the model map as the search stage sees it
  localparam int FIND_DELAY = 4;

  logic                              find_stage_q;
  logic                              find_plan_q;
  logic [    SLOT_W-1:0]             find_lo_q;
  logic [    SLOT_W-1:0]             find_hi_q;
  logic                              find_first_q;
  logic                              find_used_q;
  logic                              find_pair_q;
  logic                              find_expect_found;
  logic [    SLOT_W-1:0]             find_expect_slot;
  logic [FIND_DELAY-1:0]             find_due_q;
  logic [FIND_DELAY-1:0]             find_due_plan_q;
  logic [FIND_DELAY-1:0]             find_due_found_q;
  logic [FIND_DELAY-1:0][SLOT_W-1:0] find_due_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      find_stage_q <= 1'b0;
      find_due_q   <= '0;
    end else begin
      find_stage_q <= (plan_accept && (plan_req_op == FREE_FIND)) ||
          (shuf_accept && (shuf_req_op == FREE_FIND));
      find_due_q <= {find_due_q[FIND_DELAY-2:0], find_stage_q};
    end
    find_plan_q <= plan_accept;
    find_lo_q <= plan_accept ? plan_req_lo : shuf_req_lo;
    find_hi_q <= plan_accept ? plan_req_hi : shuf_req_hi;
    find_first_q <= plan_accept ? plan_req_first : shuf_req_first;
    find_used_q <= plan_accept ? plan_req_used : shuf_req_used;
    find_pair_q <= plan_accept ? plan_req_pair : shuf_req_pair;
    find_due_plan_q <= {find_due_plan_q[FIND_DELAY-2:0], find_plan_q};
    find_due_found_q <= {find_due_found_q[FIND_DELAY-2:0], find_expect_found};
    find_due_slot_q <= {find_due_slot_q[FIND_DELAY-2:0], find_expect_slot};
  end

  // Scan the bounds for the nearest matching slot, from the low end or the high end. A search
  // for used slots takes rule slots only, and a pair search only head slots whose two slots both
  // match.
  function automatic logic slot_matches(logic [SLOT_COUNT-1:0] map, int slot, logic used,
                                        logic pair);
    if (!pair) begin
      return map[slot] == used;
    end
    return ((slot % 2) == 0) && (map[slot] == used) && (map[slot+1] == used);
  endfunction

  always_comb begin
    find_expect_found = 1'b0;
    find_expect_slot  = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if ((slot >= 32'(find_lo_q)) && (slot <= 32'(find_hi_q)) && slot_matches(
              find_used_q ? model_rule : model_used, slot, find_used_q, find_pair_q
          ) && (!find_expect_found || !find_first_q)) begin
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

  // A pair FIND answers a head slot inside its bounds whose two slots both match, and finds one
  // whenever the bounds hold one
  logic [SLOT_COUNT-1:0]                 find_match;
  logic [FIND_DELAY-1:0]                 find_due_pair_q;
  logic [FIND_DELAY-1:0][    SLOT_W-1:0] find_due_lo_q;
  logic [FIND_DELAY-1:0][    SLOT_W-1:0] find_due_hi_q;
  logic [FIND_DELAY-1:0][SLOT_COUNT-1:0] find_due_match_q;

  always_comb begin
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      find_match[slot] = (slot >= 32'(find_lo_q)) && (slot <= 32'(find_hi_q)) &&
          slot_matches(find_used_q ? model_rule : model_used, slot, find_used_q, find_pair_q);
    end
  end

  // Kept slots as the search stage sees them, for a search of used slots
  logic [FIND_DELAY-1:0]                 find_due_used_q;
  logic [FIND_DELAY-1:0][SLOT_COUNT-1:0] find_due_held_q;

  always_ff @(posedge clk) begin
    find_due_used_q  <= {find_due_used_q[FIND_DELAY-2:0], find_used_q};
    find_due_held_q  <= {find_due_held_q[FIND_DELAY-2:0], model_held};
    find_due_pair_q  <= {find_due_pair_q[FIND_DELAY-2:0], find_pair_q};
    find_due_lo_q    <= {find_due_lo_q[FIND_DELAY-2:0], find_lo_q};
    find_due_hi_q    <= {find_due_hi_q[FIND_DELAY-2:0], find_hi_q};
    find_due_match_q <= {find_due_match_q[FIND_DELAY-2:0], find_match};
  end

  a_pair_find_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      find_due_q[FIND_DELAY-1] && find_due_pair_q[FIND_DELAY-1] |->
      ((find_due_plan_q[FIND_DELAY-1] ? plan_rsp_found : shuf_rsp_found) ==
       (find_due_match_q[FIND_DELAY-1] != '0)) &&
      (!(find_due_plan_q[FIND_DELAY-1] ? plan_rsp_found : shuf_rsp_found) ||
       find_due_match_q[FIND_DELAY-1][find_due_plan_q[FIND_DELAY-1] ? plan_rsp_slot :
                                                                      shuf_rsp_slot]))
  else $error("free: pair FIND answered a pair that does not match, or missed one");

  a_pair_find_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      find_due_q[FIND_DELAY-1] && find_due_pair_q[FIND_DELAY-1] &&
      (find_due_plan_q[FIND_DELAY-1] ? plan_rsp_found : shuf_rsp_found) |->
      !(find_due_plan_q[FIND_DELAY-1] ? plan_rsp_slot[0] : shuf_rsp_slot[0]) &&
      ((find_due_plan_q[FIND_DELAY-1] ? plan_rsp_slot : shuf_rsp_slot) >=
       find_due_lo_q[FIND_DELAY-1]) &&
      ((find_due_plan_q[FIND_DELAY-1] ? plan_rsp_slot : shuf_rsp_slot) <=
       find_due_hi_q[FIND_DELAY-1]))
  else $error("free: pair FIND answered a tail slot or a slot outside its bounds");

  // A search for used slots never answers a slot kept at the time of the search, nor the head of
  // a pair with a kept slot
  logic [SLOT_W-1:0] find_due_slot;
  logic              find_due_found;

  assign find_due_slot  = find_due_plan_q[FIND_DELAY-1] ? plan_rsp_slot : shuf_rsp_slot;
  assign find_due_found = find_due_plan_q[FIND_DELAY-1] ? plan_rsp_found : shuf_rsp_found;

  a_find_used_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      find_due_q[FIND_DELAY-1] && find_due_used_q[FIND_DELAY-1] && find_due_found |->
      !find_due_held_q[FIND_DELAY-1][find_due_slot] && !(find_due_pair_q[FIND_DELAY-1] &&
      find_due_held_q[FIND_DELAY-1][{find_due_slot[SLOT_W-1:1], 1'b1}]))
  else $error("free: search for used slots answered a kept slot");

  // A released slot is busy from the cycle after its release until it is due
  a_plan_busy_window :
  assert property (@(posedge clk) disable iff (!rst_n) plan_q_busy == model_busy_plan)
  else $error("free: plan quarantine query wrong");

  a_shuf_busy_window :
  assert property (@(posedge clk) disable iff (!rst_n) shuf_q_busy == model_busy_shuf)
  else $error("free: shuf quarantine query wrong");

  a_count_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && (stage_op == FREE_ALLOC) && (stage_pair ? (stage_pair_used != 2'b11) :
      !stage_slot_used) |->
      used_count[stage_region] <= (SLOT_W + 1)'(SLOT_COUNT - (stage_pair ? 2 : 1)))
  else $error("free: used count overflow");

  // Band table: members of each band as added and removed, and the newest word of each row
  typedef struct packed {
    logic [SLOT_W:0]   count;
    logic [SLOT_W-1:0] first;
    logic [SLOT_W-1:0] last;
  } band_row_t;

  logic      [ SLOT_COUNT-1:0] band_members     [int unsigned];
  logic      [BAND_CODE_W-1:0] band_newest      [int unsigned];
  logic      [ SLOT_COUNT-1:0] members_before_q;
  logic      [ SLOT_COUNT-1:0] members_after_q;
  logic      [     SLOT_W-1:0] band_slot_q;
  logic      [BAND_ADDR_W-1:0] op_row_q;
  logic                        op_update_q;
  logic                        op_window_q;
  logic                        op_next_q;
  logic                        op_pair_q;
  logic                        row_check_q;
  logic                        row_written_q;
  logic      [BAND_CODE_W-1:0] row_newest_q;
  band_row_t                   row_expect_q;
  logic      [BAND_CODE_W-1:0] row_expect_code;
  logic                        lower_found_q;
  band_row_t                   lower_row_q;
  logic                        upper_found_q;
  band_row_t                   upper_row_q;
  logic                        next_found_q;
  logic      [ PRIORITY_W-1:0] next_priority_q;
  band_row_t                   next_row_q;
  logic                        walk_check_q;
  logic                        walk_newest_q;
  logic      [ SLOT_COUNT-1:0] span_slots;
  logic      [ SLOT_COUNT-1:0] span_extra;
  logic                        pending_q;
  logic      [BAND_ADDR_W-1:0] pending_row_q;
  logic      [     SLOT_W-1:0] pending_slot_q;
  logic      [     SLOT_W-1:0] extra_slot;

  function automatic logic [SLOT_COUNT-1:0] members_of(int unsigned row);
    return band_members.exists(row) ? band_members[row] : '0;
  endfunction

  // Count the members and take the lowest and highest
  function automatic band_row_t row_of(logic [SLOT_COUNT-1:0] members);
    band_row_t row;
    row = '0;
    for (int slot = SLOT_COUNT - 1; slot >= 0; slot--) begin
      if (members[slot]) begin
        row.count = row.count + 1'b1;
        row.first = SLOT_W'(slot);
      end
    end
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (members[slot]) begin
        row.last = SLOT_W'(slot);
      end
    end
    return row;
  endfunction

  // Slots from the lowest to the highest member, less the one being removed. In a wide region
  // the members are head slots, and the span and the removed rule take in their tails.
  function automatic logic [SLOT_COUNT-1:0] span_mask(logic [SLOT_COUNT-1:0] members,
                                                      logic [SLOT_W-1:0] removed, logic pair);
    band_row_t                  row;
    logic      [SLOT_COUNT-1:0] mask;
    int                         top;
    row  = row_of(members);
    mask = '0;
    top  = int'(row.last) + (pair ? 1 : 0);
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if ((row.count != '0) && (slot >= int'(row.first)) && (slot <= top) &&
          (slot != int'(removed)) && !(pair && (slot == int'(removed) + 1))) begin
        mask[slot] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Slots held by a set of members, both slots of each pair in a wide region
  function automatic logic [SLOT_COUNT-1:0] member_slots(logic [SLOT_COUNT-1:0] members,
                                                         logic pair);
    return pair ? (members | (members << 1)) : members;
  endfunction

  // Head bits of a slot set
  function automatic logic [SLOT_COUNT-1:0] heads_of(logic [SLOT_COUNT-1:0] slots);
    logic [SLOT_COUNT-1:0] heads;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      heads[slot] = ((slot % 2) == 0) && slots[slot];
    end
    return heads;
  endfunction

  // Track band operations from their start to the engine's result. The arrays take blocking
  // writes after every read of the cycle, because the simulator does not schedule nonblocking
  // writes to their elements.
  always_ff @(posedge clk) begin
    int unsigned                  row;
    logic                         lower_found;
    logic                         upper_found;
    logic        [PRIORITY_W-1:0] lower;
    logic        [PRIORITY_W-1:0] upper;
    logic        [SLOT_COUNT-1:0] members;

    // Compare a walk write-back with the newest word of its row
    walk_check_q <= rst_n && band_ram_write && walk_pending;
    walk_newest_q <= !band_newest.exists(
        int'(band_ram_addr)
    ) || (band_newest[int'(band_ram_addr)] == band_ram_wdata);

    row = int'({band_region, band_priority});
    members = members_of(row);
    if (!rst_n) begin
      op_update_q <= 1'b0;
      op_window_q <= 1'b0;
      op_next_q   <= 1'b0;
      row_check_q <= 1'b0;
      pending_q   <= 1'b0;
    end else begin
      row_check_q <= 1'b0;
      if (band_start) begin
        if (band_op == FREE_BAND_ADD) begin
          members = members | (SLOT_COUNT'(1) << band_slot);
        end else if (band_op == FREE_BAND_REMOVE) begin
          members = members & ~(SLOT_COUNT'(1) << band_slot);
        end
        members_before_q <= members_of(row);
        members_after_q <= members;
        band_slot_q <= band_slot;
        op_row_q <= BAND_ADDR_W'(row);
        op_update_q <= (band_op == FREE_BAND_ADD) || (band_op == FREE_BAND_REMOVE);
        op_window_q <= (band_op == FREE_BAND_WINDOW);
        op_next_q <= (band_op == FREE_BAND_NEXT);
        op_pair_q <= region_cfg[band_region].acl && region_cfg[band_region].wide;

        // Find the nearest non-empty bands on each side
        lower_found = 1'b0;
        upper_found = 1'b0;
        lower = '0;
        upper = '0;
        for (int prio = 0; prio < int'(band_priority); prio++) begin
          if (members_of(int'({band_region, PRIORITY_W'(prio)})) != '0) begin
            lower_found = 1'b1;
            lower = PRIORITY_W'(prio);
          end
        end
        for (int prio = PRIORITY_COUNT - 1; prio > int'(band_priority); prio--) begin
          if (members_of(int'({band_region, PRIORITY_W'(prio)})) != '0) begin
            upper_found = 1'b1;
            upper = PRIORITY_W'(prio);
          end
        end
        lower_found_q <= lower_found;
        lower_row_q <= row_of(members_of(int'({band_region, lower})));
        upper_found_q <= upper_found;
        upper_row_q <= row_of(members_of(int'({band_region, upper})));
        next_found_q <= band_first ? upper_found : lower_found;
        next_priority_q <= band_first ? upper : lower;
        next_row_q <= band_first ? row_of(
            members_of(int'({band_region, upper}))
        ) : row_of(
            members_of(int'({band_region, lower}))
        );
      end

      // Remember a move target that waits to join the band
      if (band_start) begin
        pending_q <= 1'b0;
      end else if (band_search && (span_extra != '0)) begin
        pending_q <= 1'b1;
        pending_row_q <= op_row_q;
        pending_slot_q <= extra_slot;
      end

      // Take the row as written when the operation ends, unless a move target waits
      if (band_done && op_update_q && !band_uncorrectable && !pending_q) begin
        row_check_q   <= 1'b1;
        row_expect_q  <= row_of(members_after_q);
        row_written_q <= band_newest.exists(int'(op_row_q));
        row_newest_q  <= band_newest.exists(int'(op_row_q)) ? band_newest[int'(op_row_q)] : '0;
      end
    end

    // Update the arrays last
    if (band_ram_write) begin
      band_newest[int'(band_ram_addr)] = band_ram_wdata;
    end
    if (!rst_n) begin
      band_members.delete();
    end else begin
      if (band_start && ((band_op == FREE_BAND_ADD) || (band_op == FREE_BAND_REMOVE))) begin
        band_members[row] = members;
      end
      if (band_start && (band_op == FREE_FLUSH_BANDS)) begin
        for (int prio = 0; prio < PRIORITY_COUNT; prio++) begin
          band_members.delete(int'({band_region, PRIORITY_W'(prio)}));
        end
      end

      // An uncorrectable row leaves the band as it was
      if (band_done && op_update_q && band_uncorrectable) begin
        band_members[int'(op_row_q)] = members_before_q;
      end
    end
  end

  atc_secded_enc #(
      .DATA_W(BAND_DATA_W)
  ) u_row_enc (
      .data(row_expect_q),
      .code(row_expect_code)
  );

  // After an ADD or REMOVE the band row holds the count, the lowest and the highest member
  a_band_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_check_q |-> row_written_q && (row_newest_q == row_expect_code))
  else $error("free: band row differs from the band's members");

  // Rule slots of a band's span that are not its members, and in a wide region their heads. A
  // kept slot in the span is neither.
  logic [SLOT_COUNT-1:0] span_extra_heads;

  always_comb begin
    span_slots = span_mask(members_before_q, band_slot_q, op_pair_q);
    span_extra = rule_map & span_slots & ~member_slots(members_after_q, op_pair_q);
    span_extra_heads = op_pair_q ? heads_of(span_extra) : span_extra;
    extra_slot = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (span_extra_heads[slot]) begin
        extra_slot = SLOT_W'(slot);
      end
    end
  end

  // When the engine searches a band, its other members are rule slots, and the rule slots inside
  // its span are those members and at most one move target, which the next band operation adds
  // to the band. In a wide region the move target is a whole pair. Kept slots may lie anywhere in
  // the span.
  a_band_span_members :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_search && (band_search_row == op_row_q) |->
      ((member_slots(
      members_after_q, op_pair_q
  ) & span_slots & ~rule_map) == '0) && $onehot0(
      span_extra_heads
  ) && (span_extra == member_slots(
      span_extra_heads, op_pair_q
  )))
  else $error("free: rule slots inside a band's span are not its members");

  // The band engine searches a wide region's band by pairs, and a narrow one by slots
  a_band_search_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_search |-> band_search_pair == op_pair_q)
  else $error("free: band search of the wrong kind for its region");

  // A wide region's band holds head slots, so the clients add and remove heads only, and every
  // row that an update writes there has head slots for its bounds
  a_band_pair_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_start && ((band_op == FREE_BAND_ADD) || (band_op == FREE_BAND_REMOVE)) &&
      region_cfg[band_region].acl && region_cfg[band_region].wide |-> !band_slot[0])
  else $error("free: band of a wide region given a tail slot");

  band_row_t written_row;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      written_corrected;
  logic      written_uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */

  atc_secded_dec #(
      .DATA_W(BAND_DATA_W)
  ) u_written_dec (
      .code         (band_ram_wdata),
      .data         (written_row),
      .corrected    (written_corrected),
      .uncorrectable(written_uncorrectable)
  );

  a_band_row_heads :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_ram_write && op_update_q && op_pair_q && !walk_pending &&
      (band_ram_addr == op_row_q) && (written_row.count != '0) |->
      !written_row.first[0] && !written_row.last[0])
  else $error("free: band row of a wide region holds a tail slot");

  // A band's first and last members are rule slots, both where an update writes them and where
  // a window or a next-band search returns them
  a_band_row_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_ram_write && op_update_q && !walk_pending && (band_ram_addr == op_row_q) &&
      (written_row.count != '0) |->
      !held_map[written_row.first] && !held_map[written_row.last])
  else $error("free: band row written with a kept first or last slot");

  a_band_bounds_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_done && !band_uncorrectable && (op_window_q || op_next_q) |->
      !(band_lo_valid && held_map[band_lo]) && !(band_hi_valid && held_map[band_hi]))
  else $error("free: band bounds name a kept slot");

  a_band_search_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_search_rsp_valid && band_search_rsp_found |-> !held_map[band_search_rsp_slot])
  else $error("free: band search answered a kept slot");

  a_band_move_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_start && pending_q |-> (band_op == FREE_BAND_ADD) &&
      ({band_region, band_priority} == pending_row_q) && (band_slot == pending_slot_q))
  else $error("free: a move target in a band's span was not added to the band next");

  // WINDOW bounds are the last slot of the nearest non-empty band below and the first slot of
  // the nearest one above, or the region's end where there is none
  a_band_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_done && op_window_q && !band_uncorrectable |->
      (band_lo_valid == lower_found_q) && (!lower_found_q || (band_lo == lower_row_q.last)) &&
      (band_hi_valid == upper_found_q) && (!upper_found_q || (band_hi == upper_row_q.first)))
  else $error("free: band window differs from the nearest bands");

  // NEXT returns the nearest non-empty band in the asked direction with its bounds
  a_band_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_done && op_next_q && !band_uncorrectable |->
      (band_found == next_found_q) && (!next_found_q ||
      ((band_found_priority == next_priority_q) && (band_lo == next_row_q.first) &&
      (band_hi == next_row_q.last))))
  else $error("free: next band differs from the nearest band");

  // A write-back of the ECC walk writes the newest word of its row, so it never undoes a
  // newer write
  a_walk_newest :
  assert property (@(posedge clk) disable iff (!rst_n) walk_check_q |-> walk_newest_q)
  else $error("free: walk write-back differs from the newest word of its row");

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

  // Work out the band engine's search from the map as it stands when the search is issued
  logic              band_search_pending_q;
  logic              band_search_found_q;
  logic [SLOT_W-1:0] band_search_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_search_pending_q <= 1'b0;
      band_search_found_q <= 1'b0;
      band_search_slot_q <= '0;
    end else if (band_search) begin
      logic              found;
      logic [SLOT_W-1:0] slot_found;
      found = 1'b0;
      slot_found = '0;
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        if ((slot >= int'(band_search_lo)) && (slot <= int'(band_search_hi)) && slot_matches(
                rule_map, slot, 1'b1, op_pair_q
            ) && (!found || !band_search_first)) begin
          found = 1'b1;
          slot_found = SLOT_W'(slot);
        end
      end
      band_search_pending_q <= 1'b1;
      band_search_found_q <= found;
      band_search_slot_q <= slot_found;
    end else if (band_search_rsp_valid) begin
      band_search_pending_q <= 1'b0;
    end
  end

  // The band engine searches the map only when no other operation is in the pipeline, so the
  // map holds still until its answer
  a_band_search_alone :
  assert property (@(posedge clk) disable iff (!rst_n) band_search |-> pipe_empty)
  else $error("free: band search issued behind other map operations");

  // The band engine's search answers the nearest rule slot inside its bounds, or the nearest
  // rule pair's head in a wide region
  a_band_search_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_search_rsp_valid |-> band_search_pending_q &&
      (band_search_rsp_found == band_search_found_q) &&
      (!band_search_found_q || (band_search_rsp_slot == band_search_slot_q)))
  else $error("free: band search answer differs from the nearest rule slot");

endmodule
