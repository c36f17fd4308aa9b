// Bus arbiter checker

module atc_arb_chk
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    parameter int SLOT_PERIOD = atc_pkg::SLOT_PERIOD,
    parameter int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int WORD_W = KEY_WIDTH + TABLE_W + 1,
    // Slots that the sweep follows from pass to pass
    localparam int FOLLOW_MAX = 16,
    localparam int FOLLOW_COUNT_W = $clog2(FOLLOW_MAX) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  tcam_cmd_valid,
    input logic [ TCAM_OP_W-1:0] tcam_cmd_op,
    input logic [    SLOT_W-1:0] tcam_cmd_index,
    input logic [TCAM_TAG_W-1:0] tcam_cmd_tag,
    input logic [    WORD_W-1:0] tcam_cmd_data,
    input logic                  tcam_cmd_word_sel,
    input logic                  tcam_cmd_parity,

    input logic                 search_slot_open,
    input logic                 search_req_valid,
    input logic [TCAM_OP_W-1:0] search_req_op,
    input logic [   WORD_W-1:0] search_req_word,
    input logic                 search_rsp_valid,
    input logic                 search_rsp_missing,

    input logic                 shuf_req_valid,
    input logic                 shuf_req_ready,
    input logic [TCAM_OP_W-1:0] shuf_req_op,
    input logic [   SLOT_W-1:0] shuf_req_index,
    input logic [   WORD_W-1:0] shuf_req_data,
    input logic                 shuf_req_word_sel,
    input logic                 shuf_rsp_valid,
    input logic                 shuf_rsp_missing,

    input logic                 scrub_req_valid,
    input logic                 scrub_req_ready,
    input logic [TCAM_OP_W-1:0] scrub_req_op,
    input logic [   SLOT_W-1:0] scrub_req_index,
    input logic [   WORD_W-1:0] scrub_req_data,
    input logic                 scrub_req_word_sel,
    input logic                 scrub_rsp_valid,
    input logic                 scrub_rsp_missing,

    input logic                  tcam_rsp_valid,
    input logic [TCAM_TAG_W-1:0] tcam_rsp_tag,
    input logic                  tcam_rsp_parity_error,

    input logic started,
    input logic arb_done,
    input logic arb_error,

    input logic              hold_valid,
    input logic              hold_ready,
    input logic [SLOT_W-1:0] hold_slot,
    input logic              hold_lost,

    input logic       fault_rec_valid,
    input logic       fault_rec_ready,
    input atc_fault_t fault_rec,
    input logic       missing_strobe,
    input logic       extra_strobe,
    input logic       wrong_tag_strobe,

    input logic [REGION_COUNT-1:0] degrade,
    input logic [REGION_COUNT-1:0] fail_close,
    input logic [REGION_COUNT-1:0] recover,

    // Internal: latched latency and sweep ops
    input logic [     LATENCY_W-1:0] latency,
    input logic                      sweep_issue,
    input logic                      follow_open,
    input logic [FOLLOW_COUNT_W-1:0] follow_count,
    input logic [FOLLOW_COUNT_W-1:0] keep_count,
    input logic [FOLLOW_COUNT_W-1:0] scan
);

  localparam int OWNER_W = 3;
  localparam logic [OWNER_W-1:0] OWNER_NONE = 3'd0;
  localparam logic [OWNER_W-1:0] OWNER_SEARCH = 3'd1;
  localparam logic [OWNER_W-1:0] OWNER_SHUF = 3'd2;
  localparam logic [OWNER_W-1:0] OWNER_SCRUB = 3'd3;
  localparam logic [OWNER_W-1:0] OWNER_SWEEP = 3'd4;
  localparam int HISTORY_DEPTH = DEVICE_LATENCY_MAX + 3;
  localparam int START_WAIT = DEVICE_LATENCY_MAX + 2;
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(SLOT_COUNT - 1);
  localparam int PASS_W = $clog2(SWEEP_PASSES);
  localparam logic [PASS_W-1:0] PASS_LAST = PASS_W'(SWEEP_PASSES - 1);
  localparam logic [FOLLOW_COUNT_W-1:0] FOLLOW_FULL = FOLLOW_COUNT_W'(FOLLOW_MAX);

  default clocking @(posedge clk);
  endclocking


  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  default disable iff (!rst_n || (reset_history_q != 2'b11));

  // Track owners of the ops on the bus
  logic [OWNER_W-1:0] issue_owner;
  logic [OWNER_W-1:0] owner_history_q  [HISTORY_DEPTH];
  logic [OWNER_W-1:0] due_owner;
  logic [        7:0] started_cycles_q;
  logic [        7:0] open_run_q;
  logic               closed_seen_q;

  always_comb begin
    issue_owner = OWNER_NONE;
    if (search_req_valid) begin
      issue_owner = OWNER_SEARCH;
    end else if (shuf_req_ready) begin
      issue_owner = OWNER_SHUF;
    end else if (scrub_req_ready) begin
      issue_owner = OWNER_SCRUB;
    end else if (sweep_issue) begin
      issue_owner = OWNER_SWEEP;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < HISTORY_DEPTH; k++) begin
        owner_history_q[k] <= OWNER_NONE;
      end
    end else begin
      owner_history_q[0] <= issue_owner;
      for (int k = 1; k < HISTORY_DEPTH; k++) begin
        owner_history_q[k] <= owner_history_q[k-1];
      end
    end
  end

  // Owner whose response leaves now, two cycles plus the latency after the choice
  always_comb begin
    due_owner = OWNER_NONE;
    for (int k = 0; k < HISTORY_DEPTH; k++) begin
      if (LATENCY_W'(k) == latency + 1'b1) begin
        due_owner = owner_history_q[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_cycles_q <= '0;
    end else if (started && started_cycles_q != '1) begin
      started_cycles_q <= started_cycles_q + 1'b1;
    end
  end

  // Count open slots since the last closed one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_run_q    <= '0;
      closed_seen_q <= 1'b0;
    end else if (!search_slot_open) begin
      open_run_q    <= '0;
      closed_seen_q <= 1'b1;
    end else begin
      open_run_q <= open_run_q + 1'b1;
    end
  end

  // Lookup ops go on the bus in the next cycle with their own op, never delayed
  a_search_on_bus :
  assert property (search_req_valid |=> tcam_cmd_valid && (tcam_cmd_op == $past(
      search_req_op
  )) && (tcam_cmd_data == $past(
      search_req_word
  )));

  // The lookup pipeline issues only SEARCH, LOAD_KEY and SEARCH_WIDE (requester rule)
  a_search_op_legal :
  assert property (search_req_valid |-> (search_req_op == TCAM_SEARCH) ||
                   (search_req_op == TCAM_LOAD_KEY) || (search_req_op == TCAM_SEARCH_WIDE));

  // Searches arrive only in open slots after the sweep (requester rule)
  a_search_slot_open :
  assert property (search_req_valid |-> search_slot_open && arb_done);

  // One closed slot per period
  a_slot_closed_period :
  assert property (closed_seen_q && !search_slot_open |-> open_run_q == 8'(SLOT_PERIOD - 1));

  a_slot_open_run :
  assert property (search_slot_open |-> open_run_q < 8'(SLOT_PERIOD - 1));

  // Grants only follow requests, one owner at a time
  a_shuf_grant_valid :
  assert property (shuf_req_ready |-> shuf_req_valid);
  a_scrub_grant_valid :
  assert property (scrub_req_ready |-> scrub_req_valid);
  a_grant_exclusive :
  assert property ($onehot0({search_req_valid, shuf_req_ready, scrub_req_ready}));
  a_grant_after_sweep :
  assert property (shuf_req_ready || scrub_req_ready |-> arb_done);
  a_no_grant_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n |-> !shuf_req_ready && !scrub_req_ready);

  // Granted ops go on the bus unchanged in the next cycle
  a_shuf_on_bus :
  assert property (shuf_req_ready |=> tcam_cmd_valid && (tcam_cmd_op == $past(
      shuf_req_op
  )) && (tcam_cmd_index == $past(
      shuf_req_index
  )) && (tcam_cmd_data == $past(
      shuf_req_data
  )) && (tcam_cmd_word_sel == $past(
      shuf_req_word_sel
  )));

  a_scrub_on_bus :
  assert property (scrub_req_ready |=> tcam_cmd_valid && (tcam_cmd_op == $past(
      scrub_req_op
  )) && (tcam_cmd_index == $past(
      scrub_req_index
  )) && (tcam_cmd_data == $past(
      scrub_req_data
  )) && (tcam_cmd_word_sel == $past(
      scrub_req_word_sel
  )));

  // Every bus op comes from one chosen request
  a_bus_source :
  assert property (tcam_cmd_valid |-> owner_history_q[0] != OWNER_NONE);

  a_bus_idle :
  assert property (!tcam_cmd_valid |-> owner_history_q[0] == OWNER_NONE);

  // Sweep ops are INVALIDATE and stop at done
  a_sweep_op :
  assert property (owner_history_q[0] == OWNER_SWEEP |->
                   tcam_cmd_op == TCAM_INVALIDATE && !arb_done);

  // No op before START and the stale-response wait
  a_no_op_before_start :
  assert property (tcam_cmd_valid |-> started_cycles_q > 8'(START_WAIT));

  // Command parity is even over op, index and data
  a_cmd_parity :
  assert property (tcam_cmd_valid |->
                   tcam_cmd_parity == ^{tcam_cmd_op, tcam_cmd_index, tcam_cmd_data});

  // Each op is answered exactly once, to its owner, at its fixed time
  a_search_response :
  assert property (search_rsp_valid == (due_owner == OWNER_SEARCH));
  a_shuf_response :
  assert property (shuf_rsp_valid == (due_owner == OWNER_SHUF));
  a_scrub_response :
  assert property (scrub_rsp_valid == (due_owner == OWNER_SCRUB));

  // Count the update ops taken and not yet answered
  localparam int OUTSTANDING_W = $clog2(HISTORY_DEPTH + 1);
  logic [OUTSTANDING_W-1:0] shuf_outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shuf_outstanding_q <= '0;
    end else begin
      shuf_outstanding_q <= shuf_outstanding_q + OUTSTANDING_W'(shuf_req_valid && shuf_req_ready) -
          OUTSTANDING_W'(shuf_rsp_valid);
    end
  end

  // Answer the update port only while one of its ops is unanswered
  a_shuf_rsp_taken :
  assert property (!shuf_rsp_valid || (shuf_outstanding_q != '0));

  // Track the tags on the bus and how long an update op waits
  logic [TCAM_TAG_W-1:0] tag_history_q[DEVICE_LATENCY_MAX];
  logic [TCAM_TAG_W-1:0] due_tag;
  logic                  rsp_matched;
  logic [          15:0] shuf_wait_q;

  always_ff @(posedge clk) begin
    tag_history_q[0] <= tcam_cmd_tag;
    for (int k = 1; k < DEVICE_LATENCY_MAX; k++) begin
      tag_history_q[k] <= tag_history_q[k-1];
    end
  end

  always_comb begin
    due_tag = tag_history_q[0];
    for (int k = 0; k < DEVICE_LATENCY_MAX; k++) begin
      if (LATENCY_W'(k) == latency - 1'b1) begin
        due_tag = tag_history_q[k];
      end
    end
  end

  assign rsp_matched = tcam_rsp_valid && (tcam_rsp_tag == due_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shuf_wait_q <= '0;
    end else if (shuf_req_valid && !shuf_req_ready && arb_done) begin
      shuf_wait_q <= shuf_wait_q + 1'b1;
    end else begin
      shuf_wait_q <= '0;
    end
  end

  // A response is missing exactly when the device answer was absent or carried another tag
  a_search_missing :
  assert property (search_rsp_valid |-> search_rsp_missing == !$past(rsp_matched));
  a_shuf_missing :
  assert property (shuf_rsp_valid |-> shuf_rsp_missing == !$past(rsp_matched));
  a_scrub_missing :
  assert property (scrub_rsp_valid |-> scrub_rsp_missing == !$past(rsp_matched));

  // Track whether the scrub took the last reserved slot from a waiting update
  logic credit_taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_taken_q <= 1'b0;
    end else if (!search_slot_open && arb_done) begin
      credit_taken_q <= shuf_req_valid && scrub_req_ready;
    end
  end

  // The scrub never takes two reserved slots in a row from a waiting update
  a_credit_alternate :
  assert property (!search_slot_open && shuf_req_valid && scrub_req_ready |-> !credit_taken_q);

  // An update op waits at most one reserved slot taken by the scrub, plus one period
  a_shuf_progress :
  assert property (shuf_wait_q < 16'(2 * SLOT_PERIOD));

  // Requesters hold an op until it is granted (requester rule)
  a_shuf_hold :
  assert property (shuf_req_valid && !shuf_req_ready |=> shuf_req_valid && $stable(
      shuf_req_op
  ) && $stable(
      shuf_req_index
  ) && $stable(
      shuf_req_data
  ) && $stable(
      shuf_req_word_sel
  ));

  a_scrub_hold :
  assert property (scrub_req_valid && !scrub_req_ready |=> scrub_req_valid && $stable(
      scrub_req_op
  ) && $stable(
      scrub_req_index
  ) && $stable(
      scrub_req_data
  ) && $stable(
      scrub_req_word_sel
  ));

  // Start-up status
  a_done_sticky :
  assert property (arb_done |=> arb_done);
  a_error_with_done :
  assert property (arb_error |-> arb_done);
  a_error_sticky :
  assert property (arb_error |=> arb_error);

  // Fault record held until taken, one response fault per cycle
  a_record_hold :
  assert property (fault_rec_valid && !fault_rec_ready |=> fault_rec_valid && $stable(fault_rec));

  a_response_events :
  assert property ($onehot0({missing_strobe, extra_strobe, wrong_tag_strobe}));

  // Tags of ops in flight are distinct
  a_tag_step :
  assert property (tcam_cmd_valid ##1 tcam_cmd_valid |-> tcam_cmd_tag != $past(tcam_cmd_tag));

  // Follow the pass and slot of each sweep op on the bus
  logic [PASS_W-1:0] sweep_passes_q;
  logic              sweep_on_bus;
  logic [PASS_W-1:0] pass_history_q      [DEVICE_LATENCY_MAX + 1];
  logic [SLOT_W-1:0] sweep_slot_history_q[DEVICE_LATENCY_MAX + 1];
  logic [PASS_W-1:0] due_pass;
  logic [SLOT_W-1:0] due_slot;
  logic              rsp_matched_q;
  logic              rsp_parity_q;
  logic              sweep_failed;

  assign sweep_on_bus = tcam_cmd_valid && (owner_history_q[0] == OWNER_SWEEP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_passes_q <= '0;
    end else if (sweep_on_bus && (tcam_cmd_index == SLOT_LAST) &&
                 (sweep_passes_q != PASS_LAST)) begin
      sweep_passes_q <= sweep_passes_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    pass_history_q[0]       <= sweep_passes_q;
    sweep_slot_history_q[0] <= tcam_cmd_index;
    for (int k = 1; k <= DEVICE_LATENCY_MAX; k++) begin
      pass_history_q[k]       <= pass_history_q[k-1];
      sweep_slot_history_q[k] <= sweep_slot_history_q[k-1];
    end
    rsp_matched_q <= rsp_matched;
    rsp_parity_q  <= tcam_rsp_parity_error;
  end

  // Pass and slot of the sweep op whose outcome is due now, on the bus L + 1 cycles ago
  always_comb begin
    due_pass = pass_history_q[0];
    due_slot = sweep_slot_history_q[0];
    for (int k = 0; k <= DEVICE_LATENCY_MAX; k++) begin
      if (LATENCY_W'(k) == latency) begin
        due_pass = pass_history_q[k];
        due_slot = sweep_slot_history_q[k];
      end
    end
  end

  assign sweep_failed = (due_owner == OWNER_SWEEP) && (!rsp_matched_q || rsp_parity_q);

  // Model the kept slots as a map: candidates of this pass, and those that fail again in it.
  // An open pass takes every failure, and stays open for the next one when it took more than
  // FOLLOW_MAX.
  logic [SLOT_COUNT-1:0] candidate_q;
  logic [SLOT_COUNT-1:0] again_q;
  logic [SLOT_COUNT-1:0] again;
  logic                  open_q;
  logic [      SLOT_W:0] open_failures_q;
  logic [      SLOT_W:0] open_failures;
  logic                  model_final_q;
  logic                  model_lost_q;
  logic                  pass_outcomes_end;
  logic [          15:0] offers_q;

  always_comb begin
    again = again_q;
    open_failures = open_failures_q;
    if (sweep_failed && (open_q || candidate_q[due_slot])) begin
      again[due_slot] = 1'b1;
    end
    if (sweep_failed && open_q) begin
      open_failures = open_failures_q + 1'b1;
    end
  end

  assign pass_outcomes_end = (due_owner == OWNER_SWEEP) && (due_slot == SLOT_LAST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_q     <= '0;
      again_q         <= '0;
      open_q          <= 1'b1;
      open_failures_q <= '0;
      model_final_q   <= 1'b0;
      model_lost_q    <= 1'b0;
      offers_q        <= '0;
    end else if (pass_outcomes_end) begin
      candidate_q     <= again;
      again_q         <= '0;
      open_q          <= open_q && (open_failures > (SLOT_W + 1)'(FOLLOW_MAX));
      open_failures_q <= '0;
      if (due_pass == PASS_LAST) begin
        model_final_q <= 1'b1;
        model_lost_q  <= open_q && (open_failures > (SLOT_W + 1)'(FOLLOW_MAX));
      end
    end else begin
      again_q         <= again;
      open_failures_q <= open_failures;
      if (hold_valid && hold_ready) begin
        candidate_q[hold_slot] <= 1'b0;
        offers_q <= offers_q + 1'b1;
      end
    end
  end

  // Hold each offered slot until it is taken, and offer none in reset
  a_hold_stable :
  assert property (hold_valid && !hold_ready |=> hold_valid && $stable(hold_slot));
  a_hold_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !hold_valid);

  // Offer, after the last pass, only slots that failed every pass since the last open pass,
  // each once, all of them before done unless the last pass was open and overflowed
  a_hold_kept_slot :
  assert property (hold_valid |-> model_final_q && candidate_q[hold_slot]);
  a_hold_before_done :
  assert property (arb_done |-> !hold_valid);
  a_hold_all_taken :
  assert property ($rose(arb_done) |-> model_lost_q || (candidate_q == '0));
  a_hold_follow_max :
  assert property (offers_q <= 16'(FOLLOW_MAX));

  // Raise lost exactly when the last pass failed on more open slots than the list holds
  a_hold_lost :
  assert property (arb_done |-> hold_lost == model_lost_q);
  a_hold_lost_late :
  assert property (hold_lost |-> model_final_q);
  a_hold_lost_sticky :
  assert property (hold_lost |=> hold_lost);

  // Note a region status request since the last reset
  logic lost_pulse_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_pulse_seen_q <= 1'b0;
    end else if (degrade != '0) begin
      lost_pulse_seen_q <= 1'b1;
    end
  end

  // Degrade and close every region in the cycle after the lost flag rises, and in no other
  a_lost_degrade :
  assert property ($rose(hold_lost) |=> (degrade == '1) && (fail_close == '1));
  a_lost_degrade_only :
  assert property ((degrade != '0) || (fail_close != '0) |-> $past(
      hold_lost
  ) && !$past(
      hold_lost, 2
  ));
  a_lost_degrade_whole :
  assert property (((degrade == '0) || (degrade == '1)) && (fail_close == degrade));

  // Request it before start-up is done, and once in every start-up that lost count
  a_lost_degrade_before_done :
  assert property ((degrade != '0) |-> !arb_done);
  a_lost_degrade_at_done :
  assert property ($rose(arb_done) |-> lost_pulse_seen_q == hold_lost);

  // Never recover a region
  a_no_recover :
  assert property (recover == '0);

  // Keep the follow list within its depth, and write a followed pass's list in place
  a_follow_bound :
  assert property (keep_count <= FOLLOW_FULL && follow_count <= FOLLOW_FULL &&
                   scan <= follow_count);
  a_follow_in_place :
  assert property (!follow_open |-> keep_count <= scan);

endmodule
