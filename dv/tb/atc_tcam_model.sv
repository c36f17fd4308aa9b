// Behavioural TCAM device

module atc_tcam_model #(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    parameter int LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX,
    parameter int TAG_W = atc_pkg::TCAM_TAG_W,
    parameter string DUMP_FILE = "tcam_dump.hex",
    parameter string OP_LOG = "",
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int WORD_W = KEY_WIDTH + 4
) (
    input logic clk,
    input logic [3:0] latency,

    // Command
    input logic              cmd_valid,
    input logic [       2:0] cmd_op,
    input logic [SLOT_W-1:0] cmd_index,
    input logic [ TAG_W-1:0] cmd_tag,
    input logic [WORD_W-1:0] cmd_data,
    input logic              cmd_word_sel,
    input logic              cmd_parity,

    // Response
    output logic              rsp_valid,
    output logic [ TAG_W-1:0] rsp_tag,
    output logic              rsp_hit,
    output logic [SLOT_W-1:0] rsp_index,
    output logic [WORD_W-1:0] rsp_data,
    output logic              rsp_entry_valid,
    output logic              rsp_parity_error,

    // Fault injection, taken when fault_seq changes
    input  logic [      31:0] fault_seq,
    input  logic [       2:0] fault_kind,
    input  logic [SLOT_W-1:0] fault_slot,
    input  logic [       1:0] fault_field,
    input  logic [       7:0] fault_bit,
    input  logic [       2:0] fault_op,
    input  logic              fault_any_op,
    input  logic              fault_index_only,
    input  logic              fault_perform,
    input  logic [ TAG_W-1:0] fault_tag,
    input  logic [       7:0] fault_count,
    output logic [       3:0] fault_pending,
    output logic [      63:0] fault_fired_cycle,

    // Backdoor read
    input  logic [SLOT_W-1:0] peek_slot,
    output logic [WORD_W-1:0] peek_data,
    output logic [WORD_W-1:0] peek_mask,
    output logic              peek_valid,
    output logic              peek_parity_ok,

    // Op counts
    output logic [31:0] search_count,
    output logic [31:0] write_data_count,
    output logic [31:0] write_mask_valid_count,
    output logic [31:0] read_count,
    output logic [31:0] invalidate_count,
    output logic [31:0] load_key_count,
    output logic [31:0] search_wide_count,
    output logic [31:0] parity_discard_count,
    output logic [31:0] fault_fired_count
);

  import atc_pkg::*;

  localparam int TABLE_COUNT = 8;
  localparam int TABLE_LSB = KEY_WIDTH;
  localparam int RESERVED_BIT = WORD_W - 1;
  localparam int WILD_LIST = 2 * TABLE_COUNT;
  localparam int NO_LIST = WILD_LIST + 1;

  localparam logic [2:0] KIND_FLIP = 3'd0;
  localparam logic [2:0] KIND_FORCE_PARITY = 3'd1;
  localparam logic [2:0] KIND_DROP = 3'd2;
  localparam logic [2:0] KIND_EXTRA = 3'd3;
  localparam logic [2:0] KIND_TAG = 3'd4;
  localparam logic [2:0] KIND_CLEAR = 3'd5;
  localparam logic [2:0] KIND_SCRAMBLE = 3'd6;
  localparam logic [2:0] KIND_DUMP = 3'd7;

  localparam logic [1:0] FIELD_DATA = 2'd0;
  localparam logic [1:0] FIELD_MASK = 2'd1;
  localparam logic [1:0] FIELD_VALID = 2'd2;
  localparam logic [1:0] FIELD_PARITY = 2'd3;

  typedef struct packed {
    logic              valid;
    logic [TAG_W-1:0]  tag;
    logic              hit;
    logic [SLOT_W-1:0] index;
    logic [WORD_W-1:0] data;
    logic              entry_valid;
    logic              parity_error;
  } response_t;

  // Array contents
  logic [WORD_W-1:0] data_mem[SLOT_COUNT];
  logic [WORD_W-1:0] mask_mem[SLOT_COUNT];
  logic valid_mem[SLOT_COUNT];
  logic parity_mem[SLOT_COUNT];

  // Valid slots in ascending order, one list per table id and reserved bit
  // (narrow entries and wide heads apart from wide tails), plus one for
  // entries whose mask ignores the reserved bit or some table bits
  int slot_list[WILD_LIST+1][$];
  int list_of[SLOT_COUNT];

  // Wide-key register, loaded by LOAD_KEY and consumed by SEARCH_WIDE
  logic wide_key_valid;
  logic [KEY_WIDTH-1:0] wide_key;

  response_t pipe[LATENCY_MAX];
  int op_file;

  // Armed faults, each for a number of ops
  logic [31:0] fault_seq_seen;
  logic [63:0] cycle_count;
  logic [7:0] force_left;
  logic [7:0] drop_left;
  logic [7:0] tag_left;
  logic force_armed;
  logic [2:0] force_op;
  logic force_any;
  logic force_index_only;
  logic [SLOT_W-1:0] force_index;
  logic force_perform;
  logic drop_armed;
  logic [2:0] drop_op;
  logic drop_any;
  logic drop_index_only;
  logic [SLOT_W-1:0] drop_index;
  logic extra_armed;
  logic [TAG_W-1:0] extra_tag;
  logic tag_armed;
  logic [2:0] tag_op;
  logic tag_any;
  logic tag_index_only;
  logic [SLOT_W-1:0] tag_index;
  logic [TAG_W-1:0] tag_xor;

  assign fault_pending = {tag_armed, extra_armed, drop_armed, force_armed};

  function automatic logic entry_parity(int slot);
    return ^{data_mem[slot], mask_mem[slot], valid_mem[slot]};
  endfunction

  function automatic logic parity_ok(int slot);
    return entry_parity(slot) == parity_mem[slot];
  endfunction

  function automatic bit entry_matches(int slot, logic [WORD_W-1:0] word);
    return valid_mem[slot] === 1'b1 && ((word ^ data_mem[slot]) & mask_mem[slot]) === '0;
  endfunction

  function automatic int list_index(logic [WORD_W-1:0] word);
    return int'(word[TABLE_LSB+:TABLE_W]) + (word[RESERVED_BIT] === 1'b1 ? TABLE_COUNT : 0);
  endfunction

  // Remove a slot from its list and file it again by its current contents
  function automatic void relist(int slot);
    int list;
    int position;
    list = list_of[slot];
    if (list != NO_LIST) begin
      for (int i = 0; i < slot_list[list].size(); i++) begin
        if (slot_list[list][i] == slot) begin
          slot_list[list].delete(i);
          break;
        end
      end
    end
    if (valid_mem[slot] !== 1'b1) begin
      list_of[slot] = NO_LIST;
      return;
    end
    if (mask_mem[slot][TABLE_LSB+:TABLE_W+1] === '1) list = list_index(data_mem[slot]);
    else list = WILD_LIST;
    position = slot_list[list].size();
    for (int i = 0; i < slot_list[list].size(); i++) begin
      if (slot_list[list][i] > slot) begin
        position = i;
        break;
      end
    end
    slot_list[list].insert(position, slot);
    list_of[slot] = list;
  endfunction

  function automatic void store(int slot);
    parity_mem[slot] = entry_parity(slot);
    relist(slot);
  endfunction

  function automatic void scramble();
    for (int list = 0; list <= WILD_LIST; list++) slot_list[list].delete();
    wide_key_valid = 1'($urandom);
    for (int bit_index = 0; bit_index < KEY_WIDTH; bit_index += 32) wide_key[bit_index+:32] = $urandom;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      for (int bit_index = 0; bit_index < WORD_W; bit_index += 32) begin
        data_mem[slot][bit_index+:32] = $urandom;
        mask_mem[slot][bit_index+:32] = $urandom;
      end
      valid_mem[slot] = 1'($urandom);
      parity_mem[slot] = entry_parity(slot) ^ ($urandom_range(15) == 0);
      list_of[slot] = NO_LIST;
      relist(slot);
    end
  endfunction

  // Lowest valid slot matching the word, or -1
  function automatic int search(logic [WORD_W-1:0] word);
    int best;
    int list;
    int slot;
    best = -1;
    list = list_index(word);
    for (int i = 0; i < slot_list[list].size(); i++) begin
      slot = slot_list[list][i];
      if (entry_matches(slot, word)) begin
        best = slot;
        break;
      end
    end
    for (int i = 0; i < slot_list[WILD_LIST].size(); i++) begin
      slot = slot_list[WILD_LIST][i];
      if (best >= 0 && slot > best) break;
      if (entry_matches(slot, word)) begin
        best = slot;
        break;
      end
    end
    return best;
  endfunction

  function automatic bit pair_matches(int head, logic [WORD_W-1:0] head_word,
                                      logic [WORD_W-1:0] tail_word);
    return head % 2 == 0 && head + 1 < SLOT_COUNT && entry_matches(head, head_word) &&
        entry_matches(head + 1, tail_word);
  endfunction

  // Lowest head slot 2i whose pair matches {head word, tail word}, or -1.
  // Heads come from the head word's own list and the wild list, so a miss
  // costs one pass over the valid entries of one table.
  function automatic int search_pair(logic [WORD_W-1:0] head_word, logic [WORD_W-1:0] tail_word);
    int best;
    int list;
    int slot;
    best = -1;
    list = list_index(head_word);
    for (int i = 0; i < slot_list[list].size(); i++) begin
      slot = slot_list[list][i];
      if (pair_matches(slot, head_word, tail_word)) begin
        best = slot;
        break;
      end
    end
    for (int i = 0; i < slot_list[WILD_LIST].size(); i++) begin
      slot = slot_list[WILD_LIST][i];
      if (best >= 0 && slot > best) break;
      if (pair_matches(slot, head_word, tail_word)) begin
        best = slot;
        break;
      end
    end
    return best;
  endfunction

  function automatic void dump();
    int file;
    file = $fopen(DUMP_FILE, "w");
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      $fdisplay(file, "%0d %0d %036h %036h", valid_mem[slot], parity_ok(slot), data_mem[slot],
                mask_mem[slot]);
    end
    $fclose(file);
  endfunction

  // Log a fault as it fires, with the bus cycle of the op it hit
  function automatic void log_fault(logic [2:0] kind, logic [2:0] op);
    if (op_file != 0) begin
      $fdisplay(op_file, "F %0d %0d %0d", cycle_count, kind, op);
      $fflush(op_file);
    end
  endfunction

  function automatic bit op_selected(logic [2:0] op, logic [2:0] wanted, logic any,
                                     logic [SLOT_W-1:0] index, logic index_only,
                                     logic [SLOT_W-1:0] wanted_index);
    return (any || op == wanted) && (!index_only || index == wanted_index);
  endfunction

  // Execute one command and build its response
  function automatic response_t execute(logic [2:0] op, logic [SLOT_W-1:0] index,
                                        logic [TAG_W-1:0] tag, logic [WORD_W-1:0] word,
                                        logic word_sel, logic parity);
    response_t response;
    bit command_good;
    bit forced;
    bit perform;
    int hit_slot;
    int slot;

    response = '0;
    response.valid = 1'b1;
    response.tag = tag;
    response.index = index;
    slot = int'(index);

    command_good = (^{op, index, word, parity}) === 1'b0;
    forced = force_armed &&
        op_selected(op, force_op, force_any, index, force_index_only, force_index);
    perform = command_good && (!forced || force_perform);
    if (forced) begin
      force_left--;
      force_armed = force_left != 0;
      fault_fired_count++;
      fault_fired_cycle = cycle_count;
      log_fault(KIND_FORCE_PARITY, op);
    end

    // Log every op but the lookup ops, with the cycle it was on the bus
    if (op != TCAM_SEARCH && op != TCAM_LOAD_KEY && op != TCAM_SEARCH_WIDE && op_file != 0) begin
      $fdisplay(op_file, "O %0d %0d %0d %0d", cycle_count, op, index, perform);
      $fflush(op_file);
    end

    if (!perform) begin
      parity_discard_count++;
      response.parity_error = 1'b1;

      // A discarded LOAD_KEY leaves the register empty, and a SEARCH_WIDE
      // consumes it in every case
      if (op == TCAM_LOAD_KEY || op == TCAM_SEARCH_WIDE) wide_key_valid = 1'b0;
      if (op == TCAM_SEARCH_WIDE) response.index = '0;
    end else begin
      case (op)
        TCAM_SEARCH: begin
          search_count++;
          hit_slot = search(word);
          if (hit_slot >= 0) begin
            response.hit = 1'b1;
            response.index = SLOT_W'(hit_slot);
            response.parity_error = !parity_ok(hit_slot);
          end else begin
            response.index = '0;
          end
        end
        TCAM_WRITE_DATA: begin
          write_data_count++;
          data_mem[slot] = word;
          store(slot);
        end
        TCAM_WRITE_MASK_VALID: begin
          write_mask_valid_count++;
          mask_mem[slot]  = word;
          valid_mem[slot] = 1'b1;
          store(slot);
        end
        TCAM_READ: begin
          read_count++;
          response.data = (word_sel == WORD_SEL_MASK) ? mask_mem[slot] : data_mem[slot];
          response.entry_valid = valid_mem[slot];
          response.parity_error = !parity_ok(slot);
        end
        TCAM_INVALIDATE: begin
          invalidate_count++;
          valid_mem[slot] = 1'b0;
          store(slot);
        end
        // Keep only the key bits; the region comes with SEARCH_WIDE
        TCAM_LOAD_KEY: begin
          load_key_count++;
          wide_key = word[KEY_WIDTH-1:0];
          wide_key_valid = 1'b1;
        end
        TCAM_SEARCH_WIDE: begin
          search_wide_count++;
          response.index = '0;
          if (!wide_key_valid) begin
            response.parity_error = 1'b1;
          end else begin
            hit_slot = search_pair({1'b0, word[TABLE_LSB+:TABLE_W], wide_key}, word);
            if (hit_slot >= 0) begin
              response.hit = 1'b1;
              response.index = SLOT_W'(hit_slot);
              response.parity_error = !parity_ok(hit_slot) || !parity_ok(hit_slot + 1);
            end
          end
          wide_key_valid = 1'b0;
        end
        default: begin
          response.parity_error = 1'b1;
        end
      endcase
      if (forced) response.parity_error = 1'b1;
    end

    // Apply response faults of this op
    if (drop_armed && op_selected(op, drop_op, drop_any, index, drop_index_only, drop_index)) begin
      drop_left--;
      drop_armed = drop_left != 0;
      fault_fired_count++;
      fault_fired_cycle = cycle_count;
      log_fault(KIND_DROP, op);
      response.valid = 1'b0;
    end
    if (tag_armed && op_selected(op, tag_op, tag_any, index, tag_index_only, tag_index)) begin
      tag_left--;
      tag_armed = tag_left != 0;
      fault_fired_count++;
      fault_fired_cycle = cycle_count;
      log_fault(KIND_TAG, op);
      response.tag = response.tag ^ tag_xor;
    end
    return response;
  endfunction

  function automatic void take_fault();
    int slot;
    slot = int'(fault_slot);
    case (fault_kind)
      KIND_FLIP: begin
        case (fault_field)
          FIELD_DATA: data_mem[slot][fault_bit] = ~data_mem[slot][fault_bit];
          FIELD_MASK: mask_mem[slot][fault_bit] = ~mask_mem[slot][fault_bit];
          FIELD_VALID: valid_mem[slot] = ~valid_mem[slot];
          default: parity_mem[slot] = ~parity_mem[slot];
        endcase

        // A flip with fault_perform low takes the parity bit along in the
        // same cycle, so no search ever meets the slot half changed.
        if (!fault_perform && fault_field != FIELD_PARITY) parity_mem[slot] = ~parity_mem[slot];
        relist(slot);
      end
      KIND_FORCE_PARITY: begin
        force_armed = 1'b1;
        force_left = (fault_count == 0) ? 8'd1 : fault_count;
        force_op = fault_op;
        force_any = fault_any_op;
        force_index_only = fault_index_only;
        force_index = fault_slot;
        force_perform = fault_perform;
      end
      KIND_DROP: begin
        drop_armed = 1'b1;
        drop_left = (fault_count == 0) ? 8'd1 : fault_count;
        drop_op = fault_op;
        drop_any = fault_any_op;
        drop_index_only = fault_index_only;
        drop_index = fault_slot;
      end
      KIND_EXTRA: begin
        extra_armed = 1'b1;
        extra_tag   = fault_tag;
      end
      KIND_TAG: begin
        tag_armed = 1'b1;
        tag_left = (fault_count == 0) ? 8'd1 : fault_count;
        tag_op = fault_op;
        tag_any = fault_any_op;
        tag_index_only = fault_index_only;
        tag_index = fault_slot;
        tag_xor = fault_tag;
      end
      KIND_CLEAR: begin
        force_armed = 1'b0;
        drop_armed  = 1'b0;
        extra_armed = 1'b0;
        tag_armed   = 1'b0;
      end
      KIND_SCRAMBLE: scramble();
      default: dump();
    endcase
  endfunction

  // Power-up state: the device is never reset
  initial begin
    op_file = (OP_LOG == "") ? 0 : $fopen(OP_LOG, "w");
    for (int slot = 0; slot < SLOT_COUNT; slot++) list_of[slot] = NO_LIST;
    scramble();
    for (int stage = 0; stage < LATENCY_MAX; stage++) pipe[stage] = '0;
    fault_seq_seen = '0;
    cycle_count = '0;
    fault_fired_cycle = '0;
    force_left = '0;
    drop_left = '0;
    tag_left = '0;
    force_armed = 1'b0;
    force_op = '0;
    force_any = 1'b0;
    force_index_only = 1'b0;
    force_index = '0;
    force_perform = 1'b0;
    drop_armed = 1'b0;
    drop_op = '0;
    drop_any = 1'b0;
    drop_index_only = 1'b0;
    drop_index = '0;
    extra_armed = 1'b0;
    extra_tag = '0;
    tag_armed = 1'b0;
    tag_op = '0;
    tag_any = 1'b0;
    tag_index_only = 1'b0;
    tag_index = '0;
    tag_xor = '0;
    search_count = 0;
    write_data_count = 0;
    write_mask_valid_count = 0;
    read_count = 0;
    invalidate_count = 0;
    load_key_count = 0;
    search_wide_count = 0;
    parity_discard_count = 0;
    fault_fired_count = 0;
    {rsp_valid, rsp_tag, rsp_hit, rsp_index, rsp_data, rsp_entry_valid, rsp_parity_error} = '0;
  end

  // Response pipeline, one op per cycle
  always @(posedge clk) begin
    response_t outgoing;
    int delay;

    if (fault_seq !== fault_seq_seen) begin
      fault_seq_seen = fault_seq;
      take_fault();
    end

    // Send the response due this cycle, or an injected extra one
    outgoing = pipe[0];
    if (!outgoing.valid && extra_armed) begin
      extra_armed = 1'b0;
      fault_fired_count++;
      fault_fired_cycle = cycle_count;
      log_fault(KIND_EXTRA, '0);
      outgoing = '0;
      outgoing.valid = 1'b1;
      outgoing.tag = extra_tag;
    end
    rsp_valid <= outgoing.valid;
    rsp_tag <= outgoing.tag;
    rsp_hit <= outgoing.hit;
    rsp_index <= outgoing.index;
    rsp_data <= outgoing.data;
    rsp_entry_valid <= outgoing.entry_valid;
    rsp_parity_error <= outgoing.parity_error;

    for (int stage = 0; stage < LATENCY_MAX - 1; stage++) pipe[stage] = pipe[stage+1];
    pipe[LATENCY_MAX-1] = '0;

    // Response visible L cycles after the command cycle
    delay = int'(latency);
    if (delay < DEVICE_LATENCY_MIN) delay = DEVICE_LATENCY_MIN;
    if (delay > LATENCY_MAX) delay = LATENCY_MAX;
    if (cmd_valid === 1'b1) begin
      pipe[delay-2] = execute(cmd_op, cmd_index, cmd_tag, cmd_data, cmd_word_sel, cmd_parity);
    end

    peek_data <= data_mem[peek_slot];
    peek_mask <= mask_mem[peek_slot];
    peek_valid <= valid_mem[peek_slot];
    peek_parity_ok <= parity_ok(int'(peek_slot));
    cycle_count = cycle_count + 1;
  end

endmodule
