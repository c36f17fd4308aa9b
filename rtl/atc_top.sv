// Astypalea-TCAM top level

module atc_top
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    parameter int SLOT_PERIOD = atc_pkg::SLOT_PERIOD,
    parameter int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int WORD_W = KEY_WIDTH + TABLE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // CSR subordinate
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Host memory manager
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // Lookup request
    input  logic                 lookup_valid,
    output logic                 lookup_ready,
    input  logic                 lookup_more,
    input  logic [KEY_WIDTH-1:0] lookup_key,
    input  logic [  TABLE_W-1:0] lookup_table,
    input  logic                 lookup_parity,
    input  logic [    TAG_W-1:0] lookup_tag,

    // Lookup result
    output logic                result_valid,
    output logic                result_hit,
    output logic [  SLOT_W-1:0] result_slot,
    output logic [ACTION_W-1:0] result_action,
    output logic [   TAG_W-1:0] result_tag,
    output logic [STATUS_W-1:0] result_status,

    // TCAM command
    output logic                  tcam_cmd_valid,
    output logic [ TCAM_OP_W-1:0] tcam_cmd_op,
    output logic [    SLOT_W-1:0] tcam_cmd_index,
    output logic [TCAM_TAG_W-1:0] tcam_cmd_tag,
    output logic [    WORD_W-1:0] tcam_cmd_data,
    output logic                  tcam_cmd_word_sel,
    output logic                  tcam_cmd_parity,

    // TCAM response
    input logic                  tcam_rsp_valid,
    input logic [TCAM_TAG_W-1:0] tcam_rsp_tag,
    input logic                  tcam_rsp_hit,
    input logic [    SLOT_W-1:0] tcam_rsp_index,
    input logic [    WORD_W-1:0] tcam_rsp_data,
    input logic                  tcam_rsp_entry_valid,
    input logic                  tcam_rsp_parity_error,

    // Interrupts
    output logic irq_completion,
    output logic irq_fault
);

  // Unit channels
  atc_region_if region ();
  atc_init_if init ();
  atc_ring_if ring ();
  atc_exec_if exec ();
  atc_override_if override ();
  atc_swap_if swap ();
  atc_desc_if desc ();
  atc_cpl_if cpl ();
  atc_usage_if #(.SLOT_COUNT(SLOT_COUNT)) usage ();
  atc_action_if #(.SLOT_COUNT(SLOT_COUNT)) action ();
  atc_held_if #(.SLOT_COUNT(SLOT_COUNT)) held ();
  atc_sweep_hold_if #(.SLOT_COUNT(SLOT_COUNT)) sweep_hold ();
  atc_cmd_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) cmd ();
  atc_plan_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) plan ();
  atc_search_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) search ();
  atc_dev_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) shuf_dev ();
  atc_dev_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) scrub_dev ();
  atc_shadow_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) check_shadow ();
  atc_shadow_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) shuf_shadow ();
  atc_trie_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) plan_trie ();
  atc_trie_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) shuf_trie ();
  atc_free_if #(.SLOT_COUNT(SLOT_COUNT)) plan_free ();
  atc_free_if #(.SLOT_COUNT(SLOT_COUNT)) shuf_free ();
  atc_fault_if fault_arb ();
  atc_fault_if fault_lkp ();
  atc_fault_if fault_shadow ();
  atc_fault_if fault_trie ();
  atc_fault_if fault_free ();
  atc_fault_if fault_shuf ();
  atc_fault_if fault_cmdq ();
  atc_fault_if fault_scrub ();
  atc_repair_if #(.SLOT_COUNT(SLOT_COUNT)) repair ();
  atc_walk_if shadow_walk ();
  atc_walk_if trie_walk ();
  atc_walk_if free_walk ();
  atc_shadow_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) scrub_shadow ();

  // Device scrub and ECC walk
  atc_scrub #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_scrub (
      .clk         (clk),
      .rst_n       (rst_n),
      .scrub_dev   (scrub_dev),
      .scrub_shadow(scrub_shadow),
      .shadow_walk (shadow_walk),
      .trie_walk   (trie_walk),
      .free_walk   (free_walk),
      .repair      (repair),
      .fault_scrub (fault_scrub),
      .region      (region),
      .override    (override),
      .init        (init)
  );

  // Register file
  atc_csr #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq_completion(irq_completion),
      .irq_fault     (irq_fault),
      .region        (region),
      .ring          (ring),
      .exec          (exec),
      .init          (init),
      .usage         (usage),
      .override      (override),
      .swap          (swap),
      .fault_arb     (fault_arb),
      .fault_lkp     (fault_lkp),
      .fault_shadow  (fault_shadow),
      .fault_trie    (fault_trie),
      .fault_free    (fault_free),
      .fault_shuf    (fault_shuf),
      .fault_cmdq    (fault_cmdq),
      .fault_scrub   (fault_scrub)
  );

  // Descriptor fetch and completion writer
  atc_cmdq u_cmdq (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .ring         (ring),
      .desc         (desc),
      .cpl          (cpl),
      .init         (init),
      .fault        (fault_cmdq)
  );

  // Validation
  atc_check #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_check (
      .clk   (clk),
      .rst_n (rst_n),
      .desc  (desc),
      .cmd   (cmd),
      .region(region),
      .shadow(check_shadow),
      .usage (usage),
      .exec  (exec)
  );

  // Placement
  atc_plan #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_plan (
      .clk   (clk),
      .rst_n (rst_n),
      .cmd   (cmd),
      .plan  (plan),
      .region(region),
      .trie  (plan_trie),
      .free  (plan_free)
  );

  // Update engine
  atc_shuf #(
      .SLOT_COUNT        (SLOT_COUNT),
      .KEY_WIDTH         (KEY_WIDTH),
      .DEVICE_LATENCY_MAX(DEVICE_LATENCY_MAX)
  ) u_shuf (
      .clk     (clk),
      .rst_n   (rst_n),
      .plan    (plan),
      .cpl     (cpl),
      .exec    (exec),
      .region  (region),
      .dev     (shuf_dev),
      .shadow  (shuf_shadow),
      .action  (action),
      .trie    (shuf_trie),
      .free    (shuf_free),
      .held    (held),
      .override(override),
      .repair  (repair),
      .swap    (swap),
      .fault   (fault_shuf)
  );

  // Shadow state
  atc_shadow #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_shadow (
      .clk       (clk),
      .rst_n     (rst_n),
      .check_port(check_shadow),
      .shuf_port (shuf_shadow),
      .scrub_port(scrub_shadow),
      .walk      (shadow_walk),
      .action    (action),
      .region    (region),
      .init      (init),
      .fault     (fault_shadow)
  );

  // Prefix trie
  atc_trie #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_trie (
      .clk      (clk),
      .rst_n    (rst_n),
      .plan_port(plan_trie),
      .shuf_port(shuf_trie),
      .usage    (usage),
      .region   (region),
      .init     (init),
      .walk     (trie_walk),
      .fault    (fault_trie)
  );

  // Free map
  atc_free #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .plan_port (plan_free),
      .shuf_port (shuf_free),
      .usage     (usage),
      .region    (region),
      .init      (init),
      .held      (held),
      .sweep_hold(sweep_hold),
      .walk      (free_walk),
      .fault     (fault_free)
  );

  // Bus arbiter
  atc_arb #(
      .SLOT_COUNT        (SLOT_COUNT),
      .KEY_WIDTH         (KEY_WIDTH),
      .SLOT_PERIOD       (SLOT_PERIOD),
      .DEVICE_LATENCY_MAX(DEVICE_LATENCY_MAX)
  ) u_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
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
      .search               (search),
      .shuf_port            (shuf_dev),
      .scrub_port           (scrub_dev),
      .region               (region),
      .init                 (init),
      .sweep_hold           (sweep_hold),
      .fault                (fault_arb)
  );

  // Lookup pipeline
  atc_lkp #(
      .SLOT_COUNT        (SLOT_COUNT),
      .KEY_WIDTH         (KEY_WIDTH),
      .DEVICE_LATENCY_MAX(DEVICE_LATENCY_MAX)
  ) u_lkp (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_valid (lookup_valid),
      .lookup_ready (lookup_ready),
      .lookup_more  (lookup_more),
      .lookup_key   (lookup_key),
      .lookup_table (lookup_table),
      .lookup_parity(lookup_parity),
      .lookup_tag   (lookup_tag),
      .result_valid (result_valid),
      .result_hit   (result_hit),
      .result_slot  (result_slot),
      .result_action(result_action),
      .result_tag   (result_tag),
      .result_status(result_status),
      .search       (search),
      .action       (action),
      .held         (held),
      .region       (region),
      .override     (override),
      .init         (init),
      .fault        (fault_lkp)
  );

endmodule
