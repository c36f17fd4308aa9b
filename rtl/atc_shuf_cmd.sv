// Update engine command registers

module atc_shuf_cmd
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT   = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH    = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W       = $clog2(SLOT_COUNT),
    localparam int PREFIX_W     = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX,
    localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1)
) (
    input logic clk,
    input logic rst_n,

    // Plan taken at plan_start
    input logic                             plan_start,
    input logic        [   CMD_INDEX_W-1:0] plan_index,
    input atc_opcode_e                      plan_opcode,
    input logic        [      REGION_W-1:0] plan_region,
    input logic                             plan_acl,
    input logic                             region_acl,
    input logic        [HANDLE_FIELD_W-1:0] plan_handle_field,
    input logic        [      HANDLE_W-1:0] plan_handle,
    input logic        [      PREFIX_W-1:0] plan_prefix,
    input logic        [  PREFIX_LEN_W-1:0] plan_prefix_len,
    input logic        [        SLOT_W-1:0] plan_target,
    input logic        [        SLOT_W-1:0] plan_slot,
    input logic        [    PRIORITY_W-1:0] plan_priority,
    input logic        [      ACTION_W-1:0] plan_action,
    input logic        [     KEY_WIDTH-1:0] plan_key,
    input logic        [     KEY_WIDTH-1:0] plan_mask,
    input logic                             plan_wide,
    input logic                             region_wide,
    input logic                             plan_extended,
    input logic        [   CMD_INDEX_W-1:0] plan_ext_index,
    input logic        [     KEY_WIDTH-1:0] plan_tail_key,
    input logic        [     KEY_WIDTH-1:0] plan_tail_mask,

    // Shadow entry of the rule named by the handle
    input logic                  entry_capture,
    input logic [PRIORITY_W-1:0] entry_priority,
    input logic [  ACTION_W-1:0] entry_action,
    input logic [ KEY_WIDTH-1:0] entry_key,
    input logic [ KEY_WIDTH-1:0] entry_mask,
    input logic [    NODE_W-1:0] entry_node,
    input logic                  tail_capture,

    // Answer to the trie insert sent at the command's start
    input  logic trie_start,
    input  logic trie_answer,
    input  logic trie_answer_full,
    input  logic trie_answer_uncorrectable,
    output logic trie_seen,
    output logic trie_good,
    output logic trie_full,

    // Command and rule under work
    output atc_opcode_e                    opcode,
    output logic        [    REGION_W-1:0] region,
    output logic                           acl,
    output logic        [    HANDLE_W-1:0] handle,
    output logic        [    PREFIX_W-1:0] prefix,
    output logic        [PREFIX_LEN_W-1:0] prefix_len,
    output logic        [      SLOT_W-1:0] work_slot,
    output logic        [  PRIORITY_W-1:0] rule_priority,
    output logic        [    ACTION_W-1:0] rule_action,
    output logic        [   KEY_WIDTH-1:0] rule_key,
    output logic        [   KEY_WIDTH-1:0] rule_mask,
    output logic        [      NODE_W-1:0] rule_node,
    output logic                           wide,
    output logic                           wide_now,
    output logic                           extended,
    output logic        [   KEY_WIDTH-1:0] rule_tail_key,
    output logic        [   KEY_WIDTH-1:0] rule_tail_mask,

    // Completion record
    input  atc_reason_e                    reason,
    input  logic                           cpl_slot_valid,
    input  logic                           cpl_rule,
    input  logic                           moves_valid,
    input  logic        [MOVE_COUNT_W-1:0] moves_done,
    input  logic                           cpl_extension,
    output atc_cpl_t                       record
);

  localparam int CPL_SLOT_W = 16;
  localparam int CPL_MOVES_W = 16;
  localparam int CPL_KEY_W = atc_pkg::KEY_WIDTH;

  logic [CMD_INDEX_W-1:0] index_q;
  logic [HANDLE_FIELD_W-1:0] handle_field_q;
  logic trie_seen_q;
  logic trie_good_q;
  logic trie_full_q;
  logic [CMD_INDEX_W-1:0] ext_index_q;
  logic plan_pair;

  // Command and rule registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '0;
      opcode <= OPC_NONE;
      region <= '0;
      acl <= 1'b0;
      handle_field_q <= '0;
      handle <= '0;
      prefix <= '0;
      prefix_len <= '0;
      work_slot <= '0;
      rule_priority <= '0;
      rule_action <= '0;
      rule_key <= '0;
      rule_mask <= '0;
      rule_node <= '0;
    end else if (plan_start) begin
      index_q <= plan_index;
      opcode <= plan_opcode;
      region <= plan_region;
      acl <= (plan_opcode == OPC_FLUSH_REGION) ? region_acl : plan_acl;
      // A SWAP completes with its handle field zero, even when it was rejected for setting it
      handle_field_q <= (plan_opcode == OPC_SWAP) ? '0 : plan_handle_field;
      handle <= plan_handle;
      prefix <= plan_prefix;
      prefix_len <= plan_prefix_len;
      work_slot <= (plan_opcode == OPC_INSERT) ? plan_target : plan_slot;
      rule_priority <= plan_priority;
      rule_action <= plan_action;
      rule_key <= plan_key;
      rule_mask <= plan_mask;
      rule_node <= '0;
    end else if (entry_capture) begin
      // Keep the new action of a MODIFY_ACTION
      rule_priority <= entry_priority;
      rule_key <= entry_key;
      rule_mask <= entry_mask;
      rule_node <= entry_node;
      if (opcode != OPC_MODIFY_ACTION) begin
        rule_action <= entry_action;
      end
    end
  end

  // Pair rule and the EXTENSION entry. A rule of an ACL_WIDE region is a pair whatever the
  // command, since DELETE and MODIFY_ACTION name it by handle alone.
  assign plan_pair = plan_wide || (region_wide && (plan_opcode != OPC_FLUSH_REGION));

  // An insert with no move starts its ops as the plan is taken, before the register holds it
  assign wide_now  = plan_start ? plan_pair : wide;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wide <= 1'b0;
      extended <= 1'b0;
      ext_index_q <= '0;
      rule_tail_key <= '0;
      rule_tail_mask <= '0;
    end else if (plan_start) begin
      wide <= plan_pair;
      extended <= plan_extended;
      ext_index_q <= plan_ext_index;
      rule_tail_key <= plan_tail_key;
      rule_tail_mask <= plan_tail_mask;
    end else if (tail_capture) begin
      rule_tail_key  <= entry_key;
      rule_tail_mask <= entry_mask;
    end
  end

  // Keep the answer to the trie insert sent at the command's start
  assign trie_seen = trie_seen_q || trie_answer;
  assign trie_good = trie_seen_q ? trie_good_q : !(trie_answer_full || trie_answer_uncorrectable);
  assign trie_full = trie_seen_q ? trie_full_q : trie_answer_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trie_seen_q <= 1'b0;
      trie_good_q <= 1'b0;
      trie_full_q <= 1'b0;
    end else if (plan_start) begin
      trie_seen_q <= !trie_start;
      trie_good_q <= 1'b1;
      trie_full_q <= 1'b0;
    end else if (trie_answer) begin
      trie_seen_q <= 1'b1;
      trie_good_q <= !(trie_answer_full || trie_answer_uncorrectable);
      trie_full_q <= trie_answer_full;
    end
  end

  // Completion record
  always_comb begin
    record = '0;
    record.index = index_q;
    record.opcode = opcode;
    record.reason = reason;
    record.handle = handle_field_q;
    record.moves = moves_valid ? CPL_MOVES_W'(moves_done) : '0;
    if (cpl_slot_valid) begin
      record.slot = CPL_SLOT_W'(work_slot);
    end
    if (cpl_rule) begin
      record.rule_priority = rule_priority;
      record.action = rule_action;
      record.key = CPL_KEY_W'(rule_key);
      record.mask = CPL_KEY_W'(rule_mask);
    end

    // The EXTENSION's own completion repeats the command's and carries the tail halves
    if (cpl_extension) begin
      record.index = ext_index_q;
      record.opcode = OPC_EXTENSION;
      record.rule_priority = '0;
      record.action = '0;
      record.key = cpl_rule ? CPL_KEY_W'(rule_tail_key) : '0;
      record.mask = cpl_rule ? CPL_KEY_W'(rule_tail_mask) : '0;
    end
  end

endmodule
