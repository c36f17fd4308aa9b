// Command queue

module atc_cmdq
  import atc_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    output logic                                m_axi_awvalid,
    input  logic                                m_axi_awready,
    output logic               [           0:0] m_axi_awid,
    output logic               [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic               [           7:0] m_axi_awlen,
    output logic               [           2:0] m_axi_awsize,
    output logic               [           1:0] m_axi_awburst,
    output logic                                m_axi_awlock,
    output logic               [           3:0] m_axi_awcache,
    output logic               [           2:0] m_axi_awprot,
    output logic               [           3:0] m_axi_awqos,
    output logic                                m_axi_wvalid,
    input  logic                                m_axi_wready,
    output logic               [AXI_DATA_W-1:0] m_axi_wdata,
    output logic               [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                m_axi_wlast,
    input  logic                                m_axi_bvalid,
    output logic                                m_axi_bready,
    input  logic               [           0:0] m_axi_bid,
    input  logic               [           1:0] m_axi_bresp,
    output logic                                m_axi_arvalid,
    input  logic                                m_axi_arready,
    output logic               [           0:0] m_axi_arid,
    output logic               [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic               [           7:0] m_axi_arlen,
    output logic               [           2:0] m_axi_arsize,
    output logic               [           1:0] m_axi_arburst,
    output logic                                m_axi_arlock,
    output logic               [           3:0] m_axi_arcache,
    output logic               [           2:0] m_axi_arprot,
    output logic               [           3:0] m_axi_arqos,
    input  logic                                m_axi_rvalid,
    output logic                                m_axi_rready,
    input  logic               [           0:0] m_axi_rid,
    input  logic               [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic               [           1:0] m_axi_rresp,
    input  logic                                m_axi_rlast,
           atc_ring_if.cmdq                     ring,
           atc_desc_if.source                   desc,
           atc_cpl_if.sink                      cpl,
           atc_init_if.sink                     init,
           atc_fault_if.source                  fault
);

  localparam int RESP_W = 2;
  localparam int FETCH_CAUSE_W = 3;

  // Unit links
  logic                           fetch_allowed;
  logic                           fetch_outstanding;
  logic                           fetch_error_event;
  logic       [ RING_INDEX_W-1:0] fetch_error_index;
  logic       [       RESP_W-1:0] fetch_error_resp;
  logic       [FETCH_CAUSE_W-1:0] fetch_error_cause;
  logic                           cpl_halted;
  logic                           cpl_active;
  logic                           cpl_advance;
  logic                           write_error_event;
  logic       [ RING_INDEX_W-1:0] write_error_index;
  logic       [       RESP_W-1:0] write_error_resp;

  // Fault records waiting for the register file
  logic                           fetch_rec_pending;
  atc_fault_t                     fetch_rec;
  logic                           write_rec_pending;
  atc_fault_t                     write_rec;
  logic                           fetch_rec_taken;
  logic                           write_rec_taken;
  logic                           fetch_error_q;
  logic                           rec_drop_q;

  // Fixed burst attributes
  assign m_axi_arid = '0;
  assign m_axi_arlen = AXI_LEN_DESC;
  assign m_axi_arsize = AXI_SIZE_8B;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_arqos = '0;
  assign m_axi_awid = '0;
  assign m_axi_awlen = AXI_LEN_DESC;
  assign m_axi_awsize = AXI_SIZE_8B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;
  assign m_axi_wstrb = '1;

  // Single ID, so write responses come back in order
  logic unused_axi;
  assign unused_axi = ^m_axi_bid;

  // Fetch only after start-up and while completions can still be written
  assign fetch_allowed = init.all_done && !ring.quiesce && !cpl_halted;

  atc_cmdq_fetch u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .ar_valid        (m_axi_arvalid),
      .ar_ready        (m_axi_arready),
      .ar_addr         (m_axi_araddr),
      .r_valid         (m_axi_rvalid),
      .r_ready         (m_axi_rready),
      .r_id            (m_axi_rid),
      .r_data          (m_axi_rdata),
      .r_resp          (m_axi_rresp),
      .r_last          (m_axi_rlast),
      .cmd_enable      (ring.cmd_enable),
      .cmd_base        (ring.cmd_base),
      .cmd_log2_size   (ring.cmd_log2_size),
      .cmd_prod        (ring.cmd_prod),
      .cmd_cons        (ring.cmd_cons),
      .fetch_allowed   (fetch_allowed),
      .desc_valid      (desc.valid),
      .desc_ready      (desc.ready),
      .desc_index      (desc.index),
      .desc_fetch_error(desc.fetch_error),
      .desc            (desc.desc),
      .error_event     (fetch_error_event),
      .error_index     (fetch_error_index),
      .error_resp      (fetch_error_resp),
      .error_cause     (fetch_error_cause),
      .outstanding     (fetch_outstanding)
  );

  atc_cmdq_cpl u_cpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cpl_valid    (cpl.valid),
      .cpl_ready    (cpl.ready),
      .cpl          (cpl.cpl),
      .cpl_enable   (ring.cpl_enable),
      .cpl_base     (ring.cpl_base),
      .cpl_log2_size(ring.cpl_log2_size),
      .cpl_prod     (ring.cpl_prod),
      .cpl_cons     (ring.cpl_cons),
      .quiesce      (ring.quiesce),
      .aw_valid     (m_axi_awvalid),
      .aw_ready     (m_axi_awready),
      .aw_addr      (m_axi_awaddr),
      .w_valid      (m_axi_wvalid),
      .w_ready      (m_axi_wready),
      .w_data       (m_axi_wdata),
      .w_last       (m_axi_wlast),
      .b_valid      (m_axi_bvalid),
      .b_ready      (m_axi_bready),
      .b_resp       (m_axi_bresp),
      .advance      (cpl_advance),
      .halted       (cpl_halted),
      .error_event  (write_error_event),
      .error_index  (write_error_index),
      .error_resp   (write_error_resp),
      .active       (cpl_active)
  );

  // Ring status
  assign ring.cpl_prod_advance = cpl_advance;
  assign ring.cmd_cons_advance = cpl_advance;
  assign ring.cpl_halted = cpl_halted;
  assign ring.idle = !fetch_outstanding && !cpl_active;
  assign ring.fetch_error = fetch_error_q;

  // Offer the write error record ahead of a fetch error record
  assign write_rec_taken = write_rec_pending && fault.rec_ready;
  assign fetch_rec_taken = fetch_rec_pending && !write_rec_pending && fault.rec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_rec_pending <= 1'b0;
      fetch_rec <= '0;
      write_rec_pending <= 1'b0;
      write_rec <= '0;
      fetch_error_q <= 1'b0;
      rec_drop_q <= 1'b0;
    end else begin
      fetch_error_q <= fetch_error_event;
      rec_drop_q <= 1'b0;

      // Queue a fetch error record, dropping it when one still waits
      if (fetch_error_event && fetch_rec_pending && !fetch_rec_taken) begin
        rec_drop_q <= 1'b1;
      end else if (fetch_error_event) begin
        fetch_rec_pending <= 1'b1;
        fetch_rec.code <= FLT_FETCH_ERROR;
        fetch_rec.region <= '0;
        fetch_rec.region_valid <= 1'b0;
        fetch_rec.slot <= '0;
        fetch_rec.detail <= FAULT_DETAIL_W'({
          fetch_error_cause, fetch_error_resp, CMD_INDEX_W'(fetch_error_index)
        });
      end else if (fetch_rec_taken) begin
        fetch_rec_pending <= 1'b0;
      end

      // Queue the completion write error record
      if (write_error_event) begin
        write_rec_pending <= 1'b1;
        write_rec.code <= FLT_CPL_WRITE_ERROR;
        write_rec.region <= '0;
        write_rec.region_valid <= 1'b0;
        write_rec.slot <= '0;
        write_rec.detail <= FAULT_DETAIL_W'({write_error_resp, CMD_INDEX_W'(write_error_index)});
      end else if (write_rec_taken) begin
        write_rec_pending <= 1'b0;
      end
    end
  end

  // Drive the fault channel
  assign fault.rec_valid = fetch_rec_pending || write_rec_pending;
  assign fault.rec = write_rec_pending ? write_rec : fetch_rec;
  assign fault.rec_drop = rec_drop_q;
  assign fault.event_strobe = EVENT_COUNT'(fetch_error_q) << EV_FETCH_ERRORS;
  assign fault.degrade = '0;
  assign fault.fail_close = '0;
  assign fault.recover = '0;

endmodule
