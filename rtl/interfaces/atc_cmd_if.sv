// Validated command into the execute stage

interface atc_cmd_if
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int PREFIX_W = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);

  logic                              valid;
  logic                              ready;
  logic           [ CMD_INDEX_W-1:0] index;
  atc_opcode_e                       opcode;
  atc_reason_e                       reason;
  logic           [    REGION_W-1:0] region;
  logic                              acl;
  logic           [            15:0] handle_field;
  logic           [    HANDLE_W-1:0] handle;
  logic           [  PRIORITY_W-1:0] rule_priority;
  logic           [    ACTION_W-1:0] action;
  logic           [   KEY_WIDTH-1:0] key;
  logic           [   KEY_WIDTH-1:0] mask;

  // A wide rule: key and mask hold the head halves, tail_key and tail_mask the tail halves.
  // extended: the command took the next ring entry as its EXTENSION, whose own completion
  // carries ext_index.
  logic                              wide;
  logic                              extended;
  logic           [ CMD_INDEX_W-1:0] ext_index;
  logic           [   KEY_WIDTH-1:0] tail_key;
  logic           [   KEY_WIDTH-1:0] tail_mask;
  logic           [    PREFIX_W-1:0] prefix;
  logic           [PREFIX_LEN_W-1:0] prefix_len;
  logic           [      SLOT_W-1:0] slot;

  // SWAP: the map that the command installs
  atc_table_map_t                    table_map;

  // A rejection or failure of the command sets the batch-error flag of its region: the
  // table field is below 8 and the opcode is not READ, FENCE or SWAP
  logic                              batch_named;

  // reason != RSN_OK marks a rejected command that must change nothing
  modport source(
      output valid,
      input ready,
      output index,
      output opcode,
      output reason,
      output region,
      output acl,
      output handle_field,
      output handle,
      output rule_priority,
      output action,
      output key,
      output mask,
      output wide,
      output extended,
      output ext_index,
      output tail_key,
      output tail_mask,
      output prefix,
      output prefix_len,
      output slot,
      output table_map,
      output batch_named
  );

  modport sink(
      input valid,
      output ready,
      input index,
      input opcode,
      input reason,
      input region,
      input acl,
      input handle_field,
      input handle,
      input rule_priority,
      input action,
      input key,
      input mask,
      input wide,
      input extended,
      input ext_index,
      input tail_key,
      input tail_mask,
      input prefix,
      input prefix_len,
      input slot,
      input table_map,
      input batch_named
  );

endinterface
