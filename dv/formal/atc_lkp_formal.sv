// Lookup pairing formal harness

module atc_lkp_formal
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT         = 16,
    parameter  int KEY_WIDTH          = 4,
    parameter  int DEVICE_LATENCY_MAX = 2,
    localparam int SLOT_W             = $clog2(SLOT_COUNT),
    localparam int WORD_W             = KEY_WIDTH + TABLE_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 lookup_valid,
    input logic                 lookup_more,
    input logic [KEY_WIDTH-1:0] lookup_key,
    input logic [  TABLE_W-1:0] lookup_table,
    input logic                 lookup_parity,
    input logic [    TAG_W-1:0] lookup_tag,

    input logic              slot_open,
    input logic              rsp_valid,
    input logic              rsp_hit,
    input logic [SLOT_W-1:0] rsp_index,
    input logic              rsp_parity_error,
    input logic              rsp_missing,

    input logic [ACTION_W-1:0] rd_action,
    input logic                rd_uncorrectable,
    input logic                rd_held,

    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg,
    input atc_table_map_t                     table_map,
    input logic            [    ACTION_W-1:0] global_fail_action,
    input logic            [   LATENCY_W-1:0] device_latency,
    input logic                               started,
    input logic            [REGION_COUNT-1:0] fail_closed,
    input logic            [REGION_COUNT-1:0] flush,
    input logic            [REGION_COUNT-1:0] repair,
    input logic                               sweep_done,
    input logic                               sweep_error,
    input logic                               fault_rec_ready
);

  // A result leaves L+4 cycles after its beat, so the model keeps L+4 entries
  localparam int RESULT_DEPTH = DEVICE_LATENCY_MAX + 4;
  localparam logic [LATENCY_W-1:0] LATENCY_MIN = LATENCY_W'(DEVICE_LATENCY_MIN);
  localparam logic [LATENCY_W-1:0] LATENCY_MAX = LATENCY_W'(DEVICE_LATENCY_MAX);
  localparam atc_region_cfg_t CFG_ZERO = '0;
  localparam int RANGE_W = $bits(CFG_ZERO.size) + 1;

  logic                lookup_ready;
  logic                result_valid;
  logic                result_hit;
  logic [  SLOT_W-1:0] result_slot;
  logic [ACTION_W-1:0] result_action;
  logic [   TAG_W-1:0] result_tag;
  logic [STATUS_W-1:0] result_status;

  atc_search_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) search ();
  atc_action_if #(.SLOT_COUNT(SLOT_COUNT)) action ();
  atc_held_if #(.SLOT_COUNT(SLOT_COUNT)) held ();
  atc_region_if region ();
  atc_override_if override ();
  atc_init_if init ();
  atc_fault_if fault ();

  // Drive the ports from free inputs
  assign search.slot_open = slot_open;
  assign search.rsp_valid = rsp_valid;
  assign search.rsp_hit = rsp_hit;
  assign search.rsp_index = rsp_index;
  assign search.rsp_parity_error = rsp_parity_error;
  assign search.rsp_missing = rsp_missing;
  assign action.rd_action = rd_action;
  assign action.rd_uncorrectable = rd_uncorrectable;
  assign action.wr_valid = 1'b0;
  assign action.wr_slot = '0;
  assign action.wr_action = '0;
  assign held.rd_held = rd_held;
  assign region.cfg = region_cfg;
  assign region.global_fail_action = global_fail_action;
  assign region.device_latency = device_latency;
  assign region.started = started;
  assign region.scrub_enable = 1'b1;
  assign region.degraded = '0;
  assign region.fail_closed = fail_closed;
  assign region.batch_error = '0;
  assign region.table_map = table_map;
  assign override.flush = flush;
  assign override.repair = repair;
  assign override.busy_valid = '0;
  assign override.busy_slot = '0;
  assign override.busy_pair = '0;
  assign init.arb_done = sweep_done;
  assign init.arb_error = sweep_error;
  assign init.shadow_done = 1'b1;
  assign init.trie_done = 1'b1;
  assign init.free_done = 1'b1;
  assign fault.rec_ready = fault_rec_ready;

  atc_lkp #(
      .SLOT_COUNT        (SLOT_COUNT),
      .KEY_WIDTH         (KEY_WIDTH),
      .DEVICE_LATENCY_MAX(DEVICE_LATENCY_MAX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_valid (lookup_valid),
      .lookup_ready (lookup_ready),
      .lookup_more  (lookup_more),
      .lookup_key   (lookup_key),
      .lookup_table (lookup_table),
      .lookup_parity(lookup_parity),
      .lookup_tag   (lookup_tag),
      .result_valid (result_valid),
      .result_hit   (result_hit),
      .result_slot  (result_slot),
      .result_action(result_action),
      .result_tag   (result_tag),
      .result_status(result_status),
      .search       (search.lkp),
      .action       (action.reader),
      .held         (held.reader),
      .region       (region.unit),
      .override     (override.unit),
      .init         (init.sink),
      .fault        (fault.source)
  );

  // Start from reset
  logic first_cycle;

  atc_formal_start u_start (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle(first_cycle)
  );

  // The arbiter ends its sweep only after START, and START stays set until the next reset
  logic started_q;

  always_ff @(posedge clk) begin
    started_q <= rst_n && started;
  end

  always_comb begin
    if (rst_n) begin
      if (started_q) begin
        assume (started);
      end
      if (sweep_done) begin
        assume (started);
      end
    end
  end

  // The table map may change in any cycle, but is always a permutation
  always_comb begin
    assume (atc_map_is_permutation(table_map));
  end

  // Latch the device latency as the block must, clamped, until START
  logic [LATENCY_W-1:0] latency_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latency_q <= LATENCY_MAX;
    end else if (!started) begin
      if (device_latency < LATENCY_MIN) begin
        latency_q <= LATENCY_MIN;
      end else if (device_latency > LATENCY_MAX) begin
        latency_q <= LATENCY_MAX;
      end else begin
        latency_q <= device_latency;
      end
    end
  end

  // Classify each beat taken against the first beat held before it
  logic                 accept;
  logic                 held_q;
  logic [  TABLE_W-1:0] held_table_q;
  logic [    TAG_W-1:0] held_tag_q;
  logic [KEY_WIDTH-1:0] held_key_q;
  logic                 held_gap_q;
  logic                 held_op_valid_q;
  logic [TCAM_OP_W-1:0] held_op_q;
  logic [   WORD_W-1:0] held_word_q;
  logic                 stray_op_q;
  logic                 table_wide;
  logic                 pair_good;
  logic                 beat_result;
  logic                 beat_framing;
  logic [    TAG_W-1:0] beat_tag;
  logic [ REGION_W-1:0] result_region;
  logic                 wide_op;
  logic                 op_due;
  logic [TCAM_OP_W-1:0] op_due_code;
  logic [ REGION_W-1:0] beat_region;
  logic [ REGION_W-1:0] held_region_q;

  // A beat searches its table's map entry in its accept cycle
  assign accept = lookup_valid && lookup_ready;
  assign beat_region = table_map[lookup_table];
  assign table_wide = region_cfg[beat_region].enable && region_cfg[beat_region].acl &&
      region_cfg[beat_region].wide;
  assign pair_good = held_q && (lookup_table == held_table_q) && (lookup_tag == held_tag_q) &&
      table_wide;
  assign beat_result = accept && (held_q || !lookup_more);
  assign beat_framing = lookup_more ? held_q : (held_q ? !pair_good : table_wide);
  assign beat_tag = (lookup_more && held_q) ? held_tag_q : lookup_tag;
  assign result_region = (lookup_more && held_q) ? table_map[held_table_q] : beat_region;
  assign wide_op = search.req_valid && (search.req_op == TCAM_SEARCH_WIDE);
  assign op_due = accept && (lookup_more || (held_q ? pair_good : !table_wide));
  assign op_due_code = lookup_more ? TCAM_LOAD_KEY : (held_q ? TCAM_SEARCH_WIDE : TCAM_SEARCH);

  // Keep the held beat, the op issued with it, and whether any other lookup op came since
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      held_gap_q <= 1'b0;
      stray_op_q <= 1'b0;
    end else if (accept) begin
      held_q     <= lookup_more;
      held_gap_q <= 1'b0;
      stray_op_q <= 1'b0;
    end else begin
      held_gap_q <= held_q;
      if (search.req_valid) begin
        stray_op_q <= 1'b1;
      end
    end
    if (accept && lookup_more) begin
      held_table_q    <= lookup_table;
      held_tag_q      <= lookup_tag;
      held_key_q      <= lookup_key;
      held_region_q   <= beat_region;
      held_op_valid_q <= search.req_valid;
      held_op_q       <= search.req_op;
      held_word_q     <= search.req_word;
    end
  end

  // Expect one result per narrow request, pair or FRAMING case, L+4 cycles after its beat
  logic                due_valid_q       [RESULT_DEPTH];
  logic                due_framing_q     [RESULT_DEPTH];
  logic                due_gap_q         [RESULT_DEPTH];
  logic [   TAG_W-1:0] due_tag_q         [RESULT_DEPTH];
  logic [REGION_W-1:0] due_region_q      [RESULT_DEPTH];
  logic [         1:0] due_case_q        [RESULT_DEPTH];
  logic                due_valid;
  logic                due_framing;
  logic                due_gap;
  logic [   TAG_W-1:0] due_tag;
  logic [REGION_W-1:0] due_region;
  logic [         1:0] due_case;
  logic [         1:0] beat_case;
  logic                seen_framing_q;
  logic [REGION_W-1:0] response_region_q;

  // Name the framing cases for the covers
  localparam logic [1:0] CASE_REQUEST = 2'd0;
  localparam logic [1:0] CASE_ENDED = 2'd1;
  localparam logic [1:0] CASE_BAD_PAIR = 2'd2;
  localparam logic [1:0] CASE_LONE = 2'd3;

  always_comb begin
    beat_case = CASE_REQUEST;
    if (beat_framing) begin
      beat_case = lookup_more ? CASE_ENDED : (held_q ? CASE_BAD_PAIR : CASE_LONE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < RESULT_DEPTH; k++) begin
        due_valid_q[k] <= 1'b0;
      end
    end else begin
      due_valid_q[0] <= beat_result;
      for (int k = 1; k < RESULT_DEPTH; k++) begin
        due_valid_q[k] <= due_valid_q[k-1];
      end
    end
    due_framing_q[0] <= beat_framing;
    due_gap_q[0]     <= held_gap_q && !lookup_more;
    due_tag_q[0]     <= beat_tag;
    due_region_q[0]  <= result_region;
    due_case_q[0]    <= beat_case;
    for (int k = 1; k < RESULT_DEPTH; k++) begin
      due_framing_q[k] <= due_framing_q[k-1];
      due_gap_q[k]     <= due_gap_q[k-1];
      due_tag_q[k]     <= due_tag_q[k-1];
      due_region_q[k]  <= due_region_q[k-1];
      due_case_q[k]    <= due_case_q[k-1];
    end
  end

  // Entry k was recorded k+1 cycles ago
  always_comb begin
    due_valid   = 1'b0;
    due_framing = 1'b0;
    due_gap     = 1'b0;
    due_tag     = '0;
    due_region  = '0;
    due_case    = CASE_REQUEST;
    for (int k = 0; k < RESULT_DEPTH; k++) begin
      if (LATENCY_W'(k) == latency_q + LATENCY_W'(3)) begin
        due_valid   = due_valid_q[k];
        due_framing = due_framing_q[k];
        due_gap     = due_gap_q[k];
        due_tag     = due_tag_q[k];
        due_region  = due_region_q[k];
        due_case    = due_case_q[k];
      end
    end
  end

  // Keep the region of the context that the result was selected from
  always_ff @(posedge clk) begin
    response_region_q <= u_dut.response_context_q.region;
  end

  // Follow each kept-slot read to its result, with its answer and the range as the result was
  // selected
  logic                          held_read_q  [2];
  logic            [ SLOT_W-1:0] held_slot_q  [2];
  logic                          held_kept_q;
  atc_region_cfg_t               select_cfg_q;
  logic            [RANGE_W-1:0] rule_slot;
  logic                          rule_slot_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_read_q[0] <= 1'b0;
      held_read_q[1] <= 1'b0;
    end else begin
      held_read_q[0] <= held.rd_valid;
      held_read_q[1] <= held_read_q[0];
    end
    held_slot_q[0] <= held.rd_slot;
    held_slot_q[1] <= held_slot_q[0];
    held_kept_q <= rd_held;
    select_cfg_q <= region_cfg[u_dut.response_context_q.region];
  end

  assign rule_slot = RANGE_W'(held_slot_q[1]);
  assign rule_slot_ok = held_read_q[1] && !held_kept_q &&
      (rule_slot >= RANGE_W'(select_cfg_q.base)) &&
      (rule_slot < RANGE_W'(select_cfg_q.base) + RANGE_W'(select_cfg_q.size));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_framing_q <= 1'b0;
    end else if (result_valid && due_framing) begin
      seen_framing_q <= 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (!first_cycle && rst_n) begin
`ifdef PROVE_PAIRING
      // Beats are taken in every open slot after the sweep, so no property holds by refusing them
      a_ready_rule : assert (lookup_ready == (sweep_done && slot_open));

      // A SEARCH_WIDE directly follows the LOAD_KEY of the first beat it completes
      if (wide_op) begin
        a_wide_after_load :
        assert (held_q && held_op_valid_q && (held_op_q == TCAM_LOAD_KEY) &&
                (held_word_q == {WORD_HEAD, held_region_q, held_key_q}) && !stray_op_q && accept &&
                !lookup_more && (search.req_word == {WORD_TAIL, beat_region, lookup_key}));
      end

      // Only a good pair reaches the device as a SEARCH_WIDE, and every good pair does
      if (wide_op) begin
        a_wide_held : assert (accept && !lookup_more && pair_good);
      end
      if (accept && !lookup_more && pair_good) begin
        a_good_pair_wide : assert (wide_op);
      end

      // One result per request at L+4, with its tag, FRAMING exactly for the framing cases
      a_result_time : assert (result_valid == due_valid);
      if (result_valid) begin
        a_result_tag : assert (result_tag == due_tag);
        a_response_region : assert (response_region_q == due_region);
        a_framing : assert ((result_status == ST_FRAMING) == due_framing);
      end

      // The kept bit is read with the action word at the hit's index, and a hit reports a slot
      // inside its region's range, as read with the actions, that is not kept
      a_held_read : assert (held.rd_valid == action.rd_valid);
      if (held.rd_valid) begin
        a_held_read_slot :
        assert (rsp_valid && rsp_hit && (held.rd_slot == rsp_index) &&
                (action.rd_slot == rsp_index));
      end
      if (result_valid && result_hit) begin
        a_hit_in_region : assert (rule_slot_ok && (result_slot == held_slot_q[1]));
      end

      // A hit whose word was read takes it or fails ECC when the slot holds a rule, and fails
      // closed otherwise
      if (result_valid && (result_status == ST_ECC)) begin
        a_ecc_in_region : assert (rule_slot_ok);
      end
      if (result_valid && held_read_q[1]) begin
        a_held_hit_outcome :
        assert (rule_slot_ok ? (result_hit || (result_status == ST_ECC)) :
                               (!result_hit && (result_status == ST_FAIL_CLOSED)));
      end

      // A result's context takes its region from the map at its beat, and keeps it
      if (beat_result) begin
        a_context_region : assert (u_dut.accept_context.lookup.region == result_region);
      end

      // Every beat issues its own op in its own cycle, and no lookup op comes without a beat
      a_search_request : assert (search.req_valid == op_due);
      if (search.req_valid) begin
        a_search_op : assert (search.req_op == op_due_code);
        a_search_word :
        assert (search.req_word == {
          (search.req_op == TCAM_SEARCH_WIDE) ? WORD_TAIL : WORD_HEAD, beat_region, lookup_key
        });
      end

      // Helpers for induction: the block holds what the model holds
      h_latency_range : assert ((latency_q >= LATENCY_MIN) && (latency_q <= LATENCY_MAX));
      h_latency : assert (u_dut.latency_q == latency_q);
      h_held : assert (u_dut.held_q == held_q);
      if (held_q) begin
        h_held_request :
        assert ((u_dut.held_table_q == held_table_q) && (u_dut.held_tag_q == held_tag_q));
        h_held_load :
        assert (held_op_valid_q && (held_op_q == TCAM_LOAD_KEY) &&
                (held_word_q == {WORD_HEAD, held_region_q, held_key_q}) && !stray_op_q);
      end
`endif

`ifdef COVER_PAIRING
      // Reach the result of a good pair with a gap between its beats, of each framing case,
      // and of a gap pair after a FRAMING result in one trace
      c_pair_gap :
      cover (result_valid && due_gap && (due_case == CASE_REQUEST) && (result_status == ST_OK));
      c_framing_ended : cover (result_valid && (due_case == CASE_ENDED));
      c_framing_pair : cover (result_valid && (due_case == CASE_BAD_PAIR));
      c_framing_lone : cover (result_valid && (due_case == CASE_LONE));
      c_latency_max : cover (result_valid && (latency_q == LATENCY_MAX) && !due_framing);
      c_hit : cover (result_valid && result_hit);
      c_kept_fail_closed :
      cover (result_valid && held_read_q[1] && held_kept_q && (result_status == ST_FAIL_CLOSED));
      c_framing_then_pair :
      cover (result_valid && due_gap && (due_case == CASE_REQUEST) &&
                                   (result_status == ST_OK) && seen_framing_q);
`endif
    end
  end

endmodule
