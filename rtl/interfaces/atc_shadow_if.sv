// Shadow entry and handle map access

interface atc_shadow_if
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);

  // Entry port
  logic                  entry_req_valid;
  logic                  entry_req_ready;
  logic                  entry_req_write;
  logic [    SLOT_W-1:0] entry_req_slot;
  logic                  entry_wr_valid;
  logic [  REGION_W-1:0] entry_wr_region;
  logic [ KEY_WIDTH-1:0] entry_wr_key;
  logic [ KEY_WIDTH-1:0] entry_wr_mask;
  logic [  ACTION_W-1:0] entry_wr_action;
  logic [  HANDLE_W-1:0] entry_wr_handle;
  logic [PRIORITY_W-1:0] entry_wr_priority;
  logic [    NODE_W-1:0] entry_wr_node;
  logic                  entry_wr_tail;
  logic                  entry_rsp_valid;
  logic                  entry_rsp_uncorrectable;
  logic                  entry_rsp_entry_valid;
  logic [  REGION_W-1:0] entry_rsp_region;
  logic [ KEY_WIDTH-1:0] entry_rsp_key;
  logic [ KEY_WIDTH-1:0] entry_rsp_mask;
  logic [  ACTION_W-1:0] entry_rsp_action;
  logic [  HANDLE_W-1:0] entry_rsp_handle;
  logic [PRIORITY_W-1:0] entry_rsp_priority;
  logic [    NODE_W-1:0] entry_rsp_node;
  logic                  entry_rsp_tail;

  // Handle map port
  logic                  handle_req_valid;
  logic                  handle_req_ready;
  logic                  handle_req_write;
  logic [  HANDLE_W-1:0] handle_req_handle;
  logic                  handle_wr_mapped;
  logic [    SLOT_W-1:0] handle_wr_slot;
  logic                  handle_rsp_valid;
  logic                  handle_rsp_uncorrectable;
  logic                  handle_rsp_mapped;
  logic [    SLOT_W-1:0] handle_rsp_slot;

  // Region flush sweep
  logic                  flush_req_valid;
  logic                  flush_req_ready;
  logic [  REGION_W-1:0] flush_req_region;
  logic                  flush_rsp_valid;
  logic                  flush_rsp_rebuilt;

  modport client(
      output entry_req_valid,
      input entry_req_ready,
      output entry_req_write,
      output entry_req_slot,
      output entry_wr_valid,
      output entry_wr_region,
      output entry_wr_key,
      output entry_wr_mask,
      output entry_wr_action,
      output entry_wr_handle,
      output entry_wr_priority,
      output entry_wr_node,
      output entry_wr_tail,
      input entry_rsp_valid,
      input entry_rsp_uncorrectable,
      input entry_rsp_entry_valid,
      input entry_rsp_region,
      input entry_rsp_key,
      input entry_rsp_mask,
      input entry_rsp_action,
      input entry_rsp_handle,
      input entry_rsp_priority,
      input entry_rsp_node,
      input entry_rsp_tail,
      output handle_req_valid,
      input handle_req_ready,
      output handle_req_write,
      output handle_req_handle,
      output handle_wr_mapped,
      output handle_wr_slot,
      input handle_rsp_valid,
      input handle_rsp_uncorrectable,
      input handle_rsp_mapped,
      input handle_rsp_slot,
      output flush_req_valid,
      input flush_req_ready,
      output flush_req_region,
      input flush_rsp_valid,
      input flush_rsp_rebuilt
  );

  modport server(
      input entry_req_valid,
      output entry_req_ready,
      input entry_req_write,
      input entry_req_slot,
      input entry_wr_valid,
      input entry_wr_region,
      input entry_wr_key,
      input entry_wr_mask,
      input entry_wr_action,
      input entry_wr_handle,
      input entry_wr_priority,
      input entry_wr_node,
      input entry_wr_tail,
      output entry_rsp_valid,
      output entry_rsp_uncorrectable,
      output entry_rsp_entry_valid,
      output entry_rsp_region,
      output entry_rsp_key,
      output entry_rsp_mask,
      output entry_rsp_action,
      output entry_rsp_handle,
      output entry_rsp_priority,
      output entry_rsp_node,
      output entry_rsp_tail,
      input handle_req_valid,
      output handle_req_ready,
      input handle_req_write,
      input handle_req_handle,
      input handle_wr_mapped,
      input handle_wr_slot,
      output handle_rsp_valid,
      output handle_rsp_uncorrectable,
      output handle_rsp_mapped,
      output handle_rsp_slot,
      input flush_req_valid,
      output flush_req_ready,
      input flush_req_region,
      output flush_rsp_valid,
      output flush_rsp_rebuilt
  );

endinterface
