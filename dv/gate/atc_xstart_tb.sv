// RTL start from unknown state under full lookup load

module atc_xstart_tb;

  import atc_pkg::*;

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam realtime CLOCK_PERIOD = 15.625ns;
  localparam int RESET_CYCLES = 8;
  localparam int LATENCY = 12;
  localparam int INIT_LIMIT = 20000;
  localparam int RUN_CYCLES = 4000;
  localparam int WINDOW = SLOT_PERIOD;
  localparam int HANDSHAKE_LIMIT = 64;
  localparam int ERROR_LIMIT = 20;

  // Clock, reset and checks, with every register of the design left unknown
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     checks;
  int     errors;

  // Ports and design under test
  `include "atc_tb_dut.svh"

  // Device, without faults
  logic [      31:0] device_count      [6];
  logic [       3:0] fault_pending;
  logic [      63:0] fault_fired_cycle;
  logic [WORD_W-1:0] peek_data;
  logic [WORD_W-1:0] peek_mask;
  logic              peek_valid;
  logic              peek_parity_ok;
  logic [      31:0] fault_fired_count;

  atc_tcam_model device (
      .clk                   (clk),
      .latency               (4'(LATENCY)),
      .cmd_valid             (tcam_cmd_valid),
      .cmd_op                (tcam_cmd_op),
      .cmd_index             (tcam_cmd_index),
      .cmd_tag               (tcam_cmd_tag),
      .cmd_data              (tcam_cmd_data),
      .cmd_word_sel          (tcam_cmd_word_sel),
      .cmd_parity            (tcam_cmd_parity),
      .rsp_valid             (tcam_rsp_valid),
      .rsp_tag               (tcam_rsp_tag),
      .rsp_hit               (tcam_rsp_hit),
      .rsp_index             (tcam_rsp_index),
      .rsp_data              (tcam_rsp_data),
      .rsp_entry_valid       (tcam_rsp_entry_valid),
      .rsp_parity_error      (tcam_rsp_parity_error),
      .fault_seq             ('0),
      .fault_kind            ('0),
      .fault_slot            ('0),
      .fault_field           ('0),
      .fault_bit             ('0),
      .fault_op              ('0),
      .fault_any_op          (1'b0),
      .fault_index_only      (1'b0),
      .fault_perform         (1'b0),
      .fault_tag             ('0),
      .fault_count           ('0),
      .fault_pending         (fault_pending),
      .fault_fired_cycle     (fault_fired_cycle),
      .peek_slot             ('0),
      .peek_data             (peek_data),
      .peek_mask             (peek_mask),
      .peek_valid            (peek_valid),
      .peek_parity_ok        (peek_parity_ok),
      .search_count          (device_count[0]),
      .write_data_count      (device_count[1]),
      .write_mask_valid_count(device_count[2]),
      .read_count            (device_count[3]),
      .invalidate_count      (device_count[4]),
      .parity_discard_count  (device_count[5]),
      .fault_fired_count     (fault_fired_count)
  );

  // Control state of the units that lookup_ready and result_valid hang on, and of their neighbours
  function automatic logic [255:0] control_state();
    return 256'({
      dut.u_arb.slot_q,
      dut.u_arb.u_sweep.state_q,
      dut.u_arb.credit_q,
      dut.u_arb.earn_q,
      dut.u_arb.credit_taken_q,
      dut.u_arb.cmd_valid_q,
      dut.u_arb.latency_q,
      dut.u_arb.search_take,
      dut.u_arb.shuf_take,
      dut.u_arb.scrub_take,
      dut.u_arb.sweep_issue,
      dut.u_lkp.latency_q,
      dut.u_lkp.context_valid_q,
      dut.u_lkp.tap_valid,
      dut.u_lkp.response_valid_q,
      dut.u_lkp.result_valid_q,
      dut.u_lkp.record_valid_q,
      dut.u_shadow.init_done_q,
      dut.u_free.u_band.sweep_done_q,
      dut.u_trie.u_free.state_q,
      dut.u_trie.u_engine.state_q,
      dut.u_trie.flush_busy,
      dut.u_trie.walk_busy,
      dut.u_trie.walk_grant,
      dut.u_trie.accept,
      dut.u_trie.owner_q,
      dut.u_trie.tally_high,
      dut.u_plan.state,
      dut.u_shuf.state_q,
      dut.u_shuf.busy_q,
      dut.u_shuf.u_route.u_commit.state_q,
      dut.u_shuf.u_route.u_move.running_q,
      dut.u_shuf.u_route.u_ops.state_q,
      dut.u_shuf.u_route.u_flush.state_q,
      dut.u_shuf.u_route.u_repair.state_q,
      dut.u_scrub.run,
      dut.u_cmdq.u_fetch.wait_count,
      dut.u_cmdq.u_fetch.burst_error,
      dut.u_cmdq.u_fetch.burst_wrong_id,
      dut.u_cmdq.u_fetch.burst_wrong_last,
      dut.u_cmdq.fetch_error_q
    });
  endfunction

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Count cycles from the first edge
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors <= ERROR_LIMIT) $error("cycle %0d: %s", cycle, message);
  endtask

  // Offer a lookup on every cycle after reset, with a new key each time it is taken
  logic offering;

  assign lookup_more = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || !offering) begin
      lookup_valid <= 1'b0;
      lookup_tag   <= '0;
    end else begin
      if (!lookup_valid || lookup_ready === 1'b1) begin
        lookup_valid <= 1'b1;
        lookup_key   <= {$urandom, $urandom, $urandom, $urandom, $urandom};
        lookup_table <= TABLE_W'($urandom);
        lookup_tag   <= lookup_tag + 1'b1;
      end
      lookup_parity <= 1'b0;
    end
  end

  // Check the strobes and the control state between clock edges once reset has ended
  logic   tracking;
  logic   running;
  longint ready_cycles;
  longint window_cycles;
  longint accepted;
  longint results;
  int     first_latency;
  longint issue_cycle   [$];

  initial begin
    tracking = 1'b0;
    running = 1'b0;
    window_cycles = 0;
    ready_cycles = 0;
    accepted = 0;
    results = 0;
    first_latency = -1;
  end

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      checks++;
      if ($isunknown(control_outputs())) begin
        fail($sformatf("unknown control outputs %b", control_outputs()));
      end
      if ($isunknown(control_state())) begin
        fail($sformatf("unknown control state %h", control_state()));
      end
    end
    if (running) begin
      window_cycles++;
      if (lookup_ready === 1'b1) ready_cycles++;
      if (window_cycles == WINDOW) begin
        if (ready_cycles != WINDOW - 1) begin
          fail($sformatf("lookup_ready high on %0d of %0d cycles", ready_cycles, WINDOW));
        end
        window_cycles = 0;
        ready_cycles  = 0;
      end
    end
    if (result_valid === 1'b1 && issue_cycle.size() != 0) begin
      longint issued;
      issued = issue_cycle.pop_front();
      results++;
      if (first_latency < 0) begin
        first_latency = int'(cycle - issued);
      end else if (cycle - issued != longint'(first_latency)) begin
        fail($sformatf("result latency %0d, first was %0d", cycle - issued, first_latency));
      end
    end else if (result_valid !== 1'b0 && tracking) begin
      fail($sformatf("result_valid %b with no lookup outstanding", result_valid));
    end
    if (tracking && lookup_valid === 1'b1 && lookup_ready === 1'b1) begin
      accepted++;
      issue_cycle.push_back(cycle);
    end
  end

  // Write one CSR and wait for its response
  task automatic csr_write(input logic [11:0] address, input logic [31:0] data);
    int waited;
    @(negedge clk);
    s_axil_awaddr = address;
    s_axil_awvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = '1;
    s_axil_wvalid = 1'b1;
    s_axil_bready = 1'b1;
    waited = 0;
    while ((s_axil_awvalid || s_axil_wvalid) && waited < HANDSHAKE_LIMIT) begin
      @(posedge clk);
      if (s_axil_awready === 1'b1) s_axil_awvalid <= 1'b0;
      if (s_axil_wready === 1'b1) s_axil_wvalid <= 1'b0;
      @(negedge clk);
      waited++;
    end
    while (s_axil_bvalid !== 1'b1 && waited < HANDSHAKE_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= HANDSHAKE_LIMIT || s_axil_bresp !== 2'b00) begin
      fail($sformatf("CSR write %h: response %b after %0d cycles", address, s_axil_bresp, waited));
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
  endtask

  // Hold every input idle in reset, start the block, then keep lookups coming
  initial begin
    int waited;
    checks = 0;
    errors = 0;
    offering = 1'b1;
    rst_n = 1'b0;
    {s_axil_awvalid, s_axil_awaddr, s_axil_awprot, s_axil_wvalid, s_axil_wdata, s_axil_wstrb} = '0;
    {s_axil_bready, s_axil_arvalid, s_axil_araddr, s_axil_arprot, s_axil_rready} = '0;
    {m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_bid, m_axi_bresp, m_axi_arready} = '0;
    {m_axi_rvalid, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} = '0;
    {lookup_key, lookup_table, lookup_parity} = '0;

    $display("xstart: reset held for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // Start with the scrub on, so that the scrub share and the ECC walks run as well
    $display("xstart: starting with device latency %0d and the scrub enabled", LATENCY);
    csr_write(CSR_DEVICE_LATENCY, 32'(LATENCY));
    csr_write(CSR_CTRL, (32'd1 << CTRL_START) | (32'd1 << CTRL_SCRUB_ENABLE));
    waited = 0;
    while (lookup_ready !== 1'b1 && waited < INIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (lookup_ready !== 1'b1) begin
      fail($sformatf("lookup_ready not high %0d cycles after START", INIT_LIMIT));
    end
    $display("xstart: start-up done at cycle %0d, checking %0d cycles of lookups", cycle,
             RUN_CYCLES);
    tracking = 1'b1;

    // Align the window with the slot the counter reserves
    while (lookup_ready === 1'b1 && waited < INIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    running = 1'b1;
    for (int step = 0; step < RUN_CYCLES; step += 1000) begin
      repeat (1000) @(negedge clk);
      $display("xstart: cycle %0d, %0d lookups taken, %0d results, %0d errors", cycle, accepted,
               results, errors);
    end
    running  = 1'b0;
    offering = 1'b0;
    repeat (LATENCY + LOOKUP_EXTRA + 4) @(negedge clk);
    if (results != accepted) begin
      fail($sformatf("%0d results for %0d lookups taken", results, accepted));
    end
    if (device_count[3] == 0) begin
      fail("no scrub read reached the device");
    end

    if (errors == 0 && accepted > 0) begin
      $display("PASS: %0d checks, %0d lookups, latency %0d, %0d scrub reads", checks, accepted,
               first_latency, device_count[3]);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
