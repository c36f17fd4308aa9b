// Descriptor syntax checks

module atc_check_syntax
  import atc_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           atc_desc_if.sink                     desc,
           atc_region_if.unit                   region,
    output logic                                held_valid,
    input  logic                                held_ready,
    output logic              [CMD_INDEX_W-1:0] held_index,
    output atc_desc_t                           held_desc,
    output atc_reason_e                         held_reason,
    output logic                                held_wide,
    output logic                                held_extended,
    output logic              [CMD_INDEX_W-1:0] held_ext_index,
    output logic              [  KEY_WIDTH-1:0] held_ext_key,
    output logic              [  KEY_WIDTH-1:0] held_ext_mask
);

  localparam int TABLE_FIELD_W = 8;

  logic                          raw_valid_q;
  logic                          raw_fetch_error_q;
  logic        [CMD_INDEX_W-1:0] raw_index_q;
  atc_desc_t                     raw_desc_q;
  logic                          raw_move;
  atc_reason_e                   raw_reason;

  // Pairing of a wide command with the entry behind it
  logic                          take;
  logic        [   REGION_W-1:0] take_region;
  logic                          take_wide;
  logic                          raw_wide_q;
  logic                          raw_after_error_q;
  logic                          last_error_q;
  logic                          held_free;
  logic                          pair_take;
  logic                          next_mismatch;
  logic                          next_reserved;
  atc_reason_e                   own_reason;
  atc_reason_e                   pair_reason;

  logic                          opcode_known;
  logic                          uses_table;
  logic                          uses_handle;
  logic                          uses_action;
  logic                          uses_rule;
  logic                          is_swap;
  logic                          reserved_set;
  logic                          action_reserved_set;
  logic                          map_bad;
  logic                          table_out_of_range;
  logic                          handle_out_of_range;

  logic                          held_valid_q;

  // Hold a wide command until the next entry is offered, however long that takes
  assign held_free = !held_valid_q || held_ready;
  assign raw_move = raw_valid_q && held_free && (!raw_wide_q || desc.valid);
  assign pair_take = raw_move && raw_wide_q &&
      (desc.fetch_error || desc.desc.opcode == OPC_EXTENSION);
  // Take no descriptor while in reset, including its first cycle
  assign desc.ready = rst_n && (!raw_valid_q || raw_move);
  assign take = desc.valid && desc.ready;

  // Mark an INSERT or READ of an ACL region with WIDE set as it is taken
  assign take_region = desc.desc.table_id[REGION_W-1:0];
  assign take_wide = !desc.fetch_error &&
      ((desc.desc.opcode == OPC_INSERT) || (desc.desc.opcode == OPC_READ)) &&
      (desc.desc.table_id[TABLE_FIELD_W-1:REGION_W] == '0) && region.cfg[take_region].acl &&
      region.cfg[take_region].wide;

  // Stage the raw descriptor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_valid_q <= 1'b0;
    end else if (desc.ready) begin
      raw_valid_q <= desc.valid && !pair_take;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !pair_take) begin
      raw_index_q <= desc.index;
      raw_fetch_error_q <= desc.fetch_error;
      raw_desc_q <= desc.desc;
    end
  end

  // Remember whether the entry before the raw one failed its fetch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_wide_q <= 1'b0;
      raw_after_error_q <= 1'b0;
      last_error_q <= 1'b0;
    end else begin
      if (take) begin
        last_error_q <= desc.fetch_error;
      end
      if (take && !pair_take) begin
        raw_wide_q <= take_wide;
        raw_after_error_q <= last_error_q;
      end
    end
  end

  // Decode which fields the opcode uses
  always_comb begin
    opcode_known = 1'b1;
    uses_table = 1'b0;
    uses_handle = 1'b0;
    uses_action = 1'b0;
    uses_rule = 1'b0;
    is_swap = 1'b0;
    case (raw_desc_q.opcode)
      OPC_INSERT: begin
        uses_table  = 1'b1;
        uses_handle = 1'b1;
        uses_action = 1'b1;
        uses_rule   = 1'b1;
      end
      OPC_DELETE, OPC_READ: begin
        uses_table  = 1'b1;
        uses_handle = 1'b1;
      end
      OPC_MODIFY_ACTION: begin
        uses_table  = 1'b1;
        uses_handle = 1'b1;
        uses_action = 1'b1;
      end
      OPC_FLUSH_REGION: begin
        uses_table = 1'b1;
      end
      OPC_FENCE: begin
      end
      OPC_SWAP: begin
        uses_action = 1'b1;
        is_swap = 1'b1;
      end
      default: begin
        opcode_known = 1'b0;
      end
    endcase
  end

  // Check reserved bits and unused fields. A SWAP keeps its expected map in the low bits of the
  // action word's upper half.
  assign action_reserved_set = is_swap ?
      (raw_desc_q.action_reserved[31:SWAP_ACTION_RESERVED_LSB] != '0) :
      (raw_desc_q.action_reserved != '0);
  assign reserved_set = (raw_desc_q.word0_reserved != '0) || action_reserved_set ||
      (raw_desc_q.key_reserved != '0) ||
      (raw_desc_q.mask_reserved != '0) || (!uses_table && (raw_desc_q.table_id != '0)) ||
      (!uses_handle && (raw_desc_q.handle != '0)) ||
      (!uses_action && (raw_desc_q.action != '0)) ||
      (!uses_rule && ((raw_desc_q.rule_priority != '0) || (raw_desc_q.key != '0) ||
                      (raw_desc_q.mask != '0)));

  assign table_out_of_range = raw_desc_q.table_id[TABLE_FIELD_W-1:REGION_W] != '0;
  assign handle_out_of_range = raw_desc_q.handle[HANDLE_FIELD_W-1:HANDLE_W] != '0;

  // Check that a SWAP names every region once in its new map
  assign map_bad = !atc_map_is_permutation(raw_desc_q.action[SWAP_NEW_MAP_LSB+:SWAP_MAP_W]);

  // Pick the first rule broken by the entry itself
  always_comb begin
    if (!opcode_known) begin
      own_reason = RSN_UNKNOWN_OPCODE;
    end else if (reserved_set) begin
      own_reason = RSN_RESERVED_BITS;
    end else if (is_swap && map_bad) begin
      own_reason = RSN_BAD_TABLE_MAP;
    end else if (uses_table && table_out_of_range) begin
      own_reason = RSN_TABLE_INVALID;
    end else if (uses_handle && handle_out_of_range) begin
      own_reason = RSN_HANDLE_RANGE;
    end else begin
      own_reason = RSN_OK;
    end
  end

  // Judge an entry that leaves alone, where a wide one found no EXTENSION behind it
  always_comb begin
    if (raw_fetch_error_q) begin
      raw_reason = RSN_FETCH_ERROR;
    end else if (raw_desc_q.opcode == OPC_EXTENSION) begin
      raw_reason = raw_after_error_q ? RSN_FETCH_ERROR : RSN_ORPHAN_EXTENSION;
    end else if (raw_wide_q) begin
      raw_reason = RSN_MISSING_EXTENSION;
    end else begin
      raw_reason = own_reason;
    end
  end

  // Check the EXTENSION against its command. Its priority and action are reserved, and so
  // are its key and mask behind a READ.
  assign next_mismatch = (desc.desc.table_id != raw_desc_q.table_id) ||
      (desc.desc.handle != raw_desc_q.handle);
  assign next_reserved = (desc.desc.word0_reserved != '0) ||
      (desc.desc.action_reserved != '0) || (desc.desc.key_reserved != '0) ||
      (desc.desc.mask_reserved != '0) || (desc.desc.rule_priority != '0) ||
      (desc.desc.action != '0) ||
      ((raw_desc_q.opcode == OPC_READ) && ((desc.desc.key != '0) || (desc.desc.mask != '0)));

  // Pick the one reason of a pair, whose second entry is an EXTENSION or failed its fetch
  always_comb begin
    if (desc.fetch_error) begin
      pair_reason = RSN_FETCH_ERROR;
    end else if (next_mismatch) begin
      pair_reason = RSN_EXTENSION_MISMATCH;
    end else if (next_reserved) begin
      pair_reason = RSN_RESERVED_BITS;
    end else begin
      pair_reason = own_reason;
    end
  end

  // Hold the checked descriptor for the execute stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (held_free) begin
      held_valid_q <= raw_move;
    end
  end

  always_ff @(posedge clk) begin
    if (raw_move) begin
      held_index <= raw_index_q;
      held_desc <= raw_desc_q;
      held_reason <= pair_take ? pair_reason : raw_reason;
      held_wide <= raw_wide_q;
      held_extended <= pair_take;
      held_ext_index <= pair_take ? desc.index : '0;
      held_ext_key <= pair_take && !desc.fetch_error ? desc.desc.key : '0;
      held_ext_mask <= pair_take && !desc.fetch_error ? desc.desc.mask : '0;
    end
  end

  assign held_valid = held_valid_q;

endmodule
