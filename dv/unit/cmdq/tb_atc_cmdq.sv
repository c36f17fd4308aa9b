// Command queue unit testbench

module tb_atc_cmdq;
  import atc_pkg::*;

  localparam logic [63:0] CMD_BASE = 64'h0000_0001_2345_6780;
  localparam logic [63:0] CPL_BASE = 64'h0000_01FF_FFFF_FFC0;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int PHASE_LIMIT = 60000;

  logic clk;
  logic rst_n;
  longint cycle;
  int checks;
  int errors;

  // AXI4 manager port
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [0:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [0:0] m_axi_arid;
  logic [63:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [63:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic [0:0] m_axi_rid;

  atc_ring_if ring ();
  atc_desc_if desc ();
  atc_cpl_if cpl ();
  atc_init_if init ();
  atc_fault_if fault ();

  atc_cmdq dut (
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
      .m_axi_bid    (1'b0),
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
      .fault        (fault)
  );

  // Host memory and test knobs
  logic [63:0] memory[logic [63:0]];
  int fetch_error_beat[int];

  // Protocol faults on a descriptor's burst: the kind and the beat it hits
  typedef enum int {
    PROTOCOL_WRONG_ID,
    PROTOCOL_EARLY_LAST,
    PROTOCOL_NO_LAST
  } protocol_e;
  protocol_e protocol_fault[int];
  int protocol_beat[int];
  int protocol_pct;
  bit stray_request;
  int unsigned stray_records;
  int ar_ready_pct;
  int r_valid_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int b_delay_max;
  int desc_ready_pct;
  int cpl_valid_pct;
  int consume_pct;
  int produce_pct;
  int error_pct;
  bit next_b_error;

  // Stand-in for the check stage's pairs: a command's completion waits for the next entry
  bit pair_mode;
  bit pair_held;
  atc_cpl_t pair_first;

  // Register file stand-in
  logic cmd_enable;
  logic [3:0] cmd_log2;
  logic [12:0] cmd_prod;
  logic [12:0] cmd_cons;
  logic cpl_enable;
  logic [3:0] cpl_log2;
  logic [12:0] cpl_prod;
  logic [12:0] cpl_cons;
  logic quiesce;

  // Scoreboard
  int unsigned next_serial;
  int unsigned expect_serial;
  int unsigned expect_desc_index;
  int unsigned commands_total;
  int unsigned commands_done;
  int unsigned fetch_errors_expected;
  int unsigned fetch_error_records;
  int unsigned write_error_records;
  int unsigned record_drops;
  int unsigned fetch_error_events;
  int unsigned fetch_error_pulses;
  int unsigned serial_of_index[int];
  atc_cpl_t pending_cpl[$];
  atc_cpl_t written_cpl[$];
  int unsigned host_cpl_seen;
  int unsigned ar_count;
  int unsigned aw_count;

  // Subordinate state
  logic [63:0] ar_queue[$];
  logic [63:0] r_addr;
  int r_beat;
  bit r_active;
  logic [63:0] aw_queue[$];
  logic [63:0] w_queue[$];
  bit b_pending;
  int b_delay;
  logic [1:0] b_next_resp;

  assign ring.cmd_enable = cmd_enable;
  assign ring.cmd_base = CMD_BASE;
  assign ring.cmd_log2_size = cmd_log2;
  assign ring.cmd_prod = cmd_prod;
  assign ring.cmd_cons = cmd_cons;
  assign ring.cpl_enable = cpl_enable;
  assign ring.cpl_base = CPL_BASE;
  assign ring.cpl_log2_size = cpl_log2;
  assign ring.cpl_cons = cpl_cons;
  assign ring.cpl_prod = cpl_prod;
  assign ring.quiesce = quiesce;

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  function automatic int unsigned ring_span(input logic [3:0] log2);
    return 2 << log2;
  endfunction

  function automatic logic [63:0] desc_word(input int unsigned serial, input int word);
    return {serial, 8'(word), 24'(serial * 32'h9E37 + 32'(word) * 32'h51)};
  endfunction

  // Advance the indices kept by the register file
  always @(posedge clk) begin
    if (rst_n) begin
      if (ring.cmd_cons_advance) cmd_cons <= 13'((cmd_cons + 1) % ring_span(cmd_log2));
      if (ring.cpl_prod_advance) cpl_prod <= 13'((cpl_prod + 1) % ring_span(cpl_log2));
      check(ring.cmd_cons_advance == ring.cpl_prod_advance, "both indices advance together");
    end
  end

  // Host producer writes descriptors into free ring entries
  always @(posedge clk) begin
    int unsigned size;
    int unsigned entry;
    logic [63:0] base;
    size = 1 << cmd_log2;
    if (rst_n && cmd_enable && ((cmd_prod + ring_span(
            cmd_log2
        ) - cmd_cons) % ring_span(
            cmd_log2
        )) < size && next_serial < commands_total && $urandom_range(
            0, 99
        ) < produce_pct) begin
      entry = cmd_prod % size;
      base  = CMD_BASE + 64'(entry) * 64;
      for (int w = 0; w < DESC_BEATS; w++) memory[(base>>3)+w] = desc_word(next_serial, w);
      if ($urandom_range(0, 99) < error_pct) begin
        fetch_error_beat[next_serial] = $urandom_range(0, DESC_BEATS - 1);
      end
      if ($urandom_range(0, 99) < protocol_pct) begin
        protocol_fault[next_serial] = protocol_e'($urandom_range(0, 2));
        case (protocol_fault[next_serial])
          PROTOCOL_WRONG_ID: protocol_beat[next_serial] = $urandom_range(0, DESC_BEATS - 1);
          PROTOCOL_EARLY_LAST: protocol_beat[next_serial] = $urandom_range(0, DESC_BEATS - 2);
          default: protocol_beat[next_serial] = DESC_BEATS - 1;
        endcase
      end
      serial_of_index[cmd_prod] = next_serial;
      next_serial++;
      cmd_prod <= 13'((cmd_prod + 1) % ring_span(cmd_log2));
    end
  end

  // Host consumer reads completions in order
  always @(posedge clk) begin
    int unsigned entry;
    logic [63:0] base;
    logic [DESC_W-1:0] image;
    atc_cpl_t want;
    if (rst_n && cpl_enable && host_cpl_seen != cpl_prod && $urandom_range(
            0, 99
        ) < consume_pct) begin
      entry = host_cpl_seen % (1 << cpl_log2);
      base  = CPL_BASE + 64'(entry) * 64;
      for (int w = 0; w < DESC_BEATS; w++) image[w*64+:64] = memory[(base>>3)+w];
      if (written_cpl.size() == 0) begin
        check(0, "completion with nothing expected");
      end else begin
        want = written_cpl.pop_front();
        checks++;
        if (image !== atc_cpl_pack(want)) begin
          errors++;
          $error("completion at entry %0d differs (index %0d)", entry, want.index);
        end
      end
      host_cpl_seen = (host_cpl_seen + 1) % ring_span(cpl_log2);
      cpl_cons <= 13'(host_cpl_seen);
      commands_done++;
    end
  end

  // Read side of host memory
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_queue.delete();
      r_active = 0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rdata   <= '0;
      m_axi_rresp   <= AXI_RESP_OKAY;
      m_axi_rlast   <= 1'b0;
      m_axi_rid     <= '0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        ar_queue.push_back(m_axi_araddr);
        ar_count++;
      end
      m_axi_arready <= $urandom_range(0, 99) < ar_ready_pct;
      // A beat sent with RLAST ends the burst, early or not
      if (m_axi_rvalid && m_axi_rready) begin
        r_beat++;
        if ((r_beat == DESC_BEATS) || m_axi_rlast) r_active = 0;
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        if (!r_active && ar_queue.size() > 0) begin
          r_addr   = ar_queue.pop_front();
          r_beat   = 0;
          r_active = 1;
        end
        if (r_active && $urandom_range(0, 99) < r_valid_pct) begin
          int unsigned serial;
          serial = memory[r_addr>>3][63:32];
          m_axi_rvalid <= 1'b1;
          m_axi_rdata <= memory[(r_addr>>3)+64'(r_beat)];
          m_axi_rresp <= (fetch_error_beat.exists(
              serial
          ) && fetch_error_beat[serial] == r_beat) ?
              (serial[0] ? AXI_RESP_SLVERR : AXI_RESP_DECERR) : AXI_RESP_OKAY;
          m_axi_rlast <= r_beat == DESC_BEATS - 1;
          m_axi_rid <= '0;
          if (protocol_fault.exists(serial) && protocol_beat[serial] == r_beat) begin
            case (protocol_fault[serial])
              PROTOCOL_WRONG_ID: m_axi_rid <= 1'b1;
              PROTOCOL_EARLY_LAST: m_axi_rlast <= 1'b1;
              default: m_axi_rlast <= 1'b0;
            endcase
          end
        end else if (!r_active && ar_queue.size() == 0 && stray_request) begin
          // Send one beat that no read asked for
          stray_request = 0;
          m_axi_rvalid <= 1'b1;
          m_axi_rdata <= 64'h5A5A_5A5A_5A5A_5A5A;
          m_axi_rresp <= AXI_RESP_OKAY;
          m_axi_rlast <= 1'b1;
          m_axi_rid <= '0;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // Write side of host memory
  always @(posedge clk) begin
    logic [63:0] addr;
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_pending = 0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bresp   <= AXI_RESP_OKAY;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_queue.push_back(m_axi_awaddr);
        aw_count++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_queue.push_back(m_axi_wdata);
        check(m_axi_wstrb == 8'hFF, "full strobes");
      end
      m_axi_awready <= $urandom_range(0, 99) < aw_ready_pct;
      m_axi_wready  <= $urandom_range(0, 99) < w_ready_pct;
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        b_pending = 0;
      end else if (!b_pending && aw_queue.size() > 0 && w_queue.size() >= DESC_BEATS) begin
        addr = aw_queue.pop_front();
        b_next_resp = next_b_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        next_b_error = 0;
        for (int w = 0; w < DESC_BEATS; w++) begin
          logic [63:0] data;
          data = w_queue.pop_front();
          if (b_next_resp == AXI_RESP_OKAY) memory[(addr>>3)+w] = data;
        end
        b_pending = 1;
        b_delay   = $urandom_range(0, b_delay_max);
      end else if (b_pending && !m_axi_bvalid) begin
        if (b_delay == 0) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= b_next_resp;
        end else begin
          b_delay--;
        end
      end
    end
  end

  // Descriptor sink checks ring order and content
  always @(posedge clk) begin
    if (!rst_n) begin
      desc.ready <= 1'b0;
    end else begin
      if (desc.valid && desc.ready) begin
        int unsigned serial;
        bit want_error;
        atc_cpl_t rec;
        checks++;
        if (desc.index != 16'(expect_desc_index)) begin
          errors++;
          $error("descriptor index %0d, expected %0d", desc.index, expect_desc_index);
        end
        serial = serial_of_index[int'(desc.index)];
        check(serial == expect_serial, $sformatf(
              "descriptor serial %0d expected %0d", serial, expect_serial));
        want_error = fetch_error_beat.exists(serial) || protocol_fault.exists(serial);
        check(desc.fetch_error == want_error, "fetch error flag");
        if (!want_error) begin
          for (int w = 0; w < DESC_BEATS; w++) begin
            checks++;
            if (desc.desc[w*64+:64] !== desc_word(serial, w)) begin
              errors++;
              $error("descriptor %0d word %0d differs", serial, w);
            end
          end
        end
        rec = '0;
        rec.index = desc.index;
        rec.opcode = desc.desc.opcode;
        rec.reason = want_error ? RSN_FETCH_ERROR : RSN_OK;
        rec.handle = 16'(serial);
        rec.slot = 16'(serial * 7);
        rec.moves = 16'(serial % 5);
        rec.action = serial * 32'h0101_0101;
        rec.key = {4'h0, 128'(serial) << 64, 8'(serial)};
        rec.mask = ~rec.key;
        if (pair_mode && !pair_held && serial % 2 == 0) begin
          pair_first = rec;
          pair_held  = 1'b1;
        end else if (pair_mode && pair_held) begin
          if (pair_first.reason != RSN_OK || rec.reason != RSN_OK) begin
            pair_first.reason = RSN_FETCH_ERROR;
          end
          rec.opcode = OPC_EXTENSION;
          rec.reason = pair_first.reason;
          rec.handle = pair_first.handle;
          rec.slot   = pair_first.slot;
          rec.moves  = pair_first.moves;
          pending_cpl.push_back(pair_first);
          pending_cpl.push_back(rec);
          pair_held = 1'b0;
        end else begin
          pending_cpl.push_back(rec);
        end
        expect_serial++;
        expect_desc_index = (expect_desc_index + 1) % ring_span(cmd_log2);
      end
      desc.ready <= $urandom_range(0, 99) < desc_ready_pct;
    end
  end

  // Completion source hands completions on in order
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl.valid <= 1'b0;
      cpl.cpl   <= '0;
    end else begin
      if (cpl.valid && cpl.ready) begin
        written_cpl.push_back(cpl.cpl);
        cpl.valid <= 1'b0;
      end
      if ((!cpl.valid || cpl.ready) && pending_cpl.size() > 0 && $urandom_range(
              0, 99
          ) < cpl_valid_pct) begin
        cpl.valid <= 1'b1;
        cpl.cpl   <= pending_cpl.pop_front();
      end
    end
  end

  // Fault channel sink
  always @(posedge clk) begin
    if (!rst_n) begin
      fault.rec_ready <= 1'b0;
    end else begin
      if (fault.rec_valid && fault.rec_ready) begin
        if ((fault.rec.code == FLT_FETCH_ERROR) && fault.rec.detail[20]) stray_records++;
        if (fault.rec.code == FLT_FETCH_ERROR) fetch_error_records++;
        else if (fault.rec.code == FLT_CPL_WRITE_ERROR) write_error_records++;
        else check(0, "unexpected fault code");
      end
      if (fault.rec_drop) record_drops++;
      if (fault.event_strobe[EV_FETCH_ERRORS]) fetch_error_events++;
      check((fault.event_strobe & ~(EVENT_COUNT'(1) << EV_FETCH_ERRORS)) == '0,
            "only the fetch error event");
      check(fault.degrade == '0 && fault.fail_close == '0 && fault.recover == '0,
            "no region requests");
      if (ring.fetch_error) fetch_error_pulses++;
      fault.rec_ready <= $urandom_range(0, 3) != 0;
    end
  end

  // Count fetch errors handed on
  always @(posedge clk) begin
    if (rst_n && desc.valid && desc.ready && desc.fetch_error) fetch_errors_expected++;
  end

  task automatic step(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic set_speed(input int ready_pct, input int consume);
    ar_ready_pct = ready_pct;
    r_valid_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    desc_ready_pct = ready_pct;
    cpl_valid_pct = ready_pct;
    b_delay_max = 100 / ready_pct;
    consume_pct = consume;
    produce_pct = 60;
  endtask

  // Enable both rings from empty, as the register file does
  task automatic enable_rings(input int cmd_size_log2, input int cpl_size_log2);
    cmd_enable = 1'b0;
    cpl_enable = 1'b0;
    step(2);
    cmd_log2 = 4'(cmd_size_log2);
    cpl_log2 = 4'(cpl_size_log2);
    cmd_prod = '0;
    cmd_cons = '0;
    cpl_prod = '0;
    cpl_cons = '0;
    host_cpl_seen = 0;
    expect_desc_index = 0;
    cmd_enable = 1'b1;
    cpl_enable = 1'b1;
  endtask

  // Issue a batch of commands and wait for all their completions
  task automatic run_commands(input int count, input string name);
    longint start;
    $display("[%0d] %s: %0d commands", cycle, name, count);
    commands_total += count;
    start = cycle;
    while (commands_done < commands_total) begin
      step(1);
      if (cycle - start > PHASE_LIMIT) begin
        $fatal(1, "%s stalled at %0d of %0d", name, commands_done, commands_total);
      end
    end
    check(written_cpl.size() == 0 && pending_cpl.size() == 0, "nothing left over");
  endtask

  task automatic reset_scoreboard();
    next_serial = 0;
    expect_serial = 0;
    commands_total = 0;
    commands_done = 0;
    pending_cpl.delete();
    written_cpl.delete();
    serial_of_index.delete();
    fetch_error_beat.delete();
    protocol_fault.delete();
    protocol_beat.delete();
    next_b_error = 0;
    pair_held = 1'b0;
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    fetch_errors_expected = 0;
    fetch_error_records = 0;
    write_error_records = 0;
    record_drops = 0;
    fetch_error_events = 0;
    fetch_error_pulses = 0;
    ar_count = 0;
    aw_count = 0;
    error_pct = 0;
    protocol_pct = 0;
    stray_request = 0;
    stray_records = 0;
    pair_mode = 1'b0;
    pair_held = 1'b0;
    cmd_enable = 1'b0;
    cpl_enable = 1'b0;
    cmd_log2 = 4'd4;
    cpl_log2 = 4'd4;
    cmd_prod = '0;
    cmd_cons = '0;
    cpl_prod = '0;
    cpl_cons = '0;
    quiesce = 1'b0;
    host_cpl_seen = 0;
    expect_desc_index = 0;
    init.arb_done = 1'b0;
    init.arb_error = 1'b0;
    init.shadow_done = 1'b0;
    init.trie_done = 1'b0;
    init.free_done = 1'b0;
    set_speed(50, 50);
    reset_scoreboard();
    rst_n = 1'b0;
    step(4);
    rst_n = 1'b1;

    // Nothing is fetched before start-up ends
    $display("[%0d] no fetch before init done", cycle);
    enable_rings(4, 4);
    commands_total = 4;
    step(200);
    check(ar_count == 0, "no fetch before init done");
    init.arb_done = 1'b1;
    init.shadow_done = 1'b1;
    init.trie_done = 1'b1;
    init.free_done = 1'b1;
    commands_total = 0;
    run_commands(4, "first commands");

    // Plain traffic at several speeds and ring sizes
    set_speed(90, 90);
    run_commands(100, "fast traffic, 16-entry rings");
    set_speed(30, 60);
    run_commands(100, "slow traffic");
    set_speed(90, 5);
    run_commands(80, "slow consumer, full completion ring");
    reset_scoreboard();
    enable_rings(5, 4);
    set_speed(70, 40);
    run_commands(150, "32-entry command ring");
    reset_scoreboard();
    enable_rings(12, 12);
    set_speed(95, 95);
    run_commands(300, "4096-entry rings");

    // Fetch errors
    reset_scoreboard();
    enable_rings(4, 4);
    set_speed(60, 60);
    error_pct = 25;
    run_commands(120, "fetch errors");
    error_pct = 0;
    step(20);
    check(fetch_errors_expected > 0, "some fetch errors injected");
    check(fetch_error_records + record_drops == fetch_errors_expected, $sformatf(
          "fetch error records %0d + drops %0d vs %0d",
          fetch_error_records,
          record_drops,
          fetch_errors_expected
          ));
    check(fetch_error_events == fetch_errors_expected, "fetch error events");
    check(fetch_error_pulses == fetch_errors_expected, "fetch error pulses");

    // RID and RLAST errors make their descriptor a fetch error, and the stream keeps its framing
    reset_scoreboard();
    enable_rings(4, 4);
    set_speed(60, 60);
    fetch_errors_expected = 0;
    fetch_error_records = 0;
    record_drops = 0;
    fetch_error_events = 0;
    fetch_error_pulses = 0;
    protocol_pct = 30;
    run_commands(150, "wrong RID, early and missing RLAST");
    protocol_pct = 0;
    step(20);
    check(fetch_errors_expected > 20, "some protocol errors injected");
    check(fetch_error_records + record_drops == fetch_errors_expected, $sformatf(
          "protocol error records %0d + drops %0d vs %0d",
          fetch_error_records,
          record_drops,
          fetch_errors_expected
          ));
    check(fetch_error_events == fetch_errors_expected, "protocol error events");

    // A beat with no read outstanding is dropped and reported, charged to no descriptor
    $display("[%0d] R beat with no read outstanding", cycle);
    step(50);
    check(!ring.idle || ar_count > 0, "fetcher used before the stray beat");
    stray_request = 1;
    step(50);
    check(!stray_request, "stray beat sent");
    $display("[%0d] stray beat: %0d records, %0d drops, %0d events, %0d pulses, %0d expected",
             cycle, stray_records, record_drops, fetch_error_events, fetch_error_pulses,
             fetch_errors_expected);
    check(stray_records + record_drops > 0 && fetch_error_events == fetch_errors_expected + 1,
          "stray beat reported once");
    check(fetch_error_pulses == fetch_errors_expected + 1, "stray beat sets the error status");
    fetch_error_events = fetch_errors_expected;
    fetch_error_pulses = fetch_errors_expected;
    run_commands(40, "after the stray beat");
    check(fetch_error_events == fetch_errors_expected, "no descriptor charged for the stray beat");

    // Pairs of entries, each pair's completions written together once its second entry is
    // fetched, with the second entry posted long after the first and across ring wraps
    reset_scoreboard();
    enable_rings(4, 4);
    pair_mode = 1'b1;
    set_speed(80, 80);
    run_commands(120, "entry pairs");
    set_speed(80, 80);
    produce_pct = 2;
    run_commands(60, "entry pairs posted one at a time, 16-entry ring");
    set_speed(60, 10);
    error_pct = 15;
    run_commands(100, "entry pairs with fetch errors and a full completion ring");
    error_pct = 0;
    pair_mode = 1'b0;
    check(!pair_held, "no pair left half done");
    reset_scoreboard();
    enable_rings(4, 4);

    // Quiesce in mid-traffic
    $display("[%0d] quiesce", cycle);
    set_speed(50, 50);
    commands_total += 60;
    step(100);
    quiesce = 1'b1;
    begin
      longint start;
      int unsigned ar_before;
      int unsigned aw_before;
      int unsigned ar_at_quiesce;
      int unsigned aw_at_quiesce;
      ar_at_quiesce = ar_count;
      aw_at_quiesce = aw_count;
      start = cycle;
      while (!ring.idle) begin
        step(1);
        if (cycle - start > 2000) $fatal(1, "never idle under quiesce");
      end
      ar_before = ar_count;
      aw_before = aw_count;
      for (int n = 0; n < 200; n++) begin
        check(ring.idle && !m_axi_arvalid && !m_axi_awvalid, "idle while quiesced");
        step(1);
      end
      check(ar_count == ar_before && aw_count == aw_before, "nothing started under quiesce");
      check(ar_count - ar_at_quiesce <= 1 && aw_count - aw_at_quiesce <= 1,
            "only a request already offered completes under quiesce");
    end
    quiesce = 1'b0;
    run_commands(0, "after quiesce");

    // Reset in mid-traffic, then traffic from the first cycle after it
    $display("[%0d] reset under traffic", cycle);
    commands_total += 200;
    step(150);
    rst_n = 1'b0;
    step(3);
    reset_scoreboard();
    enable_rings(4, 4);
    cmd_enable = 1'b0;
    cpl_enable = 1'b0;
    rst_n = 1'b1;
    cmd_enable = 1'b1;
    cpl_enable = 1'b1;
    run_commands(80, "after reset");

    // Completion write error halts the queue until the ring is re-enabled
    $display("[%0d] completion write error", cycle);
    write_error_records = 0;
    commands_total += 40;
    step(100);
    next_b_error = 1;
    begin
      longint start;
      int unsigned ar_before;
      int unsigned aw_before;
      start = cycle;
      while (!ring.cpl_halted) begin
        step(1);
        if (cycle - start > 5000) $fatal(1, "write error never halted the ring");
      end
      while (!ring.idle) begin
        step(1);
        if (cycle - start > 10000) $fatal(1, "never idle after halt");
      end
      ar_before = ar_count;
      aw_before = aw_count;
      step(300);
      check(ar_count == ar_before && aw_count == aw_before, "nothing started while halted");
      check(write_error_records == 1, "one write error record");
      consume_pct = 0;
      cpl_valid_pct = 0;
      cpl_enable = 1'b0;
      step(2);
      check(ring.cpl_halted, "halt kept while disabled");
      cpl_prod   = '0;
      cpl_cons   = '0;
      cpl_enable = 1'b1;
      step(2);
      check(!ring.cpl_halted, "halt cleared by enable");
    end

    step(10);
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
