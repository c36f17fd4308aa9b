// Command queue checker

module atc_cmdq_chk
  import atc_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic      [             0:0] m_axi_awid,
    input logic      [  AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic      [             7:0] m_axi_awlen,
    input logic      [             2:0] m_axi_awsize,
    input logic      [             1:0] m_axi_awburst,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic      [  AXI_DATA_W-1:0] m_axi_wdata,
    input logic      [  AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                         m_axi_wlast,
    input logic                         m_axi_bvalid,
    input logic                         m_axi_bready,
    input logic      [             1:0] m_axi_bresp,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_arready,
    input logic      [             0:0] m_axi_arid,
    input logic      [  AXI_ADDR_W-1:0] m_axi_araddr,
    input logic      [             7:0] m_axi_arlen,
    input logic      [             2:0] m_axi_arsize,
    input logic      [             1:0] m_axi_arburst,
    input logic                         m_axi_rvalid,
    input logic                         m_axi_rready,
    input logic      [             0:0] m_axi_rid,
    input logic      [             1:0] m_axi_rresp,
    input logic                         m_axi_rlast,
    input logic                         cmd_enable,
    input logic      [             3:0] cmd_log2_size,
    input logic                         cpl_enable,
    input logic      [  AXI_ADDR_W-1:0] cpl_base,
    input logic      [             3:0] cpl_log2_size,
    input logic      [RING_INDEX_W-1:0] cpl_prod,
    input logic      [RING_INDEX_W-1:0] cpl_cons,
    input logic                         cpl_prod_advance,
    input logic                         cmd_cons_advance,
    input logic                         quiesce,
    input logic                         idle,
    input logic                         cpl_halted,
    input logic                         desc_valid,
    input logic                         desc_ready,
    input logic      [ CMD_INDEX_W-1:0] desc_index,
    input logic                         desc_fetch_error,
    input atc_desc_t                    desc,
    input logic                         cpl_valid,
    input logic                         cpl_ready
);

  localparam int COUNT_W = 4;
  localparam int BEAT_W = $clog2(DESC_BEATS);
  localparam int ENTRY_SHIFT = $clog2(DESC_W / 8);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(DESC_BEATS - 1);

  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;
  logic       checks_off;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  assign checks_off = !rst_n || (reset_history_q != 2'b11);

  // Independent transfer bookkeeping
  logic [     COUNT_W-1:0] fetches_held;
  logic [     COUNT_W-1:0] bursts_open;
  logic [      BEAT_W-1:0] r_beat;
  logic [      BEAT_W-1:0] w_beat;
  logic [     COUNT_W-1:0] writes_open;
  logic                    cmd_enable_q;
  logic                    cpl_enable_q;
  logic                    order_known;
  logic [RING_INDEX_W-1:0] last_desc_index;
  logic                    cpl_order_known;
  logic [RING_INDEX_W-1:0] last_cpl_index;
  logic [RING_INDEX_W-1:0] next_desc_index;
  logic [RING_INDEX_W-1:0] next_cpl_index;
  logic [RING_INDEX_W-1:0] cpl_entry;

  logic                    ar_taken;
  logic                    r_taken;
  logic                    r_framed;
  logic                    r_burst_end;
  logic                    r_beat_bad;
  logic                    r_burst_bad;
  logic [             7:0] burst_bad_q;
  logic [             2:0] burst_bad_write;
  logic [             2:0] burst_bad_read;
  logic                    aw_taken;
  logic                    w_taken;
  logic                    b_taken;
  logic                    desc_taken;
  logic [RING_INDEX_W-1:0] cmd_wrap_mask;
  logic [RING_INDEX_W-1:0] cpl_size;
  logic [RING_INDEX_W-1:0] cpl_wrap_mask;
  logic [  AXI_ADDR_W-1:0] cpl_expected_addr;

  assign ar_taken = m_axi_arvalid && m_axi_arready;
  assign r_taken = m_axi_rvalid && m_axi_rready;

  // A burst ends at RLAST or its eighth beat, and a beat with no burst open belongs to none
  assign r_framed = r_taken && (bursts_open != '0);
  assign r_burst_end = r_framed && (m_axi_rlast || (r_beat == LAST_BEAT));
  assign r_beat_bad = (m_axi_rid != '0) || (m_axi_rresp != AXI_RESP_OKAY) ||
      (m_axi_rlast != (r_beat == LAST_BEAT));
  assign aw_taken = m_axi_awvalid && m_axi_awready;
  assign w_taken = m_axi_wvalid && m_axi_wready;
  assign b_taken = m_axi_bvalid && m_axi_bready;
  assign desc_taken = desc_valid && desc_ready;
  assign cmd_wrap_mask = (RING_INDEX_W'(2) << cmd_log2_size) - RING_INDEX_W'(1);
  assign cpl_size = RING_INDEX_W'(1) << cpl_log2_size;
  assign cpl_wrap_mask = (cpl_size << 1) - RING_INDEX_W'(1);
  assign cpl_entry = cpl_prod & (cpl_size - RING_INDEX_W'(1));
  assign cpl_expected_addr = cpl_base + (AXI_ADDR_W'(cpl_entry) << ENTRY_SHIFT);
  assign next_desc_index = (last_desc_index + RING_INDEX_W'(1)) & cmd_wrap_mask;
  assign next_cpl_index = (last_cpl_index + RING_INDEX_W'(1)) & cmd_wrap_mask;

  // Track fetches, bursts and writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetches_held <= '0;
      bursts_open <= '0;
      r_beat <= '0;
      r_burst_bad <= 1'b0;
      burst_bad_q <= '0;
      burst_bad_write <= '0;
      burst_bad_read <= '0;
      w_beat <= '0;
      writes_open <= '0;
      cmd_enable_q <= 1'b0;
      cpl_enable_q <= 1'b0;
      order_known <= 1'b0;
      last_desc_index <= '0;
      cpl_order_known <= 1'b0;
      last_cpl_index <= '0;
    end else begin
      cmd_enable_q <= cmd_enable;
      cpl_enable_q <= cpl_enable;
      fetches_held <= fetches_held + COUNT_W'(ar_taken) - COUNT_W'(desc_taken);
      bursts_open  <= bursts_open + COUNT_W'(ar_taken) - COUNT_W'(r_burst_end);
      if (r_burst_end) begin
        r_beat <= '0;
        r_burst_bad <= 1'b0;
        burst_bad_q[burst_bad_write] <= r_burst_bad || r_beat_bad;
        burst_bad_write <= burst_bad_write + 1'b1;
      end else if (r_framed) begin
        r_beat <= r_beat + BEAT_W'(1);
        r_burst_bad <= r_burst_bad || r_beat_bad;
      end
      if (desc_taken) begin
        burst_bad_read <= burst_bad_read + 1'b1;
      end
      if (w_taken) begin
        w_beat <= w_beat + BEAT_W'(1);
      end
      writes_open <= writes_open + COUNT_W'(aw_taken) - COUNT_W'(b_taken);
      if (cmd_enable && !cmd_enable_q) begin
        order_known <= 1'b0;
      end else if (desc_taken) begin
        order_known <= 1'b1;
        last_desc_index <= desc_index[RING_INDEX_W-1:0];
      end
      if ((cmd_enable && !cmd_enable_q) || (cpl_enable && !cpl_enable_q)) begin
        cpl_order_known <= 1'b0;
      end else if (w_taken && w_beat == '0) begin
        cpl_order_known <= 1'b1;
        last_cpl_index  <= m_axi_wdata[RING_INDEX_W-1:0];
      end
    end
  end

  // Accept and start nothing in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);

  // Hold every request until taken
  ar_held :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ));
  aw_held :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ));
  w_held :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));
  desc_held :
  assert property (@(posedge clk) disable iff (checks_off)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_index
  ) && $stable(
      desc
  ) && $stable(
      desc_fetch_error
  ));

  // Issue fixed 64-byte bursts at aligned addresses
  ar_shape :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axi_arvalid |-> m_axi_arlen == AXI_LEN_DESC && m_axi_arsize == AXI_SIZE_8B &&
      m_axi_arburst == AXI_BURST_INCR && m_axi_arid == '0 && m_axi_araddr[ENTRY_SHIFT-1:0] == '0);
  aw_shape :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axi_awvalid |-> m_axi_awlen == AXI_LEN_DESC && m_axi_awsize == AXI_SIZE_8B &&
      m_axi_awburst == AXI_BURST_INCR && m_axi_awid == '0 &&
      m_axi_awaddr[ENTRY_SHIFT-1:0] == '0);
  w_shape :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axi_wvalid |-> m_axi_wstrb == '1 && m_axi_wlast == (w_beat == LAST_BEAT));

  // Keep at most four fetches between request and hand-over
  fetch_bound :
  assert property (@(posedge clk) disable iff (checks_off) fetches_held <= COUNT_W'(FETCH_DEPTH));
  one_write :
  assert property (@(posedge clk) disable iff (checks_off) writes_open <= COUNT_W'(1));

  // Hand descriptors on in ring order
  desc_order :
  assert property (@(posedge clk) disable iff (checks_off)
      desc_taken && order_known |->
      desc_index == CMD_INDEX_W'(next_desc_index));

  // Write completions in order at the producer slot of a ring with room
  cpl_room :
  assert property (@(posedge clk) disable iff (checks_off)
      cpl_valid && cpl_ready |-> ((cpl_prod - cpl_cons) & cpl_wrap_mask) < cpl_size);
  cpl_address :
  assert property (@(posedge clk) disable iff (checks_off)
      aw_taken |-> m_axi_awaddr == cpl_expected_addr);
  cpl_order :
  assert property (@(posedge clk) disable iff (checks_off)
      w_taken && w_beat == '0 && cpl_order_known |->
      m_axi_wdata[CMD_INDEX_W-1:0] == CMD_INDEX_W'(next_cpl_index));
  advance_after_okay :
  assert property (@(posedge clk) disable iff (checks_off)
      cpl_prod_advance |-> cmd_cons_advance && $past(
      b_taken && m_axi_bresp == AXI_RESP_OKAY
  ));

  // Start nothing new while quiesced or halted
  ar_quiesce :
  assert property (@(posedge clk) disable iff (checks_off) m_axi_arvalid && !$past(
      m_axi_arvalid && !m_axi_arready
  ) |-> !$past(
      quiesce
  ) && !$past(
      cpl_halted
  ));
  aw_quiesce :
  assert property (@(posedge clk) disable iff (checks_off) m_axi_awvalid && !$past(
      m_axi_awvalid
  ) |-> !$past(
      quiesce
  ) && !$past(
      cpl_halted
  ));

  // Hand on a descriptor as a fetch error exactly when its burst had an error
  fetch_error_matches_burst :
  assert property (@(posedge clk) disable iff (checks_off)
      desc_taken |-> desc_fetch_error == burst_bad_q[burst_bad_read]);

  // Report idle only with nothing outstanding
  idle_true :
  assert property (@(posedge clk) disable iff (checks_off)
      idle |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && bursts_open == '0 &&
      writes_open == '0);

endmodule
