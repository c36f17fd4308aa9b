// Free map formal harness

module atc_free_formal
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT    = 16,
    parameter  int RELEASE_DELAY = atc_pkg::QUARANTINE_CYCLES,
    parameter  int QUEUE_DEPTH   = atc_pkg::QUARANTINE_DEPTH,
    parameter  int FLIP_MAX      = 1,
    localparam int SLOT_W        = $clog2(SLOT_COUNT),
    localparam int BAND_DATA_W   = 3 * SLOT_W + 1,
    localparam int BAND_CODE_W   = BAND_DATA_W + atc_pkg::atc_secded_check_w(BAND_DATA_W) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                          plan_req_valid,
    input atc_free_op_e                  plan_req_op,
    input logic         [    SLOT_W-1:0] plan_req_lo,
    input logic         [    SLOT_W-1:0] plan_req_hi,
    input logic                          plan_req_first,
    input logic                          plan_req_used,
    input logic         [    SLOT_W-1:0] plan_req_slot,
    input logic         [  REGION_W-1:0] plan_req_region,
    input logic         [PRIORITY_W-1:0] plan_req_priority,
    input logic                          plan_req_pair,
    input logic         [    SLOT_W-1:0] plan_q_slot,
    input logic                          plan_q_pair,

    input logic                          shuf_req_valid,
    input atc_free_op_e                  shuf_req_op,
    input logic         [    SLOT_W-1:0] shuf_req_lo,
    input logic         [    SLOT_W-1:0] shuf_req_hi,
    input logic                          shuf_req_first,
    input logic                          shuf_req_used,
    input logic         [    SLOT_W-1:0] shuf_req_slot,
    input logic         [  REGION_W-1:0] shuf_req_region,
    input logic         [PRIORITY_W-1:0] shuf_req_priority,
    input logic                          shuf_req_pair,
    input logic         [    SLOT_W-1:0] shuf_q_slot,
    input logic                          shuf_q_pair,

    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg,
    input logic                               walk_req_valid,
    input atc_walk_ram_e                      walk_req_ram,
    input logic            [  WALK_ROW_W-1:0] walk_req_row,
    input logic                               fault_rec_ready,
    input logic            [ BAND_CODE_W-1:0] band_flip,

    input logic              held_rd_valid,
    input logic [SLOT_W-1:0] held_rd_slot,
    input logic              held_mark_valid,
    input logic [SLOT_W-1:0] held_mark_slot,
    input logic              sweep_hold_valid,
    input logic [SLOT_W-1:0] sweep_hold_slot,
    input logic              sweep_hold_lost
);

  localparam int AGE_W = $clog2(RELEASE_DELAY + 2);
  localparam logic [AGE_W-1:0] AGE_QUIET = AGE_W'(RELEASE_DELAY + 1);
  localparam int HELD_W = $clog2(RELEASE_DELAY + 1) + 1;
  localparam int RSP_DELAY = 5;

  atc_free_if #(.SLOT_COUNT(SLOT_COUNT)) plan_port ();
  atc_free_if #(.SLOT_COUNT(SLOT_COUNT)) shuf_port ();
  atc_usage_if #(.SLOT_COUNT(SLOT_COUNT)) usage ();
  atc_region_if region ();
  atc_init_if init ();
  atc_walk_if walk ();
  atc_fault_if fault ();
  atc_held_if #(.SLOT_COUNT(SLOT_COUNT)) held_port ();
  atc_sweep_hold_if #(.SLOT_COUNT(SLOT_COUNT)) sweep_hold ();

  // Drive the ports from free inputs
  assign plan_port.req_valid = plan_req_valid;
  assign plan_port.req_op = plan_req_op;
  assign plan_port.req_lo = plan_req_lo;
  assign plan_port.req_hi = plan_req_hi;
  assign plan_port.req_first = plan_req_first;
  assign plan_port.req_used = plan_req_used;
  assign plan_port.req_slot = plan_req_slot;
  assign plan_port.req_region = plan_req_region;
  assign plan_port.req_priority = plan_req_priority;
  assign plan_port.req_pair = plan_req_pair;
  assign plan_port.q_slot = plan_q_slot;
  assign plan_port.q_pair = plan_q_pair;

  assign shuf_port.req_valid = shuf_req_valid;
  assign shuf_port.req_op = shuf_req_op;
  assign shuf_port.req_lo = shuf_req_lo;
  assign shuf_port.req_hi = shuf_req_hi;
  assign shuf_port.req_first = shuf_req_first;
  assign shuf_port.req_used = shuf_req_used;
  assign shuf_port.req_slot = shuf_req_slot;
  assign shuf_port.req_region = shuf_req_region;
  assign shuf_port.req_priority = shuf_req_priority;
  assign shuf_port.req_pair = shuf_req_pair;
  assign shuf_port.q_slot = shuf_q_slot;
  assign shuf_port.q_pair = shuf_q_pair;

  assign held_port.rd_valid = held_rd_valid;
  assign held_port.rd_slot = held_rd_slot;
  assign held_port.mark_valid = held_mark_valid;
  assign held_port.mark_slot = held_mark_slot;
  assign sweep_hold.valid = sweep_hold_valid;
  assign sweep_hold.slot = sweep_hold_slot;
  assign sweep_hold.lost = sweep_hold_lost;

  // Drive the region, walk and fault ports
  atc_formal_ctrl u_ctrl (
      .region_cfg     (region_cfg),
      .walk_req_valid (walk_req_valid),
      .walk_req_ram   (walk_req_ram),
      .walk_req_row   (walk_req_row),
      .fault_rec_ready(fault_rec_ready),
      .region         (region.csr),
      .walk           (walk.walker),
      .fault          (fault.sink)
  );

  atc_free #(
      .SLOT_COUNT   (SLOT_COUNT),
      .RELEASE_DELAY(RELEASE_DELAY),
      .QUEUE_DEPTH  (QUEUE_DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .plan_port (plan_port.server),
      .shuf_port (shuf_port.server),
      .usage     (usage.free),
      .region    (region.unit),
      .init      (init.free),
      .walk      (walk.owner),
      .fault     (fault.source),
      .held      (held_port.map),
      .sweep_hold(sweep_hold.map)
  );

  // Start from reset
  logic first_cycle;

  atc_formal_start u_start (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle(first_cycle)
  );

  // Pick one slot to watch, constant over the run
  logic [SLOT_W-1:0] watch;

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  // Decode the accepted operation
  logic                          plan_accept;
  logic                          shuf_accept;
  logic                          sweep_accept;
  logic                          accept;
  atc_free_op_e                  accept_op;
  logic         [    SLOT_W-1:0] accept_slot;
  logic         [  REGION_W-1:0] accept_region;
  logic                          release_accept;
  logic                          map_op;
  logic         [PRIORITY_W-1:0] accept_priority;
  logic                          accept_first;
  logic                          accept_pair;

  assign plan_accept = plan_req_valid && plan_port.req_ready;
  assign shuf_accept = shuf_req_valid && shuf_port.req_ready;
  assign sweep_accept = sweep_hold_valid && sweep_hold.ready;
  assign accept = plan_accept || shuf_accept || sweep_accept;
  assign accept_op = plan_accept ? plan_req_op : (shuf_accept ? shuf_req_op : FREE_HOLD);
  assign accept_slot = plan_accept ? plan_req_slot :
      (shuf_accept ? shuf_req_slot : sweep_hold_slot);
  assign accept_region = plan_accept ? plan_req_region : shuf_req_region;
  assign release_accept = accept && ((accept_op == FREE_RELEASE) || (accept_op == FREE_FLUSH_SLOT));
  assign accept_priority = plan_accept ? plan_req_priority : shuf_req_priority;
  assign accept_first = plan_accept ? plan_req_first : shuf_req_first;
  assign accept_pair = plan_accept ? plan_req_pair : (shuf_accept && shuf_req_pair);
  assign map_op = (accept_op == FREE_FIND) || (accept_op == FREE_ALLOC) ||
      (accept_op == FREE_HOLD) || release_accept;

  // Count cycles since the last release of the watched slot and of the other slot of its pair,
  // saturating once each is due
  logic [ AGE_W-1:0] age_q;
  logic [ AGE_W-1:0] partner_age_q;
  logic [SLOT_W-1:0] partner;

  assign partner = watch ^ SLOT_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= AGE_QUIET;
      partner_age_q <= AGE_QUIET;
    end else begin
      if (release_accept && (accept_slot == watch)) begin
        age_q <= AGE_W'(1);
      end else if (age_q != AGE_QUIET) begin
        age_q <= age_q + 1'b1;
      end
      if (release_accept && (accept_slot == partner)) begin
        partner_age_q <= AGE_W'(1);
      end else if (partner_age_q != AGE_QUIET) begin
        partner_age_q <= partner_age_q + 1'b1;
      end
    end
  end

  // Count the releases held now, each for RELEASE_DELAY cycles
  logic [RELEASE_DELAY-1:0] release_history_q;
  logic [       HELD_W-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_history_q <= '0;
    end else begin
      release_history_q <= {release_history_q[RELEASE_DELAY-2:0], release_accept};
    end
  end

  always_comb begin
    held = '0;
    for (int k = 0; k < RELEASE_DELAY; k++) begin
      held = held + HELD_W'(release_history_q[k]);
    end
  end

  // Rebuild the quarantine queue from the release history, oldest release at the read pointer
  localparam int PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int REMAIN_W = (RELEASE_DELAY > 1) ? $clog2(RELEASE_DELAY) : 1;

  logic [RELEASE_DELAY-1:0][  SLOT_W-1:0] slot_history_q;
  logic [  QUEUE_DEPTH-1:0]               expect_valid;
  logic [  QUEUE_DEPTH-1:0][  SLOT_W-1:0] expect_slot;
  logic [  QUEUE_DEPTH-1:0][REMAIN_W-1:0] expect_remaining;
  logic [        PTR_W-1:0]               expect_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_history_q <= '0;
    end else begin
      slot_history_q <= {slot_history_q[RELEASE_DELAY-2:0], accept_slot};
    end
  end

  always_comb begin
    int position;
    position = 32'(u_dut.u_quarantine.read_ptr);
    expect_valid = '0;
    expect_slot = '0;
    expect_remaining = '0;
    for (int k = RELEASE_DELAY - 1; k >= 0; k--) begin
      if (release_history_q[k]) begin
        expect_valid[position] = 1'b1;
        expect_slot[position] = slot_history_q[k];
        expect_remaining[position] = REMAIN_W'(RELEASE_DELAY - 1 - k);
        position = (position == QUEUE_DEPTH - 1) ? 0 : position + 1;
      end
    end
    expect_write = PTR_W'(position);
  end

  // Enabled region that holds a slot, with the region's end worked out here
  function automatic logic owned_by(atc_region_cfg_t cfg, logic [SLOT_W-1:0] slot);
    return cfg.enable && (14'(slot) >= 14'(cfg.base)) &&
        (14'(slot) < 14'(cfg.base) + 14'(cfg.size));
  endfunction

  // Regions whose enable rises in this cycle
  logic [REGION_COUNT-1:0] enable_q;
  logic [REGION_COUNT-1:0] rise;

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
      rise[r] = region_cfg[r].enable && !enable_q[r];
    end
  end

  // Track used slots, the region that counts each and the stray list one cycle behind the
  // request, as the map does. ALLOC counts in the request's region, HOLD in the enabled region
  // that holds the slot. A held slot that no enabled region holds is listed as a stray slot, in
  // the lowest free entry (the odd slot of a pair in the next one), until a region is enabled
  // over it. The model keeps a list of entries like the map's, so that every sum over the list
  // runs over the same entries as the map's own.
  logic                                        stage_valid_q;
  atc_free_op_e                                stage_op_q;
  logic                                        stage_sweep_q;
  logic                                        stage_pair_q;
  logic         [    SLOT_W-1:0]               stage_slot_q;
  logic         [  REGION_W-1:0]               stage_region_q;
  logic         [           1:0]               stage_cover;
  logic         [SLOT_COUNT-1:0]               model_used_q;
  logic         [SLOT_COUNT-1:0][REGION_W-1:0] model_owner_q;
  logic         [ STRAY_MAX-1:0]               stray_valid_q;
  logic         [ STRAY_MAX-1:0][  SLOT_W-1:0] stray_slot_q;
  logic         [           1:0]               stage_owned;
  logic         [           1:0][REGION_W-1:0] stage_owner;
  logic         [           1:0]               stage_listed;
  logic         [           1:0]               stage_new_stray;
  logic         [ STRAY_MAX-1:0]               stray_merge;
  logic         [ STRAY_MAX-1:0][REGION_W-1:0] stray_merge_owner;
  logic         [ STRAY_MAX-1:0]               stray_drop;
  logic         [ STRAY_MAX-1:0]               stray_first;
  logic         [ STRAY_MAX-1:0]               stray_second;
  logic         [           3:0]               stray_room;
  logic         [           1:0]               stage_placed;
  logic         [SLOT_COUNT-1:0]               model_held_q;
  logic         [SLOT_COUNT-1:0]               model_lost_q;
  logic                                        model_stray_lost_q;
  logic         [SLOT_COUNT-1:0]               model_rule;

  assign stage_cover = stage_pair_q ? 2'b11 : {stage_slot_q[0], !stage_slot_q[0]};

  function automatic logic listed(logic [STRAY_MAX-1:0] valid,
                                  logic [STRAY_MAX-1:0][SLOT_W-1:0] slots, logic [SLOT_W-1:0] slot);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < STRAY_MAX; entry++) begin
      found |= valid[entry] && (slots[entry] == slot);
    end
    return found;
  endfunction

  // Resolve each staged slot to its region and to the list, and each listed slot to a region
  // enabled over it
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      stage_owned[half] = 1'b0;
      stage_owner[half] = '0;
      for (int r = 0; r < REGION_COUNT; r++) begin
        if (owned_by(region_cfg[r], {stage_slot_q[SLOT_W-1:1], half[0]})) begin
          stage_owned[half] = 1'b1;
          stage_owner[half] = REGION_W'(r);
        end
      end
      stage_listed[half] = listed(stray_valid_q, stray_slot_q, {stage_slot_q[SLOT_W-1:1], half[0]});
      stage_new_stray[half] = stage_valid_q && (stage_op_q == FREE_HOLD) && stage_cover[half] &&
          !stage_owned[half] && !stage_listed[half];
    end
    stray_room = '0;
    for (int entry = 0; entry < STRAY_MAX; entry++) begin
      stray_merge[entry] = 1'b0;
      stray_merge_owner[entry] = '0;
      for (int r = 0; r < REGION_COUNT; r++) begin
        if (stray_valid_q[entry] && rise[r] && owned_by(region_cfg[r], stray_slot_q[entry])) begin
          stray_merge[entry] = 1'b1;
          stray_merge_owner[entry] = REGION_W'(r);
        end
      end
      stray_drop[entry] = stray_valid_q[entry] && stage_valid_q &&
          (stage_op_q == FREE_FLUSH_SLOT) && !stage_owned[stage_slot_q[0]] &&
          (stray_slot_q[entry] == stage_slot_q);
      stray_room = stray_room + 4'(!stray_valid_q[entry]);
    end
    stray_first  = '0;
    stray_second = '0;
    for (int entry = STRAY_MAX - 1; entry >= 0; entry--) begin
      if (!stray_valid_q[entry]) begin
        stray_second = stray_first;
        stray_first = '0;
        stray_first[entry] = 1'b1;
      end
    end
    stage_placed[0] = (stray_first != '0);
    stage_placed[1] = stage_new_stray[0] ? (stray_second != '0) : (stray_first != '0);
  end

  // Rule slots are used and not kept
  assign model_rule = model_used_q & ~model_held_q;

  // Slots of the staged operation, and of a staged HOLD
  logic [SLOT_COUNT-1:0] stage_slots;
  logic [SLOT_COUNT-1:0] stage_hold_slots;

  always_comb begin
    stage_slots = '0;
    for (int half = 0; half < 2; half++) begin
      if (stage_valid_q && stage_cover[half]) begin
        stage_slots[{stage_slot_q[SLOT_W-1:1], half[0]}] = 1'b1;
      end
    end
  end

  assign stage_hold_slots = (stage_op_q == FREE_HOLD) ? stage_slots : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_op_q <= FREE_FIND;
      stage_sweep_q <= 1'b0;
      stage_pair_q <= 1'b0;
      stage_slot_q <= '0;
      stage_region_q <= '0;
      model_used_q <= '0;
      model_owner_q <= '0;
      stray_valid_q <= '0;
      stray_slot_q <= '0;
      model_held_q <= '0;
      model_lost_q <= '0;
      model_stray_lost_q <= 1'b0;
    end else begin
      stage_valid_q <= accept && map_op;
      stage_op_q <= accept_op;
      stage_sweep_q <= sweep_accept && !plan_accept && !shuf_accept;
      stage_pair_q <= accept_pair && ((accept_op == FREE_FIND) || (accept_op == FREE_ALLOC) ||
          (accept_op == FREE_HOLD));
      stage_slot_q <= accept_slot;
      stage_region_q <= accept_region;

      // Count a listed slot in the region enabled over it, and drop a flushed one
      for (int entry = 0; entry < STRAY_MAX; entry++) begin
        if (stray_merge[entry]) begin
          stray_valid_q[entry] <= 1'b0;
          model_owner_q[stray_slot_q[entry]] <= stray_merge_owner[entry];
        end
        if (stray_drop[entry]) begin
          stray_valid_q[entry] <= 1'b0;
        end
      end

      // List each new stray slot of a HOLD
      for (int entry = 0; entry < STRAY_MAX; entry++) begin
        if (stage_new_stray[0] && stray_first[entry]) begin
          stray_valid_q[entry] <= 1'b1;
          stray_slot_q[entry]  <= {stage_slot_q[SLOT_W-1:1], 1'b0};
        end
        if (stage_new_stray[1] &&
            (stage_new_stray[0] ? stray_second[entry] : stray_first[entry])) begin
          stray_valid_q[entry] <= 1'b1;
          stray_slot_q[entry]  <= {stage_slot_q[SLOT_W-1:1], 1'b1};
        end
      end

      // Mark a free slot, or each free slot of the aligned pair for a pair ALLOC or HOLD
      for (int half = 0; half < 2; half++) begin
        if (stage_valid_q && (stage_op_q == FREE_ALLOC) && stage_cover[half] &&
            !model_used_q[{stage_slot_q[SLOT_W-1:1], half[0]}]) begin
          model_used_q[{stage_slot_q[SLOT_W-1:1], half[0]}]  <= 1'b1;
          model_owner_q[{stage_slot_q[SLOT_W-1:1], half[0]}] <= stage_region_q;
        end
        if (stage_valid_q && (stage_op_q == FREE_HOLD) && stage_cover[half]) begin
          model_used_q[{stage_slot_q[SLOT_W-1:1], half[0]}] <= 1'b1;
          if (stage_owned[half] && !model_used_q[{stage_slot_q[SLOT_W-1:1], half[0]}]) begin
            model_owner_q[{stage_slot_q[SLOT_W-1:1], half[0]}] <= stage_owner[half];
          end
        end
      end
      if (stage_valid_q && ((stage_op_q == FREE_RELEASE) || (stage_op_q == FREE_FLUSH_SLOT))) begin
        model_used_q[stage_slot_q] <= 1'b0;
      end

      // Keep each slot of a sweep HOLD, and of a HOLD outside every enabled region, until its
      // release. A HOLD inside an enabled region leaves the kept bit as it is. A new stray slot
      // that finds no free entry is counted nowhere and sets the sticky flag.
      for (int half = 0; half < 2; half++) begin
        if (stage_valid_q && (stage_op_q == FREE_HOLD) && stage_cover[half] &&
            (stage_sweep_q || !stage_owned[half])) begin
          model_held_q[{stage_slot_q[SLOT_W-1:1], half[0]}] <= 1'b1;
        end
        if (stage_valid_q && (stage_op_q == FREE_HOLD) && stage_cover[half]) begin
          if (stage_new_stray[half]) begin
            model_lost_q[{stage_slot_q[SLOT_W-1:1], half[0]}] <= !stage_placed[half];
          end
        end
        if (stage_new_stray[half] && !stage_placed[half]) begin
          model_stray_lost_q <= 1'b1;
        end
      end
      if (sweep_hold_lost) begin
        model_stray_lost_q <= 1'b1;
      end
      if (stage_valid_q && ((stage_op_q == FREE_RELEASE) || (stage_op_q == FREE_FLUSH_SLOT))) begin
        model_held_q[stage_slot_q] <= 1'b0;
        model_lost_q[stage_slot_q] <= 1'b0;
      end
    end
  end

  // Clients send defined ops and release a used slot only in the region that allocated it
  always_comb begin
    if (plan_req_valid) begin
      assume (plan_req_op <= FREE_HOLD);
    end
    if (shuf_req_valid) begin
      assume (shuf_req_op <= FREE_HOLD);
    end
  end

  // The start-up sweep holds its offer, with the same slot, until the map takes it
  logic              sweep_wait_q;
  logic [SLOT_W-1:0] sweep_slot_q;

  always_ff @(posedge clk) begin
    sweep_wait_q <= rst_n && sweep_hold_valid && !sweep_hold.ready;
    sweep_slot_q <= sweep_hold_slot;
  end

  always_comb begin
    if (rst_n && sweep_wait_q) begin
      assume (sweep_hold_valid && (sweep_hold_slot == sweep_slot_q));
    end
  end

  always_comb begin
    if (rst_n && stage_valid_q && (stage_op_q == FREE_RELEASE) && model_used_q[stage_slot_q] &&
        !model_lost_q[stage_slot_q]) begin
      assume (!stage_listed[stage_slot_q[0]] && (stage_region_q == model_owner_q[stage_slot_q]));
    end
  end

  // The register file keeps an enabled region's range from the cycle before. Every run takes
  // this, since whether a HOLD marks its slot kept depends on the regions enabled over it.
  atc_region_cfg_t [REGION_COUNT-1:0] cfg_q;

  always_ff @(posedge clk) begin
    cfg_q <= region_cfg;
  end

  always_comb begin
    if (!first_cycle) begin
      for (int r = 0; r < REGION_COUNT; r++) begin
        if (region_cfg[r].enable) begin
          assume ((region_cfg[r].base == cfg_q[r].base) && (region_cfg[r].size == cfg_q[r].size));
        end
      end
    end
  end

`ifdef PROVE_COUNT
  // The register file enables only regions that do not overlap. A region is not disabled while
  // it counts used slots, so a slot that counts in a region is inside it when it is flushed or
  // held again. A slot held outside every region with the stray list full counts nowhere, and it
  // may be flushed or held again anywhere.
  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      for (int other = r + 1; other < REGION_COUNT; other++) begin
        if (region_cfg[r].enable && region_cfg[other].enable) begin
          assume ((14'(region_cfg[r].base) >= 14'(region_cfg[other].base) +
                   14'(region_cfg[other].size)) ||
                  (14'(region_cfg[other].base) >= 14'(region_cfg[r].base) +
                   14'(region_cfg[r].size)));
        end
      end
    end
    if (rst_n && stage_valid_q && (stage_op_q == FREE_FLUSH_SLOT) &&
        model_used_q[stage_slot_q] && !model_lost_q[stage_slot_q] &&
        !stage_listed[stage_slot_q[0]]) begin
      assume (stage_owned[stage_slot_q[0]] &&
              (stage_owner[stage_slot_q[0]] == model_owner_q[stage_slot_q]));
    end
    if (rst_n && stage_valid_q && (stage_op_q == FREE_HOLD)) begin
      for (int half = 0; half < 2; half++) begin
        if (stage_cover[half] && model_used_q[{stage_slot_q[SLOT_W-1:1], half[0]}] &&
            !model_lost_q[{stage_slot_q[SLOT_W-1:1], half[0]}] && !stage_listed[half]) begin
          assume (stage_owned[half] &&
                  (stage_owner[half] == model_owner_q[{stage_slot_q[SLOT_W-1:1], half[0]}]));
        end
      end
    end
  end

`endif

  // Pick one region to count, constant over the run
  logic [REGION_W-1:0] watch_region;

  always_ff @(posedge clk) begin
    watch_region <= watch_region;
  end

  // Count the watched region's used slots by the rules, one cycle behind the request as the map
  // does, with the listed slots that join the region when its enable rises. The count is kept
  // by its changes, because a sum over the slots against the map's sum over its list entries is
  // a count of one set over two index sets, and a run in that form was stopped undecided after
  // 14 minutes.
  logic [SLOT_W:0] model_count_q;
  logic [SLOT_W:0] merge_watch;
  logic [SLOT_W:0] stage_add;
  logic [SLOT_W:0] stage_sub;

  always_comb begin
    logic [SLOT_W-1:0] slot;
    merge_watch = '0;
    for (int entry = 0; entry < STRAY_MAX; entry++) begin
      if (stray_merge[entry] && (stray_merge_owner[entry] == watch_region)) begin
        merge_watch = merge_watch + 1'b1;
      end
    end
    stage_add = '0;
    stage_sub = '0;
    for (int half = 0; half < 2; half++) begin
      slot = {stage_slot_q[SLOT_W-1:1], half[0]};
      if (stage_valid_q && stage_cover[half]) begin
        if ((stage_op_q == FREE_ALLOC) && !model_used_q[slot] &&
            (stage_region_q == watch_region)) begin
          stage_add = stage_add + 1'b1;
        end
        if ((stage_op_q == FREE_HOLD) && !model_used_q[slot] && stage_owned[half] &&
            (stage_owner[half] == watch_region)) begin
          stage_add = stage_add + 1'b1;
        end
        if ((stage_op_q == FREE_RELEASE) && model_used_q[slot] &&
            (stage_region_q == watch_region)) begin
          stage_sub = stage_sub + 1'b1;
        end
        if ((stage_op_q == FREE_FLUSH_SLOT) && model_used_q[slot] && stage_owned[half] &&
            (stage_owner[half] == watch_region)) begin
          stage_sub = stage_sub + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + merge_watch + stage_add - stage_sub;
    end
  end

  // Keep a pair ALLOC of a free pair, and the count of the watched region before it
  logic              pair_alloc_q;
  logic [SLOT_W-1:0] pair_alloc_head_q;
  logic              pair_alloc_watch_q;
  logic [  SLOT_W:0] count_before_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_alloc_q <= 1'b0;
    end else begin
      pair_alloc_q <= stage_valid_q && (stage_op_q == FREE_ALLOC) && stage_pair_q &&
          !model_used_q[{stage_slot_q[SLOT_W-1:1], 1'b0}] &&
          !model_used_q[{stage_slot_q[SLOT_W-1:1], 1'b1}];
    end
    pair_alloc_head_q <= {stage_slot_q[SLOT_W-1:1], 1'b0};
    pair_alloc_watch_q <= (stage_region_q == watch_region);
    count_before_q <= usage.used_count[watch_region] + merge_watch;
  end

  // Keep the kept bit of the slot read on the kept-slot port, and the lost flag, a cycle back
  logic held_read_q;
  logic held_read_expect_q;
  logic stray_lost_before_q;

  always_ff @(posedge clk) begin
    held_read_q <= rst_n && held_rd_valid;
    held_read_expect_q <= model_held_q[held_rd_slot] ||
        (held_mark_valid && (held_mark_slot == held_rd_slot));
    stray_lost_before_q <= rst_n && usage.stray_lost;
  end

  // The cut band engine may finish in any cycle
  logic band_done_q;

  always_ff @(posedge clk) begin
    band_done_q <= rst_n && u_dut.band_done;
  end

  // Keep the kept slots that an ALLOC named, a cycle back
  logic [SLOT_COUNT-1:0] alloc_held_q;

  always_ff @(posedge clk) begin
    alloc_held_q <= (rst_n && (stage_op_q == FREE_ALLOC)) ? (stage_slots & model_held_q) : '0;
  end

  // Remember which port expects a response to each map operation
  logic [RSP_DELAY-1:0] plan_due_q;
  logic [RSP_DELAY-1:0] shuf_due_q;
  logic [RSP_DELAY-1:0][SLOT_W-1:0] slot_due_q;
  logic [RSP_DELAY-1:0] echo_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_due_q <= '0;
      shuf_due_q <= '0;
      slot_due_q <= '0;
      echo_due_q <= '0;
    end else begin
      plan_due_q <= {plan_due_q[RSP_DELAY-2:0], plan_accept && map_op};
      shuf_due_q <= {shuf_due_q[RSP_DELAY-2:0], shuf_accept && map_op};
      slot_due_q <= {slot_due_q[RSP_DELAY-2:0], accept_slot};
      echo_due_q <= {echo_due_q[RSP_DELAY-2:0], accept && map_op && (accept_op != FREE_FIND)};
    end
  end

  // Work out each FIND from the model map as the search sees it, one cycle after it was taken
  localparam int FIND_DELAY = RSP_DELAY - 1;

  logic                              find_stage_q;
  logic [    SLOT_W-1:0]             find_lo_q;
  logic [    SLOT_W-1:0]             find_hi_q;
  logic                              find_first_q;
  logic                              find_used_q;
  logic                              find_pair_q;
  logic                              find_expect_found;
  logic [    SLOT_W-1:0]             find_expect_slot;
  logic [FIND_DELAY-1:0]             find_due_q;
  logic [FIND_DELAY-1:0]             found_due_q;
  logic [FIND_DELAY-1:0][SLOT_W-1:0] slot_found_due_q;

  // The band engine's own search enters the pipeline when no port operation does
  logic                              band_find_enter;
  logic [ RSP_DELAY-1:0]             band_find_due_q;

  assign band_find_enter = u_dut.band_find_valid && !(accept && map_op);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      find_stage_q <= 1'b0;
      find_due_q <= '0;
      band_find_due_q <= '0;
    end else begin
      find_stage_q <= (accept && (accept_op == FREE_FIND)) || band_find_enter;
      find_due_q <= {find_due_q[FIND_DELAY-2:0], find_stage_q};
      band_find_due_q <= {band_find_due_q[RSP_DELAY-2:0], band_find_enter};
    end
    if (band_find_enter) begin
      find_lo_q <= u_dut.band_find_lo;
      find_hi_q <= u_dut.band_find_hi;
      find_first_q <= u_dut.band_find_first;
      find_used_q <= 1'b1;
      find_pair_q <= u_dut.band_find_pair;
    end else begin
      find_lo_q <= plan_accept ? plan_req_lo : shuf_req_lo;
      find_hi_q <= plan_accept ? plan_req_hi : shuf_req_hi;
      find_first_q <= plan_accept ? plan_req_first : shuf_req_first;
      find_used_q <= plan_accept ? plan_req_used : shuf_req_used;
      find_pair_q <= accept_pair;
    end
    found_due_q <= {found_due_q[FIND_DELAY-2:0], find_expect_found};
    slot_found_due_q <= {slot_found_due_q[FIND_DELAY-2:0], find_expect_slot};
  end

  // Mark the slots inside the bounds that match, for a pair search the heads inside the bounds
  // whose two slots both match, and scan them for the nearest from the low end or the high end.
  // A search for used slots matches rule slots only, and one for free slots every slot not used.
  logic [SLOT_COUNT-1:0]                 find_match;
  logic [SLOT_COUNT-1:0]                 find_map;
  logic [FIND_DELAY-1:0][SLOT_COUNT-1:0] match_due_q;
  logic [FIND_DELAY-1:0][SLOT_COUNT-1:0] held_due_q;
  logic [FIND_DELAY-1:0]                 pair_due_q;
  logic [FIND_DELAY-1:0][    SLOT_W-1:0] lo_due_q;
  logic [FIND_DELAY-1:0][    SLOT_W-1:0] hi_due_q;

  assign find_map = find_used_q ? model_rule : ~model_used_q;

  always_comb begin
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (find_pair_q) begin
        find_match[slot] = ((slot % 2) == 0) && find_map[slot] && find_map[slot|1];
      end else begin
        find_match[slot] = find_map[slot];
      end
      find_match[slot] = find_match[slot] && (slot >= 32'(find_lo_q)) && (slot <= 32'(find_hi_q));
    end
  end

  always_comb begin
    find_expect_found = 1'b0;
    find_expect_slot  = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (find_match[slot] && (!find_expect_found || !find_first_q)) begin
        find_expect_found = 1'b1;
        find_expect_slot  = SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    match_due_q <= {match_due_q[FIND_DELAY-2:0], find_match};
    held_due_q  <= {held_due_q[FIND_DELAY-2:0], model_held_q};
    pair_due_q  <= {pair_due_q[FIND_DELAY-2:0], find_pair_q};
    lo_due_q    <= {lo_due_q[FIND_DELAY-2:0], find_lo_q};
    hi_due_q    <= {hi_due_q[FIND_DELAY-2:0], find_hi_q};
  end

  // The FIND answer as the asking port sees it
  logic              find_rsp_found;
  logic [SLOT_W-1:0] find_rsp_slot;

  assign find_rsp_found = plan_due_q[RSP_DELAY-1] ? plan_port.rsp_found : shuf_port.rsp_found;
  assign find_rsp_slot  = plan_due_q[RSP_DELAY-1] ? plan_port.rsp_slot : shuf_port.rsp_slot;

`ifdef BAND_RAM
  localparam int BAND_ADDR_W = REGION_W + PRIORITY_W;

  // Codes of the band engine's states, which the proof tool cannot name across the hierarchy
  localparam logic [4:0] STATE_SWEEP = 5'd0;
  localparam logic [4:0] STATE_IDLE = 5'd1;
  localparam logic [4:0] STATE_NEIGHBORS = 5'd2;
  localparam logic [4:0] STATE_READ_LO = 5'd3;
  localparam logic [4:0] STATE_LO_DATA = 5'd4;
  localparam logic [4:0] STATE_HI_DATA = 5'd5;
  localparam logic [4:0] STATE_READ = 5'd6;
  localparam logic [4:0] STATE_DATA = 5'd7;
  localparam logic [4:0] STATE_MODIFY = 5'd8;
  localparam logic [4:0] STATE_FIND = 5'd9;
  localparam logic [4:0] STATE_FIND_WAIT = 5'd10;
  localparam logic [4:0] STATE_WRITE = 5'd11;
  localparam logic [4:0] STATE_NEXT_READ = 5'd12;
  localparam logic [4:0] STATE_NEXT_DATA = 5'd13;
  localparam logic [4:0] STATE_FLUSH = 5'd14;
  localparam logic [4:0] STATE_WALK_READ = 5'd15;
  localparam logic [4:0] STATE_WALK_DATA = 5'd16;
  localparam logic [4:0] STATE_WALK_WRITE = 5'd17;
  localparam logic [4:0] STATE_WALK_DONE = 5'd18;
  localparam logic [4:0] STATE_DONE = 5'd19;

  typedef struct packed {
    logic [SLOT_W:0]   count;
    logic [SLOT_W-1:0] first;
    logic [SLOT_W-1:0] last;
  } band_row_t;

  // Pick one band row to watch, constant over the run
  logic [REGION_W-1:0] watch_band_region;
  logic [PRIORITY_W-1:0] watch_band_priority;
  logic [BAND_ADDR_W-1:0] watch_band;

  always_ff @(posedge clk) begin
    watch_band_region   <= watch_band_region;
    watch_band_priority <= watch_band_priority;
  end

  assign watch_band = {watch_band_region, watch_band_priority};

  // Keep the newest codeword written to the watched row, whatever wrote it
  logic                        row_write;
  logic      [BAND_CODE_W-1:0] row_code_q;
  logic                        row_written_q;
  logic                        row_read_q;
  logic                        row_code_corrected;
  logic                        row_code_uncorrectable;
  band_row_t                   row_decoded;

  assign row_write = u_dut.u_band.ram_req && u_dut.u_band.ram_write &&
      (u_dut.u_band.ram_addr == watch_band);

  always_ff @(posedge clk) begin
    if (row_write) begin
      row_code_q    <= u_dut.u_band.ram_wdata;
      row_written_q <= 1'b1;
    end
    row_read_q <= u_dut.u_band.ram_req && !u_dut.u_band.ram_write &&
        (u_dut.u_band.ram_addr == watch_band);
  end

  atc_secded_dec #(
      .DATA_W(BAND_DATA_W)
  ) u_row_dec (
      .code         (row_code_q),
      .data         (row_decoded),
      .corrected    (row_code_corrected),
      .uncorrectable(row_code_uncorrectable)
  );

  // The RAM powers up with any contents
  initial begin
    row_written_q = 1'b0;
  end

  // Reads of the watched row return the stored word with soft errors of at most FLIP_MAX bits
  logic [BAND_CODE_W-1:0] flip_rest;

  assign flip_rest = band_flip & (band_flip - 1'b1);

  always_comb begin
    if (FLIP_MAX < 1) begin
      assume (band_flip == '0);
    end else if (FLIP_MAX < 2) begin
      assume (flip_rest == '0);
    end else begin
      assume ((flip_rest & (flip_rest - 1'b1)) == '0);
    end
    if (row_read_q) begin
      assume (u_dut.u_band.ram_rdata == (row_code_q ^ band_flip));
    end
  end

  // Band operations, the engine and its walk
  logic band_accept;
  logic watch_accept;
  logic walk_pending_q;
  logic band_rsp_q;

  assign band_accept = accept && ((accept_op == FREE_BAND_WINDOW) || (accept_op == FREE_BAND_ADD) ||
      (accept_op == FREE_BAND_REMOVE) || (accept_op == FREE_BAND_NEXT) ||
      (accept_op == FREE_FLUSH_BANDS));
  assign watch_accept = band_accept && (accept_region == watch_band_region) &&
      (accept_priority == watch_band_priority);

  // The engine state says which row it read in the cycle before
  logic read_expected;

  always_comb begin
    case (u_dut.u_band.state)
      STATE_DATA, STATE_WALK_DATA: begin
        read_expected = {u_dut.u_band.region_q, u_dut.u_band.priority_q} == watch_band;
      end
      STATE_LO_DATA: begin
        read_expected = u_dut.u_band.below_valid_q &&
            ({u_dut.u_band.region_q, u_dut.u_band.below_q} == watch_band);
      end
      STATE_HI_DATA: begin
        read_expected = u_dut.u_band.above_valid_q &&
            ({u_dut.u_band.region_q, u_dut.u_band.above_q} == watch_band);
      end
      STATE_NEXT_DATA: begin
        read_expected = u_dut.u_band.next_found_q &&
            ({u_dut.u_band.region_q, u_dut.u_band.next_priority_q} == watch_band);
      end
      default: begin
        read_expected = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_pending_q <= 1'b0;
      band_rsp_q <= 1'b0;
    end else begin
      if (walk.req_valid && walk.req_ready) begin
        walk_pending_q <= 1'b1;
      end else if (walk.rsp_valid) begin
        walk_pending_q <= 1'b0;
      end
      band_rsp_q <= u_dut.band_done;
    end
  end
`endif

`ifdef PROVE_BAND_QUERY
  // Codes of the map pipeline's owners, written out for the same reason as the states
  localparam logic [1:0] OWNER_PLAN = 2'd0;
  localparam logic [1:0] OWNER_SHUF = 2'd1;

  // Non-empty bands of the asked region in the engine's index, below and above the asked
  // priority, as a WINDOW or NEXT is taken
  logic [PRIORITY_COUNT-1:0] accept_bands;
  logic [PRIORITY_COUNT-1:0] accept_below;
  logic [PRIORITY_COUNT-1:0] accept_above;

  assign accept_bands = u_dut.u_band.nonempty[accept_region];
  assign accept_below = accept_bands & ~({PRIORITY_COUNT{1'b1}} << accept_priority);
  assign accept_above = accept_bands & ({PRIORITY_COUNT{1'b1}} << accept_priority) &
      ~(PRIORITY_COUNT'(1) << accept_priority);

  // Keep the request and the bands on each side of it
  logic                      query_plan_q;
  logic                      query_window_q;
  logic                      query_next_q;
  logic [      REGION_W-1:0] query_region_q;
  logic                      query_first_q;
  logic [PRIORITY_COUNT-1:0] query_below_q;
  logic [PRIORITY_COUNT-1:0] query_above_q;

  // A new operation can be taken in the cycle that answers the last one, so take it before the
  // answer clears the query
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_window_q <= 1'b0;
      query_next_q   <= 1'b0;
    end else if (band_accept) begin
      query_plan_q   <= plan_accept;
      query_window_q <= (accept_op == FREE_BAND_WINDOW);
      query_next_q   <= (accept_op == FREE_BAND_NEXT);
      query_region_q <= accept_region;
      query_first_q  <= accept_first;
      query_below_q  <= accept_below;
      query_above_q  <= accept_above;
    end else if (band_rsp_q) begin
      query_window_q <= 1'b0;
      query_next_q   <= 1'b0;
    end
  end

  // Bands above and below the watched one
  logic [PRIORITY_COUNT-1:0] past_watch_high;
  logic [PRIORITY_COUNT-1:0] past_watch_low;

  always_comb begin
    for (int band = 0; band < PRIORITY_COUNT; band++) begin
      past_watch_high[band] = band > 32'(watch_band_priority);
      past_watch_low[band]  = band < 32'(watch_band_priority);
    end
  end

  // The watched band is the nearest one when it is non-empty and no non-empty band lies
  // between it and the asked priority. Work this out from the engine's split of its index,
  // which a helper below holds equal to the bands kept from the request.
  logic below_none;
  logic below_watch;
  logic above_none;
  logic above_watch;

  assign below_none = (u_dut.u_band.below_bits == '0);
  assign below_watch = u_dut.u_band.below_bits[watch_band_priority] &&
      ((u_dut.u_band.below_bits & past_watch_high) == '0);
  assign above_none = (u_dut.u_band.above_bits == '0);
  assign above_watch = u_dut.u_band.above_bits[watch_band_priority] &&
      ((u_dut.u_band.above_bits & past_watch_low) == '0);

  // The engine's search of its index answers the highest band below and the lowest band above,
  // as the find_first run proves for every position
  always_comb begin
    assume (u_dut.u_band.below_found == !below_none);
    assume (u_dut.u_band.above_found == !above_none);
    if (u_dut.u_band.below_found) begin
      assume ((u_dut.u_band.below_index == watch_band_priority) == below_watch);
    end
    if (u_dut.u_band.above_found) begin
      assume ((u_dut.u_band.above_index == watch_band_priority) == above_watch);
    end
  end

  // Keep what the answer must say about the watched band
  logic lower_none_q;
  logic lower_watch_q;
  logic upper_none_q;
  logic upper_watch_q;
  logic next_none_q;
  logic next_watch_q;
  logic in_region;

  assign in_region = (query_region_q == watch_band_region);

  always_ff @(posedge clk) begin
    if (u_dut.u_band.state == STATE_NEIGHBORS) begin
      lower_none_q  <= below_none;
      lower_watch_q <= in_region && below_watch;
      upper_none_q  <= above_none;
      upper_watch_q <= in_region && above_watch;
      next_none_q   <= query_first_q ? above_none : below_none;
      next_watch_q  <= in_region && (query_first_q ? above_watch : below_watch);
    end
  end

  logic engine_query;

  assign engine_query = u_dut.u_band.busy && (query_window_q || query_next_q);

  // The band response as the asking port sees it
  logic                  band_rsp;
  logic                  band_rsp_found;
  logic                  band_rsp_lo_valid;
  logic [    SLOT_W-1:0] band_rsp_lo;
  logic                  band_rsp_hi_valid;
  logic [    SLOT_W-1:0] band_rsp_hi;
  logic                  band_rsp_uncorrectable;
  logic [PRIORITY_W-1:0] band_rsp_priority;

  assign band_rsp = band_rsp_q && (query_plan_q ? plan_port.rsp_valid : shuf_port.rsp_valid);
  assign band_rsp_found = query_plan_q ? plan_port.rsp_found : shuf_port.rsp_found;
  assign band_rsp_lo_valid = query_plan_q ? plan_port.rsp_lo_valid : shuf_port.rsp_lo_valid;
  assign band_rsp_lo = query_plan_q ? plan_port.rsp_lo : shuf_port.rsp_lo;
  assign band_rsp_hi_valid = query_plan_q ? plan_port.rsp_hi_valid : shuf_port.rsp_hi_valid;
  assign band_rsp_hi = query_plan_q ? plan_port.rsp_hi : shuf_port.rsp_hi;
  assign band_rsp_uncorrectable = query_plan_q ? plan_port.rsp_uncorrectable :
      shuf_port.rsp_uncorrectable;
  assign band_rsp_priority = query_plan_q ? plan_port.rsp_priority : shuf_port.rsp_priority;

  // Helper for induction, in reset too: every write stores a whole codeword
  always_comb begin
    if (row_written_q) begin
      assert (!row_code_corrected && !row_code_uncorrectable);
    end
  end
`endif

`ifdef PROVE_BAND
  // Keep the slots of the watched band, as added and removed
  logic      [ SLOT_COUNT-1:0] members_q;
  logic      [ SLOT_COUNT-1:0] members_before_q;
  logic      [     SLOT_W-1:0] removed_q;
  band_row_t                   model_row;
  band_row_t                   span_row;
  logic      [BAND_CODE_W-1:0] model_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      members_q <= '0;
      members_before_q <= '0;
      removed_q <= '0;
    end else if (band_accept) begin
      members_before_q <= members_q;
      removed_q <= accept_slot;
      if ((accept_op == FREE_FLUSH_BANDS) && (accept_region == watch_band_region)) begin
        members_q <= '0;
      end
      if (watch_accept && (accept_op == FREE_BAND_ADD)) begin
        members_q[accept_slot] <= 1'b1;
      end
      if (watch_accept && (accept_op == FREE_BAND_REMOVE)) begin
        members_q[accept_slot] <= 1'b0;
      end
    end
  end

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

  assign model_row = row_of(members_q);
  assign span_row  = row_of(members_before_q);

  atc_secded_enc #(
      .DATA_W(BAND_DATA_W)
  ) u_model_enc (
      .data(model_row),
      .code(model_code)
  );

  // The watched band's region is wide or narrow for the whole run, as its REGION_CFG is fixed
  // while it holds rules
  logic watch_wide;

  always_ff @(posedge clk) begin
    watch_wide <= watch_wide;
  end

  always_comb begin
    assume ((region_cfg[watch_band_region].acl && region_cfg[watch_band_region].wide) ==
            watch_wide);
  end

  // The planner adds a slot that is not in the band and removes one that is, a head slot in a
  // wide region
  always_comb begin
    if (rst_n && watch_accept && (accept_op == FREE_BAND_ADD)) begin
      assume (!members_q[accept_slot]);
    end
    if (rst_n && watch_accept && (accept_op == FREE_BAND_REMOVE)) begin
      assume (members_q[accept_slot]);
    end
    if (rst_n && watch_accept && watch_wide &&
        ((accept_op == FREE_BAND_ADD) || (accept_op == FREE_BAND_REMOVE))) begin
      assume (!accept_slot[0]);
    end
  end

  // Slots held by a set of members, both slots of each pair in a wide region, and the head bits
  // of a slot set
  function automatic logic [SLOT_COUNT-1:0] member_slots(logic [SLOT_COUNT-1:0] members,
                                                         logic pair);
    return pair ? (members | (members << 1)) : members;
  endfunction

  function automatic logic [SLOT_COUNT-1:0] heads_of(logic [SLOT_COUNT-1:0] slots);
    logic [SLOT_COUNT-1:0] heads;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      heads[slot] = ((slot % 2) == 0) && slots[slot];
    end
    return heads;
  endfunction

  // When the engine searches the band, the rule slots (used and not kept) inside its span are its
  // other members, because ACL bands hold their rules in priority order. Kept slots hold no rule
  // and may lie anywhere in the span. The one exception is the target of a move out of the
  // band's end, which is allocated before the source leaves the band and is added to it by the
  // next band operation. In a wide region the span takes in the tail of its last member, and
  // members and the move target are whole pairs.
  logic [SLOT_COUNT-1:0] rule_map;
  logic [SLOT_COUNT-1:0] span_slots;
  logic [SLOT_COUNT-1:0] span_extra;
  logic [SLOT_COUNT-1:0] span_extra_heads;
  logic [SLOT_COUNT-1:0] member_map;
  logic                  band_search;
  logic                  pending_q;
  logic [    SLOT_W-1:0] pending_slot_q;
  logic [    SLOT_W-1:0] extra_slot;

  always_comb begin
    span_slots = '0;
    extra_slot = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if ((span_row.count != '0) && (slot >= 32'(span_row.first)) &&
          (slot <= 32'(span_row.last) + (watch_wide ? 1 : 0)) &&
          (SLOT_W'(slot) != removed_q) && !(watch_wide && (SLOT_W'(slot) == (removed_q | 1)))) begin
        span_slots[slot] = 1'b1;
      end
    end
    member_map = member_slots(members_q, watch_wide);
    span_extra = rule_map & span_slots & ~member_map;
    span_extra_heads = watch_wide ? heads_of(span_extra) : span_extra;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (span_extra_heads[slot]) begin
        extra_slot = SLOT_W'(slot);
      end
    end
  end

  assign rule_map = u_dut.used_map & ~u_dut.held_map;

  assign band_search = u_dut.u_band.find_valid &&
      (u_dut.u_band.region_q == watch_band_region) &&
      (u_dut.u_band.priority_q == watch_band_priority);

  always_comb begin
    if (rst_n && band_search) begin
      assume ((member_map & span_slots & ~rule_map) == '0);
      assume ((span_extra_heads & (span_extra_heads - 1'b1)) == '0);
      assume (span_extra == member_slots(span_extra_heads, watch_wide));
    end
    if (rst_n && pending_q && band_accept) begin
      assume (watch_accept && (accept_op == FREE_BAND_ADD) && (accept_slot == pending_slot_q));
    end
  end

  // A rule slot of a band is never kept, because the update engine holds a slot only after its
  // rule has left it or never reached it. So no HOLD covers a member of the watched band or its
  // move target, and a BAND_ADD names a slot that is neither kept nor about to be.
  logic [SLOT_COUNT-1:0] pending_map;
  logic [SLOT_COUNT-1:0] add_map;

  assign pending_map = pending_q ? member_slots(SLOT_COUNT'(1) << pending_slot_q, watch_wide) : '0;
  assign add_map = member_slots(SLOT_COUNT'(1) << accept_slot, watch_wide);

  always_comb begin
    if (rst_n) begin
      assume ((stage_hold_slots & (member_map | pending_map)) == '0);
    end
    if (rst_n && watch_accept && (accept_op == FREE_BAND_ADD)) begin
      assume ((add_map & (u_dut.held_map | stage_hold_slots)) == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || band_accept) begin
      pending_q <= 1'b0;
    end else if (band_search && (span_extra != '0)) begin
      pending_q <= 1'b1;
      pending_slot_q <= extra_slot;
    end
  end

  // Row of the band with the move target counted among its bounds but not in its count
  band_row_t                   pending_row;
  logic      [BAND_CODE_W-1:0] pending_code;

  always_comb begin
    pending_row = row_of(members_q | (SLOT_COUNT'(1) << pending_slot_q));
    pending_row.count = model_row.count;
  end

  atc_secded_enc #(
      .DATA_W(BAND_DATA_W)
  ) u_pending_enc (
      .data(pending_row),
      .code(pending_code)
  );

  // The engine's search of a band is answered with the nearest rule slot inside its bounds, or
  // the nearest head of a pair of rule slots for a pair search, as the find run proves for the
  // pipeline.
  // The map does not change while the engine waits.
  logic              band_expect_found;
  logic [SLOT_W-1:0] band_expect_slot;

  always_comb begin
    logic band_slot_match;
    band_expect_found = 1'b0;
    band_expect_slot  = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      band_slot_match = u_dut.u_band.pair_q ?
          (((slot % 2) == 0) && rule_map[slot] && rule_map[slot|1]) : rule_map[slot];
      if ((slot >= 32'(u_dut.u_band.find_lo_q)) && (slot <= 32'(u_dut.u_band.find_hi_q)) &&
          band_slot_match && (!band_expect_found || !u_dut.u_band.find_lowest_q)) begin
        band_expect_found = 1'b1;
        band_expect_slot  = SLOT_W'(slot);
      end
    end
  end

  always_comb begin
    if (rst_n && u_dut.u_band.find_rsp_valid) begin
      assume (u_dut.u_band.find_rsp_found == band_expect_found);
      if (band_expect_found) begin
        assume (u_dut.u_band.find_rsp_slot == band_expect_slot);
      end
    end
  end

  // Row of the watched band as it stood when the engine took an update of it
  band_row_t                   start_row_q;
  logic                        start_pending_q;
  band_row_t                   start_expect;
  logic      [BAND_CODE_W-1:0] start_code;
  band_row_t                   expect_row;
  logic      [BAND_CODE_W-1:0] expect_code;
  logic                        watch_update;
  logic                        update_read;
  logic                        update_write;

  assign expect_row  = pending_q ? pending_row : model_row;
  assign expect_code = pending_q ? pending_code : model_code;

  always_ff @(posedge clk) begin
    if (watch_accept) begin
      start_row_q <= expect_row;
      start_pending_q <= pending_q;
    end
  end

  always_comb begin
    start_expect = span_row;
    if (start_pending_q) begin
      start_expect = model_row;
      start_expect.count = span_row.count;
    end
  end

  atc_secded_enc #(
      .DATA_W(BAND_DATA_W)
  ) u_start_enc (
      .data(start_row_q),
      .code(start_code)
  );

  assign watch_update = u_dut.u_band.busy &&
      ((u_dut.u_band.op_q == FREE_BAND_ADD) || (u_dut.u_band.op_q == FREE_BAND_REMOVE)) &&
      ({u_dut.u_band.region_q, u_dut.u_band.priority_q} == watch_band);
  assign update_read = (u_dut.u_band.state == STATE_READ) || (u_dut.u_band.state == STATE_DATA);
  assign update_write = (u_dut.u_band.state == STATE_MODIFY) ||
      (u_dut.u_band.state == STATE_FIND) || (u_dut.u_band.state == STATE_FIND_WAIT) ||
      (u_dut.u_band.state == STATE_WRITE);

  // Band searches in flight in the map pipeline. The code of OWNER_BAND is written out, because
  // the proof tool cannot name it across the hierarchy.
  localparam logic [1:0] OWNER_BAND = 2'd2;

  logic [2:0] band_find_flight;
  logic       other_in_flight;

  assign band_find_flight = 3'(u_dut.s1_valid && (u_dut.s1_owner == OWNER_BAND)) +
      3'(u_dut.s2_valid && (u_dut.s2_owner == OWNER_BAND)) +
      3'(u_dut.s3_valid && (u_dut.s3_owner == OWNER_BAND)) +
      3'(u_dut.s4_valid && (u_dut.s4_owner == OWNER_BAND)) +
      3'(u_dut.rsp_valid_q && (u_dut.rsp_owner_q == OWNER_BAND));
  assign other_in_flight = (u_dut.s1_valid && (u_dut.s1_owner != OWNER_BAND)) ||
      (u_dut.s2_valid && (u_dut.s2_owner != OWNER_BAND)) ||
      (u_dut.s3_valid && (u_dut.s3_owner != OWNER_BAND)) ||
      (u_dut.s4_valid && (u_dut.s4_owner != OWNER_BAND));

  // The engine is updating the watched band or flushing its region
  logic watch_busy;

  assign watch_busy = u_dut.u_band.busy && (u_dut.u_band.region_q == watch_band_region) &&
      ((u_dut.u_band.op_q == FREE_FLUSH_BANDS) ||
      (((u_dut.u_band.op_q == FREE_BAND_ADD) || (u_dut.u_band.op_q == FREE_BAND_REMOVE)) &&
      (u_dut.u_band.priority_q == watch_band_priority)));

`endif

`ifdef PROVE_WALK
  // Helper for induction, in reset too: every write stores a whole codeword
  always_comb begin
    if (row_written_q) begin
      assert (!row_code_corrected && !row_code_uncorrectable);
    end
  end
`endif

  // Properties
  always_comb begin
    if (!first_cycle) begin
      // No request taken in reset
      if (!rst_n) begin
        a_no_ready_in_reset :
        assert (!plan_port.req_ready && !shuf_port.req_ready && !sweep_hold.ready);
      end

      // A sweep hold is taken only in a cycle that takes no request of either port
      if (sweep_accept) begin
        a_sweep_alone : assert (!plan_accept && !shuf_accept);
      end

      // The staged pair's used bits, read a cycle ahead, are the map's
      a_pair_read :
      assert (u_dut.s1_pair_used == {
        u_dut.used_map[{u_dut.s1_slot[SLOT_W-1:1], 1'b1}],
        u_dut.used_map[{u_dut.s1_slot[SLOT_W-1:1], 1'b0}]
      });

      if (rst_n) begin
`ifdef PROVE_QUARANTINE
        // Quarantine window: busy from the cycle after the release for RELEASE_DELAY cycles
        if ((age_q != AGE_QUIET) && (plan_q_slot == watch) && !plan_q_pair) begin
          a_plan_busy_in_window : assert (plan_port.q_busy);
        end
        if ((age_q != AGE_QUIET) && (shuf_q_slot == watch) && !shuf_q_pair) begin
          a_shuf_busy_in_window : assert (shuf_port.q_busy);
        end

        // Progress: the slot is out of quarantine once the window has passed
        if ((age_q == AGE_QUIET) && (plan_q_slot == watch) && !plan_q_pair) begin
          a_plan_free_after_window : assert (!plan_port.q_busy);
        end
        if ((age_q == AGE_QUIET) && (shuf_q_slot == watch) && !shuf_q_pair) begin
          a_shuf_free_after_window : assert (!shuf_port.q_busy);
        end

        // A pair query is busy exactly while either slot of the pair is in its own window, so a
        // pair written once the query reads not busy has no slot in quarantine
        if (plan_q_pair && (plan_q_slot[SLOT_W-1:1] == watch[SLOT_W-1:1])) begin
          a_plan_pair_busy :
          assert (plan_port.q_busy == ((age_q != AGE_QUIET) || (partner_age_q != AGE_QUIET)));
        end
        if (shuf_q_pair && (shuf_q_slot[SLOT_W-1:1] == watch[SLOT_W-1:1])) begin
          a_shuf_pair_busy :
          assert (shuf_port.q_busy == ((age_q != AGE_QUIET) || (partner_age_q != AGE_QUIET)));
        end

        // No release is taken into a full queue, and full means every entry is held
        if (release_accept) begin
          a_release_not_full : assert (!plan_port.q_full);
        end
        a_full_exact : assert (plan_port.q_full == (32'(held) >= QUEUE_DEPTH));
        a_full_same : assert (plan_port.q_full == shuf_port.q_full);

        // Helpers for induction: the queue holds exactly the releases of the last RELEASE_DELAY cycles
        a_queue_count : assert (32'(u_dut.u_quarantine.count) == 32'(held));
        a_queue_write : assert (u_dut.u_quarantine.write_ptr == expect_write);
        a_queue_valid : assert (u_dut.u_quarantine.entry_valid == expect_valid);
        for (int k = 0; k < RELEASE_DELAY; k++) begin
          if (release_history_q[k] && (slot_history_q[k] == watch)) begin
            assert (32'(age_q) <= k + 1);
          end
          if (32'(age_q) == k + 1) begin
            assert (release_history_q[k] && (slot_history_q[k] == watch));
          end
          if (release_history_q[k] && (slot_history_q[k] == partner)) begin
            assert (32'(partner_age_q) <= k + 1);
          end
          if (32'(partner_age_q) == k + 1) begin
            assert (release_history_q[k] && (slot_history_q[k] == partner));
          end
        end
        for (int e = 0; e < QUEUE_DEPTH; e++) begin
          if (expect_valid[e]) begin
            assert (u_dut.u_quarantine.entry_slot[e] == expect_slot[e]);
            assert (u_dut.u_quarantine.entry_remaining[e] == expect_remaining[e]);
          end
        end
`endif

`ifdef PROVE_COUNT
        // The map holds exactly the slots allocated and not released since
        a_map_matches : assert (u_dut.used_map == model_used_q);

        // The used count of a region matches its used slots
        a_used_count : assert (usage.used_count[watch_region] == model_count_q);

        // The map keeps exactly the slots held and not released since, and every kept slot is
        // used
        a_held_matches : assert (u_dut.held_map == model_held_q);
        a_held_used : assert ((u_dut.held_map & ~u_dut.used_map) == '0);

        // An ALLOC that names a kept slot leaves it kept and used
        a_alloc_held_kept : assert ((alloc_held_q & ~(u_dut.held_map & u_dut.used_map)) == '0);

        // The kept-slot port answers the kept bit of the slot read a cycle earlier, or that the
        // update engine marked it
        if (held_read_q) begin
          a_rd_held : assert (held_port.rd_held == held_read_expect_q);
        end

        // The lost flag is set from the cycle after a HOLD finds no stray entry for a slot that no
        // enabled region holds and that is not listed, or the start-up sweep reports that it lost
        // track of its failed slots, and it never falls until reset
        a_stray_lost : assert (usage.stray_lost == model_stray_lost_q);
        if (stray_lost_before_q) begin
          a_stray_lost_sticky : assert (usage.stray_lost);
        end

        // A pair ALLOC of a free pair marks both slots and adds two to the count
        if (pair_alloc_q) begin
          a_alloc_pair_marks_both :
          assert (u_dut.used_map[pair_alloc_head_q] && u_dut.used_map[pair_alloc_head_q|1]);
          if (pair_alloc_watch_q) begin
            a_alloc_pair_adds_two :
            assert (usage.used_count[watch_region] == count_before_q + (SLOT_W + 1)'(2));
          end
        end

        // The stray list holds the held slots that no enabled region holds, each once, in the
        // entries the model gives them, and every one of them is used and outside every region
        // enabled before this cycle
        a_stray_list : assert ((u_dut.u_stray.entry_valid == stray_valid_q));
        for (int entry = 0; entry < STRAY_MAX; entry++) begin
          if (stray_valid_q[entry]) begin
            assert (u_dut.u_stray.entry_slot[entry] == stray_slot_q[entry]);
            assert (model_used_q[stray_slot_q[entry]]);
            assert (model_held_q[stray_slot_q[entry]] && !model_lost_q[stray_slot_q[entry]]);
            for (int other = entry + 1; other < STRAY_MAX; other++) begin
              assert (!stray_valid_q[other] || (stray_slot_q[other] != stray_slot_q[entry]));
            end
            for (int r = 0; r < REGION_COUNT; r++) begin
              if (owned_by(region_cfg[r], stray_slot_q[entry])) begin
                assert (rise[r]);
              end
            end
          end
        end

        // q_stray names a listed slot and stray_full a full list, on both ports
        a_plan_stray :
        assert (plan_port.q_stray == listed(stray_valid_q, stray_slot_q, plan_q_slot));
        a_shuf_stray :
        assert (shuf_port.q_stray == listed(stray_valid_q, stray_slot_q, shuf_q_slot));
        a_stray_full :
        assert ((plan_port.stray_full == (stray_room == '0)) &&
                (shuf_port.stray_full == plan_port.stray_full));

        // Helpers for induction: a slot counted nowhere is kept, and a kept slot is used
        assert ((model_lost_q & ~model_held_q) == '0);
        assert ((model_held_q & ~model_used_q) == '0);

        // Helpers for induction: the map's first stage holds the staged operation, or a search
        // of the band engine, and the copy of an enabled region's end is current
        if (stage_pair_q) begin
          assert ((stage_op_q == FREE_FIND) || (stage_op_q == FREE_ALLOC) ||
                  (stage_op_q == FREE_HOLD));
        end
        if (stage_valid_q) begin
          assert (u_dut.s1_valid && (u_dut.s1_op == stage_op_q) &&
                  (u_dut.s1_slot == stage_slot_q) && (u_dut.s1_pair == stage_pair_q) &&
                  ((u_dut.s1_region == stage_region_q) || (stage_op_q == FREE_HOLD)));
          assert ((u_dut.s1_owner == 2'd3) == stage_sweep_q);
        end else begin
          assert (!u_dut.s1_valid || (u_dut.s1_op == FREE_FIND));
        end
        for (int r = 0; r < REGION_COUNT; r++) begin
          if (region_cfg[r].enable) begin
            assert (u_dut.u_stray.region_end_q[r] ==
                    14'(region_cfg[r].base) + 14'(region_cfg[r].size));
          end
        end
`endif

`ifdef BAND_RAM
        // Helpers for induction: the engine sweeps exactly until the sweep is done, and flushes
        // only for FLUSH_BANDS
        assert ((u_dut.u_band.state == STATE_SWEEP) == !u_dut.sweep_done);
        if (u_dut.u_band.state == STATE_FLUSH) begin
          assert (u_dut.u_band.op_q == FREE_FLUSH_BANDS);
        end
        if (u_dut.u_band.state != STATE_SWEEP) begin
          assert (u_dut.u_band.state <= STATE_DONE);
          assert (row_read_q == read_expected);
        end
`endif

`ifdef PROVE_BAND
        // Helper for induction: while a move target waits to join the band, the row bounds
        // count it
        if (pending_q && !watch_busy) begin
          assert (row_code_q == pending_code);
        end
        // Helpers for induction: the band's own search is alone in the map pipeline, and only
        // while the engine waits for it
        if (u_dut.u_band.state == STATE_FIND_WAIT) begin
          assert (band_find_flight == 3'd1);
          assert (!other_in_flight);
        end else begin
          assert (band_find_flight == 3'd0);
        end
        if (u_dut.u_band.state == STATE_FIND) begin
          assert (!other_in_flight);
        end
        if ((u_dut.u_band.state == STATE_READ) || (u_dut.u_band.state == STATE_DATA) ||
            (u_dut.u_band.state == STATE_MODIFY)) begin
          assert (!u_dut.s1_valid);
        end
        if ((u_dut.u_band.state == STATE_DATA) || (u_dut.u_band.state == STATE_MODIFY)) begin
          assert (!u_dut.s2_valid);
        end
        if (u_dut.u_band.state == STATE_MODIFY) begin
          assert (!u_dut.s3_valid);
        end
        assert (u_dut.band_owner != OWNER_BAND);
        if (u_dut.s1_valid && (u_dut.s1_owner == OWNER_BAND)) begin
          assert ((u_dut.s1_op == FREE_FIND) && u_dut.s1_used &&
                  (u_dut.s1_pair == u_dut.u_band.pair_q) &&
                  (u_dut.s1_lo == u_dut.u_band.find_lo_q) &&
                  (u_dut.s1_hi == u_dut.u_band.find_hi_q) &&
                  (u_dut.s1_first == u_dut.u_band.find_lowest_q));
        end

        // Helpers for induction: the engine's state and operation agree
        case (u_dut.u_band.state)
          STATE_NEIGHBORS: begin
            assert ((u_dut.u_band.op_q == FREE_BAND_WINDOW) ||
                    (u_dut.u_band.op_q == FREE_BAND_NEXT));
          end
          STATE_READ_LO, STATE_LO_DATA, STATE_HI_DATA: begin
            assert (u_dut.u_band.op_q == FREE_BAND_WINDOW);
          end
          STATE_NEXT_READ, STATE_NEXT_DATA: begin
            assert (u_dut.u_band.op_q == FREE_BAND_NEXT);
          end
          STATE_READ, STATE_DATA, STATE_MODIFY, STATE_WRITE: begin
            assert ((u_dut.u_band.op_q == FREE_BAND_ADD) ||
                    (u_dut.u_band.op_q == FREE_BAND_REMOVE));
          end
          STATE_FIND, STATE_FIND_WAIT: begin
            assert (u_dut.u_band.op_q == FREE_BAND_REMOVE);
          end
          STATE_WALK_READ, STATE_WALK_DATA, STATE_WALK_WRITE, STATE_WALK_DONE: begin
            assert (u_dut.u_band.op_q == FREE_FIND);
          end
          STATE_DONE: begin
            assert ((u_dut.u_band.op_q == FREE_BAND_WINDOW) ||
                    (u_dut.u_band.op_q == FREE_BAND_NEXT) ||
                    (u_dut.u_band.op_q == FREE_BAND_ADD) ||
                    (u_dut.u_band.op_q == FREE_BAND_REMOVE) ||
                    (u_dut.u_band.op_q == FREE_FLUSH_BANDS));
          end
          default: begin
          end
        endcase

        // Helpers for induction: an update of the watched band reads the row it found, and
        // builds the row of its members
        if (watch_update) begin
          assert (u_dut.u_band.slot_q == removed_q);
          assert (members_q[removed_q] == (u_dut.u_band.op_q == FREE_BAND_ADD));
          assert ((members_before_q | (SLOT_COUNT'(1) << removed_q)) ==
                  (members_q | (SLOT_COUNT'(1) << removed_q)));
          assert (members_before_q[removed_q] == (u_dut.u_band.op_q == FREE_BAND_REMOVE));
          assert (start_row_q == start_expect);
          if (start_pending_q) begin
            assert ((u_dut.u_band.op_q == FREE_BAND_ADD) && (pending_slot_q == removed_q));
          end
        end
        if (watch_update && (update_read || update_write)) begin
          assert (row_code_q == start_code);
        end
        if (watch_update && update_write) begin
          assert (!u_dut.u_band.uncorrectable_q);
        end
        if (watch_update && (u_dut.u_band.state == STATE_MODIFY)) begin
          assert (u_dut.u_band.entry_q == start_row_q);
        end
        if (watch_update && ((u_dut.u_band.state == STATE_FIND) ||
                             (u_dut.u_band.state == STATE_FIND_WAIT))) begin
          assert (u_dut.u_band.new_q.count == model_row.count);
          assert (start_row_q.count > (SLOT_W + 1)'(1));
          assert ((removed_q == start_row_q.first) != (removed_q == start_row_q.last));
          assert (u_dut.u_band.find_sets_first_q == (removed_q == start_row_q.first));
          if (u_dut.u_band.find_sets_first_q) begin
            assert (u_dut.u_band.new_q.last == start_row_q.last);
            assert (u_dut.u_band.find_lo_q == removed_q + 1'b1);
            assert (u_dut.u_band.find_hi_q == start_row_q.last);
            assert (u_dut.u_band.find_lowest_q);
          end else begin
            assert (u_dut.u_band.new_q.first == start_row_q.first);
            assert (u_dut.u_band.find_lo_q == start_row_q.first);
            assert (u_dut.u_band.find_hi_q == removed_q - 1'b1);
            assert (!u_dut.u_band.find_lowest_q);
          end
        end
        if (watch_update && (u_dut.u_band.state == STATE_FIND_WAIT)) begin
          assert ((member_map & span_slots & ~rule_map) == '0);
          assert (pending_q == (span_extra != '0));
          if (pending_q) begin
            assert (span_extra == member_slots(SLOT_COUNT'(1) << pending_slot_q, watch_wide));
          end
        end

        // Helpers for induction: a wide band holds head slots and is searched by pairs
        if (watch_wide) begin
          assert (heads_of(members_q) == members_q);
          assert (heads_of(members_before_q) == members_before_q);
          if (pending_q) begin
            assert (!pending_slot_q[0]);
          end
        end
        if (watch_update) begin
          assert (u_dut.u_band.pair_q == watch_wide);
        end

        // The engine searches a wide band by pairs and a narrow one by slots
        if (watch_update && u_dut.u_band.find_valid) begin
          a_band_search_pair : assert (u_dut.band_find_pair == watch_wide);
        end

        // In a wide region the row that an update writes holds head slots
        if (watch_update && watch_wide && (u_dut.u_band.state == STATE_WRITE) &&
            (u_dut.u_band.new_q.count != '0)) begin
          a_band_row_heads : assert (!u_dut.u_band.new_q.first[0] && !u_dut.u_band.new_q.last[0]);
        end
        if (watch_update && (u_dut.u_band.state == STATE_WRITE)) begin
          assert (u_dut.u_band.new_q == expect_row);
        end
        if (watch_update && (u_dut.u_band.state == STATE_DONE)) begin
          assert (row_code_q == expect_code);
          assert (u_dut.u_band.nonempty[watch_band_region][watch_band_priority] ==
                  (members_q != '0));
        end
        if (watch_update && (update_read || update_write)) begin
          assert (u_dut.u_band.nonempty[watch_band_region][watch_band_priority] ==
                  (members_before_q != '0));
        end

        if (pending_q && u_dut.u_band.busy) begin
          assert ((u_dut.u_band.op_q == FREE_BAND_REMOVE) || (u_dut.u_band.op_q == FREE_FIND));
        end
        if (pending_q && u_dut.u_band.busy && (u_dut.u_band.op_q == FREE_BAND_REMOVE)) begin
          assert (watch_update && ((u_dut.u_band.state == STATE_FIND_WAIT) ||
                                   (u_dut.u_band.state == STATE_WRITE) ||
                                   (u_dut.u_band.state == STATE_DONE)));
        end
`endif

`ifdef PROVE_BAND
        // Outside an update of the watched band, its stored first and last slot are never kept
        if (u_dut.sweep_done && !watch_busy && (row_decoded.count != '0)) begin
          a_band_ends_not_held :
          assert (!u_dut.held_map[row_decoded.first] && !u_dut.held_map[row_decoded.last]);
        end

        // Helpers for induction: members and the move target are never kept, and the map's first
        // stage holds the staged operation or a search of the band engine
        assert ((u_dut.held_map & (member_map | pending_map)) == '0);
        if (stage_valid_q) begin
          assert (u_dut.s1_valid && (u_dut.s1_op == stage_op_q) &&
                  (u_dut.s1_slot == stage_slot_q) && (u_dut.s1_pair == stage_pair_q) &&
                  ((u_dut.s1_owner == 2'd3) == stage_sweep_q));
        end else begin
          assert (!u_dut.s1_valid || (u_dut.s1_op == FREE_FIND));
        end

        // Outside an update of the watched band and a move into it, its row holds the count, the
        // lowest and the highest slot of its members, and the engine's index marks it non-empty
        // exactly when it has one
        if (u_dut.sweep_done && !watch_busy && !pending_q) begin
          a_band_row : assert (row_code_q == model_code);
        end
        if (u_dut.sweep_done && !watch_busy) begin
          a_band_nonempty :
          assert (u_dut.u_band.nonempty[watch_band_region][watch_band_priority] ==
                  (members_q != '0));
        end

        // Helpers for induction: the start-up sweep and a flush clear the band row by row
        if (!u_dut.sweep_done) begin
          assert (members_q == '0);
          assert (!pending_q);
          assert (!u_dut.u_band.nonempty[watch_band_region][watch_band_priority]);
          if (u_dut.u_band.sweep_addr > watch_band) begin
            assert (row_code_q == '0);
          end
        end
        if (u_dut.u_band.busy && (u_dut.u_band.op_q == FREE_FLUSH_BANDS) &&
            (u_dut.u_band.region_q == watch_band_region)) begin
          assert (members_q == '0);
          if ((u_dut.u_band.state != STATE_FLUSH) || (u_dut.u_band.flush_priority_q != '0)) begin
            assert (!u_dut.u_band.nonempty[watch_band_region][watch_band_priority]);
          end
          if (u_dut.u_band.flush_priority_q > watch_band_priority) begin
            assert (row_code_q == '0);
          end
          if (u_dut.u_band.state == STATE_DONE) begin
            assert (u_dut.u_band.flush_priority_q == '0);
            assert (row_code_q == '0);
          end
        end
`endif

`ifdef PROVE_BAND_QUERY
        // Helper for induction: the sweep has written the row
        if (u_dut.sweep_done || (u_dut.u_band.sweep_addr > watch_band)) begin
          assert (row_written_q);
        end

        // Helpers for induction: a WINDOW or NEXT runs through its own states, and the engine
        // is idle in the cycle of an answer
        case (u_dut.u_band.state)
          STATE_NEIGHBORS: begin
            assert ((u_dut.u_band.op_q == FREE_BAND_WINDOW) ||
                    (u_dut.u_band.op_q == FREE_BAND_NEXT));
          end
          STATE_READ_LO, STATE_LO_DATA, STATE_HI_DATA: begin
            assert (u_dut.u_band.op_q == FREE_BAND_WINDOW);
          end
          STATE_NEXT_READ, STATE_NEXT_DATA: begin
            assert (u_dut.u_band.op_q == FREE_BAND_NEXT);
          end
          STATE_IDLE, STATE_SWEEP, STATE_DONE: begin
          end
          default: begin
            assert ((u_dut.u_band.op_q != FREE_BAND_WINDOW) &&
                    (u_dut.u_band.op_q != FREE_BAND_NEXT));
          end
        endcase
        if (band_rsp_q) begin
          assert (u_dut.u_band.state == STATE_IDLE);
        end
        if (u_dut.u_band.busy && (u_dut.u_band.op_q == FREE_BAND_WINDOW)) begin
          assert (query_window_q && !query_next_q);
        end
        if (u_dut.u_band.busy && (u_dut.u_band.op_q == FREE_BAND_NEXT)) begin
          assert (query_next_q && !query_window_q);
        end
        if (query_window_q) begin
          assert (u_dut.sweep_done && (u_dut.u_band.op_q == FREE_BAND_WINDOW) &&
                  (u_dut.u_band.busy || band_rsp_q));
        end
        if (query_next_q) begin
          assert (u_dut.sweep_done && (u_dut.u_band.op_q == FREE_BAND_NEXT) &&
                  (u_dut.u_band.busy || band_rsp_q));
        end

        // Helpers for induction: the answer goes back to the port that asked
        if (engine_query) begin
          assert (u_dut.band_owner == (query_plan_q ? OWNER_PLAN : OWNER_SHUF));
        end
        if (band_rsp_q && (query_window_q || query_next_q)) begin
          assert (band_rsp);
        end

        // Helpers for induction: the engine serves the request that was taken, split its index
        // there, and takes the neighbours from its search
        if (engine_query) begin
          assert ((u_dut.u_band.region_q == query_region_q) &&
                  (u_dut.u_band.first_q == query_first_q));
        end
        if (engine_query && (u_dut.u_band.state == STATE_NEIGHBORS)) begin
          assert (u_dut.u_band.below_bits == query_below_q);
          assert (u_dut.u_band.above_bits == query_above_q);
        end
        if (engine_query && query_window_q && (u_dut.u_band.state != STATE_NEIGHBORS)) begin
          assert (u_dut.u_band.below_valid_q == !lower_none_q);
          assert (u_dut.u_band.above_valid_q == !upper_none_q);
          assert (lower_watch_q == (u_dut.u_band.below_valid_q &&
                  ({u_dut.u_band.region_q, u_dut.u_band.below_q} == watch_band)));
          assert (upper_watch_q == (u_dut.u_band.above_valid_q &&
                  ({u_dut.u_band.region_q, u_dut.u_band.above_q} == watch_band)));
        end
        if (engine_query && query_next_q && (u_dut.u_band.state != STATE_NEIGHBORS)) begin
          assert (u_dut.u_band.next_found_q == !next_none_q);
          assert (next_watch_q == (u_dut.u_band.next_found_q &&
                  ({u_dut.u_band.region_q, u_dut.u_band.next_priority_q} == watch_band)));
        end

        // Helpers for induction: the bounds taken from the watched row are its stored bounds
        if (query_window_q && lower_watch_q && !u_dut.u_band.uncorrectable_q &&
            ((u_dut.u_band.state == STATE_HI_DATA) || (u_dut.u_band.state == STATE_DONE))) begin
          assert (u_dut.u_band.bound_lo_q == row_decoded.last);
        end
        if (query_window_q && upper_watch_q && !u_dut.u_band.uncorrectable_q &&
            (u_dut.u_band.state == STATE_DONE)) begin
          assert (u_dut.u_band.bound_hi_q == row_decoded.first);
        end
        if (query_next_q && next_watch_q && !u_dut.u_band.uncorrectable_q &&
            (u_dut.u_band.state == STATE_DONE)) begin
          assert (u_dut.u_band.bound_lo_q == row_decoded.first);
          assert (u_dut.u_band.bound_hi_q == row_decoded.last);
        end

        // WINDOW bounds are the last slot of the nearest non-empty band below and the first slot
        // of the nearest one above, as its row stores them, or the region's end where there is
        // none
        if (band_rsp && query_window_q) begin
          if (lower_none_q) begin
            a_window_lo_end : assert (!band_rsp_lo_valid);
          end
          if (lower_watch_q && !band_rsp_uncorrectable) begin
            a_window_lo : assert (band_rsp_lo_valid && (band_rsp_lo == row_decoded.last));
          end
          if (upper_none_q) begin
            a_window_hi_end : assert (!band_rsp_hi_valid);
          end
          if (upper_watch_q && !band_rsp_uncorrectable) begin
            a_window_hi : assert (band_rsp_hi_valid && (band_rsp_hi == row_decoded.first));
          end
        end

        // NEXT returns the nearest non-empty band in the asked direction with its stored bounds
        if (band_rsp && query_next_q) begin
          if (next_none_q) begin
            a_next_none : assert (!band_rsp_found);
          end
          if (next_watch_q && !band_rsp_uncorrectable) begin
            a_next_band :
            assert (band_rsp_found && (band_rsp_priority == watch_band_priority) &&
                    (band_rsp_lo == row_decoded.first) && (band_rsp_hi == row_decoded.last));
          end
        end
`endif

`ifdef PROVE_WALK
        // A write-back of the ECC walk writes the newest codeword of its row, so it never undoes
        // a newer write
        if (walk_pending_q && row_write) begin
          a_walk_newest : assert (u_dut.u_band.ram_wdata == row_code_q);
        end

        // Helpers for induction: the engine serves a walk request alone, and the sweep has
        // written the row
        assert (walk_pending_q == (u_dut.u_band.busy && (u_dut.u_band.op_q == FREE_FIND)));
        if (walk_pending_q) begin
          assert ((u_dut.u_band.state >= STATE_WALK_READ) &&
                  (u_dut.u_band.state <= STATE_WALK_DONE));
        end
        if (u_dut.sweep_done || (u_dut.u_band.sweep_addr > watch_band)) begin
          assert (row_written_q);
        end
`endif

`ifdef PROVE_FIND
        // A FIND answers the nearest slot inside the bounds that is used or free as asked, or none
        if (find_due_q[FIND_DELAY-1] && plan_due_q[RSP_DELAY-1]) begin
          a_plan_find_found : assert (plan_port.rsp_found == found_due_q[FIND_DELAY-1]);
          if (found_due_q[FIND_DELAY-1]) begin
            a_plan_find_slot : assert (plan_port.rsp_slot == slot_found_due_q[FIND_DELAY-1]);
          end
        end
        if (find_due_q[FIND_DELAY-1] && shuf_due_q[RSP_DELAY-1]) begin
          a_shuf_find_found : assert (shuf_port.rsp_found == found_due_q[FIND_DELAY-1]);
          if (found_due_q[FIND_DELAY-1]) begin
            a_shuf_find_slot : assert (shuf_port.rsp_slot == slot_found_due_q[FIND_DELAY-1]);
          end
        end

        // A pair FIND answers only a head inside its bounds whose two slots both match, and finds
        // one whenever the bounds hold one
        if (find_due_q[FIND_DELAY-1] && (plan_due_q[RSP_DELAY-1] || shuf_due_q[RSP_DELAY-1]) &&
            pair_due_q[FIND_DELAY-1]) begin
          a_pair_find_any : assert (find_rsp_found == (match_due_q[FIND_DELAY-1] != '0));
          if (find_rsp_found) begin
            a_pair_find_head :
            assert (!find_rsp_slot[0] && (find_rsp_slot >= lo_due_q[FIND_DELAY-1]) &&
                    (find_rsp_slot <= hi_due_q[FIND_DELAY-1]) &&
                    match_due_q[FIND_DELAY-1][find_rsp_slot]);
          end
        end

        // No FIND answers a kept slot, nor a pair with a kept slot, of the map it searched, so a
        // search for rule slots passes them over and a search for free slots never offers one
        if (find_due_q[FIND_DELAY-1] && (plan_due_q[RSP_DELAY-1] || shuf_due_q[RSP_DELAY-1]) &&
            find_rsp_found) begin
          a_find_not_held :
          assert (!held_due_q[FIND_DELAY-1][find_rsp_slot] &&
                  !(pair_due_q[FIND_DELAY-1] && held_due_q[FIND_DELAY-1][find_rsp_slot|1]));
        end
        if (band_find_due_q[RSP_DELAY-1] && u_dut.rsp_found_q) begin
          a_band_find_not_held :
          assert (!held_due_q[FIND_DELAY-1][u_dut.rsp_slot_q] &&
                  !(pair_due_q[FIND_DELAY-1] && held_due_q[FIND_DELAY-1][u_dut.rsp_slot_q|1]));
        end

        // The band engine's own search answers the nearest rule slot inside its bounds
        if (band_find_due_q[RSP_DELAY-1]) begin
          a_band_find_found :
          assert (u_dut.rsp_valid_q && (u_dut.rsp_owner_q == 2'd2) &&
                  (u_dut.rsp_found_q == found_due_q[FIND_DELAY-1]));
          if (found_due_q[FIND_DELAY-1]) begin
            a_band_find_slot : assert (u_dut.rsp_slot_q == slot_found_due_q[FIND_DELAY-1]);
          end
        end

        // Helper for induction: the map is the model map
        assert (u_dut.used_map == model_used_q);
        assert (u_dut.held_map == model_held_q);
        assert ((model_held_q & ~model_used_q) == '0);
`endif

`ifdef PROVE_RESPONSE
        // Every map operation is answered once, on its own port, after RSP_DELAY cycles
        if (plan_due_q[RSP_DELAY-1]) begin
          a_plan_rsp : assert (plan_port.rsp_valid && !shuf_port.rsp_valid);
        end
        if (shuf_due_q[RSP_DELAY-1]) begin
          a_shuf_rsp : assert (shuf_port.rsp_valid && !plan_port.rsp_valid);
        end
        if (echo_due_q[RSP_DELAY-1]) begin
          a_rsp_echo : assert (plan_port.rsp_slot == slot_due_q[RSP_DELAY-1]);
        end

        // A port is answered only for its own operation or a band operation, so a sweep hold is
        // answered on neither
        if (plan_port.rsp_valid) begin
          a_plan_rsp_asked : assert (plan_due_q[RSP_DELAY-1] || band_done_q);
        end
        if (shuf_port.rsp_valid) begin
          a_shuf_rsp_asked : assert (shuf_due_q[RSP_DELAY-1] || band_done_q);
        end
`endif
      end
    end
  end

endmodule
