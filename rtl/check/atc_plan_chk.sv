// Placement checker

module atc_plan_chk
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT   = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH    = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W       = $clog2(SLOT_COUNT),
    localparam int MOVE_INDEX_W = $clog2(MOVE_MAX)
) (
    input logic clk,
    input logic rst_n,

    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input logic        [CMD_INDEX_W-1:0] cmd_index,
    input atc_opcode_e                   cmd_opcode,
    input atc_reason_e                   cmd_reason,
    input logic        [   REGION_W-1:0] cmd_region,
    input logic                          cmd_acl,
    input logic        [     SLOT_W-1:0] cmd_slot,
    input logic                          cmd_wide,
    input logic                          cmd_extended,
    input logic        [CMD_INDEX_W-1:0] cmd_ext_index,
    input logic        [  KEY_WIDTH-1:0] cmd_tail_key,
    input logic        [  KEY_WIDTH-1:0] cmd_tail_mask,

    input logic                           plan_valid,
    input logic                           plan_ready,
    input logic        [ CMD_INDEX_W-1:0] plan_index,
    input atc_opcode_e                    plan_opcode,
    input atc_reason_e                    plan_reason,
    input logic                           plan_wide,
    input logic                           plan_extended,
    input logic        [ CMD_INDEX_W-1:0] plan_ext_index,
    input logic        [   KEY_WIDTH-1:0] plan_tail_key,
    input logic        [   KEY_WIDTH-1:0] plan_tail_mask,
    input logic        [      SLOT_W-1:0] plan_target,
    input logic        [MOVE_COUNT_W-1:0] plan_move_count,
    input logic        [      SLOT_W-1:0] plan_first_dst,
    input logic        [MOVE_INDEX_W-1:0] plan_move_index,
    input logic        [      SLOT_W-1:0] plan_move_src,

    input logic                          trie_req_valid,
    input logic                          trie_req_ready,
    input atc_trie_op_e                  trie_req_op,
    input logic                          trie_rsp_valid,
    input logic                          trie_rsp_lo_valid,
    input logic         [    SLOT_W-1:0] trie_rsp_lo,
    input logic                          trie_rsp_hi_valid,
    input logic         [    SLOT_W-1:0] trie_rsp_hi,
    input logic                          free_req_valid,
    input logic                          free_req_ready,
    input atc_free_op_e                  free_req_op,
    input logic         [    SLOT_W-1:0] free_req_lo,
    input logic         [    SLOT_W-1:0] free_req_hi,
    input logic                          free_req_used,
    input logic                          free_req_first,
    input logic                          free_req_pair,
    input logic                          free_rsp_valid,
    input logic                          free_rsp_found,
    input logic         [    SLOT_W-1:0] free_rsp_slot,
    input logic                          free_rsp_lo_valid,
    input logic         [    SLOT_W-1:0] free_rsp_lo,
    input logic                          free_rsp_hi_valid,
    input logic         [    SLOT_W-1:0] free_rsp_hi,
    input logic         [PRIORITY_W-1:0] free_rsp_priority,

    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg
);

  localparam int BOUND_W = 14;

  logic                           held;
  logic        [ CMD_INDEX_W-1:0] held_index;
  atc_opcode_e                    held_opcode;
  atc_reason_e                    held_reason;
  logic        [    REGION_W-1:0] held_region;
  logic                           held_acl;
  logic                           held_wide;
  logic                           held_extended;
  logic        [ CMD_INDEX_W-1:0] held_ext_index;
  logic        [   KEY_WIDTH-1:0] held_tail_key;
  logic        [   KEY_WIDTH-1:0] held_tail_mask;
  logic                           held_pair;
  logic        [     BOUND_W-1:0] region_first;
  logic        [     BOUND_W-1:0] region_last;
  logic                           trie_pending;
  logic                           walk_pending;
  logic        [             1:0] free_count;
  logic        [             1:0] free_band;
  logic        [             1:0] free_search;
  logic        [             1:0] free_first;
  logic        [             1:0] free_next;
  logic        [             1:0] free_rule;
  logic                           free_take;
  logic                           free_pop;
  logic                           push_index;
  logic                           band_pending;
  logic                           search_pending;
  logic                           placed_ok;
  logic                           moving;
  logic                           window_lo_valid;
  logic        [      SLOT_W-1:0] window_lo;
  logic                           window_hi_valid;
  logic        [      SLOT_W-1:0] window_hi;
  logic                           free_seen;
  logic                           free_seen_up;
  logic        [      SLOT_W-1:0] free_slot_up;
  logic                           free_seen_down;
  logic        [      SLOT_W-1:0] free_slot_down;
  logic                           search_first;
  logic        [MOVE_COUNT_W-1:0] last_index;

  // Free map requests in flight, oldest at index 0: up to two searches, or one band operation
  assign free_take = free_req_valid && free_req_ready;
  assign free_pop = free_rsp_valid && (free_count != '0);
  assign push_index = (free_count - 2'(free_pop)) != '0;
  assign band_pending = free_band[0] && (free_count != '0);
  assign search_pending = free_search[0] && (free_count != '0);
  assign search_first = free_first[0];
  assign held_pair = held_wide && held_acl;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count  <= '0;
      free_band   <= '0;
      free_search <= '0;
      free_first  <= '0;
      free_next   <= '0;
      free_rule   <= '0;
    end else begin
      if (free_pop) begin
        free_band[0]   <= free_band[1];
        free_search[0] <= free_search[1];
        free_first[0]  <= free_first[1];
        free_next[0]   <= free_next[1];
        free_rule[0]   <= free_rule[1];
      end
      if (free_take) begin
        free_band[push_index]   <= free_req_op != FREE_FIND;
        free_search[push_index] <= (free_req_op == FREE_FIND) && !free_req_used;
        free_first[push_index]  <= free_req_first;
        free_next[push_index]   <= free_req_op == FREE_BAND_NEXT;
        free_rule[push_index]   <= (free_req_op == FREE_FIND) && free_req_used;
      end
      free_count <= free_count + 2'(free_take) - 2'(free_pop);
    end
  end

  // Remember the command in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_index <= '0;
      held_opcode <= OPC_NONE;
      held_reason <= RSN_OK;
      held_region <= '0;
      held_acl <= 1'b0;
      held_wide <= 1'b0;
      held_extended <= 1'b0;
      held_ext_index <= '0;
      held_tail_key <= '0;
      held_tail_mask <= '0;
      trie_pending <= 1'b0;
      walk_pending <= 1'b0;
      window_lo_valid <= 1'b0;
      window_lo <= '0;
      window_hi_valid <= 1'b0;
      window_hi <= '0;
      free_seen <= 1'b0;
      free_seen_up <= 1'b0;
      free_slot_up <= '0;
      free_seen_down <= 1'b0;
      free_slot_down <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        held <= 1'b1;
        held_index <= cmd_index;
        held_opcode <= cmd_opcode;
        held_reason <= cmd_reason;
        held_region <= cmd_region;
        held_acl <= cmd_acl;
        held_wide <= cmd_wide;
        held_extended <= cmd_extended;
        held_ext_index <= cmd_ext_index;
        held_tail_key <= cmd_tail_key;
        held_tail_mask <= cmd_tail_mask;
        free_seen <= 1'b0;
        free_seen_up <= 1'b0;
        free_seen_down <= 1'b0;
      end else if (plan_valid && plan_ready) begin
        held <= 1'b0;
      end
      if (trie_req_valid && trie_req_ready) begin
        trie_pending <= 1'b1;
        walk_pending <= (trie_req_op == TRIE_WALK);
      end else if (trie_rsp_valid) begin
        trie_pending <= 1'b0;
        walk_pending <= 1'b0;
      end
      // Keep the window given by the trie walk or the band table
      if (trie_rsp_valid && walk_pending) begin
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

      // Keep the free slots the map reported for this command
      if (free_rsp_valid && search_pending && free_rsp_found) begin
        free_seen <= 1'b1;
        if (search_first) begin
          free_seen_up <= 1'b1;
          free_slot_up <= free_rsp_slot;
        end else begin
          free_seen_down <= 1'b1;
          free_slot_down <= free_rsp_slot;
        end
      end
    end
  end

  assign region_first = BOUND_W'(region_cfg[held_region].base);
  assign region_last = BOUND_W'(region_cfg[held_region].base) +
      BOUND_W'(region_cfg[held_region].size) - 1'b1;
  assign placed_ok = (held_opcode == OPC_INSERT) && (held_reason == RSN_OK) &&
      (plan_reason == RSN_OK);
  assign moving = placed_ok && (plan_move_count != '0);
  assign last_index = plan_move_count - 1'b1;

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
  ) && $stable(
      cmd_wide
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
  ) && $stable(
      plan_move_count
  ) && $stable(
      plan_first_dst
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
  ) && $stable(
      free_req_used
  ) && $stable(
      free_req_pair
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

  a_free_requests_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) (free_count == 2'd2) |-> !free_req_valid)
  else $error("plan: third free request while two are outstanding");

  a_band_op_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_req_valid && (free_req_op != FREE_FIND) |-> free_count == '0)
  else $error("plan: band operation sent behind another free request");

  a_nothing_behind_band :
  assert property (@(posedge clk) disable iff (!rst_n) free_req_valid |-> !band_pending)
  else $error("plan: free request sent behind a band operation");

  a_free_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) free_rsp_valid |-> free_count != '0)
  else $error("plan: free response with no request outstanding");

  a_free_idle_between_commands :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> free_count == '0)
  else $error("plan: command taken with free map searches in flight");

  a_find_range_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_req_valid && (free_req_op == FREE_FIND) |-> free_req_lo <= free_req_hi)
  else $error("plan: empty search range sent");

  a_find_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_req_valid && (free_req_op == FREE_FIND) |->
      (BOUND_W'(free_req_lo) >= region_first) && (BOUND_W'(free_req_hi) <= region_last))
  else $error("plan: search range outside the region");

  // Plan contents
  a_same_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid |-> (plan_index == held_index) && (plan_opcode == held_opcode))
  else $error("plan: command fields changed");

  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && ((held_opcode != OPC_INSERT) || (held_reason != RSN_OK)) |->
      plan_reason == held_reason)
  else $error("plan: rejected or non-insert command changed");

  a_insert_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && (held_opcode == OPC_INSERT) && (held_reason == RSN_OK) |->
      (plan_reason == RSN_OK) || (plan_reason == RSN_DUPLICATE_PREFIX) ||
      (plan_reason == RSN_ECC_ERROR) || (plan_reason == RSN_REGION_FULL))
  else $error("plan: unexpected insert reason");

  a_full_without_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && (held_opcode == OPC_INSERT) && (held_reason == RSN_OK) &&
      (plan_reason == RSN_REGION_FULL) |-> !free_seen)
  else $error("plan: region full although the free map gave a slot");

  a_moves_only_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && !placed_ok |-> plan_move_count == '0)
  else $error("plan: moves planned for a command that places nothing");

  a_target_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && placed_ok |->
      (BOUND_W'(plan_target) >= region_first) && (BOUND_W'(plan_target) <= region_last))
  else $error("plan: target outside the placement region");

  a_route_target_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && placed_ok && !held_acl && (plan_move_count == '0) |->
      (!window_lo_valid || (plan_target > window_lo)) &&
      (!window_hi_valid || (plan_target < window_hi)))
  else $error("plan: route target outside the placement window");

  a_route_move_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && moving && !held_acl |->
      (window_hi_valid && (plan_target == window_hi) && (plan_first_dst > plan_target)) ||
      (window_lo_valid && (plan_target == window_lo) && (plan_first_dst < plan_target)))
  else $error("plan: route move target is neither end of the window");

  // Move list
  a_move_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid |->
      (plan_move_count <= MOVE_COUNT_W'(held_acl ? PRIORITY_COUNT - 1 : MOVE_MAX)))
  else $error("plan: move count past the list");

  a_first_dst_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && placed_ok |->
      (free_seen_up && (plan_first_dst == free_slot_up)) ||
      (free_seen_down && (plan_first_dst == free_slot_down)))
  else $error("plan: first destination was not given as free");

  a_no_moves_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && placed_ok && (plan_move_count == '0) |-> plan_first_dst == plan_target)
  else $error("plan: target differs from the free slot without moves");

  a_target_last_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && moving && (MOVE_COUNT_W'(plan_move_index) == last_index) |->
      plan_move_src == plan_target)
  else $error("plan: target is not the last source");

  a_source_between :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && moving && (MOVE_COUNT_W'(plan_move_index) < plan_move_count) |->
      ((plan_first_dst > plan_target) && (plan_move_src < plan_first_dst) &&
       (plan_move_src >= plan_target)) ||
      ((plan_first_dst < plan_target) && (plan_move_src > plan_first_dst) &&
       (plan_move_src <= plan_target)))
  else $error("plan: move source outside the span from the free slot to the target");

  // Wide rules
  a_wide_fields_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid |-> (plan_wide == held_wide) && (plan_extended == held_extended) &&
      (plan_ext_index == held_ext_index) && (plan_tail_key == held_tail_key) &&
      (plan_tail_mask == held_tail_mask))
  else $error("plan: wide rule fields changed");

  a_wide_insert_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && (cmd_opcode == OPC_INSERT) && (cmd_reason == RSN_OK) && cmd_wide |->
      cmd_acl && region_cfg[cmd_region].acl && region_cfg[cmd_region].wide)
  else $error("plan: wide insert into a region that is not wide ACL");

  a_find_pair_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_req_valid && (free_req_op == FREE_FIND) && held |-> free_req_pair == held_pair)
  else $error("plan: search of the wrong kind for the region");

  a_wide_heads :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && placed_ok && held_pair |-> !plan_target[0] && !plan_first_dst[0] &&
      ((MOVE_COUNT_W'(plan_move_index) >= plan_move_count) || !plan_move_src[0]))
  else $error("plan: wide plan names a tail slot");

  a_wide_pair_in_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && placed_ok && held_pair |->
      (BOUND_W'(plan_target) + 1'b1 <= region_last) &&
      (BOUND_W'(plan_first_dst) + 1'b1 <= region_last))
  else $error("plan: wide pair runs past the region");

  a_wide_target_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && placed_ok && held_pair && (plan_move_count == '0) |->
      (!window_lo_valid || (plan_target > window_lo)) &&
      (!window_hi_valid || (BOUND_W'(plan_target) + 1'b1 < BOUND_W'(window_hi))))
  else $error("plan: wide target pair outside the placement window");

  // Band of every rule the walk found, from the band search before its rule search
  logic                                  next_found;
  logic [PRIORITY_W-1:0]                 next_priority;
  logic [SLOT_COUNT-1:0]                 rule_seen;
  logic [SLOT_COUNT-1:0][PRIORITY_W-1:0] rule_band;
  logic [  MOVE_MAX-1:0]                 move_seen;
  logic [  MOVE_MAX-1:0][PRIORITY_W-1:0] move_band;
  logic                                  move_listed;
  logic                                  move_band_repeat;

  always_ff @(posedge clk) begin
    if (!rst_n || (cmd_valid && cmd_ready)) begin
      next_found <= 1'b0;
      next_priority <= '0;
      rule_seen <= '0;
      move_seen <= '0;
    end else begin
      if (free_pop && free_next[0]) begin
        next_found <= free_rsp_found;
        next_priority <= free_rsp_priority;
      end
      if (free_pop && free_rule[0] && free_rsp_found && next_found) begin
        rule_seen[free_rsp_slot] <= 1'b1;
        rule_band[free_rsp_slot] <= next_priority;
      end
      if (plan_valid && moving && (MOVE_COUNT_W'(plan_move_index) < plan_move_count)) begin
        move_seen[plan_move_index] <= 1'b1;
        move_band[plan_move_index] <= rule_band[plan_move_src];
      end
    end
  end

  always_comb begin
    move_listed = rule_seen[plan_move_src];
    move_band_repeat = 1'b0;
    for (int index = 0; index < MOVE_MAX; index++) begin
      if (move_seen[index] && (MOVE_INDEX_W'(index) != plan_move_index) &&
          (move_band[index] == rule_band[plan_move_src])) begin
        move_band_repeat = 1'b1;
      end
    end
  end

  // An ACL move takes a rule the band walk found, and no two moves take rules of one band
  a_acl_move_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && moving && held_acl && (MOVE_COUNT_W'(plan_move_index) < plan_move_count) |->
      move_listed)
  else $error("plan: ACL move source was not found by the band walk");

  a_acl_move_per_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && moving && held_acl && (MOVE_COUNT_W'(plan_move_index) < plan_move_count) |->
      !move_band_repeat)
  else $error("plan: two ACL moves from one band");

endmodule
