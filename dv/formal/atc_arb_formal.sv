// Bus arbiter formal harness

module atc_arb_formal
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT         = 16,
    parameter  int KEY_WIDTH          = 4,
    parameter  int SLOT_PERIOD        = 2,
    parameter  int DEVICE_LATENCY_MAX = 2,
    parameter  int DEVICE_LATENCY     = DEVICE_LATENCY_MAX,
    parameter  int WAIT_BOUND         = 2 * SLOT_PERIOD,
    localparam int SLOT_W             = $clog2(SLOT_COUNT),
    localparam int WORD_W             = KEY_WIDTH + TABLE_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 search_req_valid,
    input logic [TCAM_OP_W-1:0] search_req_op,
    input logic [   WORD_W-1:0] search_req_word,

    input logic                 shuf_req_valid,
    input logic [TCAM_OP_W-1:0] shuf_req_op,
    input logic [   SLOT_W-1:0] shuf_req_index,
    input logic [   WORD_W-1:0] shuf_req_data,
    input logic                 shuf_req_word_sel,

    input logic                 scrub_req_valid,
    input logic [TCAM_OP_W-1:0] scrub_req_op,
    input logic [   SLOT_W-1:0] scrub_req_index,
    input logic [   WORD_W-1:0] scrub_req_data,
    input logic                 scrub_req_word_sel,

    input logic                  tcam_rsp_valid,
    input logic [TCAM_TAG_W-1:0] tcam_rsp_tag,
    input logic                  tcam_rsp_hit,
    input logic [    SLOT_W-1:0] tcam_rsp_index,
    input logic [    WORD_W-1:0] tcam_rsp_data,
    input logic                  tcam_rsp_entry_valid,
    input logic                  tcam_rsp_parity_error,

    input logic [LATENCY_W-1:0] device_latency,
    input logic                 started,
    input logic                 fault_rec_ready,
    input logic                 sweep_hold_ready
);

  // An op chosen in cycle t is on the bus in t+1, answered in t+1+L and reported in t+2+L
  localparam int RSP_DELAY = DEVICE_LATENCY + 2;
  localparam int DUE_W = DEVICE_LATENCY_MAX + 2;
  localparam int WAIT_W = $clog2(WAIT_BOUND + 2);
  localparam int PASS_W = $clog2(SWEEP_PASSES);
  localparam logic [PASS_W-1:0] PASS_LAST = PASS_W'(SWEEP_PASSES - 1);
  localparam int FOLLOW_MAX = 16;
  localparam int FOLLOW_COUNT_W = $clog2(FOLLOW_MAX) + 1;
  localparam logic [FOLLOW_COUNT_W-1:0] FOLLOW_FULL = FOLLOW_COUNT_W'(FOLLOW_MAX);

  logic                  tcam_cmd_valid;
  logic [ TCAM_OP_W-1:0] tcam_cmd_op;
  logic [    SLOT_W-1:0] tcam_cmd_index;
  logic [TCAM_TAG_W-1:0] tcam_cmd_tag;
  logic [    WORD_W-1:0] tcam_cmd_data;
  logic                  tcam_cmd_word_sel;
  logic                  tcam_cmd_parity;

  atc_search_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) search ();
  atc_dev_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) shuf_port ();
  atc_dev_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) scrub_port ();
  atc_region_if region ();
  atc_init_if init ();
  atc_sweep_hold_if #(.SLOT_COUNT(SLOT_COUNT)) sweep_hold ();
  atc_fault_if fault ();

  // Drive the ports from free inputs
  assign search.req_valid = search_req_valid;
  assign search.req_op = atc_tcam_op_e'(search_req_op);
  assign search.req_word = search_req_word;
  assign shuf_port.req_valid = shuf_req_valid;
  assign shuf_port.req_op = atc_tcam_op_e'(shuf_req_op);
  assign shuf_port.req_index = shuf_req_index;
  assign shuf_port.req_data = shuf_req_data;
  assign shuf_port.req_word_sel = shuf_req_word_sel;
  assign scrub_port.req_valid = scrub_req_valid;
  assign scrub_port.req_op = atc_tcam_op_e'(scrub_req_op);
  assign scrub_port.req_index = scrub_req_index;
  assign scrub_port.req_data = scrub_req_data;
  assign scrub_port.req_word_sel = scrub_req_word_sel;
  assign region.cfg = '0;
  assign region.global_fail_action = '0;
  assign region.device_latency = device_latency;
  assign region.started = started;
  assign region.scrub_enable = 1'b1;
  assign region.degraded = '0;
  assign region.fail_closed = '0;
  assign init.shadow_done = 1'b1;
  assign init.trie_done = 1'b1;
  assign init.free_done = 1'b1;
  assign fault.rec_ready = fault_rec_ready;
  assign sweep_hold.ready = sweep_hold_ready;

  atc_arb #(
      .SLOT_COUNT        (SLOT_COUNT),
      .KEY_WIDTH         (KEY_WIDTH),
      .SLOT_PERIOD       (SLOT_PERIOD),
      .DEVICE_LATENCY_MAX(DEVICE_LATENCY_MAX)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tcam_cmd_valid       (tcam_cmd_valid),
      .tcam_cmd_op          (tcam_cmd_op),
      .tcam_cmd_index       (tcam_cmd_index),
      .tcam_cmd_tag         (tcam_cmd_tag),
      .tcam_cmd_data        (tcam_cmd_data),
      .tcam_cmd_word_sel    (tcam_cmd_word_sel),
      .tcam_cmd_parity      (tcam_cmd_parity),
      .tcam_rsp_valid       (tcam_rsp_valid),
      .tcam_rsp_tag         (tcam_rsp_tag),
      .tcam_rsp_hit         (tcam_rsp_hit),
      .tcam_rsp_index       (tcam_rsp_index),
      .tcam_rsp_data        (tcam_rsp_data),
      .tcam_rsp_entry_valid (tcam_rsp_entry_valid),
      .tcam_rsp_parity_error(tcam_rsp_parity_error),
      .search               (search.arb),
      .shuf_port            (shuf_port.arbiter),
      .scrub_port           (scrub_port.arbiter),
      .region               (region.unit),
      .init                 (init.arb),
      .sweep_hold           (sweep_hold.sweep),
      .fault                (fault.source)
  );

  // Start from reset
  logic first_cycle;

  atc_formal_start u_start (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle(first_cycle)
  );

  // Keep the environment's side of each port
  logic started_q;
  logic in_reset_q;
  logic [LATENCY_W-1:0] latency_before_q;
  logic shuf_wait_q;
  logic scrub_wait_q;
  logic [TCAM_OP_W-1:0] shuf_op_q;
  logic [SLOT_W-1:0] shuf_index_q;
  logic [WORD_W-1:0] shuf_data_q;
  logic shuf_word_sel_q;

  always_ff @(posedge clk) begin
    started_q <= rst_n && started;
    in_reset_q <= !rst_n;
    latency_before_q <= device_latency;
    shuf_wait_q <= rst_n && shuf_req_valid && !shuf_port.req_ready;
    scrub_wait_q <= rst_n && scrub_req_valid && !scrub_port.req_ready;
    shuf_op_q <= shuf_req_op;
    shuf_index_q <= shuf_req_index;
    shuf_data_q <= shuf_req_data;
    shuf_word_sel_q <= shuf_req_word_sel;
  end

  always_comb begin
    if (rst_n) begin
      // START is clear in the first cycle after reset and stays set until the next reset
      if (in_reset_q) begin
        assume (!started);
      end
      if (started_q) begin
        assume (started);
      end

      // The latency register holds a value that clamps to the configured latency in the cycle
      // before START, and is free in every other cycle
      if (started && !started_q) begin
        if (DEVICE_LATENCY == DEVICE_LATENCY_MIN) begin
          assume (latency_before_q <= LATENCY_W'(DEVICE_LATENCY));
        end else if (DEVICE_LATENCY == DEVICE_LATENCY_MAX) begin
          assume (latency_before_q >= LATENCY_W'(DEVICE_LATENCY));
        end else begin
          assume (latency_before_q == LATENCY_W'(DEVICE_LATENCY));
        end
      end

`ifndef PROVE_ORDER
      // The lookup pipeline offers a lookup op only in an open slot after start-up, and only
      // SEARCH, LOAD_KEY or SEARCH_WIDE. The order runs leave every requester free, so these
      // rules and the two below bind the progress runs alone.
      if (search_req_valid) begin
        assume (search.slot_open && init.arb_done);
        assume ((search_req_op == TCAM_SEARCH) || (search_req_op == TCAM_LOAD_KEY) ||
                (search_req_op == TCAM_SEARCH_WIDE));
      end

      // Requesters hold an op until it is taken
      if (shuf_wait_q) begin
        assume (shuf_req_valid && (shuf_req_op == shuf_op_q) && (shuf_req_index == shuf_index_q) &&
                (shuf_req_data == shuf_data_q) && (shuf_req_word_sel == shuf_word_sel_q));
      end
      if (scrub_wait_q) begin
        assume (scrub_req_valid);
      end
`endif
    end
  end

  // Record each op chosen for the bus: its owner, its tag, and what the device answered
  logic                  search_take;
  logic                  shuf_take;
  logic                  scrub_take;
  logic [     DUE_W-1:0] search_due_q;
  logic [     DUE_W-1:0] shuf_due_q;
  logic [     DUE_W-1:0] scrub_due_q;
  logic [TCAM_TAG_W-1:0] issued_tag_q       [DUE_W];
  logic                  search_on_bus_q;
  logic [ TCAM_OP_W-1:0] search_op_q;
  logic [    WORD_W-1:0] search_word_q;
  logic                  shuf_on_bus_q;
  logic                  matched_q;
  logic                  rsp_parity_error_q;
  logic                  rsp_hit_q;
  logic [    SLOT_W-1:0] rsp_index_q;
  logic [    WORD_W-1:0] rsp_data_q;
  logic                  rsp_entry_valid_q;
  logic [    WAIT_W-1:0] shuf_wait_count_q;

  assign search_take = search_req_valid && init.arb_done;
  assign shuf_take   = shuf_req_valid && shuf_port.req_ready;
  assign scrub_take  = scrub_req_valid && scrub_port.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_due_q <= '0;
      shuf_due_q <= '0;
      scrub_due_q <= '0;
      search_on_bus_q <= 1'b0;
      shuf_on_bus_q <= 1'b0;
    end else begin
      search_due_q <= {search_due_q[DUE_W-2:0], search_take};
      shuf_due_q <= {shuf_due_q[DUE_W-2:0], shuf_take};
      scrub_due_q <= {scrub_due_q[DUE_W-2:0], scrub_take};
      search_on_bus_q <= search_take;
      shuf_on_bus_q <= shuf_take;
    end
    search_op_q     <= search_req_op;
    search_word_q   <= search_req_word;

    // The tag is known once the op is on the bus
    issued_tag_q[0] <= tcam_cmd_tag;
    for (int k = 1; k < DUE_W; k++) begin
      issued_tag_q[k] <= issued_tag_q[k-1];
    end

    // Register the device answer in its due cycle
    matched_q <= tcam_rsp_valid && (tcam_rsp_tag == issued_tag_q[DEVICE_LATENCY-1]);
    rsp_parity_error_q <= tcam_rsp_parity_error;
    rsp_hit_q <= tcam_rsp_hit;
    rsp_index_q <= tcam_rsp_index;
    rsp_data_q <= tcam_rsp_data;
    rsp_entry_valid_q <= tcam_rsp_entry_valid;
  end

  // Count the update ops taken and not yet answered
  localparam int OUTSTANDING_W = $clog2(DUE_W + 1);
  logic [OUTSTANDING_W-1:0] shuf_outstanding_q;
  logic [OUTSTANDING_W-1:0] shuf_due_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shuf_outstanding_q <= '0;
    end else begin
      shuf_outstanding_q <= shuf_outstanding_q + OUTSTANDING_W'(shuf_take) -
          OUTSTANDING_W'(shuf_port.rsp_valid);
    end
  end

  always_comb begin
    shuf_due_count = '0;
    for (int k = 0; k < RSP_DELAY; k++) begin
      shuf_due_count = shuf_due_count + OUTSTANDING_W'(shuf_due_q[k]);
    end
  end

  // Remember whether the scrub took the last reserved slot from a waiting update
  logic credit_taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_taken_q <= 1'b0;
    end else if (!search.slot_open && init.arb_done) begin
      credit_taken_q <= shuf_req_valid && scrub_take;
    end
  end

  // Count cycles that an update op has waited
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shuf_wait_count_q <= '0;
    end else if (shuf_req_valid && !shuf_port.req_ready && init.arb_done) begin
      if (shuf_wait_count_q != '1) begin
        shuf_wait_count_q <= shuf_wait_count_q + 1'b1;
      end
    end else begin
      shuf_wait_count_q <= '0;
    end
  end

  // Properties
  always_comb begin
    if (!first_cycle) begin
      if (!rst_n) begin
        a_no_ready_in_reset : assert (!shuf_port.req_ready && !scrub_port.req_ready);
        a_bus_quiet_in_reset : assert (!tcam_cmd_valid);
      end

`ifdef PROVE_ORDER
      // Exactly one response per op, to its owner, at its fixed time, so in order, and none in
      // reset after its first cycle
      a_search_rsp_once : assert (search.rsp_valid == search_due_q[RSP_DELAY-1]);
      a_shuf_rsp_once : assert (shuf_port.rsp_valid == shuf_due_q[RSP_DELAY-1]);
      a_scrub_rsp_once : assert (scrub_port.rsp_valid == scrub_due_q[RSP_DELAY-1]);

      // The update port is answered only while one of its ops is unanswered
      a_shuf_rsp_taken : assert (!shuf_port.rsp_valid || (shuf_outstanding_q != '0));
      assert (shuf_outstanding_q == shuf_due_count);
`endif

      if (rst_n) begin
`ifdef PROVE_ORDER
        // A lookup op goes on the bus in the next cycle with its own op, never delayed by updates
        // or scrub
        if (search_on_bus_q) begin
          a_search_on_bus :
          assert (tcam_cmd_valid && (tcam_cmd_op == search_op_q) && (tcam_cmd_data == search_word_q));
        end
        a_grant_exclusive :
        assert (!(search_take && (shuf_port.req_ready || scrub_port.req_ready)));

        // Update ops go on the bus unchanged in the next cycle
        if (shuf_on_bus_q) begin
          a_shuf_on_bus :
          assert (tcam_cmd_valid && (tcam_cmd_op == shuf_op_q) && (tcam_cmd_index == shuf_index_q) &&
                  (tcam_cmd_data == shuf_data_q) && (tcam_cmd_word_sel == shuf_word_sel_q));
        end
        if (tcam_cmd_valid) begin
          a_cmd_parity : assert (tcam_cmd_parity == ^{tcam_cmd_op, tcam_cmd_index, tcam_cmd_data});
        end

        // A response carries the device answer, or the missing flag when it was absent or mistagged
        if (search.rsp_valid) begin
          a_search_missing : assert (search.rsp_missing == !matched_q);
          if (matched_q) begin
            a_search_answer :
            assert ((search.rsp_hit == rsp_hit_q) && (search.rsp_index == rsp_index_q) &&
                    (search.rsp_parity_error == rsp_parity_error_q));
          end
        end
        if (shuf_port.rsp_valid) begin
          a_shuf_missing : assert (shuf_port.rsp_missing == !matched_q);
          a_shuf_error : assert (shuf_port.rsp_error == (!matched_q || rsp_parity_error_q));
          if (matched_q) begin
            a_shuf_answer :
            assert ((shuf_port.rsp_data == rsp_data_q) &&
                    (shuf_port.rsp_entry_valid == rsp_entry_valid_q));
          end
        end
        if (scrub_port.rsp_valid) begin
          a_scrub_missing : assert (scrub_port.rsp_missing == !matched_q);
          a_scrub_error : assert (scrub_port.rsp_error == (!matched_q || rsp_parity_error_q));
          if (matched_q) begin
            a_scrub_answer :
            assert ((scrub_port.rsp_data == rsp_data_q) &&
                    (scrub_port.rsp_entry_valid == rsp_entry_valid_q));
          end
        end

        // Helpers for induction: no op is in flight until START, the latency is pinned from
        // START on, and the expectation line holds the ops recorded here
        if (!started_q) begin
          assert ((u_dut.u_expect.line_valid_q == '0) && !u_dut.u_expect.out_valid);
          // The front end cannot name a submodule's enum here, so the idle state is given by value
          assert (u_dut.u_sweep.state_q == 3'd0);
        end
        if (started) begin
          assert (u_dut.latency_q == LATENCY_W'(DEVICE_LATENCY));
        end
        for (int k = 0; k <= DEVICE_LATENCY_MAX; k++) begin
          assert ((u_dut.u_expect.line_valid_q[k] && u_dut.u_expect.line_q[k].owner[0]) ==
                  search_due_q[k]);
          assert ((u_dut.u_expect.line_valid_q[k] && u_dut.u_expect.line_q[k].owner[1]) ==
                  shuf_due_q[k]);
          assert ((u_dut.u_expect.line_valid_q[k] && u_dut.u_expect.line_q[k].owner[2]) ==
                  scrub_due_q[k]);
          if (k > 0) begin
            assert (!u_dut.u_expect.line_valid_q[k] ||
                    (u_dut.u_expect.line_q[k].tag == issued_tag_q[k-1]));
          end
        end
        assert ((u_dut.u_expect.out_valid && u_dut.u_expect.out_owner[0]) ==
                search_due_q[RSP_DELAY-1]);
        assert ((u_dut.u_expect.out_valid && u_dut.u_expect.out_owner[1]) == shuf_due_q[RSP_DELAY-1]);
        assert ((u_dut.u_expect.out_valid && u_dut.u_expect.out_owner[2]) ==
                scrub_due_q[RSP_DELAY-1]);
`endif

`ifdef PROVE_PROGRESS
        // An update op is taken within WAIT_BOUND cycles after start-up
        a_shuf_progress : assert (32'(shuf_wait_count_q) < WAIT_BOUND);

        // The scrub never takes two reserved slots in a row from a waiting update
        if (!search.slot_open && shuf_req_valid && scrub_take) begin
          a_credit_alternate : assert (!credit_taken_q);
        end
`endif

`ifdef COVER_PROGRESS
        // The wait bound is tight
        c_longest_wait : cover (32'(shuf_wait_count_q) == WAIT_BOUND - 1);
`endif
      end
    end
  end

  // Remember a slot offered to the free map and not taken
  logic              hold_wait_q;
  logic [SLOT_W-1:0] hold_slot_q;

  always_ff @(posedge clk) begin
    hold_wait_q <= rst_n && sweep_hold.valid && !sweep_hold_ready;
    hold_slot_q <= sweep_hold.slot;
  end

  // Note the cycle after the lost flag rose
  logic lost_q;
  logic lost_rose_q;

  always_ff @(posedge clk) begin
    lost_q      <= rst_n && sweep_hold.lost;
    lost_rose_q <= rst_n && sweep_hold.lost && !lost_q;
  end

  // Note any sweep op in the expectation line that is still to be answered
  logic sweep_in_line;

  always_comb begin
    sweep_in_line = u_dut.u_expect.out_valid && u_dut.u_expect.out_owner[3];
    for (int k = 0; k <= DEVICE_LATENCY_MAX; k++) begin
      if (LATENCY_W'(k) <= u_dut.latency_q) begin
        sweep_in_line = sweep_in_line ||
            (u_dut.u_expect.line_valid_q[k] && u_dut.u_expect.line_q[k].owner[3]);
      end
    end
  end

  // Prove the hold handshake in every run
  always_comb begin
    if (!first_cycle) begin
      if (!rst_n) begin
        a_hold_quiet_in_reset : assert (!sweep_hold.valid);
      end else begin
        // A slot offered to the free map stays offered and unchanged until it is taken
        if (hold_wait_q) begin
          a_hold_stable : assert (sweep_hold.valid && (sweep_hold.slot == hold_slot_q));
        end

        // The sweep is done only once the free map has taken every kept slot
        if (init.arb_done) begin
          a_hold_before_done :
          assert (!sweep_hold.valid && (u_dut.u_sweep.scan_q == u_dut.u_sweep.follow_count_q));
        end

        // The follow list stays within its depth, and a followed pass writes it in place
        a_follow_bound :
        assert ((u_dut.u_sweep.keep_count_q <= FOLLOW_FULL) &&
                (u_dut.u_sweep.follow_count_q <= FOLLOW_FULL) &&
                (u_dut.u_sweep.scan_q <= u_dut.u_sweep.follow_count_q));
        if (!u_dut.u_sweep.open_q) begin
          a_follow_in_place : assert (u_dut.u_sweep.keep_count_q <= u_dut.u_sweep.scan_q);
        end

        // Helpers for induction: sweep ops are in flight only while the sweep issues or drains,
        // the states ISSUE and DRAIN being 2 and 3, and only a pass with errors keeps slots
        if (sweep_in_line) begin
          assert (u_dut.u_sweep.state_q == 3'd2 || u_dut.u_sweep.state_q == 3'd3);
        end
        if (u_dut.u_sweep.keep_count_q != '0) begin
          assert (u_dut.u_sweep.pass_error_q);
        end

        // Every region is degraded and closed in the cycle after the lost flag rose, and in no
        // other, before the sweep is done
        a_lost_degrade :
        assert ((fault.degrade == {REGION_COUNT{lost_rose_q}}) &&
                (fault.fail_close == {REGION_COUNT{lost_rose_q}}));
        a_no_recover : assert (fault.recover == '0);
        if (fault.degrade != '0) begin
          a_lost_degrade_before_done : assert (!init.arb_done);
        end

        // Helper for induction: a pass overflows only while open, with a full list and an error
        if (u_dut.u_sweep.overflow_q) begin
          assert (u_dut.u_sweep.open_q && u_dut.u_sweep.pass_error_q &&
                  (u_dut.u_sweep.keep_count_q == FOLLOW_FULL));
        end
      end
    end
  end

`ifdef COVER_HOLD
  // Reach a kept slot refused and then taken, and a full follow list offered
  always_comb begin
    if (!first_cycle && rst_n) begin
      c_hold_taken_after_wait : cover (hold_wait_q && sweep_hold.valid && sweep_hold_ready);

      // The sweep state HOLD is 4
      c_hold_full_list :
      cover ((u_dut.u_sweep.state_q == 3'd4) && (u_dut.u_sweep.follow_count_q == FOLLOW_FULL));
    end
  end
`endif

endmodule
