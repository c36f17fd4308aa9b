// Descriptor syntax checks

module atc_check_syntax
  import atc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           atc_desc_if.sink                   desc,
    output logic                              held_valid,
    input  logic                              held_ready,
    output logic            [CMD_INDEX_W-1:0] held_index,
    output atc_desc_t                         held_desc,
    output atc_reason_e                       held_reason
);

  localparam int TABLE_FIELD_W = 8;

  logic                          raw_valid_q;
  logic                          raw_fetch_error_q;
  logic        [CMD_INDEX_W-1:0] raw_index_q;
  atc_desc_t                     raw_desc_q;
  logic                          raw_move;
  atc_reason_e                   raw_reason;

  logic                          opcode_known;
  logic                          uses_table;
  logic                          uses_handle;
  logic                          uses_action;
  logic                          uses_rule;
  logic                          reserved_set;
  logic                          table_out_of_range;
  logic                          handle_out_of_range;

  logic                          held_valid_q;

  assign raw_move   = raw_valid_q && (!held_valid_q || held_ready);
  // Take no descriptor while in reset, including its first cycle
  assign desc.ready = rst_n && (!raw_valid_q || raw_move);

  // Stage the raw descriptor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_valid_q <= 1'b0;
    end else if (desc.ready) begin
      raw_valid_q <= desc.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (desc.valid && desc.ready) begin
      raw_index_q <= desc.index;
      raw_fetch_error_q <= desc.fetch_error;
      raw_desc_q <= desc.desc;
    end
  end

  // Decode which fields the opcode uses
  always_comb begin
    opcode_known = 1'b1;
    uses_table = 1'b0;
    uses_handle = 1'b0;
    uses_action = 1'b0;
    uses_rule = 1'b0;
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
      default: begin
        opcode_known = 1'b0;
      end
    endcase
  end

  // Check reserved bits and unused fields
  assign reserved_set = (raw_desc_q.word0_reserved != '0) ||
      (raw_desc_q.action_reserved != '0) || (raw_desc_q.key_reserved != '0) ||
      (raw_desc_q.mask_reserved != '0) || (!uses_table && (raw_desc_q.table_id != '0)) ||
      (!uses_handle && (raw_desc_q.handle != '0)) ||
      (!uses_action && (raw_desc_q.action != '0)) ||
      (!uses_rule && ((raw_desc_q.rule_priority != '0) || (raw_desc_q.key != '0) ||
                      (raw_desc_q.mask != '0)));

  assign table_out_of_range = raw_desc_q.table_id[TABLE_FIELD_W-1:REGION_W] != '0;
  assign handle_out_of_range = raw_desc_q.handle[HANDLE_FIELD_W-1:HANDLE_W] != '0;

  // Pick the first rule broken
  always_comb begin
    if (raw_fetch_error_q) begin
      raw_reason = RSN_FETCH_ERROR;
    end else if (!opcode_known) begin
      raw_reason = RSN_UNKNOWN_OPCODE;
    end else if (reserved_set) begin
      raw_reason = RSN_RESERVED_BITS;
    end else if (uses_table && table_out_of_range) begin
      raw_reason = RSN_TABLE_INVALID;
    end else if (uses_handle && handle_out_of_range) begin
      raw_reason = RSN_HANDLE_RANGE;
    end else begin
      raw_reason = RSN_OK;
    end
  end

  // Hold the checked descriptor for the execute stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (!held_valid_q || held_ready) begin
      held_valid_q <= raw_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (raw_move) begin
      held_index  <= raw_index_q;
      held_desc   <= raw_desc_q;
      held_reason <= raw_reason;
    end
  end

  assign held_valid = held_valid_q;

endmodule
