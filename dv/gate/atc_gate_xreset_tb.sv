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
  localparam int DRAIN_CYCLES = 32;
  localparam int BEAT_LIMIT = 64;
  localparam int SPLIT_GAP = 5;
  localparam int WIDE_RESULTS = 5;
  localparam int WIDE_PAIRS = 4;

  // Wide region and its result values, from the register and result tables of the specification
  localparam int WIDE_REGION = 1;
  localparam logic [11:0] WIDE_REGION_ADDR = 12'h120;
  localparam logic [31:0] CFG_ENABLE = 32'h1;
  localparam logic [31:0] CFG_ACL_WIDE = 32'h6;
  localparam logic [31:0] CFG_KEY_WIDTH_280 = 32'd280 << 8;
  localparam logic [31:0] WIDE_BASE = 32'd64;
  localparam logic [31:0] WIDE_SIZE = 32'd16;
  localparam logic [31:0] WIDE_DEFAULT_ACTION = 32'hD1D1_0001;
  localparam logic [31:0] WIDE_FAIL_ACTION = 32'hF1F1_0001;
  localparam int RESULT_DELAY = 4;
  localparam logic [7:0] OPCODE_INSERT = 8'd1;
  localparam logic [7:0] OPCODE_EXTENSION = 8'd7;
  localparam logic [7:0] REASON_OK = 8'd0;
  localparam int DESC_BYTES = 64;

  // Wide rule inserted through the ring and searched for
  localparam logic [15:0] RULE_HANDLE = 16'h0123;
  localparam logic [7:0] RULE_PRIORITY = 8'd5;
  localparam logic [31:0] RULE_ACTION = 32'hACE0_0001;
  localparam logic [WIDE_KEY_WIDTH-1:0] RULE_KEY = {
    140'h6_1F2E_3D4C_5B6A_7988_97A6_B5C4_D3E2, 140'h3_F1E2_D3C4_B5A6_9788_796A_5B4C_3D2E
  };
  localparam logic [2:0] RESULT_OK = 3'd0;
  localparam logic [2:0] RESULT_FRAMING = 3'd6;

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
  logic [          63:0] fetch_queue             [$];
  logic [          63:0] write_data;
  int                    write_word;
  logic [          63:0] completion_words        [$];
  logic [          31:0] load_key_count;
  logic [          31:0] search_wide_count;
  logic [          31:0] load_keys_before;
  logic [          31:0] wide_searches_before;

  // Lookup results expected in the wide phase, each due at a cycle of that phase
  typedef struct {
    int                  due;
    logic [TAG_W-1:0]    tag;
    logic                hit;
    logic [SLOT_W-1:0]   slot;
    logic [ACTION_W-1:0] action;
    logic [STATUS_W-1:0] status;
  } result_t;
  result_t              expected        [$];
  int                   phase_cycle;
  int                   results_checked;
  logic    [SLOT_W-1:0] rule_slot;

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
      .load_key_count        (load_key_count),
      .search_wide_count     (search_wide_count),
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

  // Serve a FENCE, then the wide rule's INSERT and its EXTENSION, then FENCEs
  function automatic logic [63:0] descriptor_word(input logic [63:0] entry, input int word);
    logic [KEY_WIDTH-1:0] key;
    logic [KEY_WIDTH-1:0] mask;
    logic [7:0] opcode;
    opcode = (entry == 1) ? OPCODE_INSERT : OPCODE_EXTENSION;
    key = (entry == 1) ? RULE_KEY[WIDE_KEY_WIDTH-1:KEY_WIDTH] : RULE_KEY[KEY_WIDTH-1:0];
    mask = '1;
    if (entry != 1 && entry != 2) begin
      return (word == 0) ? 64'(OPC_FENCE) : '0;
    end
    case (word)
      0: return {24'd0, (entry == 1) ? RULE_PRIORITY : 8'd0, RULE_HANDLE, 8'(WIDE_REGION), opcode};
      1: return (entry == 1) ? 64'(RULE_ACTION) : '0;
      2: return key[63:0];
      3: return key[127:64];
      4: return 64'(key[KEY_WIDTH-1:128]);
      5: return mask[63:0];
      6: return mask[127:64];
      default: return 64'(mask[KEY_WIDTH-1:128]);
    endcase
  endfunction

  // Command ring memory: descriptors served in the order of their fetches, writes taken and
  // answered OKAY.
  // Each payload is unknown while its valid is low.
  always @(negedge clk) begin
    if (serve) begin
      // Handshakes of the edge just passed
      if (ar_fire) begin
        reads_open++;
        fetch_queue.push_back(fetch_addr);
      end
      if (r_fire) begin
        read_beat++;
        if (read_beat == DESC_BEATS) begin
          read_beat = 0;
          reads_open--;
          void'(fetch_queue.pop_front());
        end
      end
      if (aw_fire) begin
        writes_open++;
      end
      if (w_fire) begin
        write_beats++;
        if (write_word == 0) begin
          completion_words.push_back(write_data);
        end
        write_word = (write_word + 1) % DESC_BEATS;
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
        m_axi_rdata = descriptor_word((fetch_queue[0] - 64'(CMD_BASE)) / DESC_BYTES, read_beat);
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
      if (w_fire) begin
        write_data = m_axi_wdata;
      end
      b_fire = m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1;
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

  // Check the result port in this cycle, then move to the next one
  task automatic lookup_cycle();
    result_t want;
    checks++;
    if (expected.size() > 0 && expected[0].due == phase_cycle) begin
      want = expected.pop_front();
      results_checked++;
      if ({result_valid, result_tag, result_hit, result_slot, result_action, result_status} !==
          {1'b1, want.tag, want.hit, want.slot, want.action, want.status}) begin
        errors++;
        $error("wide phase cycle %0d: result valid %b tag %h hit %b slot %h action %h status %0d",
               phase_cycle, result_valid, result_tag, result_hit, result_slot, result_action,
               result_status);
        $error("wide phase cycle %0d: expected tag %h hit %b slot %h action %h status %0d",
               phase_cycle, want.tag, want.hit, want.slot, want.action, want.status);
      end
    end else if (result_valid !== 1'b0) begin
      errors++;
      $error("wide phase cycle %0d: result_valid %b with no result due (tag %h)", phase_cycle,
             result_valid, result_tag);
    end
    @(negedge clk);
    phase_cycle++;
  endtask

  // Offer one beat until it is taken, with every payload unknown before and after it
  task automatic send_beat(input logic more, input logic [TAG_W-1:0] tag,
                           input logic [KEY_WIDTH-1:0] key, input logic result_due, input logic hit,
                           input logic [SLOT_W-1:0] slot, input logic [ACTION_W-1:0] action,
                           input logic [STATUS_W-1:0] status);
    int waited;
    lookup_valid = 1'b1;
    lookup_more = more;
    lookup_key = key;
    lookup_table = TABLE_W'(WIDE_REGION);
    lookup_parity = ^{key, TABLE_W'(WIDE_REGION)};
    lookup_tag = tag;
    waited = 0;
    while (lookup_ready !== 1'b1 && waited < BEAT_LIMIT) begin
      lookup_cycle();
      waited++;
    end
    checks++;
    if (lookup_ready !== 1'b1) begin
      errors++;
      $error("beat with tag %h not taken in %0d cycles", tag, BEAT_LIMIT);
    end
    if (result_due) begin
      expected.push_back('{phase_cycle + LATENCY + RESULT_DELAY, tag, hit, slot, action, status});
    end
    lookup_cycle();
    lookup_valid = 1'b0;
    {lookup_more, lookup_key, lookup_table, lookup_parity, lookup_tag} = 'x;
  endtask

  // Check word 0 of a completion of the wide INSERT: its index, opcode, OK, the handle and the
  // head slot, which is even and inside the region
  task automatic check_completion(input logic [63:0] word, input logic [15:0] index,
                                  input logic [7:0] opcode);
    logic [15:0] slot;
    slot = word[63:48];
    checks++;
    if (word[47:0] !== {RULE_HANDLE, REASON_OK, opcode, index} || slot[0] !== 1'b0 ||
        slot < WIDE_BASE[15:0] || slot >= WIDE_BASE[15:0] + WIDE_SIZE[15:0] ||
        (opcode == OPCODE_EXTENSION && slot !== completion_words[1][63:48])) begin
      errors++;
      $error("completion %h, expected index %0d opcode %0d reason OK handle %h at a head slot",
             word, index, opcode, RULE_HANDLE);
    end
  endtask

  // Reset from unknown state with every input idle, then start-up with lookups offered, one
  // command through the rings, and wide lookups before and after a wide INSERT. A payload is
  // unknown whenever its valid is low.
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
    fetch_queue.delete();
    completion_words.delete();
    write_word = 0;
    write_data = '0;
    rst_n = 1'b0;
    {s_axil_awvalid, s_axil_wvalid, s_axil_bready, s_axil_arvalid, s_axil_rready} = '0;
    {s_axil_awaddr, s_axil_awprot, s_axil_wdata, s_axil_wstrb, s_axil_araddr, s_axil_arprot} = 'x;
    {m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_arready, m_axi_rvalid} = '0;
    {m_axi_bid, m_axi_bresp, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} = 'x;
    lookup_valid = 1'b0;
    {lookup_more, lookup_key, lookup_table, lookup_parity, lookup_tag} = 'x;
    expected.delete();
    phase_cycle = 0;
    results_checked = 0;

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
    lookup_more = 1'b0;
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

    // Stop the narrow requests and let their results drain
    $display("xreset: lookups stopped, ACL_WIDE region %0d configured", WIDE_REGION);
    lookup_valid = 1'b0;
    {lookup_more, lookup_key, lookup_table, lookup_parity, lookup_tag} = 'x;
    repeat (DRAIN_CYCLES) @(negedge clk);
    csr_write(WIDE_REGION_ADDR + CSR_REGION_BASE, WIDE_BASE);
    csr_write(WIDE_REGION_ADDR + CSR_REGION_SIZE, WIDE_SIZE);
    csr_write(WIDE_REGION_ADDR + CSR_REGION_DEFAULT_ACTION, WIDE_DEFAULT_ACTION);
    csr_write(WIDE_REGION_ADDR + CSR_REGION_FAIL_ACTION, WIDE_FAIL_ACTION);
    csr_write(WIDE_REGION_ADDR + CSR_REGION_CFG, CFG_KEY_WIDTH_280 | CFG_ACL_WIDE);
    csr_write(WIDE_REGION_ADDR + CSR_REGION_CFG, CFG_KEY_WIDTH_280 | CFG_ACL_WIDE | CFG_ENABLE);

    // Two wide requests on the empty region miss with its default action, L + 4 cycles after
    // the second beat: one back to back, one with its beats apart and the payloads unknown
    // between them. A lone second beat on the region gives FRAMING with its fail action.
    $display("xreset: two wide lookups and one lone beat on the empty region");
    @(negedge clk);
    phase_cycle = 0;
    load_keys_before = load_key_count;
    wide_searches_before = search_wide_count;
    send_beat(1'b1, 16'hA001, 140'h9_3C5A_0F1E_2D3C_4B5A_6978_8796_A5B4_C3D2, 1'b0, 1'b0, '0, '0,
              '0);
    send_beat(1'b0, 16'hA001, 140'h2_0123_4567_89AB_CDEF_FEDC_BA98_7654_3210, 1'b1, 1'b0, '0,
              WIDE_DEFAULT_ACTION, RESULT_OK);
    send_beat(1'b1, 16'hB002, 140'h7_FFFF_0000_1111_2222_3333_4444_5555_6666, 1'b0, 1'b0, '0, '0,
              '0);
    repeat (SPLIT_GAP) lookup_cycle();
    send_beat(1'b0, 16'hB002, 140'h1_8888_9999_AAAA_BBBB_CCCC_DDDD_EEEE_FFFF, 1'b1, 1'b0, '0,
              WIDE_DEFAULT_ACTION, RESULT_OK);
    send_beat(1'b0, 16'hC003, 140'h4_0F0F_F0F0_0F0F_F0F0_0F0F_F0F0_0F0F_F0F0, 1'b1, 1'b0, '0,
              WIDE_FAIL_ACTION, RESULT_FRAMING);
    repeat (LATENCY + RESULT_DELAY + SLOT_PERIOD) lookup_cycle();

    // Insert the wide rule through the ring, with no result expected meanwhile
    $display("xreset: wide INSERT and its EXTENSION through the rings");
    csr_write(CSR_CMD_PROD, 32'd3);
    waited = 0;
    while (completions < 3 && waited < COMMAND_LIMIT) begin
      lookup_cycle();
      waited++;
    end
    checks++;
    if (completions != 3 || completion_words.size() != 3) begin
      errors++;
      $error("%0d completions and %0d completion records after %0d cycles, expected 3",
             completions, completion_words.size(), waited);
      rule_slot = '0;
    end else begin
      check_completion(completion_words[1], 16'd1, OPCODE_INSERT);
      check_completion(completion_words[2], 16'd2, OPCODE_EXTENSION);
      rule_slot = SLOT_W'(completion_words[1][63:48]);
    end

    // The rule's key hits at the head slot that the completion reports, and another key misses
    $display("xreset: wide lookups for the rule at slot %0d and for another key", rule_slot);
    send_beat(1'b1, 16'hD004, RULE_KEY[WIDE_KEY_WIDTH-1:KEY_WIDTH], 1'b0, 1'b0, '0, '0, '0);
    send_beat(1'b0, 16'hD004, RULE_KEY[KEY_WIDTH-1:0], 1'b1, 1'b1, rule_slot, RULE_ACTION,
              RESULT_OK);
    send_beat(1'b1, 16'hE005, RULE_KEY[WIDE_KEY_WIDTH-1:KEY_WIDTH], 1'b0, 1'b0, '0, '0, '0);
    send_beat(1'b0, 16'hE005, ~RULE_KEY[KEY_WIDTH-1:0], 1'b1, 1'b0, '0, WIDE_DEFAULT_ACTION,
              RESULT_OK);
    repeat (LATENCY + RESULT_DELAY + SLOT_PERIOD) lookup_cycle();
    checks++;
    if (expected.size() != 0 || results_checked != WIDE_RESULTS) begin
      errors++;
      $error("%0d of %0d wide phase results seen, %0d still due", results_checked, WIDE_RESULTS,
             expected.size());
    end

    // Each good pair is one LOAD_KEY and one SEARCH_WIDE, and the lone beat issues no op
    checks++;
    if (load_key_count - load_keys_before != WIDE_PAIRS ||
        search_wide_count - wide_searches_before != WIDE_PAIRS) begin
      errors++;
      $error("device saw %0d LOAD_KEY and %0d SEARCH_WIDE, expected %0d of each",
             load_key_count - load_keys_before, search_wide_count - wide_searches_before,
             WIDE_PAIRS);
    end

    if (errors == 0) begin
      $display("PASS: %0d checks, %0d lookup_ready windows, %0d wide phase results", checks,
               windows, results_checked);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
