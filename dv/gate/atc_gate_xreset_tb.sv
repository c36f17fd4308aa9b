// Netlist start from unknown state

module atc_gate_xreset_tb;

  import atc_pkg::*;

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam realtime CLOCK_PERIOD = 15.625ns;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 256;
  localparam logic [11:0] ID_ADDR = CSR_ID;
  localparam int READ_LIMIT = 64;
  localparam logic [3:0] LATENCY = 4'd12;
  localparam int START_LIMIT = 20000;
  localparam int COMMAND_LIMIT = 2000;
  localparam int AFTER_CYCLES = 400;
  localparam logic [31:0] CMD_BASE = 32'h0000_1000;
  localparam logic [31:0] CPL_BASE = 32'h0000_2000;
  localparam int RING_LOG2 = 4;

  // Clock and reset, with every register of the design left unknown
  logic clk;
  logic rst_n;
  int   checks;
  int   errors;

  // Ports and design under test
  `include "atc_tb_dut.svh"

  // Device model outputs, passed on with an unknown payload while not valid
  logic                  device_rsp_valid;
  logic [TCAM_TAG_W-1:0] device_rsp_tag;
  logic                  device_rsp_hit;
  logic [    SLOT_W-1:0] device_rsp_index;
  logic [    WORD_W-1:0] device_rsp_data;
  logic                  device_rsp_entry_valid;
  logic                  device_rsp_parity_error;

  // Checker and responder state
  logic                  watch;
  int                    run_cycles;
  logic                  ready_seen;
  logic [          15:0] ready_history;
  int                    ready_cycles;
  int                    windows;
  logic                  serve;
  int                    reads_open;
  int                    read_beat;
  logic                  ar_fire;
  logic                  r_fire;
  int                    writes_open;
  int                    write_beats;
  logic                  w_fire;
  logic                  aw_fire;
  logic                  b_fire;
  int                    completions;
  logic [          63:0] fetch_addr;

  atc_tcam_model device (
      .clk                   (clk),
      .latency               (LATENCY),
      .cmd_valid             (tcam_cmd_valid),
      .cmd_op                (tcam_cmd_op),
      .cmd_index             (tcam_cmd_index),
      .cmd_tag               (tcam_cmd_tag),
      .cmd_data              (tcam_cmd_data),
      .cmd_word_sel          (tcam_cmd_word_sel),
      .cmd_parity            (tcam_cmd_parity),
      .rsp_valid             (device_rsp_valid),
      .rsp_tag               (device_rsp_tag),
      .rsp_hit               (device_rsp_hit),
      .rsp_index             (device_rsp_index),
      .rsp_data              (device_rsp_data),
      .rsp_entry_valid       (device_rsp_entry_valid),
      .rsp_parity_error      (device_rsp_parity_error),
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
      .fault_pending         (),
      .fault_fired_cycle     (),
      .peek_slot             ('0),
      .peek_data             (),
      .peek_mask             (),
      .peek_valid            (),
      .peek_parity_ok        (),
      .search_count          (),
      .write_data_count      (),
      .write_mask_valid_count(),
      .read_count            (),
      .invalidate_count      (),
      .parity_discard_count  (),
      .fault_fired_count     ()
  );

  assign tcam_rsp_valid = device_rsp_valid;
  assign {tcam_rsp_tag, tcam_rsp_hit, tcam_rsp_index, tcam_rsp_data, tcam_rsp_entry_valid,
          tcam_rsp_parity_error} = (device_rsp_valid === 1'b1) ? {
    device_rsp_tag,
    device_rsp_hit,
    device_rsp_index,
    device_rsp_data,
    device_rsp_entry_valid,
    device_rsp_parity_error
  } : 'x;

  // Check the strobes between clock edges
  task automatic check_known(input string phase, input int cycle);
    logic [14:0] outputs;
    outputs = control_outputs();
    checks++;
    if ($isunknown(outputs)) begin
      errors++;
      if (errors < 20) begin
        $error(
            "%s cycle %0d: unknown control outputs %b (s_axil aw/w/b/ar/r, m_axi aw/w/b/ar/r, %s)",
            phase, cycle, outputs, "lookup_ready, result_valid, tcam_cmd_valid, irq");
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Watch the strobes every cycle once started, and lookup_ready on 15 of every 16 cycles
  // from its first high cycle
  always @(negedge clk) begin
    if (watch) begin
      check_known("running", run_cycles);
      run_cycles++;
      if (lookup_ready === 1'b1) begin
        ready_seen = 1'b1;
      end
      if (ready_seen) begin
        ready_history = {ready_history[14:0], lookup_ready === 1'b1};
        ready_cycles++;
        if (ready_cycles >= 16) begin
          windows++;
          checks++;
          if ($countones(ready_history) != SLOT_PERIOD - 1) begin
            errors++;
            if (errors < 20) begin
              $error("lookup_ready high on %0d of 16 cycles, %0d cycles after start-up",
                     $countones(ready_history), ready_cycles);
            end
          end
        end
      end
    end
  end

  // Command ring memory: one FENCE descriptor per read burst, writes taken and answered OKAY.
  // Each payload is unknown while its valid is low.
  always @(negedge clk) begin
    if (serve) begin
      // Handshakes of the edge just passed
      if (ar_fire) begin
        reads_open++;
      end
      if (r_fire) begin
        read_beat++;
        if (read_beat == DESC_BEATS) begin
          read_beat = 0;
          reads_open--;
        end
      end
      if (aw_fire) begin
        writes_open++;
      end
      if (w_fire) begin
        write_beats++;
      end
      if (b_fire) begin
        completions++;
        writes_open--;
        write_beats = write_beats - DESC_BEATS;
      end

      // Read data
      if (reads_open > 0) begin
        m_axi_rvalid = 1'b1;
        m_axi_rid = '0;
        m_axi_rresp = AXI_RESP_OKAY;
        m_axi_rlast = (read_beat == DESC_BEATS - 1);
        m_axi_rdata = (read_beat == 0) ? 64'(OPC_FENCE) : '0;
      end else begin
        m_axi_rvalid = 1'b0;
        {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} = 'x;
      end

      // Write response once the address and every beat are in
      if (writes_open > 0 && write_beats >= DESC_BEATS) begin
        m_axi_bvalid = 1'b1;
        m_axi_bid = '0;
        m_axi_bresp = AXI_RESP_OKAY;
      end else begin
        m_axi_bvalid = 1'b0;
        {m_axi_bid, m_axi_bresp} = 'x;
      end

      // Handshakes of the coming edge
      ar_fire = m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1;
      if (ar_fire) begin
        fetch_addr = m_axi_araddr;
      end
      r_fire  = m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1;
      aw_fire = m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1;
      w_fire  = m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1;
      b_fire  = m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1;
    end
  end

  // Register write, each channel dropped after its handshake
  task automatic csr_write(input logic [11:0] addr, input logic [31:0] data);
    logic aw_open;
    logic w_open;
    int   waited;
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = addr;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = '1;
    s_axil_bready = 1'b1;
    aw_open = 1'b1;
    w_open = 1'b1;
    waited = 0;
    while ((aw_open || w_open) && waited < READ_LIMIT) begin
      logic aw_now;
      logic w_now;
      aw_now = aw_open && s_axil_awready === 1'b1;
      w_now  = w_open && s_axil_wready === 1'b1;
      @(negedge clk);
      waited++;
      if (aw_now) begin
        aw_open = 1'b0;
        s_axil_awvalid = 1'b0;
        {s_axil_awaddr, s_axil_awprot} = 'x;
      end
      if (w_now) begin
        w_open = 1'b0;
        s_axil_wvalid = 1'b0;
        {s_axil_wdata, s_axil_wstrb} = 'x;
      end
    end
    while (s_axil_bvalid !== 1'b1 && waited < READ_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (s_axil_bvalid !== 1'b1 || s_axil_bresp !== 2'b00) begin
      errors++;
      $error("write of %h to %h: bvalid %b, response %b", data, addr, s_axil_bvalid, s_axil_bresp);
    end
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  // Register read
  task automatic csr_read(input logic [11:0] addr, output logic [31:0] data);
    int waited;
    @(negedge clk);
    s_axil_araddr = addr;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    waited = 0;
    while (s_axil_arready !== 1'b1 && waited < READ_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    {s_axil_araddr, s_axil_arprot} = 'x;
    while (s_axil_rvalid !== 1'b1 && waited < READ_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    data = s_axil_rdata;
    checks++;
    if (s_axil_rvalid !== 1'b1 || s_axil_rresp !== 2'b00) begin
      errors++;
      $error("read of %h: rvalid %b, response %b", addr, s_axil_rvalid, s_axil_rresp);
    end
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  // Reset from unknown state with every input idle, then start-up with lookups offered and
  // one command through the rings. A payload is unknown whenever its valid is low.
  initial begin
    logic [31:0] id;
    int waited;
    checks = 0;
    errors = 0;
    watch = 1'b0;
    run_cycles = 0;
    ready_seen = 1'b0;
    ready_history = '0;
    ready_cycles = 0;
    windows = 0;
    serve = 1'b0;
    {reads_open, read_beat, writes_open, write_beats, completions} = '0;
    {ar_fire, r_fire, aw_fire, w_fire, b_fire} = '0;
    fetch_addr = '0;
    rst_n = 1'b0;
    {s_axil_awvalid, s_axil_wvalid, s_axil_bready, s_axil_arvalid, s_axil_rready} = '0;
    {s_axil_awaddr, s_axil_awprot, s_axil_wdata, s_axil_wstrb, s_axil_araddr, s_axil_arprot} = 'x;
    {m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_arready, m_axi_rvalid} = '0;
    {m_axi_bid, m_axi_bresp, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} = 'x;
    lookup_valid = 1'b0;
    lookup_more = 1'b0;
    {lookup_key, lookup_table, lookup_parity, lookup_tag} = 'x;

    // Check from the first edge in reset
    $display("xreset: reset held for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      @(negedge clk);
      check_known("reset", checks);
    end

    // Release reset and watch the block while it waits for START
    rst_n = 1'b1;
    $display("xreset: reset released, checking %0d idle cycles", IDLE_CYCLES);
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(posedge clk);
      @(negedge clk);
      check_known("idle", cycle);
    end

    // Read the ID register as a first access
    $display("xreset: reading the ID register");
    csr_read(ID_ADDR, id);
    checks++;
    if (id !== ATC_ID_VALUE) begin
      errors++;
      $error("ID read: data %h, expected %h", id, ATC_ID_VALUE);
    end
    check_known("after read", 0);

    // Start with lookups offered every cycle, and serve the command ring
    $display("xreset: START with L=%0d and lookups offered every cycle", LATENCY);
    watch = 1'b1;
    serve = 1'b1;
    m_axi_arready = 1'b1;
    m_axi_awready = 1'b1;
    m_axi_wready = 1'b1;
    lookup_valid = 1'b1;
    lookup_key = '0;
    lookup_table = '0;
    lookup_parity = 1'b0;
    lookup_tag = '0;
    csr_write(CSR_DEVICE_LATENCY, 32'(LATENCY));
    csr_write(CSR_CTRL, 32'(1) << CTRL_START);
    waited = 0;
    while (!ready_seen && waited < START_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (!ready_seen) begin
      errors++;
      $error("lookup_ready never rose in %0d cycles after START", START_LIMIT);
    end
    $display("xreset: lookup_ready first high %0d cycles after START", waited);

    // One FENCE through the command and completion rings
    $display("xreset: one FENCE through the rings");
    csr_write(CSR_CMD_BASE_LO, CMD_BASE);
    csr_write(CSR_CMD_BASE_HI, '0);
    csr_write(CSR_CMD_LOG2_SIZE, 32'(RING_LOG2));
    csr_write(CSR_CPL_BASE_LO, CPL_BASE);
    csr_write(CSR_CPL_BASE_HI, '0);
    csr_write(CSR_CPL_LOG2_SIZE, 32'(RING_LOG2));
    csr_write(CSR_CTRL,
              (32'(1) << CTRL_START) | (32'(1) << CTRL_CMD_ENABLE) | (32'(1) << CTRL_CPL_ENABLE));
    csr_write(CSR_CMD_PROD, 32'd1);
    waited = 0;
    while (completions == 0 && waited < COMMAND_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (completions != 1 || fetch_addr !== 64'(CMD_BASE)) begin
      errors++;
      $error("completions %0d after %0d cycles, fetch address %h, expected one from %h",
             completions, waited, fetch_addr, CMD_BASE);
    end

    // Keep watching with lookups offered
    $display("xreset: checking %0d cycles after the completion", AFTER_CYCLES);
    repeat (AFTER_CYCLES) @(negedge clk);
    checks++;
    if (windows < AFTER_CYCLES) begin
      errors++;
      $error("only %0d windows of lookup_ready checked", windows);
    end

    if (errors == 0) begin
      $display("PASS: %0d checks, %0d lookup_ready windows", checks, windows);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
