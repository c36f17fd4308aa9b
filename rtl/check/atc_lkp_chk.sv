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
    input logic [KEY_WIDTH-1:0] lookup_key,
    input logic [  TABLE_W-1:0] lookup_table,
    input logic [    TAG_W-1:0] lookup_tag,

    input logic                result_valid,
    input logic                result_hit,
    input logic [  SLOT_W-1:0] result_slot,
    input logic [   TAG_W-1:0] result_tag,
    input logic [STATUS_W-1:0] result_status,

    input logic              search_slot_open,
    input logic              search_req_valid,
    input logic [WORD_W-1:0] search_req_word,
    input logic              search_rsp_valid,

    input logic action_rd_valid,
    input logic init_done,

    input logic       fault_rec_valid,
    input logic       fault_rec_ready,
    input atc_fault_t fault_rec,

    // Internal: latched latency
    input logic [LATENCY_W-1:0] latency
);

  localparam int HISTORY_DEPTH = DEVICE_LATENCY_MAX + 5;

  default clocking @(posedge clk);
  endclocking


  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  default disable iff (!rst_n || (reset_history_q != 2'b11));

  // Track accepted requests and their tags
  logic             accept;
  logic             accept_history_q[HISTORY_DEPTH];
  logic [TAG_W-1:0] tag_history_q   [HISTORY_DEPTH];
  logic             response_due;
  logic             result_due;
  logic [TAG_W-1:0] result_due_tag;

  assign accept = lookup_valid && lookup_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < HISTORY_DEPTH; k++) begin
        accept_history_q[k] <= 1'b0;
      end
    end else begin
      accept_history_q[0] <= accept;
      for (int k = 1; k < HISTORY_DEPTH; k++) begin
        accept_history_q[k] <= accept_history_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_history_q[0] <= lookup_tag;
    for (int k = 1; k < HISTORY_DEPTH; k++) begin
      tag_history_q[k] <= tag_history_q[k-1];
    end
  end

  // Entry k was accepted k+1 cycles ago
  always_comb begin
    response_due = 1'b0;
    result_due = 1'b0;
    result_due_tag = '0;
    for (int k = 0; k < HISTORY_DEPTH; k++) begin
      if (LATENCY_W'(k) == latency + 1'b1) begin
        response_due = accept_history_q[k];
      end
      if ((k >= 3) && (LATENCY_W'(k - 3) == latency)) begin
        result_due = accept_history_q[k];
        result_due_tag = tag_history_q[k];
      end
    end
  end

  // Ready only after init, outside the reserved slot and out of reset
  a_ready_rule :
  assert property (lookup_ready == (init_done && search_slot_open));

  a_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !lookup_ready);

  // Accepted requests go to the arbiter in the same cycle
  a_search_request :
  assert property (search_req_valid == accept);

  a_search_word :
  assert property (accept |-> search_req_word == {1'b0, lookup_table, lookup_key});

  // Responses arrive L+2 cycles after acceptance
  a_response_time :
  assert property (search_rsp_valid == response_due);

  a_action_read :
  assert property (action_rd_valid |-> search_rsp_valid);

  // One result L+4 cycles after each acceptance and none otherwise
  a_result_time :
  assert property (result_valid == result_due);

  a_result_tag :
  assert property (result_valid |-> result_tag == result_due_tag);

  // Result fields agree with the status
  a_status_legal :
  assert property (result_valid |-> result_status <= ST_FAIL_CLOSED);

  a_hit_ok :
  assert property (result_valid && result_hit |-> result_status == ST_OK);

  a_error_no_hit :
  assert property (result_valid && (result_status != ST_OK) |-> !result_hit && (result_slot == '0));

  a_miss_slot_zero :
  assert property (result_valid && !result_hit |-> result_slot == '0);

  // Fault record held until taken
  a_record_hold :
  assert property (fault_rec_valid && !fault_rec_ready |=> fault_rec_valid && $stable(fault_rec));

endmodule
