// Trie node ECC walk formal harness

module atc_trie_formal
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = 16,
    parameter int KEY_WIDTH = 4,
    parameter int NODE_COUNT = 16,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int NODE_ID_W = $clog2(NODE_COUNT),
    localparam int PREFIX_W = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX,
    localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1),
    localparam int NODE_DATA_W  = REGION_W + 3 + PREFIX_LEN_W + SLOT_W + 2 * NODE_ID_W + 2 +
        2 * SLOT_W + PREFIX_W
) (
    input logic clk,
    input logic rst_n,

    input logic                            plan_req_valid,
    input atc_trie_op_e                    plan_req_op,
    input logic         [    REGION_W-1:0] plan_req_region,
    input logic         [    PREFIX_W-1:0] plan_req_prefix,
    input logic         [PREFIX_LEN_W-1:0] plan_req_len,
    input logic         [      SLOT_W-1:0] plan_req_slot,
    input logic         [      NODE_W-1:0] plan_req_node,
    input logic         [MOVE_COUNT_W-1:0] plan_req_count,

    input logic                            shuf_req_valid,
    input atc_trie_op_e                    shuf_req_op,
    input logic         [    REGION_W-1:0] shuf_req_region,
    input logic         [    PREFIX_W-1:0] shuf_req_prefix,
    input logic         [PREFIX_LEN_W-1:0] shuf_req_len,
    input logic         [      SLOT_W-1:0] shuf_req_slot,
    input logic         [      NODE_W-1:0] shuf_req_node,
    input logic         [MOVE_COUNT_W-1:0] shuf_req_count,

    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg,
    input logic                               walk_req_valid,
    input atc_walk_ram_e                      walk_req_ram,
    input logic            [  WALK_ROW_W-1:0] walk_req_row,
    input logic                               fault_rec_ready
);

  atc_trie_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) plan_port ();
  atc_trie_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) shuf_port ();
  atc_usage_if #(.SLOT_COUNT(SLOT_COUNT)) usage ();
  atc_region_if region ();
  atc_init_if init ();
  atc_walk_if walk ();
  atc_fault_if fault ();

  // Drive the ports from free inputs
  assign plan_port.req_valid = plan_req_valid;
  assign plan_port.req_op = plan_req_op;
  assign plan_port.req_region = plan_req_region;
  assign plan_port.req_prefix = plan_req_prefix;
  assign plan_port.req_len = plan_req_len;
  assign plan_port.req_slot = plan_req_slot;
  assign plan_port.req_node = plan_req_node;
  assign plan_port.req_count = plan_req_count;

  assign shuf_port.req_valid = shuf_req_valid;
  assign shuf_port.req_op = shuf_req_op;
  assign shuf_port.req_region = shuf_req_region;
  assign shuf_port.req_prefix = shuf_req_prefix;
  assign shuf_port.req_len = shuf_req_len;
  assign shuf_port.req_slot = shuf_req_slot;
  assign shuf_port.req_node = shuf_req_node;
  assign shuf_port.req_count = shuf_req_count;

  // Drive the region, walk and fault ports
  atc_formal_ctrl u_ctrl (
      .region_cfg     (region_cfg),
      .walk_req_valid (walk_req_valid),
      .walk_req_ram   (walk_req_ram),
      .walk_req_row   (walk_req_row),
      .fault_rec_ready(fault_rec_ready),
      .region         (region.csr),
      .walk           (walk.walker),
      .fault          (fault.sink)
  );

  atc_trie #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH),
      .NODE_COUNT(NODE_COUNT)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .plan_port(plan_port.server),
      .shuf_port(shuf_port.server),
      .usage    (usage.trie),
      .region   (region.unit),
      .init     (init.trie),
      .walk     (walk.owner),
      .fault    (fault.source)
  );

  // Start from reset
  logic first_cycle;

  atc_formal_start u_start (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle(first_cycle)
  );

  // Pick one node to watch, constant over the run
  logic [NODE_ID_W-1:0] watch_node;

  always_ff @(posedge clk) begin
    watch_node <= watch_node;
  end

  // Keep the newest node written to the watched row at the store port, which passes writes and
  // reads to the RAM in order
  logic                   node_write;
  logic                   node_read;
  logic [NODE_DATA_W-1:0] node_data_q;
  logic [            1:0] read_due_q;
  logic [NODE_DATA_W-1:0] read_data_q;
  logic [NODE_DATA_W-1:0] read_expect_q;

  assign node_write = u_dut.store_write_req && (u_dut.store_write_addr == watch_node);
  assign node_read = u_dut.store_read_req && (u_dut.store_read_addr == watch_node) &&
      !(u_dut.store_write_req && (u_dut.store_write_addr[0] == watch_node[0]));

  always_ff @(posedge clk) begin
    if (node_write) begin
      node_data_q <= u_dut.store_write_node;
    end
    if (!rst_n) begin
      read_due_q <= '0;
    end else begin
      read_due_q <= {read_due_q[0], node_read};
    end
    read_data_q   <= node_data_q;
    read_expect_q <= read_data_q;
  end

  // A read of the watched row, as the walk sees it decoded two cycles later, returns the stored
  // node or is marked uncorrectable. The node store never flags a read both corrected and
  // uncorrectable.
  always_comb begin
    assume (!(u_dut.u_ecc.read_corrected && u_dut.u_ecc.read_uncorrectable));
    if (read_due_q[1] && !u_dut.u_ecc.read_uncorrectable) begin
      assume (u_dut.u_ecc.read_data == read_expect_q);
    end
  end

  // Write-backs of the walk as they reach the store
  logic walk_write;

  assign walk_write = node_write && u_dut.ecc_write_req && u_dut.init_done && !u_dut.flush_busy &&
      (u_dut.walk_grant || u_dut.walk_busy);

  // Properties
  always_comb begin
    if (!first_cycle && rst_n) begin
      // A write-back of the walk writes the newest node of its row, so it never undoes a newer
      // write
      if (walk_write) begin
        a_trie_walk_newest : assert (u_dut.store_write_node == node_data_q);
      end
    end
  end

endmodule
