// Register file unit testbench

module tb_atc_csr;
  import atc_pkg::*;

  localparam int SOURCES = 8;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_INDEX_STEPS = 600;
  localparam int ORDER_TOGETHER = 0;
  localparam int ORDER_AW_FIRST = 1;
  localparam int ORDER_W_FIRST = 2;
  localparam int USED_W = RING_INDEX_W;
  localparam int FULL_SLOTS = 4096;
  localparam int REDUCED_SLOTS = 2048;
  localparam int BUILD_FULL = 0;
  localparam int BUILD_REDUCED = 1;
  localparam int BUILDS = 2;
  localparam int REDUCED_USED_W = $clog2(REDUCED_SLOTS) + 1;

  logic clk;
  logic rst_n;
  longint cycle;
  int checks;
  int errors;

  // AXI4-Lite manager side
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq_completion;
  logic irq_fault;

  // Unit-side stimulus
  logic [SOURCES-1:0] src_valid;
  logic [SOURCES-1:0] src_ready;
  atc_fault_t [SOURCES-1:0] src_rec;
  logic [SOURCES-1:0] src_drop;
  logic [SOURCES-1:0][EVENT_COUNT-1:0] src_events;
  logic [SOURCES-1:0][REGION_COUNT-1:0] src_degrade;
  logic [SOURCES-1:0][REGION_COUNT-1:0] src_fail_close;
  logic [SOURCES-1:0][REGION_COUNT-1:0] src_recover;

  // Build on the bus, and its slot count for the reference
  int target;
  int slot_count;

  // START as the reference sees it, per build, cleared by reset
  bit [BUILDS-1:0] started_model;

  // Outputs of each build
  logic [BUILDS-1:0] build_awready;
  logic [BUILDS-1:0] build_wready;
  logic [BUILDS-1:0] build_bvalid;
  logic [BUILDS-1:0][1:0] build_bresp;
  logic [BUILDS-1:0] build_arready;
  logic [BUILDS-1:0] build_rvalid;
  logic [BUILDS-1:0][AXIL_DATA_W-1:0] build_rdata;
  logic [BUILDS-1:0][1:0] build_rresp;
  logic [BUILDS-1:0] build_irq_completion;
  logic [BUILDS-1:0] build_irq_fault;

  atc_region_if region ();
  atc_ring_if ring ();
  atc_exec_if exec ();
  atc_init_if init ();
  atc_usage_if usage ();
  atc_override_if override ();
  atc_swap_if swap ();
  atc_fault_if fault_arb ();
  atc_fault_if fault_lkp ();
  atc_fault_if fault_shadow ();
  atc_fault_if fault_trie ();
  atc_fault_if fault_free ();
  atc_fault_if fault_shuf ();
  atc_fault_if fault_cmdq ();
  atc_fault_if fault_scrub ();

  atc_csr #(
      .SLOT_COUNT(FULL_SLOTS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid && target == BUILD_FULL),
      .s_axil_awready(build_awready[BUILD_FULL]),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (s_axil_wvalid && target == BUILD_FULL),
      .s_axil_wready (build_wready[BUILD_FULL]),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (build_bvalid[BUILD_FULL]),
      .s_axil_bready (s_axil_bready && target == BUILD_FULL),
      .s_axil_bresp  (build_bresp[BUILD_FULL]),
      .s_axil_arvalid(s_axil_arvalid && target == BUILD_FULL),
      .s_axil_arready(build_arready[BUILD_FULL]),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (build_rvalid[BUILD_FULL]),
      .s_axil_rready (s_axil_rready && target == BUILD_FULL),
      .s_axil_rdata  (build_rdata[BUILD_FULL]),
      .s_axil_rresp  (build_rresp[BUILD_FULL]),
      .irq_completion(build_irq_completion[BUILD_FULL]),
      .irq_fault     (build_irq_fault[BUILD_FULL]),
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

  // Register file of the 2,048-slot build, with the execute stage and occupancy of the full one
  atc_region_if reduced_region ();
  atc_ring_if reduced_ring ();
  atc_exec_if reduced_exec ();
  atc_init_if reduced_init ();
  atc_usage_if #(.SLOT_COUNT(REDUCED_SLOTS)) reduced_usage ();
  atc_override_if reduced_override ();
  atc_swap_if reduced_swap ();
  atc_fault_if reduced_fault[SOURCES] ();

  atc_csr #(
      .SLOT_COUNT(REDUCED_SLOTS)
  ) reduced_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid && target == BUILD_REDUCED),
      .s_axil_awready(build_awready[BUILD_REDUCED]),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_wvalid (s_axil_wvalid && target == BUILD_REDUCED),
      .s_axil_wready (build_wready[BUILD_REDUCED]),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (build_bvalid[BUILD_REDUCED]),
      .s_axil_bready (s_axil_bready && target == BUILD_REDUCED),
      .s_axil_bresp  (build_bresp[BUILD_REDUCED]),
      .s_axil_arvalid(s_axil_arvalid && target == BUILD_REDUCED),
      .s_axil_arready(build_arready[BUILD_REDUCED]),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_rvalid (build_rvalid[BUILD_REDUCED]),
      .s_axil_rready (s_axil_rready && target == BUILD_REDUCED),
      .s_axil_rdata  (build_rdata[BUILD_REDUCED]),
      .s_axil_rresp  (build_rresp[BUILD_REDUCED]),
      .irq_completion(build_irq_completion[BUILD_REDUCED]),
      .irq_fault     (build_irq_fault[BUILD_REDUCED]),
      .region        (reduced_region),
      .ring          (reduced_ring),
      .exec          (reduced_exec),
      .init          (reduced_init),
      .usage         (reduced_usage),
      .override      (reduced_override),
      .swap          (reduced_swap),
      .fault_arb     (reduced_fault[0]),
      .fault_lkp     (reduced_fault[1]),
      .fault_shadow  (reduced_fault[2]),
      .fault_trie    (reduced_fault[3]),
      .fault_free    (reduced_fault[4]),
      .fault_shuf    (reduced_fault[5]),
      .fault_cmdq    (reduced_fault[6]),
      .fault_scrub   (reduced_fault[7])
  );

  // Route the bus to the build under test
  assign s_axil_awready = build_awready[target];
  assign s_axil_wready = build_wready[target];
  assign s_axil_bvalid = build_bvalid[target];
  assign s_axil_bresp = build_bresp[target];
  assign s_axil_arready = build_arready[target];
  assign s_axil_rvalid = build_rvalid[target];
  assign s_axil_rdata = build_rdata[target];
  assign s_axil_rresp = build_rresp[target];
  assign irq_completion = build_irq_completion[target];
  assign irq_fault = build_irq_fault[target];

  // Share the execute stage and occupancy, and hold the other reduced-build inputs at rest
  assign reduced_exec.busy = exec.busy;
  assign reduced_exec.region = exec.region;
  assign reduced_exec.swap = exec.swap;
  assign reduced_exec.repair = exec.repair;
  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      reduced_usage.used_count[r] = REDUCED_USED_W'(usage.used_count[r]);
    end
  end
  assign reduced_usage.free_nodes = '0;
  assign reduced_usage.stray_lost = usage.stray_lost;
  assign reduced_ring.cmd_cons_advance = 1'b0;
  assign reduced_ring.cpl_prod_advance = 1'b0;
  assign reduced_ring.idle = 1'b1;
  assign reduced_ring.cpl_halted = 1'b0;
  assign reduced_ring.fetch_error = 1'b0;
  assign reduced_init.arb_done = init.arb_done;
  assign reduced_init.arb_error = 1'b0;
  assign reduced_init.shadow_done = init.shadow_done;
  assign reduced_init.trie_done = init.trie_done;
  assign reduced_init.free_done = init.free_done;
  assign reduced_override.flush = '0;
  assign reduced_override.repair = '0;
  assign reduced_override.busy_valid = '0;
  assign reduced_override.busy_slot = '0;
  assign reduced_override.busy_pair = '0;
  assign reduced_swap.commit = 1'b0;
  assign reduced_swap.table_map = TABLE_MAP_IDENTITY;
  assign reduced_swap.batch_set = '0;
  assign reduced_swap.batch_clear = '0;

  for (genvar k = 0; k < SOURCES; k++) begin : g_reduced_source
    assign reduced_fault[k].rec_valid = 1'b0;
    assign reduced_fault[k].rec = '0;
    assign reduced_fault[k].rec_drop = 1'b0;
    assign reduced_fault[k].event_strobe = '0;
    assign reduced_fault[k].degrade = '0;
    assign reduced_fault[k].fail_close = '0;
    assign reduced_fault[k].recover = '0;
  end

  // Connect the fault sources
  `define ATC_TB_SOURCE(port, k) \
    assign port.rec_valid = src_valid[k]; \
    assign port.rec = src_rec[k]; \
    assign port.rec_drop = src_drop[k]; \
    assign port.event_strobe = src_events[k]; \
    assign port.degrade = src_degrade[k]; \
    assign port.fail_close = src_fail_close[k]; \
    assign port.recover = src_recover[k]; \
    assign src_ready[k] = port.rec_ready;

  `ATC_TB_SOURCE(fault_arb, 0)
  `ATC_TB_SOURCE(fault_lkp, 1)
  `ATC_TB_SOURCE(fault_shadow, 2)
  `ATC_TB_SOURCE(fault_trie, 3)
  `ATC_TB_SOURCE(fault_free, 4)
  `ATC_TB_SOURCE(fault_shuf, 5)
  `ATC_TB_SOURCE(fault_cmdq, 6)
  `ATC_TB_SOURCE(fault_scrub, 7)

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) started_model = '0;
  end

  // Reset-time output rule, for both builds
  always @(negedge clk) begin
    if (!rst_n && (|{build_awready, build_wready, build_arready, build_bvalid, build_rvalid,
                     build_irq_fault, build_irq_completion})) begin
      $error("ready, valid or irq high in reset");
      errors++;
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  task automatic check_eq(input logic [31:0] got, input logic [31:0] want, input string what);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got 0x%08x want 0x%08x", what, got, want);
    end
  endtask

  task automatic step(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // Write one register, with address and data in the given order
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data, input int order,
                            output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    bit aw_fire;
    bit w_fire;
    aw_done = 0;
    w_done = 0;
    s_axil_awaddr = addr;
    s_axil_wdata = data;
    s_axil_awvalid = (order != ORDER_W_FIRST);
    s_axil_wvalid = (order != ORDER_AW_FIRST);
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      aw_fire = s_axil_awvalid && s_axil_awready;
      w_fire  = s_axil_wvalid && s_axil_wready;
      @(posedge clk);
      #1;
      if (aw_fire) begin
        s_axil_awvalid = 1'b0;
        aw_done = 1;
      end
      if (w_fire) begin
        s_axil_wvalid = 1'b0;
        w_done = 1;
      end
      if (order == ORDER_AW_FIRST && aw_done && !w_done) s_axil_wvalid = 1'b1;
      if (order == ORDER_W_FIRST && w_done && !aw_done) s_axil_awvalid = 1'b1;
    end
    repeat ($urandom_range(0, 2)) @(posedge clk);
    #1;
    s_axil_bready = 1'b1;
    do @(negedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    @(posedge clk);
    #1;
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data);
    bit fire;
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    do begin
      @(negedge clk);
      fire = s_axil_arready;
      @(posedge clk);
      #1;
    end while (!fire);
    s_axil_arvalid = 1'b0;
    repeat ($urandom_range(0, 2)) @(posedge clk);
    #1;
    s_axil_rready = 1'b1;
    do @(negedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    checks++;
    if (s_axil_rresp !== AXI_RESP_OKAY) begin
      errors++;
      $error("read 0x%03x answered 0x%0x", addr, s_axil_rresp);
    end
    @(posedge clk);
    #1;
    s_axil_rready = 1'b0;
  endtask

  // Write and check the response
  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit expect_error);
    logic [1:0] resp;
    axil_write(addr, data, int'($urandom_range(0, 2)), resp);
    check_eq(32'(resp), expect_error ? 32'(AXI_RESP_SLVERR) : 32'(AXI_RESP_OKAY), $sformatf(
             "bresp of write 0x%08x to 0x%03x", data, addr));
    if (addr == CSR_CTRL && data[0]) started_model[target] = 1'b1;
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    axil_read(addr, data);
    check_eq(data, want, what);
  endtask

  // Pulse a ring advance from the queue side
  task automatic pulse_cmd_cons();
    ring.cmd_cons_advance = 1'b1;
    step(1);
    ring.cmd_cons_advance = 1'b0;
  endtask

  task automatic pulse_cpl_prod();
    ring.cpl_prod_advance = 1'b1;
    step(1);
    ring.cpl_prod_advance = 1'b0;
  endtask

  // Offer one record on a source and wait until it is taken
  task automatic send_record(input int k, input atc_fault_t rec);
    bit taken;
    src_rec[k]   = rec;
    src_valid[k] = 1'b1;
    do begin
      @(negedge clk);
      taken = src_ready[k];
      @(posedge clk);
      #1;
    end while (!taken);
    src_valid[k] = 1'b0;
  endtask

  function automatic atc_fault_t make_record(input logic [7:0] code, input int unsigned detail);
    atc_fault_t rec;
    rec = '0;
    rec.code = atc_fault_code_e'(code);
    rec.region = REGION_W'(code);
    rec.region_valid = code[0];
    rec.slot = 12'(detail);
    rec.detail = detail;
    return rec;
  endfunction

  function automatic logic [31:0] head0_of(input atc_fault_t rec);
    return {4'h0, rec.slot, 4'h0, rec.region_valid, rec.region, 8'(rec.code)};
  endfunction

  // Index legality from the ring rules
  function automatic bit prod_ok(input int unsigned new_value, input int unsigned old_value,
                                 input int unsigned cons, input int unsigned size);
    int unsigned span;
    span = 2 * size;
    if (new_value >= span) return 0;
    return ((new_value + span - cons) % span) >= ((old_value + span - cons) % span) &&
        ((new_value + span - cons) % span) <= size;
  endfunction

  function automatic bit cons_ok(input int unsigned new_value, input int unsigned old_value,
                                 input int unsigned prod, input int unsigned size);
    int unsigned span;
    span = 2 * size;
    if (new_value >= span) return 0;
    return ((new_value + span - old_value) % span) <= ((prod + span - old_value) % span);
  endfunction

  function automatic logic [11:0] region_addr(input int r, input logic [11:0] offset);
    return CSR_REGION_BASE_ADDR + CSR_REGION_STRIDE * 12'(r) + offset;
  endfunction

  function automatic logic [31:0] region_cfg(input bit enable, input bit acl, input int key_width,
                                             input bit wide = 1'b0);
    return {15'h0, 9'(key_width), 5'h0, wide, acl, enable};
  endfunction

  // Reference region registers, written from the register table and its interlock rules
  typedef struct {
    bit enable;
    bit acl;
    bit wide;
    int key_width;
    int base;
    int size;
  } region_model_t;

  region_model_t region_model[REGION_COUNT];

  function automatic bit model_overlaps(input int r, input int base, input int size);
    for (int q = 0; q < REGION_COUNT; q++) begin
      if (q != r && region_model[q].enable && base < region_model[q].base + region_model[q].size &&
          region_model[q].base < base + size) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Start-up runs from START until INIT_DONE
  function automatic bit model_startup();
    return started_model[target] && !init.all_done;
  endfunction

  // Expected SLVERR of a REGION_CFG write, applying it to the model when it is taken
  function automatic bit model_cfg_write(input int r, input logic [31:0] data, input int used,
                                         input bit disable_blocked, input bit repair,
                                         input bit startup);
    bit enable;
    bit acl;
    bit wide;
    int key_width;
    int limit;
    enable = data[0];
    acl = data[1];
    wide = data[2];
    key_width = int'(data[16:8]);
    if (repair && enable != region_model[r].enable) return 1'b1;
    if (startup && enable != region_model[r].enable) return 1'b1;
    if (usage.stray_lost && enable && !region_model[r].enable) return 1'b1;
    if (region_model[r].enable) begin
      if (acl != region_model[r].acl || wide != region_model[r].wide ||
          key_width != region_model[r].key_width) begin
        return 1'b1;
      end
      if (!enable) begin
        if (used != 0 || disable_blocked) return 1'b1;
        region_model[r].enable = 1'b0;
      end
      return 1'b0;
    end
    if (enable) begin
      limit = !acl ? 128 : (wide ? 280 : 140);
      if (region_model[r].size == 0 || region_model[r].base + region_model[r].size > slot_count)
        return 1'b1;
      if (key_width == 0 || key_width > limit) return 1'b1;
      if (wide && !acl) return 1'b1;
      if (wide && (region_model[r].base % 2 != 0 || region_model[r].size % 2 != 0)) return 1'b1;
      if (model_overlaps(r, region_model[r].base, region_model[r].size)) return 1'b1;
    end
    region_model[r].enable = enable;
    region_model[r].acl = acl;
    region_model[r].wide = wide;
    region_model[r].key_width = key_width;
    return 1'b0;
  endfunction

  function automatic logic [31:0] model_cfg_value(input int r);
    return region_cfg(region_model[r].enable, region_model[r].acl, region_model[r].key_width,
                      region_model[r].wide);
  endfunction

  // Region settings of the build on the bus
  function automatic atc_region_cfg_t unit_cfg(input int r);
    return (target == BUILD_REDUCED) ? reduced_region.cfg[r] : region.cfg[r];
  endfunction

  // Put every input at rest
  task automatic idle_inputs();
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;
    src_valid = '0;
    src_rec = '0;
    src_drop = '0;
    src_events = '0;
    src_degrade = '0;
    src_fail_close = '0;
    src_recover = '0;
    ring.cmd_cons_advance = 1'b0;
    ring.cpl_prod_advance = 1'b0;
    ring.idle = 1'b1;
    ring.cpl_halted = 1'b0;
    ring.fetch_error = 1'b0;
    exec.busy = 1'b0;
    exec.region = '0;
    exec.swap = 1'b0;
    exec.repair = 1'b0;
    exec.done = 1'b0;
    swap.commit = 1'b0;
    swap.table_map = TABLE_MAP_IDENTITY;
    swap.batch_set = '0;
    swap.batch_clear = '0;
    init.arb_done = 1'b0;
    init.arb_error = 1'b0;
    init.shadow_done = 1'b0;
    init.trie_done = 1'b0;
    init.free_done = 1'b0;
    usage.used_count = '0;
    usage.free_nodes = '0;
    usage.stray_lost = 1'b0;
    override.flush = '0;
    override.repair = '0;
    override.busy_valid = 1'b0;
    override.busy_slot = '0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
  endtask

  // Reset values and identification, read in the first cycle after reset
  task automatic test_reset_values();
    $display("[%0d] reset values", cycle);
    rd_check(CSR_ID, ATC_ID_VALUE, "ID");
    rd_check(CSR_TABLE_MAP, 32'h00FA_C688, "TABLE_MAP reset");
    rd_check(CSR_VERSION, ATC_VERSION_VALUE, "VERSION");
    rd_check(CSR_CTRL, 32'h0, "CTRL reset");
    rd_check(CSR_DEVICE_LATENCY, 32'd12, "DEVICE_LATENCY reset");
    rd_check(CSR_CMD_LOG2_SIZE, 32'd4, "CMD_LOG2_SIZE reset");
    rd_check(CSR_CPL_LOG2_SIZE, 32'd4, "CPL_LOG2_SIZE reset");
    rd_check(CSR_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset");
    rd_check(CSR_FAULT_COUNT, 32'h0, "FAULT_COUNT reset");
    rd_check(CSR_COUNTER_BASE + 12'd4 * 12'(EV_FETCH_ERRORS), 32'h0, "counter reset");
    rd_check(12'h0FC, 32'h0, "unmapped read");
    wr(12'h0FC, 32'hFFFF_FFFF, 0);
    rd_check(12'h0FC, 32'h0, "unmapped after write");
    wr(CSR_ID, 32'h0, 0);
    rd_check(CSR_ID, ATC_ID_VALUE, "ID after write");
  endtask

  // Start, latency and the status bits
  task automatic test_start();
    $display("[%0d] start and device latency", cycle);
    wr(CSR_DEVICE_LATENCY, 32'd1, 1);
    wr(CSR_DEVICE_LATENCY, 32'd13, 1);
    rd_check(CSR_DEVICE_LATENCY, 32'd12, "latency kept after refusals");
    wr(CSR_DEVICE_LATENCY, 32'd2, 0);
    check_eq(32'(region.device_latency), 32'd2, "latency to units");
    wr(CSR_DEVICE_LATENCY, 32'd5, 0);
    check(!region.started, "not started before START");
    wr(CSR_CTRL, 32'h1, 0);
    check(region.started, "started after START");
    wr(CSR_DEVICE_LATENCY, 32'd6, 1);
    rd_check(CSR_DEVICE_LATENCY, 32'd5, "latency locked after START");
    wr(CSR_CTRL, 32'h10, 0);
    rd_check(CSR_CTRL, 32'h11, "START cannot be cleared");
    check(region.scrub_enable, "scrub enable to units");
    wr(CSR_CTRL, 32'h1, 0);
    init.arb_done = 1'b1;
    init.shadow_done = 1'b1;
    init.trie_done = 1'b1;
    rd_check(CSR_STATUS, 32'h06, "STATUS before init done");
    init.free_done = 1'b1;
    init.arb_error = 1'b1;
    ring.idle = 1'b0;
    ring.cpl_halted = 1'b1;
    exec.busy = 1'b1;
    rd_check(CSR_STATUS, 32'h3B, "STATUS with every source");
    init.arb_error = 1'b0;
    ring.idle = 1'b1;
    exec.busy = 1'b0;
    rd_check(CSR_ERR_STATUS, 32'h4, "CPL_WRITE_ERROR on halt");
    ring.cpl_halted = 1'b0;
    wr(CSR_ERR_STATUS, 32'h4, 0);
    rd_check(CSR_ERR_STATUS, 32'h0, "ERR_STATUS cleared");
    ring.fetch_error = 1'b1;
    step(1);
    ring.fetch_error = 1'b0;
    rd_check(CSR_ERR_STATUS, 32'h8, "FETCH_ERROR on pulse");
    wr(CSR_ERR_STATUS, 32'hF, 0);
    wr(CSR_GLOBAL_FAIL_ACTION, 32'hDEAD_0001, 0);
    check_eq(region.global_fail_action, 32'hDEAD_0001, "global fail action to units");
  endtask

  // Ring base and size locks
  task automatic test_ring_config();
    $display("[%0d] ring configuration", cycle);
    wr(CSR_CMD_BASE_LO, 32'h1234_5678, 0);
    rd_check(CSR_CMD_BASE_LO, 32'h1234_5640, "CMD_BASE_LO low bits zero");
    wr(CSR_CMD_BASE_HI, 32'h0000_00AB, 0);
    check(ring.cmd_base == 64'h0000_00AB_1234_5640, "cmd base to queue");
    wr(CSR_CMD_LOG2_SIZE, 32'd3, 1);
    wr(CSR_CMD_LOG2_SIZE, 32'd13, 1);
    wr(CSR_CPL_LOG2_SIZE, 32'd3, 1);
    wr(CSR_CPL_LOG2_SIZE, 32'd12, 0);
    wr(CSR_CPL_LOG2_SIZE, 32'd4, 0);
    wr(CSR_CMD_LOG2_SIZE, 32'd4, 0);
    wr(CSR_CPL_BASE_LO, 32'h0000_1000, 0);
    wr(CSR_CTRL, 32'h7, 0);
    wr(CSR_CMD_BASE_LO, 32'h0, 1);
    wr(CSR_CMD_BASE_HI, 32'h0, 1);
    wr(CSR_CMD_LOG2_SIZE, 32'd5, 1);
    wr(CSR_CPL_BASE_LO, 32'h0, 1);
    wr(CSR_CPL_BASE_HI, 32'h0, 1);
    wr(CSR_CPL_LOG2_SIZE, 32'd5, 1);
    rd_check(CSR_CMD_BASE_LO, 32'h1234_5640, "CMD base kept while enabled");
    rd_check(CSR_CPL_LOG2_SIZE, 32'd4, "CPL size kept while enabled");
  endtask

  // Directed producer and consumer index rules on a 16-entry ring
  task automatic test_index_directed();
    logic [31:0] data;
    $display("[%0d] ring index rules, directed", cycle);
    wr(CSR_CMD_PROD, 32'd10, 0);
    wr(CSR_CMD_PROD, 32'd5, 1);
    rd_check(CSR_CMD_PROD, 32'd10, "CMD_PROD kept after backward write");
    rd_check(CSR_ERR_STATUS, 32'h1, "CMD_PROD_ILLEGAL set");
    rd_check(CSR_FAULT_COUNT, 32'd1, "index fault queued");
    rd_check(CSR_FAULT_HEAD0, 32'(FLT_CMD_PROD_ILLEGAL), "index fault code");
    rd_check(CSR_FAULT_HEAD1, {16'd10, 16'd5}, "index fault detail");
    rd_check(CSR_IRQ_STATUS, 32'h2, "fault interrupt cause");
    rd_check(CSR_COUNTER_BASE + 12'd4 * 12'(EV_INDEX_ILLEGAL), 32'd1, "INDEX_ILLEGAL counted");
    wr(CSR_CMD_PROD, 32'd17, 1);
    wr(CSR_CMD_PROD, 32'd32, 1);
    wr(CSR_CMD_PROD, 32'h0001_0003, 1);
    wr(CSR_CMD_PROD, 32'd16, 0);
    rd_check(CSR_FAULT_COUNT, 32'd4, "four index faults queued");
    rd_check(CSR_COUNTER_BASE + 12'd4 * 12'(EV_INDEX_ILLEGAL), 32'd4, "four counted");
    repeat (4) pulse_cmd_cons();
    rd_check(CSR_CMD_CONS, 32'd4, "CMD_CONS advanced");
    wr(CSR_CMD_PROD, 32'd20, 0);
    wr(CSR_CMD_PROD, 32'd21, 1);
    repeat (16) pulse_cmd_cons();
    rd_check(CSR_CMD_CONS, 32'd20, "CMD_CONS at producer");
    wr(CSR_CMD_PROD, 32'd3, 0);
    rd_check(CSR_CMD_PROD, 32'd3, "CMD_PROD wrapped");
    repeat (15) pulse_cmd_cons();
    rd_check(CSR_CMD_CONS, 32'd3, "CMD_CONS wrapped");

    // Consumer side, including the write that empties the ring
    repeat (5) pulse_cpl_prod();
    rd_check(CSR_CPL_PROD, 32'd5, "CPL_PROD advanced");
    rd_check(CSR_IRQ_STATUS, 32'h3, "completion interrupt cause");
    wr(CSR_CPL_CONS, 32'd6, 1);
    rd_check(CSR_ERR_STATUS, 32'h3, "CPL_CONS_ILLEGAL set");
    wr(CSR_CPL_CONS, 32'd2, 0);
    wr(CSR_CPL_CONS, 32'd1, 1);
    wr(CSR_CPL_CONS, 32'd5, 0);
    rd_check(CSR_CPL_CONS, 32'd5, "ring emptied");
    repeat (16) pulse_cpl_prod();
    wr(CSR_CPL_CONS, 32'd21, 0);
    rd_check(CSR_CPL_CONS, 32'd21, "CPL_CONS after wrap of the producer");

    // Enabling a ring clears its indices
    wr(CSR_CTRL, 32'h1, 0);
    wr(CSR_CTRL, 32'h7, 0);
    rd_check(CSR_CMD_PROD, 32'd0, "CMD_PROD cleared by enable");
    rd_check(CSR_CMD_CONS, 32'd0, "CMD_CONS cleared by enable");
    rd_check(CSR_CPL_PROD, 32'd0, "CPL_PROD cleared by enable");
    rd_check(CSR_CPL_CONS, 32'd0, "CPL_CONS cleared by enable");

    // Drain the index faults
    axil_read(CSR_FAULT_COUNT, data);
    repeat (data) wr(CSR_FAULT_POP, 32'h0, 0);
    rd_check(CSR_FAULT_COUNT, 32'd0, "fault queue drained");
    wr(CSR_FAULT_POP, 32'h0, 0);
    rd_check(CSR_FAULT_COUNT, 32'd0, "pop of an empty queue");
    rd_check(CSR_FAULT_HEAD0, 32'd0, "empty head");
    wr(CSR_ERR_STATUS, 32'hF, 0);
    wr(CSR_IRQ_STATUS, 32'h3, 0);
    rd_check(CSR_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");
  endtask

  // Random host writes against random queue progress at several ring sizes
  task automatic test_index_random(input int log2_size);
    int unsigned size;
    int unsigned cmd_prod;
    int unsigned cmd_cons;
    int unsigned cpl_prod;
    int unsigned cpl_cons;
    int unsigned value;
    int unsigned illegal;
    int unsigned queued;
    int unsigned dropped;
    logic [31:0] data;
    $display("[%0d] ring index rules, random, %0d entries", cycle, 1 << log2_size);
    size = 1 << log2_size;
    wr(CSR_CTRL, 32'h1, 0);
    wr(CSR_CMD_LOG2_SIZE, 32'(log2_size), 0);
    wr(CSR_CPL_LOG2_SIZE, 32'(log2_size), 0);
    wr(CSR_CTRL, 32'h7, 0);
    axil_read(CSR_COUNTER_BASE + 12'd4 * 12'(EV_INDEX_ILLEGAL), data);
    illegal = data;
    queued  = 0;
    dropped = 0;
    wr(CSR_FAULT_OVERFLOW, 32'h0, 0);
    cmd_prod = 0;
    cmd_cons = 0;
    cpl_prod = 0;
    cpl_cons = 0;
    for (int n = 0; n < RANDOM_INDEX_STEPS; n++) begin
      unique case ($urandom_range(
          0, 5
      ))
        0, 1: begin
          value = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 2 * size + 4) :
              (cmd_prod + $urandom_range(0, size / 2)) % (2 * size);
          if (prod_ok(value, cmd_prod, cmd_cons, size)) begin
            wr(CSR_CMD_PROD, value, 0);
            cmd_prod = value;
          end else begin
            wr(CSR_CMD_PROD, value, 1);
            illegal++;
            if (queued < FAULT_DEPTH) queued++;
            else dropped++;
          end
        end
        2: begin
          if (cmd_cons != cmd_prod) begin
            pulse_cmd_cons();
            cmd_cons = (cmd_cons + 1) % (2 * size);
          end
          if (((cpl_prod + 2 * size - cpl_cons) % (2 * size)) < size) begin
            pulse_cpl_prod();
            cpl_prod = (cpl_prod + 1) % (2 * size);
          end
        end
        3, 4: begin
          value = ($urandom_range(0, 3) == 0) ?
              $urandom_range(0, 2 * size + 4) : (cpl_cons + $urandom_range(0, size)) % (2 * size);
          if (cons_ok(value, cpl_cons, cpl_prod, size)) begin
            wr(CSR_CPL_CONS, value, 0);
            cpl_cons = value;
          end else begin
            wr(CSR_CPL_CONS, value, 1);
            illegal++;
            if (queued < FAULT_DEPTH) queued++;
            else dropped++;
          end
        end
        default: begin
          rd_check(CSR_CMD_PROD, cmd_prod, "CMD_PROD");
          rd_check(CSR_CMD_CONS, cmd_cons, "CMD_CONS");
          rd_check(CSR_CPL_PROD, cpl_prod, "CPL_PROD");
          rd_check(CSR_CPL_CONS, cpl_cons, "CPL_CONS");
        end
      endcase
      if ((n % 64) == 63) begin
        rd_check(CSR_FAULT_COUNT, queued, "index faults queued");
        repeat (queued) wr(CSR_FAULT_POP, 32'h0, 0);
        queued = 0;
      end
    end
    rd_check(CSR_COUNTER_BASE + 12'd4 * 12'(EV_INDEX_ILLEGAL), illegal, "INDEX_ILLEGAL total");
    rd_check(CSR_FAULT_OVERFLOW, dropped, "index faults dropped on a full queue");
    rd_check(CSR_FAULT_COUNT, queued, "index faults queued at the end");
    repeat (queued) wr(CSR_FAULT_POP, 32'h0, 0);
    wr(CSR_FAULT_OVERFLOW, 32'h0, 0);
    wr(CSR_COUNTER_BASE + 12'd4 * 12'(EV_INDEX_ILLEGAL), 32'h0, 0);
    wr(CSR_ERR_STATUS, 32'hF, 0);
    wr(CSR_IRQ_STATUS, 32'h3, 0);
  endtask

  // Region enable and disable interlocks
  task automatic test_regions();
    $display("[%0d] region interlocks", cycle);
    wr(region_addr(0, CSR_REGION_BASE), 32'd0, 0);
    wr(region_addr(0, CSR_REGION_SIZE), 32'd100, 0);
    wr(region_addr(0, CSR_REGION_CFG), region_cfg(1, 0, 32), 0);
    check(region.cfg[0].enable && region.cfg[0].key_width == 8'd32, "region 0 enabled");
    wr(region_addr(0, CSR_REGION_BASE), 32'd10, 1);
    wr(region_addr(0, CSR_REGION_SIZE), 32'd10, 1);
    wr(region_addr(0, CSR_REGION_CFG), region_cfg(1, 1, 32), 1);
    wr(region_addr(0, CSR_REGION_CFG), region_cfg(1, 0, 33), 1);
    wr(region_addr(0, CSR_REGION_CFG), region_cfg(0, 0, 24), 1);
    wr(region_addr(0, CSR_REGION_CFG), region_cfg(1, 0, 32), 0);
    rd_check(region_addr(0, CSR_REGION_BASE), 32'd0, "base kept while enabled");
    rd_check(region_addr(0, CSR_REGION_CFG), region_cfg(1, 0, 32), "cfg kept while enabled");
    wr(region_addr(0, CSR_REGION_DEFAULT_ACTION), 32'hA0A0_0000, 0);
    wr(region_addr(0, CSR_REGION_FAIL_ACTION), 32'hF0F0_0000, 0);
    check(
        region.cfg[0].default_action == 32'hA0A0_0000 && region.cfg[0].fail_action == 32'hF0F0_0000,
        "actions written while enabled");

    // Overlap and range rules
    wr(region_addr(1, CSR_REGION_BASE), 32'd50, 0);
    wr(region_addr(1, CSR_REGION_SIZE), 32'd10, 0);
    wr(region_addr(1, CSR_REGION_CFG), region_cfg(1, 1, 140), 1);
    wr(region_addr(1, CSR_REGION_BASE), 32'd99, 0);
    wr(region_addr(1, CSR_REGION_CFG), region_cfg(1, 1, 140), 1);
    wr(region_addr(1, CSR_REGION_BASE), 32'd100, 0);
    wr(region_addr(1, CSR_REGION_CFG), region_cfg(1, 1, 140), 0);
    wr(region_addr(2, CSR_REGION_BASE), 32'd4000, 0);
    wr(region_addr(2, CSR_REGION_CFG), region_cfg(1, 0, 32), 1);
    wr(region_addr(2, CSR_REGION_SIZE), 32'd97, 0);
    wr(region_addr(2, CSR_REGION_CFG), region_cfg(1, 0, 32), 1);
    wr(region_addr(2, CSR_REGION_SIZE), 32'd96, 0);
    wr(region_addr(2, CSR_REGION_CFG), region_cfg(1, 0, 0), 1);
    wr(region_addr(2, CSR_REGION_CFG), region_cfg(1, 1, 141), 1);
    wr(region_addr(2, CSR_REGION_CFG), region_cfg(1, 0, 129), 1);
    wr(region_addr(2, CSR_REGION_CFG), region_cfg(1, 0, 128), 0);
    wr(region_addr(3, CSR_REGION_BASE), 32'd4095, 0);
    wr(region_addr(3, CSR_REGION_SIZE), 32'd1, 0);
    wr(region_addr(3, CSR_REGION_CFG), region_cfg(1, 1, 8), 1);
    wr(region_addr(3, CSR_REGION_BASE), 32'd3999, 0);
    wr(region_addr(3, CSR_REGION_CFG), region_cfg(1, 1, 8), 0);
    rd_check(region_addr(3, CSR_REGION_CFG), region_cfg(1, 1, 8), "region 3 cfg");

    // Disable only when empty and not executing
    usage.used_count[1] = USED_W'(3);
    wr(region_addr(1, CSR_REGION_CFG), region_cfg(0, 1, 140), 1);
    rd_check(region_addr(1, CSR_REGION_STATUS), 32'(3) << 16, "USED field");
    usage.used_count[1] = '0;
    exec.busy = 1'b1;
    exec.region = 3'd1;
    wr(region_addr(1, CSR_REGION_CFG), region_cfg(0, 1, 140), 1);
    wr(region_addr(2, CSR_REGION_CFG), region_cfg(0, 0, 128), 0);
    exec.busy = 1'b0;
    wr(region_addr(1, CSR_REGION_CFG), region_cfg(0, 1, 140), 0);
    check(!region.cfg[1].enable && region.cfg[0].enable && region.cfg[3].enable,
          "only region 1 disabled");
    wr(region_addr(1, CSR_REGION_BASE), 32'd60, 0);
    wr(region_addr(1, CSR_REGION_CFG), region_cfg(1, 1, 140), 1);
    wr(region_addr(0, CSR_REGION_CFG), region_cfg(0, 0, 32), 0);
    wr(region_addr(1, CSR_REGION_CFG), region_cfg(1, 1, 140), 0);

    // Status flags
    src_degrade[2] = 8'h04;
    src_fail_close[5] = 8'h04;
    override.flush = 8'h08;
    step(1);
    src_degrade[2] = '0;
    src_fail_close[5] = '0;
    rd_check(region_addr(2, CSR_REGION_STATUS), 32'hB, "degraded, fail-closed and batch error");
    rd_check(region_addr(3, CSR_REGION_STATUS), 32'h4, "flush active");
    check(region.degraded == 8'h04 && region.fail_closed == 8'h04, "flags to units");
    src_recover[5] = 8'h04;
    src_degrade[0] = 8'h04;
    step(1);
    src_recover[5] = '0;
    src_degrade[0] = '0;
    rd_check(region_addr(2, CSR_REGION_STATUS), 32'h9, "set wins over recover");
    src_recover[6] = 8'h04;
    step(1);
    src_recover[6] = '0;
    override.flush = '0;
    rd_check(region_addr(2, CSR_REGION_STATUS), 32'h8, "recovered, batch error kept");
  endtask

  // Disable every region and put it in a known state for the reference
  task automatic regions_to_rest();
    logic [31:0] data;
    usage.used_count = '0;
    usage.stray_lost = 1'b0;
    exec.busy = 1'b0;
    exec.swap = 1'b0;
    exec.repair = 1'b0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      axil_read(region_addr(r, CSR_REGION_CFG), data);
      wr(region_addr(r, CSR_REGION_CFG), data & ~32'h1, 0);
      wr(region_addr(r, CSR_REGION_CFG), 32'h0, 0);
      wr(region_addr(r, CSR_REGION_BASE), 32'h0, 0);
      wr(region_addr(r, CSR_REGION_SIZE), 32'h0, 0);
      region_model[r] = '{0, 0, 0, 0, 0, 0};
    end
  endtask

  // One REGION_CFG write scored by the reference
  task automatic cfg_write(input int r, input logic [31:0] data, input string what);
    bit expect_error;
    bit disable_blocked;
    atc_region_cfg_t held;
    disable_blocked = (exec.busy && exec.region == REGION_W'(r)) || exec.swap;
    expect_error = model_cfg_write(r, data, int'(usage.used_count[r]), disable_blocked, exec.repair,
                                   model_startup());
    wr(region_addr(r, CSR_REGION_CFG), data, expect_error);
    held = unit_cfg(r);
    check_eq(region_cfg(held.enable, held.acl, int'(held.key_width), held.wide), model_cfg_value(r),
             {what, ": region cfg to units"});
  endtask

  task automatic range_write(input int r, input bit size_register, input int value,
                             input string what);
    bit expect_error;
    atc_region_cfg_t held;
    expect_error = region_model[r].enable;
    wr(region_addr(r, size_register ? CSR_REGION_SIZE : CSR_REGION_BASE), 32'(value), expect_error);
    if (!expect_error) begin
      if (size_register) region_model[r].size = value % 8192;
      else region_model[r].base = value % 4096;
    end
    held = unit_cfg(r);
    check(int'(held.base) == region_model[r].base && int'(held.size) == region_model[r].size, {
          what, ": range to units"});
  endtask

  task automatic set_range(input int r, input int base, input int size);
    range_write(r, 1'b0, base, "set base");
    range_write(r, 1'b1, size, "set size");
  endtask

  // Put the bus on one build and bring its regions to rest for the reference
  task automatic select_build(input int build);
    target = build;
    slot_count = (build == BUILD_REDUCED) ? REDUCED_SLOTS : FULL_SLOTS;
    regions_to_rest();
  endtask

  // One enable at the end of the slot range, refused or taken as the register table says for the
  // build's slot count, then undone
  task automatic enable_at_end(input int base, input int size, input bit wide,
                               input bit refused_reduced, input bit refused_full,
                               input string what);
    logic [31:0] value;
    bit refused;
    string name;
    value = wide ? region_cfg(1, 1, 280, 1) : region_cfg(1, 1, 140);
    refused = (slot_count == REDUCED_SLOTS) ? refused_reduced : refused_full;
    name = $sformatf("%s at %0d slots", what, slot_count);
    set_range(0, base, size);
    check(model_cfg_write(0, value, 0, 1'b0, 1'b0, model_startup()) == refused, {
          name, ": reference agrees"});
    wr(region_addr(0, CSR_REGION_CFG), value, refused);
    check(unit_cfg(0).enable == !refused, {name, ": enable to units"});
    rd_check(region_addr(0, CSR_REGION_CFG), model_cfg_value(0), {name, ": REGION_CFG"});
    if (!refused) cfg_write(0, value & ~32'h1, {name, ": disable"});
  endtask

  // Region ends against the slot count of the build on the bus
  task automatic test_slot_limit();
    $display("[%0d] region ends at %0d slots", cycle, slot_count);
    regions_to_rest();
    enable_at_end(2040, 16, 0, 1, 0, "base 2040, size 16");
    enable_at_end(2032, 16, 0, 0, 0, "ending at slot 2048");
    enable_at_end(2033, 16, 0, 1, 0, "ending at slot 2049");
    enable_at_end(2047, 1, 0, 0, 0, "slot 2047 alone");
    enable_at_end(2048, 1, 0, 1, 0, "slot 2048 alone");
    enable_at_end(0, 2048, 0, 0, 0, "2048 slots from 0");
    enable_at_end(0, 2049, 0, 1, 0, "2049 slots from 0");
    enable_at_end(2046, 2, 1, 0, 0, "wide pair ending at 2048");
    enable_at_end(2046, 4, 1, 1, 0, "wide pairs ending at 2050");
    enable_at_end(4080, 16, 0, 1, 0, "ending at slot 4096");
    enable_at_end(4081, 16, 0, 1, 1, "ending at slot 4097");
    enable_at_end(4095, 1, 0, 1, 0, "slot 4095 alone");
    enable_at_end(0, 4096, 0, 1, 0, "4096 slots from 0");
    enable_at_end(0, 4097, 0, 1, 1, "4097 slots from 0");
    enable_at_end(4094, 2, 1, 1, 0, "wide pair ending at 4096");
    enable_at_end(4094, 4, 1, 1, 1, "wide pairs ending at 4098");
    enable_at_end(4095, 8191, 0, 1, 1, "largest base and size");
    regions_to_rest();
  endtask

  // Wide regions: every refusal of an enable, the lock while enabled and the 9-bit key width
  task automatic test_wide_regions();
    logic [31:0] data;
    $display("[%0d] wide region interlocks", cycle);
    regions_to_rest();

    // Refusals of an enable, each leaving the region disabled and unchanged
    set_range(0, 100, 64);
    cfg_write(0, region_cfg(1, 0, 64, 1), "WIDE without ACL");
    check(!region.cfg[0].enable && !region.cfg[0].wide, "refused enable changes nothing");
    cfg_write(0, region_cfg(1, 1, 0, 1), "wide key width 0");
    cfg_write(0, region_cfg(1, 1, 281, 1), "wide key width 281");
    cfg_write(0, region_cfg(1, 1, 511, 1), "wide key width 511");
    cfg_write(0, region_cfg(1, 1, 141, 0), "narrow ACL key width 141");
    cfg_write(0, region_cfg(1, 1, 280, 0), "narrow ACL key width 280");
    cfg_write(0, region_cfg(1, 0, 129, 0), "route key width 129");
    cfg_write(0, region_cfg(1, 0, 280, 1), "route with WIDE and width 280");
    set_range(0, 101, 64);
    cfg_write(0, region_cfg(1, 1, 280, 1), "wide region at an odd base");
    cfg_write(0, region_cfg(1, 1, 140, 0), "narrow ACL region at an odd base");
    cfg_write(0, region_cfg(0, 1, 140, 0), "disable of a disabled region");
    set_range(0, 100, 63);
    cfg_write(0, region_cfg(1, 1, 200, 1), "wide region of odd size");
    set_range(0, 4094, 2);
    cfg_write(0, region_cfg(1, 1, 280, 1), "wide region at the device top");
    rd_check(region_addr(0, CSR_REGION_CFG), 32'h0001_1807, "REGION_CFG with a 9-bit key width");
    check(region.cfg[0].wide && region.cfg[0].key_width == 9'd280, "wide bit and width to units");

    // Release 1.0 refusals hold for wide regions too
    set_range(1, 4094, 2);
    cfg_write(1, region_cfg(1, 1, 280, 1), "wide region over an enabled one");
    set_range(1, 4094, 4);
    cfg_write(1, region_cfg(1, 1, 280, 1), "wide region past the device end");
    set_range(1, 0, 0);
    cfg_write(1, region_cfg(1, 1, 280, 1), "wide region of size 0");
    set_range(1, 0, 4094);
    cfg_write(1, region_cfg(1, 1, 1, 1), "wide region below an enabled one");
    set_range(2, 200, 16);
    cfg_write(2, region_cfg(1, 1, 140, 0), "narrow ACL width 140 overlapping");
    set_range(2, 4200, 16);
    check(region.cfg[2].base == 12'(4200 % 4096), "base register keeps 12 bits");

    // Changes while enabled
    cfg_write(0, region_cfg(1, 1, 280, 0), "clear WIDE while enabled");
    cfg_write(0, region_cfg(0, 1, 280, 0), "disable and clear WIDE");
    cfg_write(0, region_cfg(1, 1, 279, 1), "new key width while enabled");
    cfg_write(0, region_cfg(1, 0, 280, 1), "clear ACL while enabled");
    cfg_write(0, region_cfg(1, 1, 280, 1), "same value while enabled");
    cfg_write(0, 32'hFFFE_1807, "reserved bits ignored while enabled");
    range_write(0, 1'b0, 4094, "base rewritten while enabled");
    range_write(0, 1'b1, 2, "size rewritten while enabled");

    // Disable waits for USED, counted in slots, and for the execute stage
    usage.used_count[0] = USED_W'(2);
    cfg_write(0, region_cfg(0, 1, 280, 1), "disable with one wide rule");
    rd_check(region_addr(0, CSR_REGION_STATUS), 32'(2) << 16, "USED counts both slots");
    usage.used_count[0] = '0;
    exec.busy = 1'b1;
    exec.region = 3'd0;
    cfg_write(0, region_cfg(0, 1, 280, 1), "disable while executing for the region");
    exec.busy = 1'b0;
    cfg_write(0, region_cfg(0, 1, 280, 1), "disable of an empty wide region");

    // WIDE without ACL may be stored while disabled, but not enabled
    cfg_write(0, region_cfg(0, 0, 8, 1), "WIDE without ACL, disabled");
    rd_check(region_addr(0, CSR_REGION_CFG), region_cfg(0, 0, 8, 1), "stored while disabled");
    cfg_write(0, region_cfg(1, 0, 8, 1), "enable WIDE without ACL");
    cfg_write(0, region_cfg(1, 0, 8, 0), "enable the route region");
    cfg_write(0, region_cfg(0, 0, 8, 0), "disable the route region");
    axil_read(region_addr(0, CSR_REGION_CFG), data);
    check_eq(data, model_cfg_value(0), "REGION_CFG readback");
  endtask

  // Random region writes against the reference, with random occupancy and execute region
  task automatic test_regions_random(input int count);
    int widths[] = '{0, 1, 8, 32, 127, 128, 129, 139, 140, 141, 200, 279, 280, 281, 300, 511};
    int bases[] = '{0, 1, 2, 63, 64, 100, 101, 2046, 2047, 4000, 4094, 4095};
    int sizes[] = '{0, 1, 2, 3, 4, 16, 17, 64, 96, 2048, 4095, 4096, 4097};
    int r;
    logic [31:0] data;
    logic [31:0] value;
    $display("[%0d] region writes, random, %0d", cycle, count);
    regions_to_rest();
    for (int n = 0; n < count; n++) begin
      r = $urandom_range(0, REGION_COUNT - 1);
      usage.used_count[r] = ($urandom_range(0, 3) == 0) ? USED_W'($urandom_range(1, 4)) : '0;
      exec.busy = ($urandom_range(0, 4) == 0);
      exec.region = REGION_W'($urandom_range(0, REGION_COUNT - 1));
      exec.swap = ($urandom_range(0, 5) == 0);
      exec.repair = ($urandom_range(0, 5) == 0);
      usage.stray_lost = ($urandom_range(0, 7) == 0);
      unique case ($urandom_range(
          0, 5
      ))
        0, 1, 2: begin
          value = region_cfg(
              $urandom_range(
                  0, 1
              ),
              $urandom_range(
                  0, 3
              ) != 0,
              widths[$urandom_range(
                  0, widths.size()-1
              )],
              $urandom_range(
                  0, 1)
          );
          if ($urandom_range(0, 7) == 0) value[31:17] = 15'($urandom());
          cfg_write(r, value, $sformatf("random cfg %0d", n));
        end
        3:
        range_write(r, 1'b0, bases[$urandom_range(0, bases.size()-1)], $sformatf(
                    "random base %0d", n));
        4:
        range_write(r, 1'b1, sizes[$urandom_range(0, sizes.size()-1)], $sformatf(
                    "random size %0d", n));
        default: begin
          axil_read(region_addr(r, CSR_REGION_CFG), data);
          check_eq(data, model_cfg_value(r), $sformatf("random cfg readback %0d", n));
          rd_check(region_addr(r, CSR_REGION_BASE), 32'(region_model[r].base), "base readback");
          rd_check(region_addr(r, CSR_REGION_SIZE), 32'(region_model[r].size), "size readback");
        end
      endcase
    end
    usage.used_count = '0;
    usage.stray_lost = 1'b0;
    exec.busy = 1'b0;
    exec.swap = 1'b0;
    exec.repair = 1'b0;
    regions_to_rest();
  endtask

  // Fault queue arbitration, overflow and pop
  task automatic test_fault_queue();
    atc_fault_t expected[$];
    atc_fault_t rec;
    bit seen[int];
    logic [31:0] head0;
    logic [31:0] head1;
    int found;
    $display("[%0d] fault queue", cycle);
    wr(CSR_IRQ_ENABLE, 32'h2, 0);
    check(!irq_fault, "no fault interrupt yet");
    for (int k = 0; k < SOURCES; k++) begin
      src_rec[k] = make_record(8'(k + 1), 32'(100 + k));
    end
    src_valid = '1;
    for (int n = 0; n < 32; n++) begin
      @(negedge clk);
      check($countones(src_ready) == 1, "one grant per cycle");
      for (int k = 0; k < SOURCES; k++) begin
        if (src_ready[k]) begin
          expected.push_back(src_rec[k]);
        end
      end
      @(posedge clk);
      #1;
      for (int k = 0; k < SOURCES; k++) begin
        if (src_ready[k]) begin
          src_rec[k] = make_record(8'(k + 1), 32'(200 + n * 8 + k));
        end
      end
    end
    src_valid = '0;
    step(1);
    check(irq_fault, "fault interrupt raised");
    rd_check(CSR_FAULT_COUNT, 32'd32, "queue full");
    found = 0;
    foreach (expected[i]) begin
      if (!seen.exists(int'(expected[i].code))) begin
        seen[int'(expected[i].code)] = 1;
        found++;
      end
    end
    check(found == SOURCES, "every source served");

    // Overflow on a full queue plus drop pulses
    send_record(4, make_record(8'h0C, 32'h5555));
    src_drop = 7'b0010101;
    step(1);
    src_drop = '0;
    rd_check(CSR_FAULT_OVERFLOW, 32'd4, "overflow counts full drop and pulses");
    rd_check(CSR_FAULT_COUNT, 32'd32, "queue still full");

    // Pop in order
    for (int n = 0; n < 32; n++) begin
      rec = expected.pop_front();
      axil_read(CSR_FAULT_HEAD0, head0);
      axil_read(CSR_FAULT_HEAD1, head1);
      check_eq(head0, head0_of(rec), $sformatf("head0 of record %0d", n));
      check_eq(head1, rec.detail, $sformatf("head1 of record %0d", n));
      wr(CSR_FAULT_POP, 32'h0, 0);
    end
    rd_check(CSR_FAULT_COUNT, 32'd0, "queue empty");
    wr(CSR_FAULT_OVERFLOW, 32'h1234, 0);
    rd_check(CSR_FAULT_OVERFLOW, 32'd0, "overflow cleared");
    wr(CSR_IRQ_STATUS, 32'h2, 0);
    step(1);
    check(!irq_fault, "fault interrupt cleared");
    wr(CSR_IRQ_ENABLE, 32'h0, 0);
  endtask

  // Event counters from every source
  task automatic test_counters();
    int unsigned expected[EVENT_COUNT];
    logic [31:0] data;
    $display("[%0d] event counters", cycle);
    for (int i = 0; i < EVENT_COUNT; i++) begin
      wr(CSR_COUNTER_BASE + 12'd4 * 12'(i), 32'h0, 0);
      expected[i] = 0;
    end
    for (int n = 0; n < 300; n++) begin
      for (int k = 0; k < SOURCES; k++) begin
        src_events[k] = EVENT_COUNT'($urandom()) & EVENT_COUNT'($urandom());
      end
      for (int i = 0; i < EVENT_COUNT; i++) begin
        for (int k = 0; k < SOURCES; k++) expected[i] += src_events[k][i];
      end
      step(1);
    end
    src_events = '0;
    for (int i = 0; i < EVENT_COUNT; i++) begin
      rd_check(CSR_COUNTER_BASE + 12'd4 * 12'(i), expected[i], $sformatf("counter %0d", i));
    end
    wr(CSR_COUNTER_BASE + 12'd4 * 12'(EV_MOVES), 32'hFFFF, 0);
    rd_check(CSR_COUNTER_BASE + 12'd4 * 12'(EV_MOVES), 32'h0, "counter cleared");
    axil_read(CSR_COUNTER_BASE + 12'd4 * 12'(EV_SEARCHES), data);
    check_eq(data, expected[EV_SEARCHES], "other counter kept");
    rd_check(CSR_COUNTER_BASE + 12'd4 * 12'(EVENT_COUNT), 32'h0, "past the last counter");

    // FRAMING and WIDE_SEARCHES at their own addresses, strobed through the lookup channel
    wr(12'h258, 32'h0, 0);
    wr(12'h25C, 32'h0, 0);
    for (int n = 0; n < 40; n++) begin
      src_events[1] = '0;
      src_events[1][22] = (n % 3) == 0;
      src_events[1][23] = (n % 2) == 0;
      src_events[0][23] = (n % 5) == 0;
      step(1);
    end
    src_events = '0;
    rd_check(12'h258, 32'd14, "FRAMING at 0x258");
    rd_check(12'h25C, 32'd28, "WIDE_SEARCHES at 0x25C");
    rd_check(12'h260, 32'h0, "nothing at 0x260");
    wr(12'h258, 32'h1, 0);
    rd_check(12'h258, 32'h0, "FRAMING cleared");
    rd_check(12'h25C, 32'd28, "WIDE_SEARCHES kept");
  endtask

  // Completion interrupt line
  task automatic test_irq();
    $display("[%0d] interrupt lines", cycle);
    wr(CSR_IRQ_STATUS, 32'h3, 0);
    wr(CSR_IRQ_ENABLE, 32'h1, 0);
    pulse_cpl_prod();
    step(1);
    check(irq_completion && !irq_fault, "completion interrupt");
    wr(CSR_IRQ_ENABLE, 32'h0, 0);
    step(1);
    check(!irq_completion, "completion interrupt masked");
    rd_check(CSR_IRQ_STATUS, 32'h1, "cause kept while masked");
    wr(CSR_IRQ_STATUS, 32'h1, 0);
  endtask

  // Reference table map, batch-error flags and degraded bits
  atc_table_map_t map_model;
  logic [REGION_COUNT-1:0] flag_model;
  logic [REGION_COUNT-1:0] degraded_model;

  function automatic logic [31:0] map_word(input atc_table_map_t map);
    return {8'h00, map};
  endfunction

  // Regions whose table differs between two maps, found from each map's inverse
  function automatic logic [REGION_COUNT-1:0] moved_regions(input atc_table_map_t old_map,
                                                            input atc_table_map_t new_map);
    int old_table[REGION_COUNT];
    int new_table[REGION_COUNT];
    logic [REGION_COUNT-1:0] moved;
    for (int t = 0; t < REGION_COUNT; t++) begin
      old_table[old_map[t]] = t;
      new_table[new_map[t]] = t;
    end
    for (int r = 0; r < REGION_COUNT; r++) begin
      moved[r] = old_table[r] != new_table[r];
    end
    return moved;
  endfunction

  function automatic atc_table_map_t random_map();
    atc_table_map_t map;
    int pick;
    logic [REGION_W-1:0] held;
    map = TABLE_MAP_IDENTITY;
    for (int t = REGION_COUNT - 1; t > 0; t--) begin
      pick = $urandom_range(0, t);
      held = map[t];
      map[t] = map[pick];
      map[pick] = held;
    end
    return map;
  endfunction

  // Exchange the regions of two tables
  function automatic atc_table_map_t exchange(input atc_table_map_t map, input int a, input int b);
    logic [REGION_W-1:0] held;
    held   = map[a];
    map[a] = map[b];
    map[b] = held;
    return map;
  endfunction

  // One cycle on the swap channel and fault channels, scored against the reference
  task automatic swap_cycle(input bit commit, input atc_table_map_t new_map,
                            input logic [REGION_COUNT-1:0] set,
                            input logic [REGION_COUNT-1:0] clear, input int degrade_source,
                            input logic [REGION_COUNT-1:0] degrade,
                            input logic [REGION_COUNT-1:0] recover, input string what);
    logic [REGION_COUNT-1:0] clear_all;
    swap.commit = commit;
    swap.table_map = new_map;
    swap.batch_set = set;
    swap.batch_clear = clear;
    src_degrade[degrade_source] = degrade;
    src_recover[degrade_source] = recover;
    #1;
    check(region.table_map == map_model, {what, ": map held in the commit cycle"});

    // Step the reference
    clear_all = clear | (commit ? moved_regions(map_model, new_map) : '0);
    flag_model = set | degrade | (flag_model & ~clear_all);
    degraded_model = degrade | (degraded_model & ~recover);
    if (commit) map_model = new_map;

    step(1);
    swap.commit = 1'b0;
    swap.table_map = random_map();
    swap.batch_set = '0;
    swap.batch_clear = '0;
    src_degrade[degrade_source] = '0;
    src_recover[degrade_source] = '0;
    check_eq(32'(region.table_map), map_word(map_model), {what, ": map to units"});
    check_eq(32'(region.batch_error), 32'(flag_model), {what, ": flags to units"});
    check_eq(32'(region.degraded), 32'(degraded_model), {what, ": degraded to units"});
  endtask

  task automatic commit_map(input atc_table_map_t new_map, input string what);
    swap_cycle(1'b1, new_map, '0, '0, 0, '0, '0, what);
  endtask

  task automatic flag_event(input logic [REGION_COUNT-1:0] set,
                            input logic [REGION_COUNT-1:0] clear, input string what);
    swap_cycle(1'b0, random_map(), set, clear, 0, '0, '0, what);
  endtask

  task automatic degrade_event(input int source, input logic [REGION_COUNT-1:0] degrade,
                               input string what);
    swap_cycle(1'b0, random_map(), '0, '0, source, degrade, '0, what);
  endtask

  // Read TABLE_MAP and every REGION_STATUS against the reference
  task automatic check_registers(input string what);
    rd_check(CSR_TABLE_MAP, map_word(map_model), {what, ": TABLE_MAP"});
    for (int r = 0; r < REGION_COUNT; r++) begin
      rd_check(region_addr(r, CSR_REGION_STATUS),
               (32'(flag_model[r]) << REGION_STATUS_BATCH_ERROR) |
                   (32'(degraded_model[r]) << REGION_STATUS_DEGRADED),
               $sformatf("%s: REGION_STATUS %0d", what, r));
    end
  endtask

  // Read TABLE_MAP with its address taken in the commit cycle or in the cycle after it
  task automatic read_across_commit(input bit commit_after_address, input string what);
    atc_table_map_t new_map;
    logic [31:0] data;
    new_map = random_map();
    while (new_map == map_model) new_map = random_map();
    check(s_axil_arready, {what, ": address channel free"});
    s_axil_araddr  = CSR_TABLE_MAP;
    s_axil_arvalid = 1'b1;
    if (!commit_after_address) begin
      swap.commit = 1'b1;
      swap.table_map = new_map;
    end
    step(1);
    s_axil_arvalid = 1'b0;
    swap.commit = commit_after_address;
    swap.table_map = new_map;
    step(1);
    swap.commit   = 1'b0;
    s_axil_rready = 1'b1;
    do @(negedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    @(posedge clk);
    #1;
    s_axil_rready = 1'b0;
    check_eq(data, commit_after_address ? map_word(map_model) : map_word(new_map), what);
    map_model = new_map;
    check_eq(32'(region.table_map), map_word(map_model), {what, ": map after the commit"});
  endtask

  // Table map: reset value, read-only register, commits and nothing else
  task automatic test_table_map();
    atc_table_map_t new_map;
    $display("[%0d] table map", cycle);
    map_model = region.table_map;
    flag_model = region.batch_error;
    degraded_model = region.degraded;
    check_eq(32'(region.table_map), 32'h00FA_C688, "identity map to units");
    wr(CSR_TABLE_MAP, 32'hFFFF_FFFF, 0);
    wr(CSR_TABLE_MAP, 32'h0005_3977, 0);
    rd_check(CSR_TABLE_MAP, 32'h00FA_C688, "TABLE_MAP ignores writes");

    // A new map on the channel without commit changes nothing
    for (int n = 0; n < 20; n++) begin
      swap_cycle(1'b0, random_map(), '0, '0, 0, '0, '0, "map offered without commit");
    end

    // Single commits, each checked at the register
    commit_map(exchange(TABLE_MAP_IDENTITY, 0, 6), "tables 0 and 6 exchanged");
    rd_check(CSR_TABLE_MAP, map_word(map_model), "TABLE_MAP after one exchange");
    commit_map(map_model, "commit of the same map");
    commit_map(exchange(map_model, 2, 7), "tables 2 and 7 exchanged");
    commit_map(exchange(exchange(map_model, 1, 3), 4, 5), "two pairs in one commit");
    rd_check(CSR_TABLE_MAP, map_word(map_model), "TABLE_MAP after two pairs");
    wr(CSR_TABLE_MAP, 32'h00FA_C688, 0);
    rd_check(CSR_TABLE_MAP, map_word(map_model), "write does not restore the identity");

    // Back-to-back commits and a commit every few cycles
    for (int n = 0; n < 300; n++) begin
      new_map = random_map();
      if ($urandom_range(0, 2) == 0) begin
        swap_cycle(1'b0, new_map, '0, '0, 0, '0, '0, "idle between commits");
      end
      commit_map(new_map, $sformatf("random commit %0d", n));
      if ((n % 25) == 0) begin
        rd_check(CSR_TABLE_MAP, map_word(map_model), $sformatf("TABLE_MAP after commit %0d", n));
      end
    end

    // A read returns the map of the cycle after its address is taken
    read_across_commit(1'b0, "TABLE_MAP read with the address taken in the commit cycle");
    read_across_commit(1'b1, "TABLE_MAP read with the commit in the next cycle");
    check_registers("table map end");
  endtask

  // Batch-error flags: every event alone, collisions, all-region events and random traffic
  task automatic test_batch_flags();
    logic [REGION_COUNT-1:0] set;
    logic [REGION_COUNT-1:0] clear;
    logic [REGION_COUNT-1:0] degrade;
    logic [REGION_COUNT-1:0] recover;
    atc_table_map_t new_map;
    int source;
    $display("[%0d] batch-error flags", cycle);
    map_model = region.table_map;
    flag_model = region.batch_error;
    degraded_model = region.degraded;
    swap_cycle(1'b0, map_model, '0, '1, 0, '0, '1, "clear every flag and degrade");
    check_registers("flags clear");

    // Set and clear from the update engine, one region at a time
    for (int r = 0; r < REGION_COUNT; r++) begin
      flag_event(8'(1) << r, '0, $sformatf("batch set %0d", r));
      check_registers($sformatf("after batch set %0d", r));
    end
    for (int r = 0; r < REGION_COUNT; r++) begin
      flag_event('0, 8'(1) << r, $sformatf("batch clear %0d", r));
    end
    check_registers("after every batch clear");
    flag_event('1, '0, "fetch error sets every flag");
    check_registers("after a fetch error");
    flag_event('0, '1, "clear of every flag");

    // Degrade of one region from each fault channel, and of every region at once
    for (int k = 0; k < SOURCES; k++) begin
      degrade_event(k, 8'(1) << ((k + 3) % REGION_COUNT), $sformatf("degrade from source %0d", k));
    end
    check_registers("after the degrades");
    swap_cycle(1'b0, map_model, '0, '0, 2, '0, '1, "recover keeps the flags");
    check_registers("after recovery");
    flag_event('0, '1, "clear after recovery");
    degrade_event(0, '1, "degrade of every region");
    check_registers("after degrading every region");
    swap_cycle(1'b0, map_model, '0, '1, 7, '0, '1, "clear and recover every region");

    // A commit clears the regions that it moves and keeps the rest
    flag_event('1, '0, "set every flag before commits");
    commit_map(map_model, "commit of an equal map");
    commit_map(exchange(map_model, 0, 6), "commit moving two regions");
    check_registers("after a commit moving two regions");
    flag_event('1, '0, "set every flag again");
    commit_map(exchange(exchange(exchange(map_model, 1, 2), 2, 3), 3, 4),
               "commit rotating four tables");
    check_registers("after a rotation");

    // Set wins over a clear of the same region in the same cycle
    flag_event(8'h01, 8'h01, "set and clear of region 0");
    swap_cycle(1'b0, map_model, '0, 8'h02, 4, 8'h02, '0, "degrade and clear of region 1");
    flag_event('0, '1, "clear before the commit collisions");
    new_map = exchange(map_model, 1, 5);
    swap_cycle(1'b1, new_map, 8'(1) << map_model[1], '0, 0, '0, '0, "set of a moved region");
    new_map = exchange(map_model, 2, 6);
    swap_cycle(1'b1, new_map, '0, '0, 3, 8'(1) << map_model[6], '0, "degrade of a moved region");
    new_map = exchange(map_model, 0, 7);
    swap_cycle(1'b1, new_map, 8'(1) << map_model[3], 8'(1) << map_model[4], 0, '0, '0,
               "set and clear of unmoved regions with a commit");
    flag_event(8'hA5, 8'h5A, "set and clear of different regions");
    check_registers("after the collisions");

    // Random events on every cycle
    for (int n = 0; n < 4000; n++) begin
      set = ($urandom_range(0, 3) == 0) ? REGION_COUNT'($urandom() & $urandom()) : '0;
      clear = ($urandom_range(0, 2) == 0) ? REGION_COUNT'($urandom()) : '0;
      degrade = ($urandom_range(0, 7) == 0) ? REGION_COUNT'($urandom() & $urandom()) : '0;
      if ($urandom_range(0, 60) == 0) degrade = '1;
      if ($urandom_range(0, 60) == 0) set = '1;
      recover = ($urandom_range(0, 5) == 0) ? REGION_COUNT'($urandom()) : '0;
      source = $urandom_range(0, SOURCES - 1);
      new_map = ($urandom_range(0, 1) == 0) ?
          exchange(map_model, $urandom_range(0, 7), $urandom_range(0, 7)) : random_map();
      swap_cycle($urandom_range(0, 3) == 0, new_map, set, clear, source, degrade, recover,
                 $sformatf("random flag step %0d", n));
      if ((n % 500) == 499) check_registers($sformatf("random flag step %0d", n));
    end
    swap_cycle(1'b0, map_model, '0, '1, 0, '0, '1, "clear after the random steps");
  endtask

  // Disable refused while a SWAP holds the execute stage
  task automatic test_swap_disable();
    $display("[%0d] disable while a SWAP executes", cycle);
    regions_to_rest();
    set_range(0, 0, 64);
    set_range(1, 64, 64);
    set_range(2, 128, 64);
    cfg_write(0, region_cfg(1, 0, 32), "enable region 0");
    cfg_write(1, region_cfg(1, 1, 140), "enable region 1");
    exec.swap = 1'b1;
    cfg_write(0, region_cfg(0, 0, 32), "disable region 0 during a SWAP");
    cfg_write(1, region_cfg(0, 1, 140), "disable region 1 during a SWAP");
    cfg_write(2, region_cfg(1, 1, 280, 1), "enable region 2 during a SWAP");
    cfg_write(1, region_cfg(1, 1, 140), "same value during a SWAP");
    cfg_write(2, region_cfg(0, 1, 280, 1), "disable region 2 during a SWAP");
    wr(region_addr(0, CSR_REGION_DEFAULT_ACTION), 32'h0000_1234, 0);
    check(region.cfg[0].enable && region.cfg[1].enable && region.cfg[2].enable,
          "every region still enabled");
    exec.busy   = 1'b1;
    exec.region = 3'd5;
    cfg_write(1, region_cfg(0, 1, 140), "disable during a SWAP with the stage busy elsewhere");
    exec.busy = 1'b0;
    exec.swap = 1'b0;
    cfg_write(0, region_cfg(0, 0, 32), "disable region 0 after the SWAP");
    cfg_write(1, region_cfg(0, 1, 140), "disable region 1 after the SWAP");
    cfg_write(2, region_cfg(0, 1, 280, 1), "disable region 2 after the SWAP");
    regions_to_rest();
  endtask

  // One REGION_CFG write with its response and resulting enable given by the register rules,
  // checked against the reference too
  task automatic repair_write(input int r, input logic [31:0] value, input bit refused,
                              input bit enabled, input string what);
    bit expect_error;
    expect_error =
        model_cfg_write(r, value, int'(usage.used_count[r]), 1'b0, exec.repair, model_startup());
    check(expect_error == refused, {what, ": reference agrees"});
    wr(region_addr(r, CSR_REGION_CFG), value, refused);
    check(unit_cfg(r).enable == enabled, {what, ": enable to units"});
    rd_check(region_addr(r, CSR_REGION_CFG), model_cfg_value(r), {what, ": REGION_CFG"});
  endtask

  // Enable and disable refused while a scrub repair runs, other writes taken
  task automatic test_repair_enable();
    $display("[%0d] enable and disable during a scrub repair, %0d slots", cycle, slot_count);
    regions_to_rest();
    set_range(0, 0, 64);
    set_range(1, 64, 64);
    set_range(2, 128, 64);
    repair_write(0, region_cfg(1, 0, 32), 0, 1, "enable region 0");
    repair_write(1, region_cfg(1, 1, 140), 0, 1, "enable region 1");

    // Refuse both directions while the repair is in progress
    exec.repair = 1'b1;
    repair_write(0, region_cfg(0, 0, 32), 1, 1, "disable region 0 during a repair");
    repair_write(2, region_cfg(1, 1, 280, 1), 1, 0, "enable region 2 during a repair");
    repair_write(1, region_cfg(0, 1, 140), 1, 1, "disable region 1 during a repair");

    // Take writes that keep ENABLE as it is
    repair_write(1, region_cfg(1, 1, 140), 0, 1, "same value during a repair");
    repair_write(2, region_cfg(0, 1, 280, 1), 0, 0,
                 "new shape of a disabled region during a repair");
    repair_write(0, region_cfg(1, 1, 32), 1, 1, "new shape of an enabled region during a repair");
    wr(region_addr(0, CSR_REGION_DEFAULT_ACTION), 32'h0000_5678, 0);
    check(unit_cfg(0).default_action == 32'h0000_5678, "action written during a repair");
    range_write(2, 1'b1, 32, "size of a disabled region during a repair");
    range_write(0, 1'b0, 8, "base of an enabled region during a repair");
    check(unit_cfg(0).enable && unit_cfg(1).enable && !unit_cfg(2).enable,
          "enables held through the repair");

    // Take both once the repair has ended
    exec.repair = 1'b0;
    repair_write(0, region_cfg(0, 0, 32), 0, 0, "disable region 0 after the repair");
    repair_write(2, region_cfg(1, 1, 280, 1), 0, 1, "enable region 2 after the repair");
    repair_write(1, region_cfg(0, 1, 140), 0, 0, "disable region 1 after the repair");
    repair_write(2, region_cfg(0, 1, 280, 1), 0, 0, "disable region 2 after the repair");
    regions_to_rest();
  endtask

  // Enables refused while a kept slot is lost to the full stray list, other writes taken
  task automatic test_stray_lost(input bit with_reset);
    $display("[%0d] enables with a lost stray slot, %0d slots", cycle, slot_count);
    regions_to_rest();
    set_range(0, 0, 64);
    set_range(1, 64, 64);
    set_range(2, 128, 64);
    repair_write(0, region_cfg(1, 0, 32), 0, 1, "enable region 0");

    // Refuse every enable, whatever the region's shape, and change nothing
    usage.stray_lost = 1'b1;
    repair_write(1, region_cfg(1, 1, 140), 1, 0, "enable region 1 with a lost stray slot");
    repair_write(2, region_cfg(1, 1, 280, 1), 1, 0, "enable wide region 2 with a lost stray slot");
    for (int r = 1; r <= 2; r++) begin
      check_eq(region_cfg(
               unit_cfg(r).enable, unit_cfg(r).acl, int'(unit_cfg(r).key_width), unit_cfg(r).wide),
               model_cfg_value(r), $sformatf("refused enable of region %0d changes no field", r));
    end

    // Take writes that enable nothing
    repair_write(0, region_cfg(1, 0, 32), 0, 1, "same value with a lost stray slot");
    repair_write(1, region_cfg(0, 1, 100), 0, 0, "new shape of a disabled region");
    range_write(2, 1'b1, 32, "size of a disabled region with a lost stray slot");
    wr(region_addr(1, CSR_REGION_DEFAULT_ACTION), 32'h0000_9ABC, 0);
    check(unit_cfg(1).default_action == 32'h0000_9ABC, "action written with a lost stray slot");
    repair_write(0, region_cfg(0, 0, 32), 0, 0, "disable region 0 with a lost stray slot");
    repair_write(0, region_cfg(1, 0, 32), 1, 0, "enable region 0 again with a lost stray slot");
    check(!unit_cfg(0).enable && !unit_cfg(1).enable && !unit_cfg(2).enable,
          "no region enabled with a lost stray slot");

    // Clear the flag by a reset, or by the input here, then enable in the first cycle after
    if (with_reset) begin
      rst_n = 1'b0;
      step(2);
      usage.stray_lost = 1'b0;
      rst_n = 1'b1;
      for (int r = 0; r < REGION_COUNT; r++) region_model[r] = '{0, 0, 0, 0, 0, 0};
      map_model = TABLE_MAP_IDENTITY;
      flag_model = '0;
      degraded_model = '0;
      set_range(1, 64, 64);
    end else begin
      usage.stray_lost = 1'b0;
    end
    repair_write(1, region_cfg(1, 1, 140), 0, 1, "enable region 1 once the flag is clear");
    regions_to_rest();
  endtask

  // Write with address and data together and take the response at once, so that a write can
  // follow in the first cycle the bus allows. The write takes effect in the cycle after its
  // handshake, which the response right after it confirms. Raise INIT_DONE in that cycle (rise 0),
  // in the cycle after it (rise 1), or leave it alone (rise -1).
  task automatic write_timed(input logic [11:0] addr, input logic [31:0] data, input int rise,
                             output logic [1:0] resp);
    bit fire;
    s_axil_awaddr  = addr;
    s_axil_wdata   = data;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    do begin
      @(negedge clk);
      fire = s_axil_awready || s_axil_wready;
      if (fire) check(s_axil_awready && s_axil_wready, "address and data taken together");
      @(posedge clk);
      #1;
    end while (!fire);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    if (rise == 0) finish_startup();
    @(posedge clk);
    #1;
    if (rise == 1) finish_startup();
    @(negedge clk);
    check(s_axil_bvalid, "response in the cycle after the write takes effect");
    resp = s_axil_bresp;
    @(posedge clk);
    #1;
    s_axil_bready = 1'b0;
    if (addr == CSR_CTRL && data[0]) started_model[target] = 1'b1;
  endtask

  // End every start-up sweep, so INIT_DONE rises
  task automatic finish_startup();
    init.arb_done = 1'b1;
    init.shadow_done = 1'b1;
    init.trie_done = 1'b1;
    init.free_done = 1'b1;
  endtask

  // One timed REGION_CFG write scored by the reference at the cycle it takes effect
  task automatic cfg_write_timed(input int r, input logic [31:0] data, input int rise,
                                 input string what);
    bit startup;
    bit expect_error;
    bit disable_blocked;
    logic [1:0] resp;
    atc_region_cfg_t held;
    startup = model_startup() && (rise != 0);
    disable_blocked = (exec.busy && exec.region == REGION_W'(r)) || exec.swap;
    expect_error =
        model_cfg_write(r, data, int'(usage.used_count[r]), disable_blocked, exec.repair, startup);
    write_timed(region_addr(r, CSR_REGION_CFG), data, rise, resp);
    check_eq(32'(resp), 32'(expect_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY), {what, ": bresp"});
    held = unit_cfg(r);
    check_eq(region_cfg(held.enable, held.acl, int'(held.key_width), held.wide), model_cfg_value(r),
             {what, ": region cfg to units"});
  endtask

  // Reset both builds, with every sweep still to run, and the reference with them
  task automatic reset_for_startup();
    idle_inputs();
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    for (int r = 0; r < REGION_COUNT; r++) region_model[r] = '{0, 0, 0, 0, 0, 0};
    map_model = TABLE_MAP_IDENTITY;
    flag_model = '0;
    degraded_model = '0;
  endtask

  // Enable and disable around start-up: before START, in the first write after it, during the
  // sweeps and at the cycle INIT_DONE rises, in both directions and on both sides of the edge
  task automatic test_startup_enable();
    logic  [ 1:0] resp;
    logic  [31:0] first_value;
    int           first_region;
    bit           rise_after;
    string        first_name;
    $display("[%0d] enable and disable during start-up, %0d slots", cycle, slot_count);
    for (int pass = 0; pass < 4; pass++) begin
      first_region = (pass % 2 == 0) ? 2 : 1;
      first_value  = (pass % 2 == 0) ? region_cfg(1, 1, 280, 1) : region_cfg(0, 1, 140);
      first_name   = (pass % 2 == 0) ? "enable region 2" : "disable region 1";
      rise_after   = (pass >= 2);
      $display("[%0d] start-up pass %0d: %s", cycle, pass, first_name);
      reset_for_startup();

      // Take both directions before START
      set_range(0, 0, 64);
      set_range(1, 64, 64);
      set_range(2, 128, 64);
      set_range(3, 192, 64);
      cfg_write(0, region_cfg(1, 0, 32), "enable region 0 before START");
      cfg_write(1, region_cfg(1, 1, 140), "enable region 1 before START");
      cfg_write(1, region_cfg(0, 1, 140), "disable region 1 before START");
      cfg_write(1, region_cfg(1, 1, 140), "enable region 1 again before START");
      check(unit_cfg(0).enable && unit_cfg(1).enable && !unit_cfg(2).enable,
            "enables taken before START");

      // Set START and follow it with the first write that the bus can take
      write_timed(CSR_CTRL, 32'h1, -1, resp);
      check_eq(32'(resp), 32'(AXI_RESP_OKAY), "START taken");
      cfg_write_timed(first_region, first_value, -1, {first_name, " right after START"});

      // Refuse both directions while the sweeps run, and take writes that keep ENABLE
      step($urandom_range(0, 20));
      cfg_write(2, region_cfg(1, 1, 280, 1), "enable wide region 2 during start-up");
      cfg_write(3, region_cfg(1, 0, 128), "enable region 3 during start-up");
      cfg_write(0, region_cfg(0, 0, 32), "disable region 0 during start-up");
      cfg_write(1, region_cfg(0, 1, 140), "disable region 1 during start-up");
      cfg_write(0, region_cfg(1, 0, 32), "same value during start-up");
      cfg_write(3, region_cfg(0, 1, 100), "new shape of a disabled region during start-up");
      cfg_write(0, region_cfg(1, 1, 32), "new shape of an enabled region during start-up");
      range_write(3, 1'b1, 32, "size of a disabled region during start-up");
      range_write(0, 1'b0, 8, "base of an enabled region during start-up");
      wr(region_addr(2, CSR_REGION_DEFAULT_ACTION), 32'h0000_4321, 0);
      check(unit_cfg(2).default_action == 32'h0000_4321, "action written during start-up");

      // Keep refusing while one sweep still runs
      init.arb_done = 1'b1;
      init.shadow_done = 1'b1;
      init.trie_done = 1'b1;
      cfg_write(3, region_cfg(1, 1, 100), "enable region 3 with the free map sweep running");
      init.trie_done = 1'b0;
      init.free_done = 1'b1;
      cfg_write(0, region_cfg(0, 0, 32), "disable region 0 with the trie sweep running");
      init.free_done = 1'b0;
      check(unit_cfg(0).enable && unit_cfg(1).enable && !unit_cfg(2).enable && !unit_cfg(3).enable,
            "enables held through start-up");

      // Write at the INIT_DONE edge, taking effect in its first cycle or the cycle before
      cfg_write_timed(first_region, first_value, rise_after ? 1 : 0,
                      rise_after ?
                      {first_name, " in the last cycle before INIT_DONE"} :
                      {first_name, " in the first cycle of INIT_DONE"});
      rd_check(CSR_STATUS, 32'h07, "STATUS after start-up");

      // Take both directions after start-up
      cfg_write(first_region, first_value, {first_name, " after start-up"});
      cfg_write(3, region_cfg(1, 1, 100), "enable region 3 after start-up");
      cfg_write(0, region_cfg(0, 0, 32), "disable region 0 after start-up");
      cfg_write(3, region_cfg(0, 1, 100), "disable region 3 after start-up");
    end

    // Reset in mid start-up, write in the first cycle after it, and enable as before START
    reset_for_startup();
    set_range(4, 256, 64);
    write_timed(CSR_CTRL, 32'h1, -1, resp);
    step($urandom_range(0, 20));
    cfg_write(4, region_cfg(1, 0, 64), "enable region 4 during start-up");
    reset_for_startup();
    write_timed(region_addr(4, CSR_REGION_BASE), 32'd256, -1, resp);
    check_eq(32'(resp), 32'(AXI_RESP_OKAY), "base written in the first cycle after reset");
    region_model[4].base = 256;
    range_write(4, 1'b1, 64, "size after reset");
    cfg_write(4, region_cfg(1, 0, 64), "enable region 4 after a reset in start-up");
    rd_check(CSR_STATUS, 32'h04, "STATUS after a reset in start-up");
    regions_to_rest();
  endtask

  // Reset returns the identity map and clears every flag, also against a commit in reset
  task automatic test_swap_reset();
    $display("[%0d] table map and flags through reset", cycle);
    commit_map(exchange(exchange(TABLE_MAP_IDENTITY, 0, 7), 3, 4), "commit before reset");
    flag_event('1, '0, "set every flag before reset");
    rst_n = 1'b0;
    swap.commit = 1'b1;
    swap.table_map = exchange(TABLE_MAP_IDENTITY, 1, 2);
    swap.batch_set = '1;
    src_degrade[0] = '1;
    step(3);
    check(region.table_map == TABLE_MAP_IDENTITY, "identity map in reset");
    check(region.batch_error == '0, "no flag in reset");
    swap.commit = 1'b0;
    swap.batch_set = '0;
    src_degrade[0] = '0;
    rst_n = 1'b1;
    map_model = TABLE_MAP_IDENTITY;
    flag_model = '0;
    degraded_model = '0;
    check_registers("after reset");
    commit_map(exchange(TABLE_MAP_IDENTITY, 2, 5), "first commit after reset");
    flag_event(8'h10, '0, "first set after reset");
    check_registers("first events after reset");
  endtask

  // Reset during a write and a read, then access at once
  task automatic test_reset_under_traffic();
    $display("[%0d] reset under traffic", cycle);
    wr(CSR_GLOBAL_FAIL_ACTION, 32'h1111_2222, 0);
    fork
      begin
        logic [1:0] resp;
        axil_write(CSR_GLOBAL_FAIL_ACTION, 32'h3333_4444, ORDER_AW_FIRST, resp);
      end
      begin
        step(1);
        rst_n = 1'b0;
        step(2);
      end
    join_any
    disable fork;
    idle_inputs();
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    rd_check(CSR_GLOBAL_FAIL_ACTION, 32'h0, "register reset under traffic");
    rd_check(CSR_CTRL, 32'h0, "CTRL reset under traffic");
    wr(CSR_DEVICE_LATENCY, 32'd7, 0);
    rd_check(CSR_DEVICE_LATENCY, 32'd7, "write after reset");
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    target = BUILD_FULL;
    slot_count = FULL_SLOTS;
    idle_inputs();
    do_reset();
    test_reset_values();
    test_start();
    test_ring_config();
    test_index_directed();
    test_index_random(4);
    test_index_random(5);
    test_index_random(12);
    test_regions();
    test_wide_regions();
    test_regions_random(1500);
    test_slot_limit();
    select_build(BUILD_REDUCED);
    test_slot_limit();
    test_regions_random(1500);
    test_repair_enable();
    test_stray_lost(1'b0);
    select_build(BUILD_FULL);
    test_fault_queue();
    test_counters();
    test_irq();
    test_table_map();
    test_batch_flags();
    test_swap_disable();
    test_repair_enable();
    test_swap_reset();
    test_reset_under_traffic();
    test_stray_lost(1'b1);
    test_startup_enable();
    select_build(BUILD_REDUCED);
    test_startup_enable();
    step(5);
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
