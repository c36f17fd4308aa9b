// Shadow unit testbench

module tb_atc_shadow;
  import atc_pkg::*;

  localparam int SLOTS = atc_pkg::SLOT_COUNT;
  localparam int KW = atc_pkg::KEY_WIDTH;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int RSP_LATENCY = 2;
  localparam int SWEEP_CYCLES = (SLOTS > HANDLE_COUNT) ? SLOTS : HANDLE_COUNT;
  localparam int WORD_CODE_BITS = 72;
  localparam int ENTRY_WORDS = 6;
  localparam int HANDLE_CODE_BITS = 19;
  localparam int ACTION_CODE_BITS = 39;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_CYCLES = 3000;
  localparam logic [EVENT_COUNT-1:0] EVENT_MASK =
      (EVENT_COUNT'(1) << EV_ECC_CORRECTED) | (EVENT_COUNT'(1) << EV_ECC_UNCORRECTABLE);

  typedef virtual atc_shadow_if #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KW)
  ) shadow_vif_t;

  typedef struct packed {
    logic                  valid;
    logic [REGION_W-1:0]   region;
    logic [KW-1:0]         key;
    logic [KW-1:0]         mask;
    logic [ACTION_W-1:0]   action;
    logic [HANDLE_W-1:0]   handle;
    logic [PRIORITY_W-1:0] rule_priority;
    logic [NODE_W-1:0]     node;
  } entry_t;

  typedef struct packed {
    logic                 mapped;
    logic [SLOT_BITS-1:0] slot;
  } map_t;

  typedef struct {
    longint due;
    entry_t entry;
    bit     poisoned;
  } entry_expect_t;

  typedef struct {
    longint due;
    map_t   map;
    bit     poisoned;
  } map_expect_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int checks;
  int errors;

  atc_shadow_if #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KW)
  ) check_port ();
  atc_shadow_if #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KW)
  ) shuf_port ();
  atc_action_if #(.SLOT_COUNT(SLOTS)) action ();
  atc_region_if region ();
  atc_init_if init ();
  atc_fault_if fault ();

  atc_walk_if walk_shadow ();
  assign walk_shadow.req_valid = 1'b0;
  assign walk_shadow.req_ram = atc_pkg::WALK_SHADOW;
  assign walk_shadow.req_row = '0;
  atc_shadow_if scrub_shadow ();
  assign scrub_shadow.entry_req_valid = 1'b0;
  assign scrub_shadow.entry_req_write = 1'b0;
  assign scrub_shadow.entry_req_slot = '0;
  assign scrub_shadow.entry_wr_valid = 1'b0;
  assign scrub_shadow.entry_wr_region = '0;
  assign scrub_shadow.entry_wr_key = '0;
  assign scrub_shadow.entry_wr_mask = '0;
  assign scrub_shadow.entry_wr_action = '0;
  assign scrub_shadow.entry_wr_handle = '0;
  assign scrub_shadow.entry_wr_priority = '0;
  assign scrub_shadow.entry_wr_node = '0;
  assign scrub_shadow.handle_req_valid = 1'b0;
  assign scrub_shadow.handle_req_write = 1'b0;
  assign scrub_shadow.handle_req_handle = '0;
  assign scrub_shadow.handle_wr_mapped = 1'b0;
  assign scrub_shadow.handle_wr_slot = '0;
  assign scrub_shadow.flush_req_valid = 1'b0;
  assign scrub_shadow.flush_req_region = '0;

  atc_shadow #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KW)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .check_port(check_port),
      .shuf_port (shuf_port),
      .action    (action),
      .region    (region),
      .init      (init),
      .scrub_port(scrub_shadow),
      .walk(walk_shadow),
      .fault     (fault)
  );

  // Tie off the sources this unit does not use
  assign init.arb_done = 1'b1;
  assign init.arb_error = 1'b0;
  assign init.trie_done = 1'b1;
  assign init.free_done = 1'b1;
  assign region.cfg = '0;
  assign region.global_fail_action = '0;
  assign region.device_latency = '0;
  assign region.started = 1'b0;
  assign region.scrub_enable = 1'b0;
  assign region.degraded = '0;
  assign region.fail_closed = '0;

  // Reference state
  entry_t entry_model[SLOTS];
  map_t map_model[HANDLE_COUNT];
  logic [ACTION_W-1:0] action_model[SLOTS];
  entry_expect_t check_entry_q[$];
  entry_expect_t shuf_entry_q[$];
  map_expect_t check_map_q[$];
  map_expect_t shuf_map_q[$];
  bit entry_poison[SLOTS];
  bit map_poison[HANDLE_COUNT];
  bit action_poison[SLOTS];
  bit action_expect_valid;
  logic [ACTION_W-1:0] action_expect;
  bit action_expect_poisoned;
  int corrected_seen;
  int uncorrectable_seen;
  int drops_seen;
  logic [REGION_COUNT-1:0] degrade_seen;
  atc_fault_t records_seen[$];
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_HELD
  } ready_mode_e;
  ready_mode_e rec_ready_mode;
  bit in_reset_q;
  bit entry_ready_in_reset;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  task automatic check_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic entry_t port_entry(shadow_vif_t vif);
    entry_t entry;
    entry = '0;
    if (vif.entry_wr_valid) begin
      entry.valid = 1'b1;
      entry.region = vif.entry_wr_region;
      entry.key = vif.entry_wr_key;
      entry.mask = vif.entry_wr_mask;
      entry.action = vif.entry_wr_action;
      entry.handle = vif.entry_wr_handle;
      entry.rule_priority = vif.entry_wr_priority;
      entry.node = vif.entry_wr_node;
    end
    return entry;
  endfunction

  function automatic entry_t response_entry(shadow_vif_t vif);
    entry_t entry;
    entry.valid = vif.entry_rsp_entry_valid;
    entry.region = vif.entry_rsp_region;
    entry.key = vif.entry_rsp_key;
    entry.mask = vif.entry_rsp_mask;
    entry.action = vif.entry_rsp_action;
    entry.handle = vif.entry_rsp_handle;
    entry.rule_priority = vif.entry_rsp_priority;
    entry.node = vif.entry_rsp_node;
    return entry;
  endfunction

  // Score one port against the reference
  task automatic score_port(shadow_vif_t vif, ref entry_expect_t entry_q[$],
                            ref map_expect_t map_q[$]);
    entry_expect_t entry_expect;
    map_expect_t   map_expect;
    if (vif.entry_req_valid && vif.entry_req_ready) begin
      if (vif.entry_req_write) begin
        entry_model[vif.entry_req_slot]  = port_entry(vif);
        entry_poison[vif.entry_req_slot] = 1'b0;
      end else begin
        entry_q.push_back('{cycle + RSP_LATENCY, entry_model[vif.entry_req_slot],
                          entry_poison[vif.entry_req_slot]});
      end
    end
    if (vif.handle_req_valid && vif.handle_req_ready) begin
      if (vif.handle_req_write) begin
        map_model[vif.handle_req_handle]  = '{vif.handle_wr_mapped, vif.handle_wr_slot};
        map_poison[vif.handle_req_handle] = 1'b0;
      end else begin
        map_q.push_back('{cycle + RSP_LATENCY, map_model[vif.handle_req_handle],
                        map_poison[vif.handle_req_handle]});
      end
    end
    if (vif.entry_rsp_valid) begin
      check_true(entry_q.size() != 0, "entry response with no read outstanding");
      if (entry_q.size() != 0) begin
        entry_expect = entry_q.pop_front();
        check_true(entry_expect.due == cycle, "entry response latency");
        check_true(vif.entry_rsp_uncorrectable == entry_expect.poisoned,
                   "entry response uncorrectable flag");
        if (!entry_expect.poisoned) begin
          check_true(response_entry(vif) == entry_expect.entry, "entry response data");
        end
      end
    end
    if (entry_q.size() != 0) begin
      check_true(entry_q[0].due >= cycle, "entry response missing");
      if (entry_q[0].due < cycle) void'(entry_q.pop_front());
    end
    if (vif.handle_rsp_valid) begin
      check_true(map_q.size() != 0, "handle response with no read outstanding");
      if (map_q.size() != 0) begin
        map_expect = map_q.pop_front();
        check_true(map_expect.due == cycle, "handle response latency");
        check_true(vif.handle_rsp_uncorrectable == map_expect.poisoned,
                   "handle response uncorrectable flag");
        if (!map_expect.poisoned) begin
          check_true(vif.handle_rsp_mapped == map_expect.map.mapped, "handle response mapped");
          check_true(vif.handle_rsp_slot == map_expect.map.slot, "handle response slot");
        end
      end
    end
    if (map_q.size() != 0) begin
      check_true(map_q[0].due >= cycle, "handle response missing");
      if (map_q[0].due < cycle) void'(map_q.pop_front());
    end
  endtask

  // Score both ports, the action bank and the fault port every cycle
  always @(posedge clk) begin
    in_reset_q <= !rst_n;
    if (!rst_n) begin
      check_true(
          !check_port.entry_req_ready && !shuf_port.entry_req_ready &&
                     !check_port.handle_req_ready && !shuf_port.handle_req_ready,
          "ready high in reset");
      if (in_reset_q) begin
        check_true(
            !check_port.entry_rsp_valid && !shuf_port.entry_rsp_valid &&
                       !check_port.handle_rsp_valid && !shuf_port.handle_rsp_valid &&
                       !init.shadow_done && !fault.rec_valid,
            "valid output after the first reset cycle");
      end
      check_entry_q.delete();
      shuf_entry_q.delete();
      check_map_q.delete();
      shuf_map_q.delete();
      action_expect_valid = 1'b0;
    end else begin
      score_port(shuf_port, shuf_entry_q, shuf_map_q);
      score_port(check_port, check_entry_q, check_map_q);
      if (action_expect_valid) begin
        check_true(action.rd_uncorrectable == action_expect_poisoned, "action uncorrectable flag");
        if (!action_expect_poisoned) begin
          check_true(action.rd_action == action_expect, "action read data");
        end
      end
      if (action.wr_valid) begin
        action_model[action.wr_slot]  = action.wr_action;
        action_poison[action.wr_slot] = 1'b0;
      end
      action_expect_valid = action.rd_valid;
      action_expect = action_model[action.rd_slot];
      action_expect_poisoned = action_poison[action.rd_slot];
      corrected_seen += int'(fault.event_strobe[EV_ECC_CORRECTED]);
      uncorrectable_seen += int'(fault.event_strobe[EV_ECC_UNCORRECTABLE]);
      drops_seen += int'(fault.rec_drop);
      degrade_seen |= fault.degrade;
      if (fault.rec_valid && fault.rec_ready) records_seen.push_back(fault.rec);
      check_true((fault.event_strobe & ~EVENT_MASK) == '0, "foreign event strobe");
      check_true(fault.fail_close == '0 && fault.recover == '0, "fail_close or recover driven");
    end
  end

  // Random fault record backpressure
  always @(posedge clk) begin
    #1;
    case (rec_ready_mode)
      READY_RANDOM: fault.rec_ready = ($urandom_range(0, 3) != 0);
      READY_HELD: fault.rec_ready = 1'b0;
      default: fault.rec_ready = 1'b1;
    endcase
  end

  // Idle every request
  task automatic idle_port(shadow_vif_t vif);
    vif.entry_req_valid = 1'b0;
    vif.entry_req_write = 1'b0;
    vif.entry_req_slot = '0;
    vif.entry_wr_valid = 1'b0;
    vif.entry_wr_region = '0;
    vif.entry_wr_key = '0;
    vif.entry_wr_mask = '0;
    vif.entry_wr_action = '0;
    vif.entry_wr_handle = '0;
    vif.entry_wr_priority = '0;
    vif.entry_wr_node = '0;
    vif.handle_req_valid = 1'b0;
    vif.handle_req_write = 1'b0;
    vif.handle_req_handle = '0;
    vif.handle_wr_mapped = 1'b0;
    vif.handle_wr_slot = '0;
  endtask

  function automatic logic [KW-1:0] random_key();
    logic [KW-1:0] key;
    for (int part = 0; part < KW; part += 32) key[part+:32] = $urandom();
    return key;
  endfunction

  // Put a random entry request on a port
  task automatic load_entry(shadow_vif_t vif, bit write, int slot);
    vif.entry_req_valid = 1'b1;
    vif.entry_req_write = write;
    vif.entry_req_slot = SLOT_BITS'(slot);
    vif.entry_wr_valid = ($urandom_range(0, 4) != 0);
    vif.entry_wr_region = REGION_W'($urandom());
    vif.entry_wr_key = random_key();
    vif.entry_wr_mask = random_key();
    vif.entry_wr_action = $urandom();
    vif.entry_wr_handle = HANDLE_W'($urandom());
    vif.entry_wr_priority = PRIORITY_W'($urandom());
    vif.entry_wr_node = NODE_W'($urandom());
  endtask

  task automatic load_handle(shadow_vif_t vif, bit write, int handle);
    vif.handle_req_valid = 1'b1;
    vif.handle_req_write = write;
    vif.handle_req_handle = HANDLE_W'(handle);
    vif.handle_wr_mapped = $urandom_range(0, 1);
    vif.handle_wr_slot = SLOT_BITS'($urandom());
  endtask

  // Issue one entry request and wait until it is taken
  task automatic entry_op(shadow_vif_t vif, bit write, int slot);
    @(posedge clk);
    #1 load_entry(vif, write, slot);
    do @(posedge clk); while (!(vif.entry_req_valid && vif.entry_req_ready));
    #1 vif.entry_req_valid = 1'b0;
  endtask

  task automatic handle_op(shadow_vif_t vif, bit write, int handle);
    @(posedge clk);
    #1 load_handle(vif, write, handle);
    do @(posedge clk); while (!(vif.handle_req_valid && vif.handle_req_ready));
    #1 vif.handle_req_valid = 1'b0;
  endtask

  task automatic action_op(bit write, bit read, int slot);
    @(posedge clk);
    #1;
    action.wr_valid  = write;
    action.wr_slot   = SLOT_BITS'(slot);
    action.wr_action = $urandom();
    action.rd_valid  = read;
    action.rd_slot   = SLOT_BITS'(slot);
    @(posedge clk);
    #1;
    action.wr_valid = 1'b0;
    action.rd_valid = 1'b0;
  endtask

  // Drive random traffic on one port, holding each request until taken
  task automatic random_port(shadow_vif_t vif, int cycles, int slot_limit, int busy_percent);
    for (int step = 0; step < cycles; step++) begin
      @(posedge clk);
      if (!rst_n) begin
        #1 idle_port(vif);
        continue;
      end
      if (!vif.entry_req_valid || vif.entry_req_ready) begin
        #1;
        if ($urandom_range(0, 99) < busy_percent) begin
          load_entry(vif, $urandom_range(0, 1), $urandom_range(0, slot_limit - 1));
        end else begin
          vif.entry_req_valid = 1'b0;
        end
        #0;
      end
    end
    while (vif.entry_req_valid && !(rst_n && vif.entry_req_ready)) @(posedge clk);
    #1 vif.entry_req_valid = 1'b0;
  endtask

  task automatic random_handle_port(shadow_vif_t vif, int cycles, int handle_limit,
                                    int busy_percent);
    for (int step = 0; step < cycles; step++) begin
      @(posedge clk);
      if (!rst_n) begin
        #1 vif.handle_req_valid = 1'b0;
        continue;
      end
      if (!vif.handle_req_valid || vif.handle_req_ready) begin
        #1;
        if ($urandom_range(0, 99) < busy_percent) begin
          load_handle(vif, $urandom_range(0, 1), $urandom_range(0, handle_limit - 1));
        end else begin
          vif.handle_req_valid = 1'b0;
        end
      end
    end
    while (vif.handle_req_valid && !(rst_n && vif.handle_req_ready)) @(posedge clk);
    #1 vif.handle_req_valid = 1'b0;
  endtask

  task automatic random_action(int cycles, int slot_limit);
    for (int step = 0; step < cycles; step++) begin
      @(posedge clk);
      #1;
      action.wr_valid = rst_n && init.shadow_done && ($urandom_range(0, 3) == 0);
      action.wr_slot = SLOT_BITS'($urandom_range(0, slot_limit - 1));
      action.wr_action = $urandom();
      action.rd_valid = rst_n && init.shadow_done && ($urandom_range(0, 1) == 0);
      action.rd_slot = ($urandom_range(0, 1) == 0) ? action.wr_slot :
          SLOT_BITS'($urandom_range(0, slot_limit - 1));
    end
    @(posedge clk);
    #1;
    action.wr_valid = 1'b0;
    action.rd_valid = 1'b0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Fill the RAMs with garbage, as after power-up
  task automatic scramble_rams();
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int part = 0; part < ENTRY_WORDS * WORD_CODE_BITS; part += 32) begin
        dut.u_entry.u_ram.mem[slot][part+:32] = $urandom();
      end
      dut.u_action.u_ram.mem[slot] = {$urandom(), $urandom()};
    end
    for (int handle = 0; handle < HANDLE_COUNT; handle++) begin
      dut.u_handle.u_ram.mem[handle] = $urandom();
    end
  endtask

  // Reset the model to the swept state
  task automatic clear_model();
    for (int slot = 0; slot < SLOTS; slot++) begin
      entry_model[slot]   = '0;
      entry_poison[slot]  = 1'b0;
      action_model[slot]  = '0;
      action_poison[slot] = 1'b0;
    end
    for (int handle = 0; handle < HANDLE_COUNT; handle++) begin
      map_model[handle]  = '0;
      map_poison[handle] = 1'b0;
    end
  endtask

  // Reset and time the init sweep
  task automatic reset_and_sweep(int reset_cycles);
    longint start;
    #1 rst_n = 1'b0;
    wait_cycles(reset_cycles);
    check_true(!init.shadow_done, "shadow_done high in reset");
    #1 rst_n = 1'b1;
    start = cycle;
    clear_model();
    while (!init.shadow_done) begin
      @(negedge clk);
      if (!init.shadow_done) begin
        check_true(!check_port.entry_req_ready && !shuf_port.handle_req_ready,
                   "ready high during the init sweep");
      end
      if (cycle - start > SWEEP_CYCLES + 4) begin
        $fatal(1, "init sweep did not finish");
      end
    end
    check_true(cycle - start == SWEEP_CYCLES, $sformatf(
               "init sweep took %0d cycles, expected %0d", cycle - start, SWEEP_CYCLES));
  endtask

  // Check every RAM word holds the zero codeword
  task automatic check_swept();
    int bad;
    bad = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (dut.u_entry.u_ram.mem[slot] != '0) bad++;
      if (dut.u_action.u_ram.mem[slot] != '0) bad++;
    end
    for (int handle = 0; handle < HANDLE_COUNT; handle++) begin
      if (dut.u_handle.u_ram.mem[handle] != '0) bad++;
    end
    check_true(bad == 0, $sformatf("%0d RAM words not swept", bad));
  endtask

  // Flip bits of one codeword in the RAM models
  task automatic flip_entry(int slot, int word, int first, int second);
    dut.u_entry.u_ram.mem[slot][word*WORD_CODE_BITS+first] ^= 1'b1;
    if (second >= 0) begin
      dut.u_entry.u_ram.mem[slot][word*WORD_CODE_BITS+second] ^= 1'b1;
      entry_poison[slot] = 1'b1;
    end
  endtask

  task automatic flip_handle(int handle, int first, int second);
    dut.u_handle.u_ram.mem[handle][first] ^= 1'b1;
    if (second >= 0) begin
      dut.u_handle.u_ram.mem[handle][second] ^= 1'b1;
      map_poison[handle] = 1'b1;
    end
  endtask

  task automatic flip_action(int slot, int first, int second);
    dut.u_action.u_ram.mem[slot][first] ^= 1'b1;
    if (second >= 0) begin
      dut.u_action.u_ram.mem[slot][second] ^= 1'b1;
      action_poison[slot] = 1'b1;
    end
  endtask

  task automatic clear_tallies();
    wait_cycles(20);
    corrected_seen = 0;
    uncorrectable_seen = 0;
    drops_seen = 0;
    degrade_seen = '0;
    records_seen.delete();
  endtask

  // Write a known valid entry through the shuffler port
  task automatic write_known_entry(int slot, int region_id);
    @(posedge clk);
    #1 load_entry(shuf_port, 1'b1, slot);
    shuf_port.entry_wr_valid  = 1'b1;
    shuf_port.entry_wr_region = REGION_W'(region_id);
    do @(posedge clk); while (!(shuf_port.entry_req_valid && shuf_port.entry_req_ready));
    #1 shuf_port.entry_req_valid = 1'b0;
  endtask

  initial begin
    int slot;
    int handle;
    atc_fault_t record;
    checks = 0;
    errors = 0;
    corrected_seen = 0;
    uncorrectable_seen = 0;
    drops_seen = 0;
    degrade_seen = '0;
    rec_ready_mode = READY_ALWAYS;
    rst_n = 1'b0;
    idle_port(check_port);
    idle_port(shuf_port);
    action.wr_valid  = 1'b0;
    action.wr_slot   = '0;
    action.wr_action = '0;
    action.rd_valid  = 1'b0;
    action.rd_slot   = '0;
    fault.rec_ready  = 1'b1;

    $display("shadow: init sweep from scrambled RAMs");
    scramble_rams();
    reset_and_sweep(4);
    check_swept();
    check_true(corrected_seen == 0 && uncorrectable_seen == 0, "ECC events after the sweep");

    $display("shadow: first cycle after the sweep");
    #1 load_entry(check_port, 1'b0, 5);
    load_handle(shuf_port, 1'b0, 9);
    check_true(check_port.entry_req_ready && shuf_port.handle_req_ready,
               "ready low in the first cycle after the sweep");
    @(posedge clk);
    #1 idle_port(check_port);
    idle_port(shuf_port);
    wait_cycles(4);

    $display("shadow: directed writes and reads on both ports");
    for (int index = 0; index < 16; index++) begin
      entry_op(shuf_port, 1'b1, index);
      entry_op(check_port, 1'b0, index);
      entry_op(check_port, 1'b1, index + 16);
      entry_op(shuf_port, 1'b0, index + 16);
      handle_op(shuf_port, 1'b1, index);
      handle_op(check_port, 1'b0, index);
      action_op(1'b1, 1'b0, index);
      action_op(1'b0, 1'b1, index);
    end

    $display("shadow: invalidating writes");
    for (int index = 0; index < 8; index++) begin
      write_known_entry(index, index);
      @(posedge clk);
      #1 load_entry(check_port, 1'b1, index);
      check_port.entry_wr_valid = 1'b0;
      do @(posedge clk); while (!(check_port.entry_req_valid && check_port.entry_req_ready));
      #1 check_port.entry_req_valid = 1'b0;
      entry_op(shuf_port, 1'b0, index);
    end

    $display("shadow: same-cycle action write and read");
    for (int index = 0; index < 8; index++) begin
      action_op(1'b1, 1'b1, index + 100);
    end
    wait_cycles(4);

    $display("shadow: random traffic on both ports");
    fork
      random_port(shuf_port, RANDOM_CYCLES, 64, 40);
      random_port(check_port, RANDOM_CYCLES, 64, 70);
      random_handle_port(shuf_port, RANDOM_CYCLES, 64, 40);
      random_handle_port(check_port, RANDOM_CYCLES, 64, 70);
      random_action(RANDOM_CYCLES, 64);
    join
    wait_cycles(8);
    check_true(corrected_seen == 0 && uncorrectable_seen == 0, "ECC events without injection");

    $display("shadow: single-bit errors are corrected and counted");
    clear_tallies();
    for (int index = 0; index < ENTRY_WORDS; index++) begin
      slot = 200 + index;
      write_known_entry(slot, 3);
      flip_entry(slot, index, $urandom_range(0, WORD_CODE_BITS - 1), -1);
      if (index % 2 == 1) begin
        entry_op(check_port, 1'b0, slot);
      end else begin
        entry_op(shuf_port, 1'b0, slot);
      end
    end
    handle_op(shuf_port, 1'b1, 300);
    flip_handle(300, 7, -1);
    handle_op(check_port, 1'b0, 300);
    action_op(1'b1, 1'b0, 301);
    flip_action(301, 12, -1);
    action_op(1'b0, 1'b1, 301);
    wait_cycles(12);
    check_true(corrected_seen == ENTRY_WORDS + 2, $sformatf(
               "corrected count %0d, expected %0d", corrected_seen, ENTRY_WORDS + 2));
    check_true(uncorrectable_seen == 0 && records_seen.size() == 0 && degrade_seen == '0,
               "single-bit errors raised a fault");

    $display("shadow: two corrected words in one entry count twice");
    clear_tallies();
    write_known_entry(210, 1);
    flip_entry(210, 1, 3, -1);
    flip_entry(210, 4, 40, -1);
    entry_op(check_port, 1'b0, 210);
    wait_cycles(12);
    check_true(corrected_seen == 2, $sformatf("corrected count %0d, expected 2", corrected_seen));

    $display("shadow: double-bit error outside word 0 degrades the entry region");
    clear_tallies();
    write_known_entry(220, 5);
    flip_entry(220, 2, 10, 20);
    entry_op(shuf_port, 1'b0, 220);
    wait_cycles(12);
    check_true(uncorrectable_seen == 1, "uncorrectable count for one word");
    check_true(degrade_seen == REGION_COUNT'(1 << 5), $sformatf(
               "degrade %b, expected region 5 only", degrade_seen));
    check_true(records_seen.size() == 1, "one fault record");
    if (records_seen.size() == 1) begin
      record = records_seen[0];
      check_true(
          record.code == FLT_ECC_SHADOW && record.slot == 12'(220) &&
                     record.region_valid && record.region == 3'(5),
          "shadow fault record fields");
    end

    $display("shadow: double-bit error in word 0 degrades every region");
    clear_tallies();
    write_known_entry(221, 2);
    flip_entry(221, 0, 1, 2);
    entry_op(check_port, 1'b0, 221);
    wait_cycles(12);
    check_true(degrade_seen == '1, "word 0 loss must degrade every region");
    check_true(
        records_seen.size() == 1 && !records_seen[0].region_valid &&
                   records_seen[0].code == FLT_ECC_SHADOW && records_seen[0].slot == 12'(221),
        "shadow fault record without region");

    $display("shadow: double-bit error in a free entry degrades every region");
    clear_tallies();
    flip_entry(222, 3, 5, 6);
    entry_op(check_port, 1'b0, 222);
    wait_cycles(12);
    check_true(degrade_seen == '1, "free entry loss must degrade every region");

    $display("shadow: double-bit error in the handle map");
    clear_tallies();
    handle_op(shuf_port, 1'b1, 400);
    flip_handle(400, 0, 11);
    handle_op(check_port, 1'b0, 400);
    wait_cycles(12);
    check_true(uncorrectable_seen == 1 && degrade_seen == '1, "handle map loss effects");
    check_true(
        records_seen.size() == 1 && records_seen[0].code == FLT_ECC_HANDLE &&
                   records_seen[0].slot == 12'(400) && !records_seen[0].region_valid,
        "handle fault record");

    $display("shadow: double-bit error in the action bank is flagged, not recorded");
    clear_tallies();
    action_op(1'b1, 1'b0, 500);
    flip_action(500, 3, 30);
    action_op(1'b0, 1'b1, 500);
    wait_cycles(12);
    check_true(uncorrectable_seen == 0 && records_seen.size() == 0 && degrade_seen == '0,
               "action bank loss is reported by the lookup unit");

    $display("shadow: rewriting a poisoned word clears it");
    clear_tallies();
    write_known_entry(220, 6);
    entry_op(shuf_port, 1'b0, 220);
    handle_op(check_port, 1'b1, 400);
    handle_op(shuf_port, 1'b0, 400);
    action_op(1'b1, 1'b1, 500);
    wait_cycles(12);
    check_true(uncorrectable_seen == 0 && records_seen.size() == 0, "rewritten words are clean");

    $display("shadow: fault burst under backpressure");
    clear_tallies();
    rec_ready_mode = READY_RANDOM;
    for (int index = 0; index < 8; index++) begin
      write_known_entry(600 + index, index);
      flip_entry(600 + index, 1, 0, 9);
      handle_op(shuf_port, 1'b1, 600 + index);
      flip_handle(600 + index, 2, 3);
    end
    rec_ready_mode = READY_HELD;
    wait_cycles(2);
    fork
      for (int index = 0; index < 8; index++) begin
        entry_op(check_port, 1'b0, 600 + index);
      end
      for (int index = 0; index < 8; index++) begin
        handle_op(shuf_port, 1'b0, 600 + index);
      end
    join
    wait_cycles(12);
    rec_ready_mode = READY_RANDOM;
    wait_cycles(60);
    check_true(uncorrectable_seen == 16, $sformatf(
               "uncorrectable count %0d, expected 16", uncorrectable_seen));
    check_true(records_seen.size() + drops_seen == 16, $sformatf(
               "records %0d plus drops %0d, expected 16", records_seen.size(), drops_seen));
    check_true(drops_seen > 0, "a held queue must drop records");
    rec_ready_mode = READY_ALWAYS;

    $display("shadow: reset in mid-traffic");
    fork
      random_port(shuf_port, 400, 64, 50);
      random_port(check_port, 400, 64, 80);
      random_handle_port(check_port, 400, 64, 80);
      begin
        wait_cycles(150);
        reset_and_sweep(260);
      end
    join
    wait_cycles(4);
    check_swept();
    fork
      random_port(shuf_port, 500, 64, 50);
      random_port(check_port, 500, 64, 80);
      random_handle_port(shuf_port, 500, 64, 60);
      random_handle_port(check_port, 500, 64, 60);
      random_action(500, 64);
    join
    wait_cycles(8);

    check_true(
        check_entry_q.size() == 0 && shuf_entry_q.size() == 0 &&
                   check_map_q.size() == 0 && shuf_map_q.size() == 0,
        "responses left outstanding");
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
