// Lookup pipeline checker

module atc_lkp_chk
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    parameter int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int WORD_W = KEY_WIDTH + TABLE_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 lookup_valid,
    input logic                 lookup_ready,
    input logic                 lookup_more,
    input logic [KEY_WIDTH-1:0] lookup_key,
    input logic [  TABLE_W-1:0] lookup_table,
    input logic                 lookup_parity,
    input logic [    TAG_W-1:0] lookup_tag,

    input logic                result_valid,
    input logic                result_hit,
    input logic [  SLOT_W-1:0] result_slot,
    input logic [   TAG_W-1:0] result_tag,
    input logic [STATUS_W-1:0] result_status,

    input logic                 search_slot_open,
    input logic                 search_req_valid,
    input logic [TCAM_OP_W-1:0] search_req_op,
    input logic [   WORD_W-1:0] search_req_word,
    input logic                 search_rsp_valid,
    input logic                 search_rsp_hit,
    input logic [   SLOT_W-1:0] search_rsp_index,
    input logic                 search_rsp_missing,
    input logic                 search_rsp_parity_error,

    input logic              action_rd_valid,
    input logic [SLOT_W-1:0] action_rd_slot,
    input logic              held_rd_valid,
    input logic [SLOT_W-1:0] held_rd_slot,
    input logic              held_rd_held,
    input logic              init_done,

    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg,
    input atc_table_map_t                     table_map,

    input logic                         fault_rec_valid,
    input logic                         fault_rec_ready,
    input atc_fault_t                   fault_rec,
    input logic       [EVENT_COUNT-1:0] event_strobe,

    // Internal: latched latency, and the region of the context at acceptance and at the response
    input logic [LATENCY_W-1:0] latency,
    input logic [ REGION_W-1:0] accept_region,
    input logic                 response_valid,
    input logic [ REGION_W-1:0] response_region
);

  localparam int HISTORY_DEPTH = DEVICE_LATENCY_MAX + 5;
  localparam atc_region_cfg_t CFG_ZERO = '0;
  localparam int RANGE_W = $bits(CFG_ZERO.size) + 1;

  default clocking @(posedge clk);
  endclocking


  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  default disable iff (!rst_n || (reset_history_q != 2'b11));

  // Pair the beats as the packet processor sent them
  logic                 accept;
  logic                 held_q;
  logic [  TABLE_W-1:0] held_table_q;
  logic [    TAG_W-1:0] held_tag_q;
  logic                 table_wide;
  logic                 same_request;
  logic                 beat_result;
  logic                 beat_framing;
  logic [    TAG_W-1:0] beat_tag;
  logic                 op_due;
  logic [TCAM_OP_W-1:0] op_due_code;
  logic [ REGION_W-1:0] beat_region;
  logic [ REGION_W-1:0] result_region;

  // The region a beat searches is its table's map entry in its accept cycle
  assign accept = lookup_valid && lookup_ready;
  assign beat_region = table_map[lookup_table];
  assign table_wide = region_cfg[beat_region].enable && region_cfg[beat_region].acl &&
      region_cfg[beat_region].wide;
  assign same_request = held_q && (held_table_q == lookup_table) && (held_tag_q == lookup_tag);

  logic                held_parity_error_q;
  logic [REGION_W-1:0] held_region_q;
  logic                pair_parity_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (accept) begin
      held_q <= lookup_more;
    end
    if (accept && lookup_more) begin
      held_table_q        <= lookup_table;
      held_tag_q          <= lookup_tag;
      held_region_q       <= beat_region;
      held_parity_error_q <= !atc_key_parity_ok(lookup_key, lookup_table, lookup_parity);
    end
  end

  // A good pair whose first beat had bad parity
  assign pair_parity_error = accept && !lookup_more && same_request && table_wide &&
      held_parity_error_q;

  // A beat gives a result unless it is a first half with nothing held. FRAMING ends a held
  // half, a pair that is not one request on an enabled wide table, and a wide table's lone beat.
  always_comb begin
    beat_result = accept && (held_q || !lookup_more);
    beat_framing = 1'b0;
    beat_tag = lookup_tag;
    result_region = beat_region;
    op_due = accept;
    op_due_code = TCAM_SEARCH;
    if (accept && lookup_more) begin
      beat_framing = held_q;
      beat_tag = held_q ? held_tag_q : lookup_tag;
      result_region = held_q ? table_map[held_table_q] : beat_region;
      op_due_code = TCAM_LOAD_KEY;
    end else if (accept && held_q) begin
      beat_framing = !(same_request && table_wide);
      op_due = same_request && table_wide;
      op_due_code = TCAM_SEARCH_WIDE;
    end else if (accept) begin
      beat_framing = table_wide;
      op_due = !table_wide;
    end
  end

  // Keep the op issued with the held beat, and mark any lookup op since the last beat
  logic [KEY_WIDTH-1:0] held_key_q;
  logic                 held_op_valid_q;
  logic [TCAM_OP_W-1:0] held_op_q;
  logic [   WORD_W-1:0] held_word_q;
  logic                 stray_op_q;
  logic                 wide_issued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_op_q    <= 1'b0;
      wide_issued_q <= 1'b0;
    end else begin
      wide_issued_q <= search_req_valid && (search_req_op == TCAM_SEARCH_WIDE);
      if (accept) begin
        stray_op_q <= 1'b0;
      end else if (search_req_valid) begin
        stray_op_q <= 1'b1;
      end
    end
    if (accept && lookup_more) begin
      held_key_q      <= lookup_key;
      held_op_valid_q <= search_req_valid;
      held_op_q       <= search_req_op;
      held_word_q     <= search_req_word;
    end
  end

  // Track ops, results and their tags
  logic                 request_history_q       [HISTORY_DEPTH];
  logic [TCAM_OP_W-1:0] op_history_q            [HISTORY_DEPTH];
  logic                 result_history_q        [HISTORY_DEPTH];
  logic                 framing_history_q       [HISTORY_DEPTH];
  logic                 parity_history_q        [HISTORY_DEPTH];
  logic [    TAG_W-1:0] tag_history_q           [HISTORY_DEPTH];
  logic [ REGION_W-1:0] region_history_q        [HISTORY_DEPTH];
  logic [ REGION_W-1:0] response_due_region;
  logic                 response_due;
  logic [TCAM_OP_W-1:0] response_op;
  logic                 result_due;
  logic                 result_due_framing;
  logic                 result_due_first_parity;
  logic [    TAG_W-1:0] result_due_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < HISTORY_DEPTH; k++) begin
        request_history_q[k] <= 1'b0;
        result_history_q[k]  <= 1'b0;
      end
    end else begin
      request_history_q[0] <= search_req_valid;
      result_history_q[0]  <= beat_result;
      for (int k = 1; k < HISTORY_DEPTH; k++) begin
        request_history_q[k] <= request_history_q[k-1];
        result_history_q[k]  <= result_history_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    op_history_q[0] <= search_req_op;
    framing_history_q[0] <= beat_framing;
    parity_history_q[0] <= pair_parity_error;
    tag_history_q[0] <= beat_tag;
    region_history_q[0] <= result_region;
    for (int k = 1; k < HISTORY_DEPTH; k++) begin
      op_history_q[k] <= op_history_q[k-1];
      framing_history_q[k] <= framing_history_q[k-1];
      parity_history_q[k] <= parity_history_q[k-1];
      tag_history_q[k] <= tag_history_q[k-1];
      region_history_q[k] <= region_history_q[k-1];
    end
  end

  // Entry k was recorded k+1 cycles ago
  always_comb begin
    response_due = 1'b0;
    response_op = TCAM_SEARCH;
    result_due = 1'b0;
    result_due_framing = 1'b0;
    result_due_first_parity = 1'b0;
    result_due_tag = '0;
    response_due_region = '0;
    for (int k = 0; k < HISTORY_DEPTH; k++) begin
      if (LATENCY_W'(k) == latency + 1'b1) begin
        response_due = request_history_q[k];
        response_op  = op_history_q[k];
      end
      if ((k >= 2) && (LATENCY_W'(k - 2) == latency)) begin
        response_due_region = region_history_q[k];
      end
      if ((k >= 3) && (LATENCY_W'(k - 3) == latency)) begin
        result_due = result_history_q[k];
        result_due_framing = framing_history_q[k];
        result_due_first_parity = parity_history_q[k];
        result_due_tag = tag_history_q[k];
      end
    end
  end

  // Keep the outcome of the last LOAD_KEY, and mark a SEARCH_WIDE response whose pair had a
  // device error on either op; its result leaves two cycles later
  logic       load_error_q;
  logic [1:0] pair_device_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_error_q        <= 1'b0;
      pair_device_error_q <= '0;
    end else begin
      if (search_rsp_valid && (response_op == TCAM_LOAD_KEY)) begin
        load_error_q <= search_rsp_missing || search_rsp_parity_error;
      end
      pair_device_error_q <= {
        pair_device_error_q[0],
        search_rsp_valid && (response_op == TCAM_SEARCH_WIDE) &&
            (load_error_q || search_rsp_missing || search_rsp_parity_error)
      };
    end
  end

  // Follow the kept-slot read to its result: the slot read, its answer and the region's range
  // as the result was selected
  logic                          held_read_q        [2];
  logic            [ SLOT_W-1:0] held_slot_q        [2];
  logic                          held_kept_q;
  atc_region_cfg_t               select_cfg_q;
  logic            [RANGE_W-1:0] rule_slot;
  logic                          rule_slot_in_range;
  logic                          rule_slot_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_read_q[0] <= 1'b0;
      held_read_q[1] <= 1'b0;
    end else begin
      held_read_q[0] <= held_rd_valid;
      held_read_q[1] <= held_read_q[0];
    end
    held_slot_q[0] <= held_rd_slot;
    held_slot_q[1] <= held_slot_q[0];
    held_kept_q <= held_rd_held;
    select_cfg_q <= region_cfg[response_region];
  end

  assign rule_slot = RANGE_W'(held_slot_q[1]);
  assign rule_slot_in_range = (rule_slot >= RANGE_W'(select_cfg_q.base)) &&
      (rule_slot < RANGE_W'(select_cfg_q.base) + RANGE_W'(select_cfg_q.size));
  assign rule_slot_ok = held_read_q[1] && !held_kept_q && rule_slot_in_range;

  // Ready only after init, outside the reserved slot and out of reset
  a_ready_rule :
  assert property (lookup_ready == (init_done && search_slot_open));

  a_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !lookup_ready);

  // Each beat issues its op in the same cycle, and a beat that ends in FRAMING issues none
  a_search_request :
  assert property (search_req_valid == op_due);

  a_search_op :
  assert property (search_req_valid |-> search_req_op == op_due_code);

  a_search_word :
  assert property (search_req_valid |-> search_req_word == {
    (search_req_op == TCAM_SEARCH_WIDE) ? WORD_TAIL : WORD_HEAD, beat_region, lookup_key
  });

  // A search names the map entry of its table in its issue cycle, and so does its context
  a_search_region :
  assert property (search_req_valid && (search_req_op != TCAM_LOAD_KEY) |->
                   search_req_word[KEY_WIDTH+:REGION_W] == table_map[lookup_table]);

  a_search_context_region :
  assert property (search_req_valid && (search_req_op != TCAM_LOAD_KEY) |->
                   accept_region == table_map[lookup_table]);

  // Every result's context names the region taken at its beat: its own table's entry, or for a
  // held beat ended by a new first half, the held table's entry in the ending cycle
  a_context_region :
  assert property (beat_result |-> accept_region == result_region);

  // The map is read only at acceptance, so the response stage still has the region of the beat
  a_response_region :
  assert property (response_valid |-> response_region == response_due_region);

  // SEARCH_WIDE only for a held first half of the same table and tag on an enabled wide table
  a_wide_held :
  assert property (search_req_valid && (search_req_op == TCAM_SEARCH_WIDE) |->
                   accept && !lookup_more && same_request && table_wide);

  a_good_pair_wide :
  assert property (accept && !lookup_more && same_request && table_wide |->
                   search_req_valid && (search_req_op == TCAM_SEARCH_WIDE));

  // Among lookup ops, SEARCH_WIDE directly follows the LOAD_KEY of the first beat it completes
  a_wide_after_load :
  assert property (search_req_valid && (search_req_op == TCAM_SEARCH_WIDE) |->
                   held_q && held_op_valid_q && (held_op_q == TCAM_LOAD_KEY) &&
                   (held_word_q == {WORD_HEAD, held_region_q, held_key_q}) && !stray_op_q &&
                   accept && !lookup_more &&
                   (search_req_word == {WORD_TAIL, beat_region, lookup_key}));

  a_wide_count :
  assert property (event_strobe[EV_WIDE_SEARCHES] == wide_issued_q);

  // Responses arrive L+2 cycles after the op
  a_response_time :
  assert property (search_rsp_valid == response_due);

  a_action_read :
  assert property (action_rd_valid |-> search_rsp_valid);

  // The kept bit is read with the action word, at the index of a hit
  a_held_read :
  assert property (held_rd_valid == action_rd_valid);

  a_held_read_slot :
  assert property (held_rd_valid |->
                   search_rsp_valid && search_rsp_hit && (held_rd_slot == search_rsp_index) &&
                   (action_rd_slot == search_rsp_index));

  // A hit reports a slot inside its region's range, as read with the actions, that is not kept
  a_hit_in_region :
  assert property (result_valid && result_hit |-> rule_slot_ok && (result_slot == held_slot_q[1]));

  // The ECC row comes after the kept-slot row, so only a slot that holds a rule can fail ECC
  a_ecc_in_region :
  assert property (result_valid && (result_status == ST_ECC) |-> rule_slot_ok);

  // A hit read for its action either takes it, fails ECC, or fails closed on a slot with no rule
  a_held_hit_outcome :
  assert property (result_valid && held_read_q[1] |->
                   (rule_slot_ok ? (result_hit || (result_status == ST_ECC)) :
                                   (!result_hit && (result_status == ST_FAIL_CLOSED))));

  a_fail_closed_count :
  assert property (event_strobe[EV_FAIL_CLOSED_RESULTS] ==
                   (result_valid && (result_status == ST_FAIL_CLOSED)));

  // One result L+4 cycles after each beat that ends a request and none otherwise
  a_result_time :
  assert property (result_valid == result_due);

  a_result_tag :
  assert property (result_valid |-> result_tag == result_due_tag);

  // FRAMING exactly for the framing cases, counted with the result
  a_framing :
  assert property (result_valid |-> (result_status == ST_FRAMING) == result_due_framing);

  a_search_count :
  assert property (event_strobe[EV_SEARCHES] == result_valid);

  a_framing_count :
  assert property (event_strobe[EV_FRAMING] == (result_valid && (result_status == ST_FRAMING)));

  // Result fields agree with the status
  a_status_legal :
  assert property (result_valid |-> result_status <= ST_FRAMING);

  a_hit_ok :
  assert property (result_valid && result_hit |-> result_status == ST_OK);

  a_error_no_hit :
  assert property (result_valid && (result_status != ST_OK) |-> !result_hit && (result_slot == '0));

  // The first beat's errors reach the pair's result: its key parity, then a LOAD_KEY error
  a_first_beat_parity :
  assert property (result_valid && result_due_first_parity |-> result_status == ST_KEY_PARITY);

  a_pair_device_error :
  assert property (result_valid && pair_device_error_q[1] |-> !result_hit &&
                   ((result_status == ST_KEY_PARITY) || (result_status == ST_FAIL_CLOSED) ||
                    (result_status == ST_DEVICE_ERROR)));

  a_miss_slot_zero :
  assert property (result_valid && !result_hit |-> result_slot == '0);

  // Fault record held until taken
  a_record_hold :
  assert property (fault_rec_valid && !fault_rec_ready |=> fault_rec_valid && $stable(fault_rec));

endmodule
