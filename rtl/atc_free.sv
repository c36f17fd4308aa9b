// Free map, quarantine and band table

module atc_free
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT    = atc_pkg::SLOT_COUNT,
    parameter int RELEASE_DELAY = atc_pkg::QUARANTINE_CYCLES,
    parameter int QUEUE_DEPTH   = atc_pkg::QUARANTINE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    atc_free_if.server    plan_port,
    atc_free_if.server    shuf_port,
    atc_usage_if.free     usage,
    atc_region_if.unit    region,
    atc_init_if.free      init,
    atc_held_if.map       held,
    atc_sweep_hold_if.map sweep_hold,
    atc_walk_if.owner     walk,
    atc_fault_if.source   fault
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int MERGE_W = $clog2(STRAY_MAX + 1);

  typedef enum logic [1:0] {
    OWNER_PLAN,
    OWNER_SHUF,
    OWNER_BAND,
    OWNER_SWEEP
  } owner_e;

  typedef logic [REGION_COUNT-1:0] region_mask_t;
  typedef logic [MERGE_W-1:0] merge_count_t;

  // Selected request
  logic                                       shuf_selected;
  atc_free_op_e                               sel_op;
  logic         [       SLOT_W-1:0]           sel_lo;
  logic         [       SLOT_W-1:0]           sel_hi;
  logic                                       sel_first;
  logic                                       sel_used;
  logic         [       SLOT_W-1:0]           sel_slot;
  logic         [     REGION_W-1:0]           sel_region;
  logic         [   PRIORITY_W-1:0]           sel_priority;
  logic                                       sel_pair;
  logic                                       plan_ready;
  logic                                       shuf_ready;
  logic                                       accept;
  logic                                       band_start;
  logic                                       sweep_ready;
  logic                                       sweep_take;

  // Operation pipeline
  logic                                       s1_valid;
  atc_free_op_e                               s1_op;
  owner_e                                     s1_owner;
  logic         [       SLOT_W-1:0]           s1_lo;
  logic         [       SLOT_W-1:0]           s1_hi;
  logic                                       s1_first;
  logic                                       s1_used;
  logic         [       SLOT_W-1:0]           s1_slot;
  logic         [     REGION_W-1:0]           s1_region;
  logic                                       s1_pair;
  logic                                       s2_valid;
  atc_free_op_e                               s2_op;
  owner_e                                     s2_owner;
  logic         [       SLOT_W-1:0]           s2_slot;
  logic                                       s3_valid;
  atc_free_op_e                               s3_op;
  owner_e                                     s3_owner;
  logic         [       SLOT_W-1:0]           s3_slot;
  logic                                       s4_valid;
  atc_free_op_e                               s4_op;
  owner_e                                     s4_owner;
  logic         [       SLOT_W-1:0]           s4_slot;
  logic                                       pipe_empty;

  // Free map and counts
  logic         [   SLOT_COUNT-1:0]           used_map;
  logic         [ REGION_COUNT-1:0][SLOT_W:0] used_count;
  logic         [              1:0]           s1_pair_used;
  logic         [       SLOT_W-2:0]           s0_pair;
  logic         [              1:0]           s0_pair_used;
  logic         [              1:0]           s1_cover;
  logic         [              1:0]           map_flip;
  logic         [              1:0]           used_delta;

  // Kept slots: used, but holding no rule
  logic         [   SLOT_COUNT-1:0]           held_map;
  logic         [              1:0]           s1_pair_held;
  logic         [              1:0]           held_take;
  logic         [              1:0]           held_flip;
  logic                                       held_rd_q;
  logic                                       mark_hit;

  // Region owners of the staged pair, stray slots and the counts they add
  logic         [              1:0]           stage_hold;
  logic         [              1:0]           stage_flush;
  region_mask_t [              1:0]           stage_owner;
  merge_count_t [ REGION_COUNT-1:0]           merge_count;
  logic         [ REGION_COUNT-1:0][SLOT_W:0] count_base;
  logic         [ REGION_COUNT-1:0][     1:0] count_step;
  logic                                       count_by_owner;
  logic                                       count_down;
  logic                                       stray_full;
  logic                                       stray_overflow;
  logic                                       stray_lost;

  // Search
  logic                                       find_out_valid;
  logic                                       find_out_found;
  logic         [       SLOT_W-1:0]           find_out_slot;

  // Band table
  logic                                       band_busy;
  logic                                       sweep_done;
  logic                                       band_find_valid;
  logic         [       SLOT_W-1:0]           band_find_lo;
  logic         [       SLOT_W-1:0]           band_find_hi;
  logic                                       band_find_first;
  logic                                       band_find_pair;
  logic                                       band_done;
  logic                                       band_lo_valid;
  logic         [       SLOT_W-1:0]           band_lo;
  logic                                       band_hi_valid;
  logic         [       SLOT_W-1:0]           band_hi;
  logic                                       band_uncorrectable;
  logic                                       band_found;
  logic         [   PRIORITY_W-1:0]           band_priority;
  owner_e                                     band_owner;

  // Quarantine; the pop and count outputs, and the used bit of the staged slot, are read only by
  // the bound checker
  logic                                       queue_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       s1_slot_used;
  logic                                       queue_pop;
  logic         [       SLOT_W-1:0]           queue_pop_slot;
  logic         [QUEUE_COUNT_W-1:0]           queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Response
  logic                                       rsp_valid_q;
  owner_e                                     rsp_owner_q;
  logic                                       rsp_found_q;
  logic         [       SLOT_W-1:0]           rsp_slot_q;
  logic                                       rsp_lo_valid_q;
  logic         [       SLOT_W-1:0]           rsp_lo_q;
  logic                                       rsp_hi_valid_q;
  logic         [       SLOT_W-1:0]           rsp_hi_q;
  logic                                       rsp_uncorrectable_q;
  logic         [   PRIORITY_W-1:0]           rsp_priority_q;

  // Band rows of a wide ACL region hold head slots, so the band engine searches it by pairs
  logic                                       band_pair;

  function automatic logic is_band_op(atc_free_op_e op);
    return (op == FREE_BAND_WINDOW) || (op == FREE_BAND_ADD) || (op == FREE_BAND_REMOVE) ||
        (op == FREE_BAND_NEXT) || (op == FREE_FLUSH_BANDS);
  endfunction

  function automatic logic is_release_op(atc_free_op_e op);
    return (op == FREE_RELEASE) || (op == FREE_FLUSH_SLOT);
  endfunction

  // Only FIND, ALLOC and HOLD act on a pair; a release stays one slot
  function automatic logic is_pair_op(atc_free_op_e op);
    return (op == FREE_FIND) || (op == FREE_ALLOC) || (op == FREE_HOLD);
  endfunction

  // Decide whether an operation can be taken this cycle
  function automatic logic can_take(atc_free_op_e op, logic reset_n, logic engine_busy,
                                    logic fifo_full, logic band_ready);
    logic take;
    take = reset_n && !engine_busy;
    if (is_release_op(op) && fifo_full) begin
      take = 1'b0;
    end
    if (is_band_op(op) && !band_ready) begin
      take = 1'b0;
    end
    return take;
  endfunction

  // Serve the plan port first, since the two ports are never busy together
  assign plan_ready = can_take(plan_port.req_op, rst_n, band_busy, queue_full, sweep_done);
  assign shuf_ready = !plan_port.req_valid && can_take(
      shuf_port.req_op, rst_n, band_busy, queue_full, sweep_done
  );
  assign plan_port.req_ready = plan_ready;
  assign shuf_port.req_ready = shuf_ready;

  assign shuf_selected = !plan_port.req_valid;
  assign sel_op = shuf_selected ? shuf_port.req_op : plan_port.req_op;
  assign sel_lo = shuf_selected ? shuf_port.req_lo : plan_port.req_lo;
  assign sel_hi = shuf_selected ? shuf_port.req_hi : plan_port.req_hi;
  assign sel_first = shuf_selected ? shuf_port.req_first : plan_port.req_first;
  assign sel_used = shuf_selected ? shuf_port.req_used : plan_port.req_used;
  assign sel_slot = shuf_selected ? shuf_port.req_slot : plan_port.req_slot;
  assign sel_region = shuf_selected ? shuf_port.req_region : plan_port.req_region;
  assign sel_priority = shuf_selected ? shuf_port.req_priority : plan_port.req_priority;
  assign sel_pair = shuf_selected ? shuf_port.req_pair : plan_port.req_pair;
  assign band_pair = region.cfg[sel_region].acl && region.cfg[sel_region].wide;

  assign accept = (plan_port.req_valid && plan_ready) || (shuf_port.req_valid && shuf_ready);
  assign band_start = accept && is_band_op(sel_op);

  // Take a start-up sweep hold only while no port request waits and the band engine is idle
  assign sweep_ready = rst_n && !band_busy && !plan_port.req_valid && !shuf_port.req_valid;
  assign sweep_take = sweep_hold.valid && sweep_ready;
  assign sweep_hold.ready = sweep_ready;

  // Register the accepted map operation or the band engine's own search
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_op <= FREE_FIND;
      s1_owner <= OWNER_PLAN;
      s1_lo <= '0;
      s1_hi <= '0;
      s1_first <= 1'b0;
      s1_used <= 1'b0;
      s1_slot <= '0;
      s1_region <= '0;
      s1_pair <= 1'b0;
    end else if (accept && !is_band_op(sel_op)) begin
      s1_valid <= 1'b1;
      s1_op <= sel_op;
      s1_owner <= shuf_selected ? OWNER_SHUF : OWNER_PLAN;
      s1_lo <= sel_lo;
      s1_hi <= sel_hi;
      s1_first <= sel_first;
      s1_used <= sel_used;
      s1_slot <= sel_slot;
      s1_region <= sel_region;
      s1_pair <= sel_pair && is_pair_op(sel_op);
    end else if (sweep_take) begin
      s1_valid <= 1'b1;
      s1_op <= FREE_HOLD;
      s1_owner <= OWNER_SWEEP;
      s1_lo <= '0;
      s1_hi <= '0;
      s1_first <= 1'b0;
      s1_used <= 1'b0;
      s1_slot <= sweep_hold.slot;
      s1_region <= '0;
      s1_pair <= 1'b0;
    end else if (band_find_valid) begin
      s1_valid <= 1'b1;
      s1_op <= FREE_FIND;
      s1_owner <= OWNER_BAND;
      s1_lo <= band_find_lo;
      s1_hi <= band_find_hi;
      s1_first <= band_find_first;
      s1_used <= 1'b1;
      s1_slot <= '0;
      s1_region <= '0;
      s1_pair <= band_find_pair;
    end else begin
      s1_valid <= 1'b0;
    end
  end

  // Remember who asked for the band operation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_owner <= OWNER_PLAN;
    end else if (band_start) begin
      band_owner <= shuf_selected ? OWNER_SHUF : OWNER_PLAN;
    end
  end

  // Read the used bits of the pair that s1_slot takes next a cycle ahead, so that the map read is
  // off the path of the region counts. The pair that s1 writes in this cycle is taken as written.
  always_comb begin
    if (accept && !is_band_op(sel_op)) begin
      s0_pair = sel_slot[SLOT_W-1:1];
    end else if (sweep_take) begin
      s0_pair = sweep_hold.slot[SLOT_W-1:1];
    end else if (band_find_valid) begin
      s0_pair = '0;
    end else begin
      s0_pair = s1_slot[SLOT_W-1:1];
    end
  end

  assign s0_pair_used = {used_map[{s0_pair, 1'b1}], used_map[{s0_pair, 1'b0}]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_pair_used <= '0;
    end else if (s0_pair == s1_slot[SLOT_W-1:1]) begin
      s1_pair_used <= s1_pair_used ^ map_flip;
    end else begin
      s1_pair_used <= s0_pair_used;
    end
  end

  // Apply allocations, holds, releases and flushes; a repeated one changes nothing. Bit 0 of a
  // flip is the even slot of the aligned pair that holds s1_slot, bit 1 the odd one.
  assign s1_slot_used = s1_slot[0] ? s1_pair_used[1] : s1_pair_used[0];
  assign s1_cover = s1_pair ? 2'b11 : {s1_slot[0], !s1_slot[0]};

  always_comb begin
    map_flip = '0;
    if (s1_valid && ((s1_op == FREE_ALLOC) || (s1_op == FREE_HOLD))) begin
      map_flip = s1_cover & ~s1_pair_used;
    end else if (s1_valid && is_release_op(s1_op)) begin
      map_flip = s1_cover & s1_pair_used;
    end
  end

  assign used_delta = {1'b0, map_flip[0]} + {1'b0, map_flip[1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_map <= '0;
    end else if (map_flip != '0) begin
      used_map[{s1_slot[SLOT_W-1:1], 1'b0}] <= s1_pair_used[0] ^ map_flip[0];
      used_map[{s1_slot[SLOT_W-1:1], 1'b1}] <= s1_pair_used[1] ^ map_flip[1];
    end
  end

  // Mark the slots of a sweep HOLD, and of a HOLD outside every enabled region, as kept, and
  // clear the mark on release. An update engine HOLD inside an enabled region leaves the mark as
  // it is, because the failure that kept the slot also degrades and closes that region.
  assign s1_pair_held = {
    held_map[{s1_slot[SLOT_W-1:1], 1'b1}], held_map[{s1_slot[SLOT_W-1:1], 1'b0}]
  };
  assign held_take = (s1_owner == OWNER_SWEEP) ? 2'b11 : {
    stage_owner[1] == '0, stage_owner[0] == '0
  };

  always_comb begin
    held_flip = '0;
    if (s1_valid && (s1_op == FREE_HOLD)) begin
      held_flip = s1_cover & held_take & ~s1_pair_held;
    end else if (s1_valid && is_release_op(s1_op)) begin
      held_flip = s1_cover & s1_pair_held;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_map <= '0;
    end else if (held_flip != '0) begin
      held_map[{s1_slot[SLOT_W-1:1], 1'b0}] <= s1_pair_held[0] ^ held_flip[0];
      held_map[{s1_slot[SLOT_W-1:1], 1'b1}] <= s1_pair_held[1] ^ held_flip[1];
    end
  end

  // Answer the lookup unit's kept-slot read a cycle later, the update engine's marked slot
  // included. The mark stays out of held_map, so bands and searches of the map never see it.
  assign mark_hit = held.mark_valid && (held.rd_slot == held.mark_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_rd_q <= 1'b0;
    end else if (held.rd_valid) begin
      held_rd_q <= held_map[held.rd_slot] || mark_hit;
    end
  end

  assign held.rd_held = held_rd_q;

  // Resolve HOLD and FLUSH_SLOT to the enabled region that holds each slot, and keep the held
  // slots that no enabled region holds
  assign stage_hold   = (s1_valid && (s1_op == FREE_HOLD)) ? s1_cover : 2'b00;
  assign stage_flush  = (s1_valid && (s1_op == FREE_FLUSH_SLOT)) ? s1_cover : 2'b00;

  atc_free_stray #(
      .SLOT_COUNT(SLOT_COUNT),
      .DEPTH     (STRAY_MAX)
  ) u_stray (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (region.cfg),
      .stage_pair (s1_slot[SLOT_W-1:1]),
      .stage_hold (stage_hold),
      .stage_flush(stage_flush),
      .stage_owner(stage_owner),
      .merge_count(merge_count),
      .query_a    (plan_port.q_slot),
      .stray_a    (plan_port.q_stray),
      .query_b    (shuf_port.q_slot),
      .stray_b    (shuf_port.q_stray),
      .full       (stray_full),
      .overflow   (stray_overflow)
  );

  // Keep the lost flag until reset: a stray slot found the list full, or the start-up sweep
  // could not follow every slot that failed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_lost <= 1'b0;
    end else if (stray_overflow || sweep_hold.lost) begin
      stray_lost <= 1'b1;
    end
  end

  assign plan_port.stray_full = stray_full;
  assign shuf_port.stray_full = stray_full;

  // Count each flipped slot in its region, by the request for ALLOC and RELEASE and by the
  // registers for HOLD and FLUSH_SLOT. The stray slots merged into a region whose enable rises
  // are added first, off the path of the late flip.
  assign count_by_owner = (s1_op == FREE_HOLD) || (s1_op == FREE_FLUSH_SLOT);
  assign count_down = is_release_op(s1_op);

  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      count_base[r] = used_count[r] + (SLOT_W + 1)'(merge_count[r]);
      if (count_by_owner) begin
        count_step[r] = {1'b0, map_flip[0] && stage_owner[0][r]} +
            {1'b0, map_flip[1] && stage_owner[1][r]};
      end else begin
        count_step[r] = (s1_region == REGION_W'(r)) ? used_delta : 2'd0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_count <= '0;
    end else begin
      for (int r = 0; r < REGION_COUNT; r++) begin
        if (count_down) begin
          used_count[r] <= count_base[r] - (SLOT_W + 1)'(count_step[r]);
        end else begin
          used_count[r] <= count_base[r] + (SLOT_W + 1)'(count_step[r]);
        end
      end
    end
  end

  assign usage.used_count = used_count;
  assign usage.stray_lost = stray_lost;

  // Search the map in four stages
  atc_free_find #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_find (
      .clk          (clk),
      .rst_n        (rst_n),
      .used_map     (used_map),
      .held_map     (held_map),
      .map_flip     (map_flip),
      .held_flip    (held_flip),
      .map_flip_pair(s1_slot[SLOT_W-1:1]),
      .in_valid     (s1_valid && (s1_op == FREE_FIND)),
      .in_lo        (s1_lo),
      .in_hi        (s1_hi),
      .in_first     (s1_first),
      .in_used      (s1_used),
      .in_pair      (s1_pair),
      .out_valid    (find_out_valid),
      .out_found    (find_out_found),
      .out_slot     (find_out_slot)
  );

  // Carry every operation alongside the search so responses stay in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_op <= FREE_FIND;
      s2_owner <= OWNER_PLAN;
      s2_slot <= '0;
      s3_valid <= 1'b0;
      s3_op <= FREE_FIND;
      s3_owner <= OWNER_PLAN;
      s3_slot <= '0;
      s4_valid <= 1'b0;
      s4_op <= FREE_FIND;
      s4_owner <= OWNER_PLAN;
      s4_slot <= '0;
    end else begin
      s2_valid <= s1_valid;
      s2_op <= s1_op;
      s2_owner <= s1_owner;
      s2_slot <= s1_slot;
      s3_valid <= s2_valid;
      s3_op <= s2_op;
      s3_owner <= s2_owner;
      s3_slot <= s2_slot;
      s4_valid <= s3_valid;
      s4_op <= s3_op;
      s4_owner <= s3_owner;
      s4_slot <= s3_slot;
    end
  end

  assign pipe_empty = !s1_valid && !s2_valid && !s3_valid && !s4_valid;

  // Band table engine
  atc_free_band #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_band (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (band_start),
      .start_op          (sel_op),
      .start_region      (sel_region),
      .start_priority    (sel_priority),
      .start_slot        (sel_slot),
      .start_first       (sel_first),
      .start_pair        (band_pair),
      .busy              (band_busy),
      .sweep_done        (sweep_done),
      .find_valid        (band_find_valid),
      .find_lo           (band_find_lo),
      .find_hi           (band_find_hi),
      .find_first        (band_find_first),
      .find_pair         (band_find_pair),
      .find_rsp_valid    (rsp_valid_q && (rsp_owner_q == OWNER_BAND)),
      .find_rsp_found    (rsp_found_q),
      .find_rsp_slot     (rsp_slot_q),
      .pipe_empty        (pipe_empty),
      .done              (band_done),
      .done_lo_valid     (band_lo_valid),
      .done_lo           (band_lo),
      .done_hi_valid     (band_hi_valid),
      .done_hi           (band_hi),
      .done_uncorrectable(band_uncorrectable),
      .done_found        (band_found),
      .done_priority     (band_priority),
      .walk              (walk),
      .fault             (fault)
  );

  assign init.free_done = sweep_done;

  // Quarantine of released slots
  atc_free_quarantine #(
      .SLOT_W(SLOT_W),
      .CYCLES(RELEASE_DELAY),
      .DEPTH (QUEUE_DEPTH)
  ) u_quarantine (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (accept && is_release_op(sel_op)),
      .push_slot(sel_slot),
      .query_a  (plan_port.q_slot),
      .pair_a   (plan_port.q_pair),
      .busy_a   (plan_port.q_busy),
      .query_b  (shuf_port.q_slot),
      .pair_b   (shuf_port.q_pair),
      .busy_b   (shuf_port.q_busy),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_slot (queue_pop_slot),
      .count    (queue_count)
  );

  assign plan_port.q_full = queue_full;
  assign shuf_port.q_full = queue_full;

  // Register the response of the pipeline or of the band engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_owner_q <= OWNER_PLAN;
      rsp_found_q <= 1'b0;
      rsp_slot_q <= '0;
      rsp_lo_valid_q <= 1'b0;
      rsp_lo_q <= '0;
      rsp_hi_valid_q <= 1'b0;
      rsp_hi_q <= '0;
      rsp_uncorrectable_q <= 1'b0;
      rsp_priority_q <= '0;
    end else begin
      rsp_valid_q <= s4_valid || band_done;
      rsp_lo_valid_q <= 1'b0;
      rsp_hi_valid_q <= 1'b0;
      rsp_uncorrectable_q <= 1'b0;
      if (s4_valid) begin
        rsp_owner_q <= s4_owner;
        rsp_found_q <= (s4_op == FREE_FIND) && find_out_valid && find_out_found;
        rsp_slot_q  <= (s4_op == FREE_FIND) ? find_out_slot : s4_slot;
      end else if (band_done) begin
        rsp_owner_q <= band_owner;
        rsp_found_q <= band_found;
        rsp_priority_q <= band_priority;
        rsp_slot_q <= '0;
        rsp_lo_valid_q <= band_lo_valid;
        rsp_lo_q <= band_lo;
        rsp_hi_valid_q <= band_hi_valid;
        rsp_hi_q <= band_hi;
        rsp_uncorrectable_q <= band_uncorrectable;
      end
    end
  end

  assign plan_port.rsp_valid = rsp_valid_q && (rsp_owner_q == OWNER_PLAN);
  assign plan_port.rsp_found = rsp_found_q;
  assign plan_port.rsp_slot = rsp_slot_q;
  assign plan_port.rsp_lo_valid = rsp_lo_valid_q;
  assign plan_port.rsp_lo = rsp_lo_q;
  assign plan_port.rsp_hi_valid = rsp_hi_valid_q;
  assign plan_port.rsp_hi = rsp_hi_q;
  assign plan_port.rsp_uncorrectable = rsp_uncorrectable_q;
  assign plan_port.rsp_priority = rsp_priority_q;

  assign shuf_port.rsp_valid = rsp_valid_q && (rsp_owner_q == OWNER_SHUF);
  assign shuf_port.rsp_found = rsp_found_q;
  assign shuf_port.rsp_slot = rsp_slot_q;
  assign shuf_port.rsp_lo_valid = rsp_lo_valid_q;
  assign shuf_port.rsp_lo = rsp_lo_q;
  assign shuf_port.rsp_hi_valid = rsp_hi_valid_q;
  assign shuf_port.rsp_hi = rsp_hi_q;
  assign shuf_port.rsp_uncorrectable = rsp_uncorrectable_q;
  assign shuf_port.rsp_priority = rsp_priority_q;

endmodule
