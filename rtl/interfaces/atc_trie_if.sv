// Prefix trie access

interface atc_trie_if
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int PREFIX_W = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);

  logic                            req_valid;
  logic                            req_ready;
  atc_trie_op_e                    req_op;
  logic         [    REGION_W-1:0] req_region;
  logic         [    PREFIX_W-1:0] req_prefix;
  logic         [PREFIX_LEN_W-1:0] req_len;
  logic         [      SLOT_W-1:0] req_slot;
  logic         [      NODE_W-1:0] req_node;
  logic         [MOVE_COUNT_W-1:0] req_count;

  // Ancestor chain of a walk, streamed root first before rsp_valid
  logic                            chain_valid;
  logic         [      SLOT_W-1:0] chain_slot;
  logic         [      NODE_W-1:0] chain_node;

  // Window bounds are exclusive; lo_valid/hi_valid low means the region's end
  logic                            rsp_valid;
  logic                            rsp_duplicate;
  logic                            rsp_lo_valid;
  logic         [      SLOT_W-1:0] rsp_lo;
  logic                            rsp_hi_valid;
  logic         [      SLOT_W-1:0] rsp_hi;
  logic         [      NODE_W-1:0] rsp_node;
  logic                            rsp_full;
  logic                            rsp_uncorrectable;
  logic                            rsp_capped;

  modport client(
      output req_valid,
      input req_ready,
      output req_op,
      output req_region,
      output req_prefix,
      output req_len,
      output req_slot,
      output req_node,
      output req_count,
      input chain_valid,
      input chain_slot,
      input chain_node,
      input rsp_valid,
      input rsp_duplicate,
      input rsp_lo_valid,
      input rsp_lo,
      input rsp_hi_valid,
      input rsp_hi,
      input rsp_node,
      input rsp_full,
      input rsp_uncorrectable,
      input rsp_capped
  );

  modport server(
      input req_valid,
      output req_ready,
      input req_op,
      input req_region,
      input req_prefix,
      input req_len,
      input req_slot,
      input req_node,
      input req_count,
      output chain_valid,
      output chain_slot,
      output chain_node,
      output rsp_valid,
      output rsp_duplicate,
      output rsp_lo_valid,
      output rsp_lo,
      output rsp_hi_valid,
      output rsp_hi,
      output rsp_node,
      output rsp_full,
      output rsp_uncorrectable,
      output rsp_capped
  );

endinterface
