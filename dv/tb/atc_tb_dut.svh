// Top-level ports and the design under test

// Include inside a testbench module that imports atc_pkg and defines SLOT_W

// AXI4-Lite subordinate
logic                  s_axil_awvalid;
logic                  s_axil_awready;
logic [          11:0] s_axil_awaddr;
logic [           2:0] s_axil_awprot;
logic                  s_axil_wvalid;
logic                  s_axil_wready;
logic [          31:0] s_axil_wdata;
logic [           3:0] s_axil_wstrb;
logic                  s_axil_bvalid;
logic                  s_axil_bready;
logic [           1:0] s_axil_bresp;
logic                  s_axil_arvalid;
logic                  s_axil_arready;
logic [          11:0] s_axil_araddr;
logic [           2:0] s_axil_arprot;
logic                  s_axil_rvalid;
logic                  s_axil_rready;
logic [          31:0] s_axil_rdata;
logic [           1:0] s_axil_rresp;

// AXI4 manager
logic                  m_axi_awvalid;
logic                  m_axi_awready;
logic [           0:0] m_axi_awid;
logic [          63:0] m_axi_awaddr;
logic [           7:0] m_axi_awlen;
logic [           2:0] m_axi_awsize;
logic [           1:0] m_axi_awburst;
logic                  m_axi_awlock;
logic [           3:0] m_axi_awcache;
logic [           2:0] m_axi_awprot;
logic [           3:0] m_axi_awqos;
logic                  m_axi_wvalid;
logic                  m_axi_wready;
logic [          63:0] m_axi_wdata;
logic [           7:0] m_axi_wstrb;
logic                  m_axi_wlast;
logic                  m_axi_bvalid;
logic                  m_axi_bready;
logic [           0:0] m_axi_bid;
logic [           1:0] m_axi_bresp;
logic                  m_axi_arvalid;
logic                  m_axi_arready;
logic [           0:0] m_axi_arid;
logic [          63:0] m_axi_araddr;
logic [           7:0] m_axi_arlen;
logic [           2:0] m_axi_arsize;
logic [           1:0] m_axi_arburst;
logic                  m_axi_arlock;
logic [           3:0] m_axi_arcache;
logic [           2:0] m_axi_arprot;
logic [           3:0] m_axi_arqos;
logic                  m_axi_rvalid;
logic                  m_axi_rready;
logic [           0:0] m_axi_rid;
logic [          63:0] m_axi_rdata;
logic [           1:0] m_axi_rresp;
logic                  m_axi_rlast;

// Lookup request and result
logic                  lookup_valid;
logic                  lookup_ready;
logic                  lookup_more;
logic [ KEY_WIDTH-1:0] lookup_key;
logic [   TABLE_W-1:0] lookup_table;
logic                  lookup_parity;
logic [     TAG_W-1:0] lookup_tag;
logic                  result_valid;
logic                  result_hit;
logic [    SLOT_W-1:0] result_slot;
logic [  ACTION_W-1:0] result_action;
logic [     TAG_W-1:0] result_tag;
logic [  STATUS_W-1:0] result_status;

// TCAM bus
logic                  tcam_cmd_valid;
logic [ TCAM_OP_W-1:0] tcam_cmd_op;
logic [    SLOT_W-1:0] tcam_cmd_index;
logic [TCAM_TAG_W-1:0] tcam_cmd_tag;
logic [    WORD_W-1:0] tcam_cmd_data;
logic                  tcam_cmd_word_sel;
logic                  tcam_cmd_parity;
logic                  tcam_rsp_valid;
logic [TCAM_TAG_W-1:0] tcam_rsp_tag;
logic                  tcam_rsp_hit;
logic [    SLOT_W-1:0] tcam_rsp_index;
logic [    WORD_W-1:0] tcam_rsp_data;
logic                  tcam_rsp_entry_valid;
logic                  tcam_rsp_parity_error;

logic                  irq_completion;
logic                  irq_fault;

// Design under test, with the includer's SLOT_COUNT where ATC_TB_DUT_SIZED is defined
`ifdef ATC_TB_DUT_SIZED
atc_top #(
    .SLOT_COUNT(SLOT_COUNT)
) dut (
`else
atc_top dut (
`endif
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_awaddr        (s_axil_awaddr),
    .s_axil_awprot        (s_axil_awprot),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_wdata         (s_axil_wdata),
    .s_axil_wstrb         (s_axil_wstrb),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_araddr        (s_axil_araddr),
    .s_axil_arprot        (s_axil_arprot),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_awid           (m_axi_awid),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_awlen          (m_axi_awlen),
    .m_axi_awsize         (m_axi_awsize),
    .m_axi_awburst        (m_axi_awburst),
    .m_axi_awlock         (m_axi_awlock),
    .m_axi_awcache        (m_axi_awcache),
    .m_axi_awprot         (m_axi_awprot),
    .m_axi_awqos          (m_axi_awqos),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wstrb          (m_axi_wstrb),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .m_axi_bid            (m_axi_bid),
    .m_axi_bresp          (m_axi_bresp),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (m_axi_arready),
    .m_axi_arid           (m_axi_arid),
    .m_axi_araddr         (m_axi_araddr),
    .m_axi_arlen          (m_axi_arlen),
    .m_axi_arsize         (m_axi_arsize),
    .m_axi_arburst        (m_axi_arburst),
    .m_axi_arlock         (m_axi_arlock),
    .m_axi_arcache        (m_axi_arcache),
    .m_axi_arprot         (m_axi_arprot),
    .m_axi_arqos          (m_axi_arqos),
    .m_axi_rvalid         (m_axi_rvalid),
    .m_axi_rready         (m_axi_rready),
    .m_axi_rid            (m_axi_rid),
    .m_axi_rdata          (m_axi_rdata),
    .m_axi_rresp          (m_axi_rresp),
    .m_axi_rlast          (m_axi_rlast),
    .lookup_valid         (lookup_valid),
    .lookup_ready         (lookup_ready),
    .lookup_more          (lookup_more),
    .lookup_key           (lookup_key),
    .lookup_table         (lookup_table),
    .lookup_parity        (lookup_parity),
    .lookup_tag           (lookup_tag),
    .result_valid         (result_valid),
    .result_hit           (result_hit),
    .result_slot          (result_slot),
    .result_action        (result_action),
    .result_tag           (result_tag),
    .result_status        (result_status),
    .tcam_cmd_valid       (tcam_cmd_valid),
    .tcam_cmd_op          (tcam_cmd_op),
    .tcam_cmd_index       (tcam_cmd_index),
    .tcam_cmd_tag         (tcam_cmd_tag),
    .tcam_cmd_data        (tcam_cmd_data),
    .tcam_cmd_word_sel    (tcam_cmd_word_sel),
    .tcam_cmd_parity      (tcam_cmd_parity),
    .tcam_rsp_valid       (tcam_rsp_valid),
    .tcam_rsp_tag         (tcam_rsp_tag),
    .tcam_rsp_hit         (tcam_rsp_hit),
    .tcam_rsp_index       (tcam_rsp_index),
    .tcam_rsp_data        (tcam_rsp_data),
    .tcam_rsp_entry_valid (tcam_rsp_entry_valid),
    .tcam_rsp_parity_error(tcam_rsp_parity_error),
    .irq_completion       (irq_completion),
    .irq_fault            (irq_fault)
);

// Every valid, ready, interrupt and TCAM command strobe of the block
function automatic logic [14:0] control_outputs();
  return {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    lookup_ready,
    result_valid,
    tcam_cmd_valid,
    irq_completion,
    irq_fault
  };
endfunction
