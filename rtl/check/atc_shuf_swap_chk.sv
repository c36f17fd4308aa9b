// Update engine table swap checker

module atc_shuf_swap_chk
  import atc_pkg::*;
#(
    parameter int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX
) (
    input logic clk,
    input logic rst_n,

    // Plan
    input logic                          plan_valid,
    input logic                          plan_ready,
    input atc_opcode_e                   plan_opcode,
    input atc_reason_e                   plan_reason,
    input logic           [REGION_W-1:0] plan_region,
    input logic                          plan_batch_named,
    input atc_table_map_t                plan_table_map,
    input atc_table_map_t                current_map,

    // Completion and execute stage
    input logic     cpl_valid,
    input atc_cpl_t cpl_record,
    input logic     exec_done,

    // Swap channel
    input logic                              swap_commit,
    input atc_table_map_t                    swap_table_map,
    input logic           [REGION_COUNT-1:0] swap_batch_set,
    input logic           [REGION_COUNT-1:0] swap_batch_clear
);

  localparam int LOOKUP_WAIT = DEVICE_LATENCY_MAX + (LOOKUP_LATENCY_MAX - atc_pkg::DEVICE_LATENCY_MAX);
  localparam int POINT_AGE_W = $clog2(LOOKUP_WAIT + 1);
  localparam int COMMIT_BUDGET = 8;
  localparam int START_AGE_W = $clog2(COMMIT_BUDGET + 1);

  // Failed assertions, read by testbenches before they report a pass
  int unsigned failures = 0;

  logic plan_taken;
  logic open_q;
  atc_opcode_e opcode_q;
  logic rejected_q;
  logic [REGION_W-1:0] region_q;
  logic named_q;
  atc_table_map_t new_map_q;
  logic differs_q;
  logic committed_q;
  logic [START_AGE_W-1:0] start_age_q;
  logic [POINT_AGE_W-1:0] point_age_q;
  logic offered_q;
  atc_reason_e offered_reason_q;
  logic pulsed_q;
  logic swap_ok;
  logic first_offer;
  atc_reason_e first_reason;
  logic [REGION_COUNT-1:0] region_bit;
  logic [REGION_COUNT-1:0] expected_set;
  logic [REGION_COUNT-1:0] expected_clear;
  logic event_owed;

  assign plan_taken = plan_valid && plan_ready;
  assign swap_ok = open_q && (opcode_q == OPC_SWAP) && !rejected_q;

  // Track the command from its plan to its exec done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      opcode_q <= OPC_NONE;
      rejected_q <= 1'b0;
      region_q <= '0;
      named_q <= 1'b0;
      new_map_q <= TABLE_MAP_IDENTITY;
      differs_q <= 1'b0;
    end else if (plan_taken) begin
      open_q <= 1'b1;
      opcode_q <= plan_opcode;
      rejected_q <= (plan_reason != RSN_OK);
      region_q <= plan_region;
      named_q <= plan_batch_named;
      new_map_q <= plan_table_map;
      differs_q <= (plan_table_map != current_map);
    end else if (exec_done) begin
      open_q <= 1'b0;
    end
  end

  // Count cycles from the start and from the swap point
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_q <= 1'b0;
      start_age_q <= '0;
      point_age_q <= '0;
    end else begin
      if (plan_taken) begin
        committed_q <= 1'b0;
        start_age_q <= START_AGE_W'(1);
      end else if (start_age_q != START_AGE_W'(COMMIT_BUDGET)) begin
        start_age_q <= start_age_q + 1'b1;
      end
      if (swap_commit) begin
        committed_q <= 1'b1;
        point_age_q <= '0;
      end else if (point_age_q != POINT_AGE_W'(LOOKUP_WAIT)) begin
        point_age_q <= point_age_q + 1'b1;
      end
    end
  end

  // Follow the completion offer and the batch events seen for it
  assign first_offer  = cpl_valid && open_q && !offered_q;
  assign first_reason = atc_reason_e'(cpl_record.reason);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
      offered_reason_q <= RSN_OK;
      pulsed_q <= 1'b0;
    end else if (plan_taken) begin
      offered_q <= 1'b0;
      pulsed_q  <= 1'b0;
    end else begin
      if (first_offer) begin
        offered_q <= 1'b1;
        offered_reason_q <= first_reason;
      end
      if ((swap_batch_set != '0) || (swap_batch_clear != '0)) begin
        pulsed_q <= 1'b1;
      end
    end
  end

  // Derive the events owed at the first offer of a completion
  always_comb begin
    region_bit = '0;
    region_bit[region_q] = 1'b1;
    expected_set = '0;
    expected_clear = '0;
    if (first_offer) begin
      if (first_reason == RSN_FETCH_ERROR) begin
        expected_set = '1;
      end else if ((first_reason != RSN_OK) && named_q) begin
        expected_set = region_bit;
      end else if ((first_reason == RSN_OK) && (opcode_q == OPC_FLUSH_REGION)) begin
        expected_clear = region_bit;
      end
    end
  end

  assign event_owed = (offered_reason_q == RSN_FETCH_ERROR)
      || ((offered_reason_q != RSN_OK) && named_q)
      || ((offered_reason_q == RSN_OK) && (opcode_q == OPC_FLUSH_REGION));

  // Nothing on the swap channel while in reset
  a_swap_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !swap_commit && (swap_batch_set == '0) && (swap_batch_clear == '0))
  else begin
    failures++;
    $error("swap channel active during reset");
  end

  // A commit belongs to a SWAP that passed its checks, once
  a_swap_commit_in_swap :
  assert property (@(posedge clk) disable iff (!rst_n) swap_commit |-> swap_ok)
  else begin
    failures++;
    $error("table map committed outside a SWAP with reason OK");
  end

  a_swap_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) swap_commit |-> !committed_q)
  else begin
    failures++;
    $error("SWAP committed twice");
  end

  a_swap_rejected_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_q && (opcode_q == OPC_SWAP) && rejected_q |-> !swap_commit)
  else begin
    failures++;
    $error("rejected SWAP committed");
  end

  // The committed map is the SWAP's own, a permutation that differs from the current map
  a_swap_commit_map :
  assert property (@(posedge clk) disable iff (!rst_n) swap_commit |-> swap_table_map == new_map_q)
  else begin
    failures++;
    $error("committed map %h differs from the SWAP's %h", $sampled(swap_table_map),
           $sampled(new_map_q));
  end

  a_swap_map_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) swap_commit |-> atc_map_is_permutation(
      swap_table_map
  ))
  else begin
    failures++;
    $error("committed map %h is not a permutation", $sampled(swap_table_map));
  end

  a_swap_equal_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) swap_commit |-> differs_q)
  else begin
    failures++;
    $error("SWAP committed the map already in force");
  end

  // A changing SWAP commits within its budget and before its completion
  a_swap_commit_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_ok && differs_q && !committed_q && !swap_commit
      |-> start_age_q != START_AGE_W'(COMMIT_BUDGET))
  else begin
    failures++;
    $error("SWAP not committed within %0d cycles of its start", COMMIT_BUDGET);
  end

  a_swap_cpl_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && swap_ok && differs_q |-> committed_q)
  else begin
    failures++;
    $error("SWAP completion offered before its commit");
  end

  // Searches accepted before the swap point have returned before the completion
  a_swap_cpl_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && swap_ok && committed_q |-> point_age_q == POINT_AGE_W'(LOOKUP_WAIT))
  else begin
    failures++;
    $error("SWAP completion offered %0d cycles after the swap point", $sampled(point_age_q));
  end

  a_swap_cpl_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && open_q && (opcode_q == OPC_SWAP)
      |-> (cpl_record.handle == '0) && (cpl_record.slot == '0) && (cpl_record.moves == '0)
      && (cpl_record.rule_priority == '0) && (cpl_record.action == '0)
      && (cpl_record.key == '0) && (cpl_record.mask == '0))
  else begin
    failures++;
    $error("SWAP completion carries a field other than index, opcode and reason");
  end

  // Batch events come only at the first offer of a completion, as its reason asks
  a_batch_set_events :
  assert property (@(posedge clk) disable iff (!rst_n) swap_batch_set == expected_set)
  else begin
    failures++;
    $error("batch set %b, expected %b", $sampled(swap_batch_set), $sampled(expected_set));
  end

  a_batch_clear_events :
  assert property (@(posedge clk) disable iff (!rst_n) swap_batch_clear == expected_clear)
  else begin
    failures++;
    $error("batch clear %b, expected %b", $sampled(swap_batch_clear), $sampled(expected_clear));
  end

  a_batch_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_done && open_q && offered_q && event_owed |-> pulsed_q)
  else begin
    failures++;
    $error("exec done before the command's batch event");
  end

endmodule
