// Placement checker

module atc_plan_chk
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input logic        [CMD_INDEX_W-1:0] cmd_index,
    input atc_opcode_e                   cmd_opcode,
    input atc_reason_e                   cmd_reason,
    input logic        [   REGION_W-1:0] cmd_region,
    input logic        [     SLOT_W-1:0] cmd_slot,

    input logic                           plan_valid,
    input logic                           plan_ready,
    input logic        [ CMD_INDEX_W-1:0] plan_index,
    input atc_opcode_e                    plan_opcode,
    input atc_reason_e                    plan_reason,
    input logic        [      SLOT_W-1:0] plan_target,
    input logic        [MOVE_COUNT_W-1:0] plan_move_count,
    input logic        [      SLOT_W-1:0] plan_first_dst,

    input logic                      trie_req_valid,
    input logic                      trie_req_ready,
    input atc_trie_op_e              trie_req_op,
    input logic                      trie_rsp_valid,
    input logic                      trie_rsp_lo_valid,
    input logic         [SLOT_W-1:0] trie_rsp_lo,
    input logic                      trie_rsp_hi_valid,
    input logic         [SLOT_W-1:0] trie_rsp_hi,
    input logic                      free_req_valid,
    input logic                      free_req_ready,
    input atc_free_op_e              free_req_op,
    input logic         [SLOT_W-1:0] free_req_lo,
    input logic         [SLOT_W-1:0] free_req_hi,
    input logic                      free_rsp_valid,
    input logic                      free_rsp_lo_valid,
    input logic         [SLOT_W-1:0] free_rsp_lo,
    input logic                      free_rsp_hi_valid,
    input logic         [SLOT_W-1:0] free_rsp_hi,

    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg
);

  localparam int BOUND_W = 14;

  logic                          held;
  logic        [CMD_INDEX_W-1:0] held_index;
  atc_opcode_e                   held_opcode;
  atc_reason_e                   held_reason;
  logic        [   REGION_W-1:0] held_region;
  logic        [    BOUND_W-1:0] region_first;
  logic        [    BOUND_W-1:0] region_last;
  logic                          trie_pending;
  logic                          free_pending;
  logic                          band_pending;
  logic                          placed_ok;
  logic                          window_lo_valid;
  logic        [     SLOT_W-1:0] window_lo;
  logic                          window_hi_valid;
  logic        [     SLOT_W-1:0] window_hi;

  // Remember the command in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_index <= '0;
      held_opcode <= OPC_NONE;
      held_reason <= RSN_OK;
      held_region <= '0;
      trie_pending <= 1'b0;
      free_pending <= 1'b0;
      band_pending <= 1'b0;
      window_lo_valid <= 1'b0;
      window_lo <= '0;
      window_hi_valid <= 1'b0;
      window_hi <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        held <= 1'b1;
        held_index <= cmd_index;
        held_opcode <= cmd_opcode;
        held_reason <= cmd_reason;
        held_region <= cmd_region;
      end else if (plan_valid && plan_ready) begin
        held <= 1'b0;
      end
      if (trie_req_valid && trie_req_ready) begin
        trie_pending <= 1'b1;
      end else if (trie_rsp_valid) begin
        trie_pending <= 1'b0;
      end
      if (free_req_valid && free_req_ready) begin
        free_pending <= 1'b1;
      end else if (free_rsp_valid) begin
        free_pending <= 1'b0;
      end
      if (free_req_valid && free_req_ready) begin
        band_pending <= (free_req_op == FREE_BAND_WINDOW);
      end else if (free_rsp_valid) begin
        band_pending <= 1'b0;
      end

      // Keep the last window given by the trie walk or the band table
      if (trie_rsp_valid) begin
        window_lo_valid <= trie_rsp_lo_valid;
        window_lo <= trie_rsp_lo;
        window_hi_valid <= trie_rsp_hi_valid;
        window_hi <= trie_rsp_hi;
      end else if (free_rsp_valid && band_pending) begin
        window_lo_valid <= free_rsp_lo_valid;
        window_lo <= free_rsp_lo;
        window_hi_valid <= free_rsp_hi_valid;
        window_hi <= free_rsp_hi;
      end
    end
  end

  assign region_first = BOUND_W'(region_cfg[held_region].base);
  assign region_last = BOUND_W'(region_cfg[held_region].base) +
      BOUND_W'(region_cfg[held_region].size) - 1'b1;
  assign placed_ok = (held_opcode == OPC_INSERT) && (plan_reason == RSN_OK);

  // Handshakes
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_index
  ) && $stable(
      cmd_opcode
  ) && $stable(
      cmd_reason
  ) && $stable(
      cmd_region
  ) && $stable(
      cmd_slot
  ))
  else $error("plan: command changed while waiting");

  a_plan_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && !plan_ready |=> plan_valid && $stable(
      plan_index
  ) && $stable(
      plan_opcode
  ) && $stable(
      plan_reason
  ) && $stable(
      plan_target
  ))
  else $error("plan: plan changed while waiting");

  a_trie_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      trie_req_valid && !trie_req_ready |=> trie_req_valid && $stable(
      trie_req_op
  ))
  else $error("plan: trie request dropped while waiting");

  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_req_valid && !free_req_ready |=> free_req_valid && $stable(
      free_req_op
  ) && $stable(
      free_req_lo
  ) && $stable(
      free_req_hi
  ))
  else $error("plan: free request changed while waiting");

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_ready)
  else $error("plan: command ready during reset");

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !plan_valid && !trie_req_valid && !free_req_valid)
  else $error("plan: request or plan offered during reset");

  // One command and one request at a time
  a_plan_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid |-> held)
  else $error("plan: plan without a command");

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> !cmd_ready)
  else $error("plan: second command taken");

  a_one_trie_request :
  assert property (@(posedge clk) disable iff (!rst_n) trie_pending |-> !trie_req_valid)
  else $error("plan: trie request while one is outstanding");

  a_one_free_request :
  assert property (@(posedge clk) disable iff (!rst_n) free_pending |-> !free_req_valid)
  else $error("plan: free request while one is outstanding");

  a_find_range_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_req_valid && (free_req_op == FREE_FIND) |-> free_req_lo <= free_req_hi)
  else $error("plan: empty search range sent");

  // Plan contents
  a_same_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid |-> (plan_index == held_index) && (plan_opcode == held_opcode))
  else $error("plan: command fields changed");

  a_no_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid |-> (plan_move_count == '0) && (plan_first_dst == plan_target))
  else $error("plan: moves planned");

  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && ((held_opcode != OPC_INSERT) || (held_reason != RSN_OK)) |->
      plan_reason == held_reason)
  else $error("plan: rejected or non-insert command changed");

  a_insert_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && (held_opcode == OPC_INSERT) && (held_reason == RSN_OK) |->
      (plan_reason == RSN_OK) || (plan_reason == RSN_DUPLICATE_PREFIX) ||
      (plan_reason == RSN_ECC_ERROR) || (plan_reason == RSN_NO_PLACEMENT))
  else $error("plan: unexpected insert reason");

  a_target_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && placed_ok |->
      (BOUND_W'(plan_target) >= region_first) && (BOUND_W'(plan_target) <= region_last))
  else $error("plan: target outside the region");

  a_target_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && placed_ok |->
      (!window_lo_valid || (plan_target > window_lo)) &&
      (!window_hi_valid || (plan_target < window_hi)))
  else $error("plan: target outside the placement window");

  a_find_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_req_valid && (free_req_op == FREE_FIND) |->
      (BOUND_W'(free_req_lo) >= region_first) && (BOUND_W'(free_req_hi) <= region_last))
  else $error("plan: search range outside the region");

endmodule
