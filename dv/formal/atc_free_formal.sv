// Free map formal harness

module atc_free_formal
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT    = 16,
    parameter  int RELEASE_DELAY = atc_pkg::QUARANTINE_CYCLES,
    parameter  int QUEUE_DEPTH   = atc_pkg::QUARANTINE_DEPTH,
    localparam int SLOT_W        = $clog2(SLOT_COUNT)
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
    input logic         [    SLOT_W-1:0] plan_q_slot,

    input logic                          shuf_req_valid,
    input atc_free_op_e                  shuf_req_op,
    input logic         [    SLOT_W-1:0] shuf_req_lo,
    input logic         [    SLOT_W-1:0] shuf_req_hi,
    input logic                          shuf_req_first,
    input logic                          shuf_req_used,
    input logic         [    SLOT_W-1:0] shuf_req_slot,
    input logic         [  REGION_W-1:0] shuf_req_region,
    input logic         [PRIORITY_W-1:0] shuf_req_priority,
    input logic         [    SLOT_W-1:0] shuf_q_slot,

    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg,
    input logic                               walk_req_valid,
    input atc_walk_ram_e                      walk_req_ram,
    input logic            [  WALK_ROW_W-1:0] walk_req_row,
    input logic                               fault_rec_ready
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
  assign plan_port.q_slot = plan_q_slot;

  assign shuf_port.req_valid = shuf_req_valid;
  assign shuf_port.req_op = shuf_req_op;
  assign shuf_port.req_lo = shuf_req_lo;
  assign shuf_port.req_hi = shuf_req_hi;
  assign shuf_port.req_first = shuf_req_first;
  assign shuf_port.req_used = shuf_req_used;
  assign shuf_port.req_slot = shuf_req_slot;
  assign shuf_port.req_region = shuf_req_region;
  assign shuf_port.req_priority = shuf_req_priority;
  assign shuf_port.q_slot = shuf_q_slot;

  assign region.cfg = region_cfg;
  assign region.global_fail_action = '0;
  assign region.device_latency = '0;
  assign region.started = 1'b1;
  assign region.scrub_enable = 1'b0;
  assign region.degraded = '0;
  assign region.fail_closed = '0;
  assign walk.req_valid = walk_req_valid;
  assign walk.req_ram = walk_req_ram;
  assign walk.req_row = walk_req_row;
  assign fault.rec_ready = fault_rec_ready;

  atc_free #(
      .SLOT_COUNT   (SLOT_COUNT),
      .RELEASE_DELAY(RELEASE_DELAY),
      .QUEUE_DEPTH  (QUEUE_DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .plan_port(plan_port.server),
      .shuf_port(shuf_port.server),
      .usage    (usage.free),
      .region   (region.unit),
      .init     (init.free),
      .walk     (walk.owner),
      .fault    (fault.source)
  );

  // Start from reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Pick one slot to watch, constant over the run
  logic [SLOT_W-1:0] watch;

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  // Decode the accepted operation
  logic                        plan_accept;
  logic                        shuf_accept;
  logic                        accept;
  atc_free_op_e                accept_op;
  logic         [  SLOT_W-1:0] accept_slot;
  logic         [REGION_W-1:0] accept_region;
  logic                        release_accept;
  logic                        map_op;

  assign plan_accept = plan_req_valid && plan_port.req_ready;
  assign shuf_accept = shuf_req_valid && shuf_port.req_ready;
  assign accept = plan_accept || shuf_accept;
  assign accept_op = plan_accept ? plan_req_op : shuf_req_op;
  assign accept_slot = plan_accept ? plan_req_slot : shuf_req_slot;
  assign accept_region = plan_accept ? plan_req_region : shuf_req_region;
  assign release_accept = accept && ((accept_op == FREE_RELEASE) || (accept_op == FREE_FLUSH_SLOT));
  assign map_op = (accept_op == FREE_FIND) || (accept_op == FREE_ALLOC) || release_accept;

  // Count cycles since the last release of the watched slot, saturating once it is due
  logic [AGE_W-1:0] age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= AGE_QUIET;
    end else if (release_accept && (accept_slot == watch)) begin
      age_q <= AGE_W'(1);
    end else if (age_q != AGE_QUIET) begin
      age_q <= age_q + 1'b1;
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

  // Track used slots and their owning regions one cycle behind the request, as the map does
  logic                                        stage_valid_q;
  atc_free_op_e                                stage_op_q;
  logic         [    SLOT_W-1:0]               stage_slot_q;
  logic         [  REGION_W-1:0]               stage_region_q;
  logic         [SLOT_COUNT-1:0]               model_used_q;
  logic         [SLOT_COUNT-1:0][REGION_W-1:0] model_owner_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_op_q <= FREE_FIND;
      stage_slot_q <= '0;
      stage_region_q <= '0;
      model_used_q <= '0;
      model_owner_q <= '0;
    end else begin
      stage_valid_q <= accept && map_op;
      stage_op_q <= accept_op;
      stage_slot_q <= accept_slot;
      stage_region_q <= accept_region;
      if (stage_valid_q && (stage_op_q == FREE_ALLOC) && !model_used_q[stage_slot_q]) begin
        model_used_q[stage_slot_q]  <= 1'b1;
        model_owner_q[stage_slot_q] <= stage_region_q;
      end
      if (stage_valid_q && ((stage_op_q == FREE_RELEASE) || (stage_op_q == FREE_FLUSH_SLOT))) begin
        model_used_q[stage_slot_q] <= 1'b0;
      end
    end
  end

  // Clients send defined ops and release a used slot only in the region that allocated it
  always_comb begin
    if (plan_req_valid) begin
      assume (plan_req_op <= FREE_BAND_NEXT);
    end
    if (shuf_req_valid) begin
      assume (shuf_req_op <= FREE_BAND_NEXT);
    end
  end

  always_comb begin
    if (rst_n && stage_valid_q && ((stage_op_q == FREE_RELEASE) || (stage_op_q == FREE_FLUSH_SLOT)) &&
        model_used_q[stage_slot_q]) begin
      assume (stage_region_q == model_owner_q[stage_slot_q]);
    end
  end

  // Pick one region to count, constant over the run
  logic [REGION_W-1:0] watch_region;
  logic [SLOT_W:0] model_count;

  always_ff @(posedge clk) begin
    watch_region <= watch_region;
  end

  always_comb begin
    model_count = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if (model_used_q[slot] && (model_owner_q[slot] == watch_region)) begin
        model_count = model_count + 1'b1;
      end
    end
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

  logic                                   find_stage_q;
  logic         [    SLOT_W-1:0]          find_lo_q;
  logic         [    SLOT_W-1:0]          find_hi_q;
  logic                                   find_first_q;
  logic                                   find_used_q;
  logic                                   find_expect_found;
  logic         [    SLOT_W-1:0]          find_expect_slot;
  logic         [FIND_DELAY-1:0]          find_due_q;
  logic         [FIND_DELAY-1:0]          found_due_q;
  logic         [FIND_DELAY-1:0][SLOT_W-1:0] slot_found_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      find_stage_q <= 1'b0;
      find_due_q   <= '0;
    end else begin
      find_stage_q <= accept && (accept_op == FREE_FIND);
      find_due_q   <= {find_due_q[FIND_DELAY-2:0], find_stage_q};
    end
    find_lo_q <= plan_accept ? plan_req_lo : shuf_req_lo;
    find_hi_q <= plan_accept ? plan_req_hi : shuf_req_hi;
    find_first_q <= plan_accept ? plan_req_first : shuf_req_first;
    find_used_q <= plan_accept ? plan_req_used : shuf_req_used;
    found_due_q <= {found_due_q[FIND_DELAY-2:0], find_expect_found};
    slot_found_due_q <= {slot_found_due_q[FIND_DELAY-2:0], find_expect_slot};
  end

  // Scan the bounds for the nearest matching slot, from the low end or the high end
  always_comb begin
    find_expect_found = 1'b0;
    find_expect_slot  = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      if ((slot >= 32'(find_lo_q)) && (slot <= 32'(find_hi_q)) &&
          (model_used_q[slot] == find_used_q) && (!find_expect_found || !find_first_q)) begin
        find_expect_found = 1'b1;
        find_expect_slot  = SLOT_W'(slot);
      end
    end
  end

  // Properties
  always_comb begin
    if (!first_cycle) begin
      // No request taken in reset
      if (!rst_n) begin
        a_no_ready_in_reset : assert (!plan_port.req_ready && !shuf_port.req_ready);
      end

      if (rst_n) begin
`ifdef PROVE_QUARANTINE
        // Quarantine window: busy from the cycle after the release for RELEASE_DELAY cycles
        if ((age_q != AGE_QUIET) && (plan_q_slot == watch)) begin
          a_plan_busy_in_window : assert (plan_port.q_busy);
        end
        if ((age_q != AGE_QUIET) && (shuf_q_slot == watch)) begin
          a_shuf_busy_in_window : assert (shuf_port.q_busy);
        end

        // Progress: the slot is out of quarantine once the window has passed
        if ((age_q == AGE_QUIET) && (plan_q_slot == watch)) begin
          a_plan_free_after_window : assert (!plan_port.q_busy);
        end
        if ((age_q == AGE_QUIET) && (shuf_q_slot == watch)) begin
          a_shuf_free_after_window : assert (!shuf_port.q_busy);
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
        a_used_count : assert (usage.used_count[watch_region] == model_count);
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

        // Helper for induction: the map is the model map
        assert (u_dut.used_map == model_used_q);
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
`endif
      end
    end
  end

endmodule
