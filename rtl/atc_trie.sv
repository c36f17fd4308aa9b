// Route prefix trie

module atc_trie
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH,
    parameter int NODE_COUNT = atc_pkg::NODE_COUNT
) (
    input logic               clk,
    input logic               rst_n,
          atc_trie_if.server  plan_port,
          atc_trie_if.server  shuf_port,
          atc_usage_if.trie   usage,
          atc_region_if.unit  region,
          atc_init_if.trie    init,
          atc_walk_if.owner   walk,
          atc_fault_if.source fault
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int PREFIX_W = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);
  localparam int NODE_ID_W = $clog2(NODE_COUNT);
  localparam logic OWNER_PLAN = 1'b0;
  localparam logic OWNER_SHUF = 1'b1;

  logic                            start_ready;
  logic                            accept_plan;
  logic                            accept_shuf;
  logic                            accept;
  atc_trie_op_e                    accept_op;
  logic         [    REGION_W-1:0] accept_region;
  logic         [    PREFIX_W-1:0] accept_prefix;
  logic         [PREFIX_LEN_W-1:0] accept_len;
  logic         [      SLOT_W-1:0] accept_slot;
  logic         [      NODE_W-1:0] accept_node;
  logic                            owner_q;
  logic                            done;
  logic                            chain_valid;
  logic         [      SLOT_W-1:0] chain_slot;
  logic         [   NODE_ID_W-1:0] chain_node;
  logic                            rsp_duplicate;
  logic                            rsp_lo_valid;
  logic         [      SLOT_W-1:0] rsp_lo;
  logic                            rsp_hi_valid;
  logic         [      SLOT_W-1:0] rsp_hi;
  logic         [   NODE_ID_W-1:0] rsp_node;
  logic                            rsp_full;
  logic                            rsp_uncorrectable;
  logic                            engine_fault;
  logic         [    REGION_W-1:0] engine_fault_region;
  logic         [   NODE_ID_W-1:0] engine_fault_node;
  logic                            fault_valid_q;
  atc_fault_t                      fault_rec_q;
  logic                            fault_drop_q;
  logic         [REGION_COUNT-1:0] degrade_q;

  // Select a port, plan first; the execute stage never drives both
  assign plan_port.req_ready = rst_n && start_ready;
  assign shuf_port.req_ready = rst_n && start_ready && !plan_port.req_valid;
  assign accept_plan = plan_port.req_valid && plan_port.req_ready;
  assign accept_shuf = shuf_port.req_valid && shuf_port.req_ready;
  assign accept = accept_plan || accept_shuf;
  assign accept_op = plan_port.req_valid ? plan_port.req_op : shuf_port.req_op;
  assign accept_region = plan_port.req_valid ? plan_port.req_region : shuf_port.req_region;
  assign accept_prefix = plan_port.req_valid ? plan_port.req_prefix : shuf_port.req_prefix;
  assign accept_len = plan_port.req_valid ? plan_port.req_len : shuf_port.req_len;
  assign accept_slot = plan_port.req_valid ? plan_port.req_slot : shuf_port.req_slot;
  assign accept_node = plan_port.req_valid ? plan_port.req_node : shuf_port.req_node;

  // Remember which port owns the request in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= OWNER_PLAN;
    end else if (accept) begin
      owner_q <= accept_plan ? OWNER_PLAN : OWNER_SHUF;
    end
  end

  // Walk and update engine
  atc_trie_engine #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH),
      .NODE_COUNT(NODE_COUNT)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_ready      (start_ready),
      .start            (accept),
      .start_op         (accept_op),
      .start_region     (accept_region),
      .start_prefix     (accept_prefix),
      .start_len        (accept_len),
      .start_slot       (accept_slot),
      .start_node       (accept_node[NODE_ID_W-1:0]),
      .done             (done),
      .chain_valid      (chain_valid),
      .chain_slot       (chain_slot),
      .chain_node       (chain_node),
      .rsp_duplicate    (rsp_duplicate),
      .rsp_lo_valid     (rsp_lo_valid),
      .rsp_lo           (rsp_lo),
      .rsp_hi_valid     (rsp_hi_valid),
      .rsp_hi           (rsp_hi),
      .rsp_node         (rsp_node),
      .rsp_full         (rsp_full),
      .rsp_uncorrectable(rsp_uncorrectable),
      .free_nodes       (usage.free_nodes),
      .trie_done        (init.trie_done),
      .fault_valid      (engine_fault),
      .fault_region     (engine_fault_region),
      .fault_node       (engine_fault_node)
  );

  // Queue the fault record of an uncorrectable node word and degrade its region
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
      fault_rec_q <= '0;
      fault_drop_q <= 1'b0;
      degrade_q <= '0;
    end else begin
      fault_drop_q <= 1'b0;
      degrade_q <= '0;
      if (fault_valid_q && fault.rec_ready) begin
        fault_valid_q <= 1'b0;
      end
      if (engine_fault) begin
        degrade_q[engine_fault_region] <= 1'b1;
        if (fault_valid_q && !fault.rec_ready) begin
          fault_drop_q <= 1'b1;
        end else begin
          fault_valid_q <= 1'b1;
          fault_rec_q <= '0;
          fault_rec_q.code <= FLT_ECC_TRIE;
          fault_rec_q.region <= engine_fault_region;
          fault_rec_q.region_valid <= 1'b1;
          fault_rec_q.detail <= FAULT_DETAIL_W'(engine_fault_node);
        end
      end
    end
  end

  assign fault.rec_valid = fault_valid_q;
  assign fault.rec = fault_rec_q;
  assign fault.rec_drop = fault_drop_q;
  assign fault.event_strobe = '0;
  assign fault.degrade = degrade_q;
  assign fault.fail_close = '0;
  assign fault.recover = '0;

  // Answer on the port that made the request, quiet while in reset
  assign plan_port.chain_valid = rst_n && chain_valid && (owner_q == OWNER_PLAN);
  assign shuf_port.chain_valid = rst_n && chain_valid && (owner_q == OWNER_SHUF);
  assign plan_port.rsp_valid = rst_n && done && (owner_q == OWNER_PLAN);
  assign shuf_port.rsp_valid = rst_n && done && (owner_q == OWNER_SHUF);
  assign plan_port.chain_slot = chain_slot;
  assign shuf_port.chain_slot = chain_slot;
  assign plan_port.chain_node = NODE_W'(chain_node);
  assign shuf_port.chain_node = NODE_W'(chain_node);
  assign plan_port.rsp_duplicate = rsp_duplicate;
  assign shuf_port.rsp_duplicate = rsp_duplicate;
  assign plan_port.rsp_lo_valid = rsp_lo_valid;
  assign shuf_port.rsp_lo_valid = rsp_lo_valid;
  assign plan_port.rsp_lo = rsp_lo;
  assign shuf_port.rsp_lo = rsp_lo;
  assign plan_port.rsp_hi_valid = rsp_hi_valid;
  assign shuf_port.rsp_hi_valid = rsp_hi_valid;
  assign plan_port.rsp_hi = rsp_hi;
  assign shuf_port.rsp_hi = rsp_hi;
  assign plan_port.rsp_node = NODE_W'(rsp_node);
  assign shuf_port.rsp_node = NODE_W'(rsp_node);
  assign plan_port.rsp_full = rsp_full;
  assign shuf_port.rsp_full = rsp_full;
  assign plan_port.rsp_uncorrectable = rsp_uncorrectable;
  assign shuf_port.rsp_uncorrectable = rsp_uncorrectable;
  assign plan_port.rsp_capped = 1'b0;
  // Hold the ECC walk port idle until the walk is built
  assign walk.req_ready = 1'b0;
  assign walk.rsp_valid = 1'b0;
  assign walk.rsp_corrected = 1'b0;
  assign walk.rsp_uncorrectable = 1'b0;
  assign walk.rsp_dropped = 1'b0;
  logic unused_walk;
  assign unused_walk = ^{walk.req_valid, walk.req_ram, walk.req_row};

  logic unused_count;
  assign unused_count = ^{plan_port.req_count, shuf_port.req_count};
  assign shuf_port.rsp_capped = 1'b0;

endmodule
