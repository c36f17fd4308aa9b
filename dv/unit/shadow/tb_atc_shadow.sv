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
    logic                  tail;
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
  atc_shadow_if #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KW)
  ) scrub_shadow ();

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
      .walk      (walk_shadow),
      .fault     (fault)
  );

  // ECC walk of the 2,048-slot build, beside the full-size tests
  tb_atc_shadow_walk #(
      .SLOT_COUNT(2048),
      .KEY_WIDTH (KW)
  ) reduced_walk (
      .clk(clk)
  );

  // Tie off the sources this unit does not use
  assign init.arb_done  = 1'b1;
  assign init.arb_error = 1'b0;
  assign init.trie_done = 1'b1;
  assign init.free_done = 1'b1;
  atc_region_cfg_t [REGION_COUNT-1:0] region_cfg;
  assign region.cfg = region_cfg;
  assign region.global_fail_action = '0;
  assign region.device_latency = '0;
  assign region.started = 1'b0;
  assign region.scrub_enable = 1'b0;
  logic [REGION_COUNT-1:0] region_degraded;
  assign region.degraded = region_degraded;
  assign region.fail_closed = '0;

  // Reference state
  entry_t entry_model[SLOTS];
  map_t map_model[HANDLE_COUNT];
  logic [ACTION_W-1:0] action_model[SLOTS];
  entry_expect_t check_entry_q[$];
  entry_expect_t shuf_entry_q[$];
  entry_expect_t scrub_entry_q[$];
  map_expect_t scrub_map_q[$];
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

  // Reference of the unreadable entries already reported: at most LOST_LIMIT, each forgotten when
  // the entry is written or read clean
  localparam int LOST_LIMIT = 8;
  int ref_lost[$];
  int ref_records;
  int ref_records_of[int];
  int shadow_records_seen;
  int shadow_records_of[int];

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
      entry.tail = vif.entry_wr_tail;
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
    entry.tail = vif.entry_rsp_tail;
    return entry;
  endfunction

  // Apply a read of an entry to the reference, and count the record it must give
  function automatic void ref_read(int slot, bit poisoned);
    int found[$];
    found = ref_lost.find_first_index(x) with (x == slot);
    if (!poisoned) begin
      if (found.size() != 0) ref_lost.delete(found[0]);
    end else if (found.size() == 0) begin
      ref_records++;
      ref_records_of[slot]++;
      if (ref_lost.size() < LOST_LIMIT) ref_lost.push_back(slot);
    end
  endfunction

  function automatic void ref_write(int slot);
    int found[$];
    found = ref_lost.find_first_index(x) with (x == slot);
    if (found.size() != 0) ref_lost.delete(found[0]);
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
        ref_write(int'(vif.entry_req_slot));
      end else begin
        ref_read(int'(vif.entry_req_slot), entry_poison[vif.entry_req_slot]);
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
      scrub_entry_q.delete();
      check_map_q.delete();
      shuf_map_q.delete();
      action_expect_valid = 1'b0;
    end else begin
      score_port(shuf_port, shuf_entry_q, shuf_map_q);
      score_port(check_port, check_entry_q, check_map_q);
      score_port(scrub_shadow, scrub_entry_q, scrub_map_q);
      if (scrub_shadow.entry_req_valid && scrub_shadow.entry_req_ready) begin
        check_true(!shuf_port.entry_req_valid && !check_port.entry_req_valid,
                   "scrub read taken while another port asked");
        check_true(!scrub_shadow.entry_req_write, "scrub port wrote");
      end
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
      if (fault.rec_valid && fault.rec_ready) begin
        records_seen.push_back(fault.rec);
        if (fault.rec.code == FLT_ECC_SHADOW) begin
          shadow_records_seen++;
          shadow_records_of[int'(fault.rec.slot)]++;
        end
      end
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
    vif.entry_wr_tail = 1'b0;
    vif.handle_req_valid = 1'b0;
    vif.handle_req_write = 1'b0;
    vif.handle_req_handle = '0;
    vif.handle_wr_mapped = 1'b0;
    vif.handle_wr_slot = '0;
    vif.flush_req_valid = 1'b0;
    vif.flush_req_region = '0;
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
    vif.entry_wr_tail = 1'($urandom());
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
  task automatic random_port(shadow_vif_t vif, int cycles, int slot_limit, int busy_percent,
                             bit read_only = 1'b0);
    for (int step = 0; step < cycles; step++) begin
      @(posedge clk);
      if (!rst_n) begin
        #1 idle_port(vif);
        continue;
      end
      if (!vif.entry_req_valid || vif.entry_req_ready) begin
        #1;
        if ($urandom_range(0, 99) < busy_percent) begin
          load_entry(vif, read_only ? 1'b0 : 1'($urandom_range(0, 1)), $urandom_range(
                     0, slot_limit - 1));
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
    logic [ENTRY_WORDS*WORD_CODE_BITS+31:0] garbage;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int part = 0; part < ENTRY_WORDS * WORD_CODE_BITS; part += 32) begin
        garbage[part+:32] = $urandom();
      end
      dut.u_entry.u_ram.backdoor.poke(slot, garbage[ENTRY_WORDS*WORD_CODE_BITS-1:0]);
      dut.u_action.u_ram.backdoor.poke(slot, {$urandom(), $urandom()});
    end
    for (int handle = 0; handle < HANDLE_COUNT; handle++) begin
      dut.u_handle.u_ram.backdoor.poke(handle, $urandom());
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
    ref_lost.delete();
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
      if (dut.u_entry.u_ram.backdoor.peek(slot) != '0) bad++;
      if (dut.u_action.u_ram.backdoor.peek(slot) != '0) bad++;
    end
    for (int handle = 0; handle < HANDLE_COUNT; handle++) begin
      if (dut.u_handle.u_ram.backdoor.peek(handle) != '0) bad++;
    end
    check_true(bad == 0, $sformatf("%0d RAM words not swept", bad));
  endtask

  // Flip bits of one codeword in the RAM models
  task automatic flip_entry(int slot, int word, int first, int second);
    dut.u_entry.u_ram.backdoor.flip(slot, word * WORD_CODE_BITS + first);
    if (second >= 0) begin
      dut.u_entry.u_ram.backdoor.flip(slot, word * WORD_CODE_BITS + second);
      entry_poison[slot] = 1'b1;
    end
  endtask

  task automatic flip_handle(int handle, int first, int second);
    dut.u_handle.u_ram.backdoor.flip(handle, first);
    if (second >= 0) begin
      dut.u_handle.u_ram.backdoor.flip(handle, second);
      map_poison[handle] = 1'b1;
    end
  endtask

  task automatic flip_action(int slot, int first, int second);
    dut.u_action.u_ram.backdoor.flip(slot, first);
    if (second >= 0) begin
      dut.u_action.u_ram.backdoor.flip(slot, second);
      action_poison[slot] = 1'b1;
    end
  endtask

  // Compare the ECC_SHADOW records taken with the reference, exactly while no record was dropped
  task automatic check_shadow_records(string where);
    if (drops_seen == 0) begin
      check_true(shadow_records_seen == ref_records, $sformatf(
                 "%s: %0d ECC_SHADOW records, the reference gives %0d", where, shadow_records_seen,
                 ref_records));
      foreach (ref_records_of[slot]) begin
        check_true(shadow_records_of.exists(slot) && shadow_records_of[slot] == ref_records_of[slot],
                   $sformatf("%s: slot %0d has %0d ECC_SHADOW records, the reference gives %0d",
                             where, slot, shadow_records_of.exists(slot) ? shadow_records_of[slot] : 0,
                             ref_records_of[slot]));
      end
      foreach (shadow_records_of[slot]) begin
        check_true(ref_records_of.exists(slot), $sformatf(
                   "%s: slot %0d has an ECC_SHADOW record the reference does not give", where, slot));
      end
    end else begin
      check_true(shadow_records_seen <= ref_records && shadow_records_seen + drops_seen >= ref_records,
                 $sformatf("%s: %0d ECC_SHADOW records and %0d drops, the reference gives %0d", where,
                           shadow_records_seen, drops_seen, ref_records));
    end
  endtask

  task automatic clear_tallies();
    wait_cycles(20);
    check_shadow_records("ECC_SHADOW records");
    ref_records = 0;
    ref_records_of.delete();
    shadow_records_seen = 0;
    shadow_records_of.delete();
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

  // Write an entry with a chosen handle through the shuffler port
  task automatic write_entry_handle(int slot, int region_id, int handle);
    @(posedge clk);
    #1 load_entry(shuf_port, 1'b1, slot);
    shuf_port.entry_wr_valid  = 1'b1;
    shuf_port.entry_wr_region = REGION_W'(region_id);
    shuf_port.entry_wr_handle = HANDLE_W'(handle);
    do @(posedge clk); while (!(shuf_port.entry_req_valid && shuf_port.entry_req_ready));
    #1 shuf_port.entry_req_valid = 1'b0;
  endtask

  task automatic write_map(int handle, bit mapped, int slot);
    @(posedge clk);
    #1 load_handle(shuf_port, 1'b1, handle);
    shuf_port.handle_wr_mapped = mapped;
    shuf_port.handle_wr_slot   = SLOT_BITS'(slot);
    do @(posedge clk); while (!(shuf_port.handle_req_valid && shuf_port.handle_req_ready));
    #1 shuf_port.handle_req_valid = 1'b0;
  endtask

  // Read back a range of entries and handles so the scoreboard compares them
  task automatic read_back(int first_slot, int last_slot, int first_handle, int last_handle);
    for (int slot = first_slot; slot <= last_slot; slot++) entry_op(check_port, 1'b0, slot);
    for (int handle = first_handle; handle <= last_handle; handle++) begin
      handle_op(check_port, 1'b0, handle);
    end
    wait_cycles(4);
  endtask

  // Run one ECC walk request and return its outcome
  task automatic walk_row(atc_walk_ram_e ram, int row, output bit corrected,
                          output bit uncorrectable, output bit dropped);
    longint start;
    @(posedge clk);
    #1;
    walk_shadow.req_valid = 1'b1;
    walk_shadow.req_ram = ram;
    walk_shadow.req_row = WALK_ROW_W'(row);
    start = cycle;
    do @(posedge clk); while (!(walk_shadow.req_valid && walk_shadow.req_ready));
    #1 walk_shadow.req_valid = 1'b0;
    if (ram == WALK_SHADOW) ref_read(row, entry_poison[row]);
    do begin
      @(posedge clk);
      if (cycle - start > 200) $fatal(1, "walk of %s row %0d never answered", ram.name(), row);
    end while (!walk_shadow.rsp_valid);
    corrected = walk_shadow.rsp_corrected;
    uncorrectable = walk_shadow.rsp_uncorrectable;
    dropped = walk_shadow.rsp_dropped;
  endtask

  // Run a region flush on the shuffler port and time it
  task automatic flush_region(int region_id, output bit rebuilt, output int cycles);
    longint start;
    @(posedge clk);
    #1;
    shuf_port.flush_req_valid  = 1'b1;
    shuf_port.flush_req_region = REGION_W'(region_id);
    do @(posedge clk); while (!(shuf_port.flush_req_valid && shuf_port.flush_req_ready));
    start = cycle;
    #1 shuf_port.flush_req_valid = 1'b0;
    load_entry(check_port, 1'b0, 0);
    do begin
      @(posedge clk);
      check_true(
          !check_port.entry_req_ready && !shuf_port.handle_req_ready &&
                 !scrub_shadow.entry_req_ready && !walk_shadow.req_ready,
          "port open during a flush");
      if (cycle - start > 3 * SLOTS + 3 * HANDLE_COUNT) $fatal(1, "flush never answered");
    end while (!shuf_port.flush_rsp_valid);
    rebuilt = shuf_port.flush_rsp_rebuilt;
    cycles  = int'(cycle - start);
    // Apply the flush to the reference: a rebuilding flush reads every entry outside the range
    // and rewrites the unreadable ones, and every flush writes the entries in the range
    for (int slot = 0; slot < SLOTS; slot++) begin
      if ((slot >= region_cfg[region_id].base) &&
          (slot < region_cfg[region_id].base + region_cfg[region_id].size)) begin
        ref_write(slot);
      end else if (rebuilt) begin
        ref_read(slot, entry_poison[slot]);
        if (entry_poison[slot]) ref_write(slot);
      end
    end

    // Apply the flush to the model before the held read is taken
    for (int slot = 0; slot < SLOTS; slot++) begin
      if ((slot >= region_cfg[region_id].base) &&
          (slot < region_cfg[region_id].base + region_cfg[region_id].size)) begin
        entry_model[slot]  = '0;
        entry_poison[slot] = 1'b0;
      end
    end
    for (
        int slot = region_cfg[region_id].base;
        slot < region_cfg[region_id].base + region_cfg[region_id].size && slot < SLOTS;
        slot++
    ) begin
      action_model[slot]  = '0;
      action_poison[slot] = 1'b0;
    end
    for (int handle = 0; handle < HANDLE_COUNT; handle++) begin
      if (map_model[handle].mapped && (map_model[handle].slot >= region_cfg[region_id].base) &&
          (map_model[handle].slot < region_cfg[region_id].base + region_cfg[region_id].size)) begin
        map_model[handle] = '0;
      end
    end
    @(posedge clk);
    #1 check_port.entry_req_valid = 1'b0;
  endtask

  // Flush a region: entries, handles, rebuild of unreadable handle words
  task automatic flush_test();
    bit rebuilt;
    int cycles;
    atc_fault_t record;
    int handle_records;
    int entry_records;
    $display("shadow: flush of a clean region");
    reset_and_sweep(3);
    region_cfg = '0;
    region_cfg[2].enable = 1'b1;
    region_cfg[2].base = 12'd100;
    region_cfg[2].size = 13'd50;
    region_cfg[3].enable = 1'b1;
    region_cfg[3].base = 12'd200;
    region_cfg[3].size = 13'd16;
    for (int slot = 90; slot < 220; slot++) begin
      write_entry_handle(slot, (slot < 100 || slot >= 150) ? 1 : 2, slot + 1000);
      write_map(slot + 1000, 1'b1, slot);
    end
    write_map(3000, 1'b1, 120);
    clear_tallies();
    flush_region(3, rebuilt, cycles);
    $display("shadow: clean flush of 16 slots took %0d cycles", cycles);
    check_true(!rebuilt, "clean flush reports a rebuild");
    check_true(cycles <= HANDLE_COUNT + 2 * 16 + 16, $sformatf("clean flush took %0d cycles", cycles
               ));
    check_true(uncorrectable_seen == 0 && records_seen.size() == 0 && degrade_seen == '0,
               "clean flush raised a fault");
    for (int slot = 200; slot < 216; slot++) begin
      check_true(dut.u_entry.u_ram.backdoor.peek(slot) == '0, "flushed entry is the zero codeword");
    end
    read_back(190, 219, 1190, 1219);
    handle_op(check_port, 1'b0, 3000);

    $display("shadow: flush with unreadable handle and entry words");
    flip_handle(1095, 0, 5);
    flip_handle(3000, 1, 2);
    flip_handle(1120, 3, 4);
    flip_entry(160, 2, 7, 8);
    clear_tallies();
    flush_region(2, rebuilt, cycles);
    $display("shadow: rebuilding flush of 50 slots took %0d cycles", cycles);
    check_true(rebuilt, "rebuilding flush does not say so");
    check_true(cycles <= 2 * HANDLE_COUNT + SLOTS + 16, $sformatf(
               "rebuilding flush took %0d cycles", cycles));
    map_model[1095]   = '{1'b1, SLOT_BITS'(95)};
    map_poison[1095]  = 1'b0;
    map_model[3000]   = '0;
    map_poison[3000]  = 1'b0;
    map_model[1120]   = '0;
    map_poison[1120]  = 1'b0;
    entry_model[160]  = '0;
    entry_poison[160] = 1'b0;
    map_model[1160]   = map_model[1160];
    wait_cycles(20);
    check_true(uncorrectable_seen == 4, $sformatf(
               "flush counted %0d uncorrectable words, expected 4", uncorrectable_seen));
    check_true(degrade_seen == REGION_COUNT'(1 << 1), $sformatf(
               "flush degrade %b, expected the unreadable entry's region only", degrade_seen));
    handle_records = 0;
    entry_records  = 0;
    foreach (records_seen[index]) begin
      record = records_seen[index];
      if (record.code == FLT_ECC_HANDLE && record.detail == 1) handle_records++;
      if (record.code == FLT_ECC_SHADOW && record.slot == 12'(160) && record.region_valid &&
          record.region == 3'(1))
        entry_records++;
    end
    check_true(handle_records == 3 && entry_records == 1, $sformatf(
               "flush records: %0d handle, %0d entry", handle_records, entry_records));
    for (int slot = 100; slot < 150; slot++) begin
      check_true(dut.u_entry.u_ram.backdoor.peek(slot) == '0, "flushed entry is the zero codeword");
    end
    check_true(dut.u_entry.u_ram.backdoor.peek(160) == '0, "unreadable entry rewritten");
    read_back(88, 165, 1088, 1165);
    handle_op(check_port, 1'b0, 3000);
    wait_cycles(4);
    check_true(uncorrectable_seen == 4 && corrected_seen == 0,
               "words left unreadable by the flush");

    $display("shadow: reset in mid-flush and mid-walk, then a flush in the first cycle after");
    @(posedge clk);
    #1;
    shuf_port.flush_req_valid = 1'b1;
    shuf_port.flush_req_region = 3'd2;
    walk_shadow.req_valid = 1'b1;
    walk_shadow.req_ram = WALK_SHADOW;
    walk_shadow.req_row = 12'd5;
    do @(posedge clk); while (!(shuf_port.flush_req_valid && shuf_port.flush_req_ready));
    #1 shuf_port.flush_req_valid = 1'b0;
    wait_cycles(700);
    check_true(dut.flush_busy && walk_shadow.req_valid, "flush running and the walk waiting");
    fork
      reset_and_sweep(2);
      begin
        @(negedge clk);
        while (rst_n !== 1'b1 || !init.shadow_done) begin
          check_true(
              !shuf_port.flush_rsp_valid && !walk_shadow.rsp_valid &&
                     !walk_shadow.req_ready && !shuf_port.flush_req_ready,
              "flush or walk active across a reset");
          @(negedge clk);
        end
      end
    join
    shuf_port.flush_req_valid = 1'b1;
    #1;
    check_true(shuf_port.flush_req_ready && !walk_shadow.req_ready,
               "flush taken first in the first cycle after the sweep");
    @(posedge clk);
    #1 shuf_port.flush_req_valid = 1'b0;
    do @(posedge clk); while (!shuf_port.flush_rsp_valid);
    check_true(!shuf_port.flush_rsp_rebuilt, "flush after a reset found unreadable words");
    do @(posedge clk); while (!(walk_shadow.req_valid && walk_shadow.req_ready));
    #1 walk_shadow.req_valid = 1'b0;
    do @(posedge clk); while (!walk_shadow.rsp_valid);
    check_true(!walk_shadow.rsp_corrected && !walk_shadow.rsp_uncorrectable,
               "walk after a reset found errors");
    clear_model();
    region_cfg = '0;
  endtask

  // Walk each RAM: corrections written back, losses reported, newer writes kept
  task automatic walk_test();
    bit corrected;
    bit uncorrectable;
    bit dropped;
    logic [ENTRY_WORDS*WORD_CODE_BITS-1:0] saved_entry;
    logic [HANDLE_CODE_BITS-1:0] saved_map;
    logic [ACTION_CODE_BITS-1:0] saved_action;
    $display("shadow: walk of an entry with one flipped bit");
    clear_tallies();
    write_known_entry(700, 3);
    saved_entry = dut.u_entry.u_ram.backdoor.peek(700);
    flip_entry(700, 3, 17, -1);
    walk_row(WALK_SHADOW, 700, corrected, uncorrectable, dropped);
    check_true(corrected && !uncorrectable && !dropped, "entry walk outcome for one bit");
    check_true(dut.u_entry.u_ram.backdoor.peek(700) == saved_entry, "entry word written back");
    walk_row(WALK_SHADOW, 700, corrected, uncorrectable, dropped);
    check_true(!corrected && !uncorrectable && !dropped, "entry clean after the write-back");

    $display("shadow: walk of an entry with two flipped bits");
    flip_entry(700, 1, 3, 9);
    walk_row(WALK_SHADOW, 700, corrected, uncorrectable, dropped);
    check_true(!corrected && uncorrectable, "entry walk outcome for two bits");
    wait_cycles(12);
    check_true(corrected_seen == 1 && uncorrectable_seen == 1, "entry walk counts");
    check_true(
        records_seen.size() == 1 && records_seen[0].code == FLT_ECC_SHADOW &&
               records_seen[0].slot == 12'(700) && degrade_seen == REGION_COUNT'(1 << 3),
        "entry walk record and degrade");
    write_known_entry(700, 3);

    $display("shadow: entry write against a walk of the same slot");
    write_known_entry(701, 4);
    flip_entry(701, 2, 5, -1);
    fork
      walk_row(WALK_SHADOW, 701, corrected, uncorrectable, dropped);
      write_known_entry(701, 5);
    join
    check_true(!corrected && !uncorrectable, "write taken in the walk's cycle goes first");
    flip_entry(701, 4, 6, -1);
    fork
      walk_row(WALK_SHADOW, 701, corrected, uncorrectable, dropped);
      begin
        @(posedge clk);
        write_known_entry(701, 6);
      end
    join
    check_true(corrected && !uncorrectable, "walk taken first writes back");
    read_back(700, 701, 0, -1);

    $display("shadow: walk of the handle map");
    clear_tallies();
    write_map(900, 1'b1, 77);
    saved_map = dut.u_handle.u_ram.backdoor.peek(900);
    flip_handle(900, 4, -1);
    walk_row(WALK_HANDLE, 900, corrected, uncorrectable, dropped);
    check_true(corrected && !uncorrectable && !dropped, "handle walk outcome for one bit");
    check_true(dut.u_handle.u_ram.backdoor.peek(900) == saved_map, "handle word written back");
    flip_handle(900, 1, 8);
    walk_row(WALK_HANDLE, 900, corrected, uncorrectable, dropped);
    check_true(!corrected && uncorrectable, "handle walk outcome for two bits");
    wait_cycles(12);
    check_true(
        records_seen.size() == 1 && records_seen[0].code == FLT_ECC_HANDLE &&
               records_seen[0].detail == 0 && degrade_seen == '1,
        "handle walk record and degrade");
    write_map(900, 1'b1, 78);
    flip_handle(900, 2, -1);
    fork
      walk_row(WALK_HANDLE, 900, corrected, uncorrectable, dropped);
      begin
        @(posedge clk);
        write_map(900, 1'b1, 79);
      end
    join
    check_true(corrected, "handle walk taken first writes back");
    read_back(0, -1, 900, 900);

    $display("shadow: walk of the action bank");
    clear_tallies();
    region_cfg = '0;
    region_cfg[4].enable = 1'b1;
    region_cfg[4].base = 12'd790;
    region_cfg[4].size = 13'd20;
    action_op(1'b1, 1'b0, 800);
    saved_action = dut.u_action.u_ram.backdoor.peek(800);
    flip_action(800, 9, -1);
    fork
      walk_row(WALK_ACTION, 800, corrected, uncorrectable, dropped);
      begin
        @(posedge clk);
        #1;
        action.rd_valid = 1'b1;
        action.rd_slot  = SLOT_BITS'(801);
        repeat (20) @(posedge clk);
        #1 action.rd_valid = 1'b0;
      end
    join
    check_true(corrected && !uncorrectable && !dropped, "action walk outcome for one bit");
    check_true(dut.u_action.u_ram.backdoor.peek(800) == saved_action, "action word written back");
    flip_action(800, 3, 20);
    walk_row(WALK_ACTION, 800, corrected, uncorrectable, dropped);
    check_true(!corrected && uncorrectable, "action walk outcome for two bits");
    flip_action(2000, 5, 6);
    walk_row(WALK_ACTION, 2000, corrected, uncorrectable, dropped);
    check_true(uncorrectable, "action walk outside every region");
    wait_cycles(12);
    check_true(
        records_seen.size() == 2 && records_seen[0].code == FLT_ECC_ACTION &&
               records_seen[0].region_valid && records_seen[0].region == 3'(4) &&
               records_seen[1].code == FLT_ECC_ACTION && !records_seen[1].region_valid,
        "action walk records");
    check_true(degrade_seen == REGION_COUNT'(1 << 4), "action walk degrades the owning region");
    check_true(uncorrectable_seen == 2 && corrected_seen == 1, "action walk counts");
    action_op(1'b1, 1'b0, 800);
    action_op(1'b1, 1'b0, 2000);

    $display("shadow: action write against a walk of the same slot");
    flip_action(800, 11, -1);
    fork
      walk_row(WALK_ACTION, 800, corrected, uncorrectable, dropped);
      begin
        // Start writing in the cycle after the walk's read
        repeat (3) @(posedge clk);
        #1;
        action.wr_valid  = 1'b1;
        action.wr_slot   = SLOT_BITS'(800);
        action.wr_action = $urandom();
        @(posedge clk);
        #1 action.wr_valid = 1'b0;
      end
    join
    check_true(dropped && !corrected, "action write-back dropped after a newer write");
    action_op(1'b0, 1'b1, 800);
    wait_cycles(4);
    region_cfg = '0;
  endtask

  // Check the one record and the degrade of an uncorrectable entry read
  task automatic expect_entry_loss(int slot, bit region_valid, int region_id, string what);
    wait_cycles(12);
    check_true(uncorrectable_seen == 1, $sformatf(
               "%s: uncorrectable count %0d", what, uncorrectable_seen));
    check_true(records_seen.size() == 1, $sformatf("%s: %0d records", what, records_seen.size()));
    if (records_seen.size() == 1) begin
      check_true(
          records_seen[0].code == FLT_ECC_SHADOW && records_seen[0].slot == 12'(slot) &&
                 records_seen[0].region_valid == region_valid &&
                 (!region_valid || records_seen[0].region == 3'(region_id)),
          $sformatf(
          "%s: record region %0d valid %0d",
          what,
          records_seen[0].region,
          records_seen[0].region_valid
          ));
    end
    if (region_valid) begin
      check_true(degrade_seen == REGION_COUNT'(1 << region_id), $sformatf(
                 "%s: degrade %b, expected region %0d only", what, degrade_seen, region_id));
    end else begin
      check_true(degrade_seen == '1, $sformatf(
                 "%s: degrade %b, expected every region", what, degrade_seen));
    end
  endtask

  // Slot regions of ECC losses, flush against an open action walk, action words of a flush
  task automatic region_test();
    bit corrected;
    bit uncorrectable;
    bit dropped;
    bit rebuilt;
    int cycles;
    int writes;
    logic [ACTION_CODE_BITS-1:0] saved_action;
    region_cfg = '0;
    region_cfg[0].enable = 1'b1;
    region_cfg[0].base = 12'd128;
    region_cfg[0].size = 13'd64;
    region_cfg[6].enable = 1'b1;
    region_cfg[6].base = 12'd1024;
    region_cfg[6].size = 13'd16;

    $display("shadow: an unreadable entry takes its region from the slot");
    clear_tallies();
    write_known_entry(129, 0);
    flip_entry(129, 0, 1, 2);
    entry_op(check_port, 1'b0, 129);
    expect_entry_loss(129, 1'b1, 0, "word 0 lost in region 0");
    clear_tallies();
    flip_entry(140, 3, 5, 6);
    entry_op(shuf_port, 1'b0, 140);
    expect_entry_loss(140, 1'b1, 0, "free entry lost in region 0");
    clear_tallies();
    write_known_entry(1030, 6);
    flip_entry(1030, 0, 3, 4);
    walk_row(WALK_SHADOW, 1030, corrected, uncorrectable, dropped);
    check_true(uncorrectable && !corrected, "walk outcome of a lost word 0");
    expect_entry_loss(1030, 1'b1, 6, "word 0 lost in region 6 met by the walk");
    clear_tallies();
    write_known_entry(3000, 6);
    flip_entry(3000, 0, 7, 8);
    entry_op(check_port, 1'b0, 3000);
    expect_entry_loss(3000, 1'b0, 0, "word 0 lost outside every region");
    write_known_entry(1030, 6);
    write_known_entry(3000, 6);

    $display("shadow: a flush waits for an open action walk row");
    for (int slot = 128; slot < 192; slot += 7) action_op(1'b1, 1'b0, slot);
    action_op(1'b1, 1'b0, 150);
    action_op(1'b1, 1'b0, 200);
    action_op(1'b1, 1'b0, 127);
    flip_action(150, 3, 30);
    flip_action(130, 4, -1);
    flip_action(191, 0, 1);
    saved_action = dut.u_action.u_ram.backdoor.peek(200);
    clear_tallies();
    fork
      walk_row(WALK_ACTION, 2000, corrected, uncorrectable, dropped);
      begin
        // Keep the walk in its read with a lookup read on every cycle
        @(posedge clk);
        #1;
        action.rd_valid = 1'b1;
        action.rd_slot  = SLOT_BITS'(5);
        wait_cycles(4);
        repeat (40) begin
          @(posedge clk);
          check_true(dut.u_walk.active && shuf_port.flush_req_valid && !shuf_port.flush_req_ready,
                     "flush taken while an action walk row is open");
        end
        #1 action.rd_valid = 1'b0;
      end
      begin
        wait_cycles(2);
        flush_region(0, rebuilt, cycles);
      end
    join
    check_true(!corrected && !uncorrectable && !dropped, "action walk outcome beside a flush");
    check_true(!rebuilt, "flush with clean handle words reports a rebuild");

    $display("shadow: a flush leaves valid zero action words in its range");
    for (int slot = 128; slot < 192; slot++) begin
      check_true(dut.u_action.u_ram.backdoor.peek(slot) == '0, $sformatf(
                 "action word %0d not cleared by the flush", slot));
    end
    check_true(dut.u_action.u_ram.backdoor.peek(200) == saved_action,
               "flush touched an action word outside its range");
    check_true(dut.u_action.u_ram.backdoor.peek(127) != '0,
               "flush cleared the action word below its range");
    walk_row(WALK_ACTION, 150, corrected, uncorrectable, dropped);
    check_true(!corrected && !uncorrectable, "action word left unreadable by the flush");
    walk_row(WALK_ACTION, 191, corrected, uncorrectable, dropped);
    check_true(!corrected && !uncorrectable, "last action word of the range after the flush");
    for (int slot = 128; slot < 192; slot += 9) action_op(1'b0, 1'b1, slot);
    wait_cycles(12);
    check_true(uncorrectable_seen == 0 && records_seen.size() == 0 && degrade_seen == '0,
               "a flushed region degraded again");

    $display("shadow: a flush clears action words around shuffler action writes");
    for (int slot = 1024; slot < 1040; slot++) action_op(1'b1, 1'b0, slot);
    flip_action(1031, 2, 9);
    writes = 0;
    fork
      flush_region(6, rebuilt, cycles);
      begin
        // Write slots outside the range on most cycles of the flush
        for (int step = 0; step < 400; step++) begin
          @(posedge clk);
          #1;
          action.wr_valid  = ($urandom_range(0, 3) != 0);
          action.wr_slot   = SLOT_BITS'($urandom_range(300, 363));
          action.wr_action = $urandom();
          writes += int'(action.wr_valid);
        end
        @(posedge clk);
        #1 action.wr_valid = 1'b0;
      end
    join
    $display("shadow: flush of 16 slots beside %0d action writes took %0d cycles", writes, cycles);
    for (int slot = 1024; slot < 1040; slot++) begin
      check_true(dut.u_action.u_ram.backdoor.peek(slot) == '0, $sformatf(
                 "action word %0d not cleared beside action writes", slot));
    end
    for (int slot = 300; slot < 364; slot++) action_op(1'b0, 1'b1, slot);
    read_back(120, 200, 0, -1);
    read_back(1020, 1044, 0, -1);
    wait_cycles(12);
    check_true(uncorrectable_seen == 0 && degrade_seen == '0, "losses left after the flushes");
    region_cfg = '0;
  endtask

  // Entry port by number: the check stage, the shuffler, the scrub
  function automatic shadow_vif_t port_vif(int index);
    case (index % 3)
      0: return check_port;
      1: return shuf_port;
      default: return scrub_shadow;
    endcase
  endfunction

  // Write an entry with a chosen tail bit through a port
  task automatic write_entry_tail(shadow_vif_t vif, int slot, int region_id, bit tail);
    @(posedge clk);
    #1 load_entry(vif, 1'b1, slot);
    vif.entry_wr_valid  = 1'b1;
    vif.entry_wr_region = REGION_W'(region_id);
    vif.entry_wr_tail   = tail;
    do @(posedge clk); while (!(vif.entry_req_valid && vif.entry_req_ready));
    #1 vif.entry_req_valid = 1'b0;
  endtask

  // Read an entry on each of the three ports, so the scoreboard compares every field
  task automatic read_all_ports(int slot);
    entry_op(check_port, 1'b0, slot);
    entry_op(shuf_port, 1'b0, slot);
    entry_op(scrub_shadow, 1'b0, slot);
  endtask

  // Head and tail entries: the tail bit is written, stored under SECDED, corrected, walked,
  // flushed and returned on every port
  task automatic tail_test();
    // The tail bit sits above every other field
    localparam int TAIL_WORD = (1 + REGION_W + HANDLE_W + PRIORITY_W + NODE_W + ACTION_W + 2 * KW) / 64;
    bit corrected;
    bit uncorrectable;
    bit dropped;
    bit rebuilt;
    int cycles;
    logic [ENTRY_WORDS*WORD_CODE_BITS-1:0] saved_entry;
    region_cfg = '0;
    region_cfg[5].enable = 1'b1;
    region_cfg[5].acl = 1'b1;
    region_cfg[5].wide = 1'b1;
    region_cfg[5].base = 12'd1100;
    region_cfg[5].size = 13'd16;

    $display("shadow: head and tail entries on every port");
    clear_tallies();
    for (int pair = 0; pair < 4; pair++) begin
      write_entry_tail(port_vif(pair % 2), 1100 + 2 * pair, 5, 1'b0);
      write_entry_tail(port_vif(1 - pair % 2), 1101 + 2 * pair, 5, 1'b1);
    end
    for (int slot = 1100; slot < 1108; slot++) read_all_ports(slot);
    check_true(entry_model[1101].tail && !entry_model[1100].tail, "tail bits written as asked");

    $display("shadow: a single-bit error anywhere in a tail entry's row is corrected");
    saved_entry = dut.u_entry.u_ram.backdoor.peek(1101);
    for (int bit_index = 0; bit_index < ENTRY_WORDS * WORD_CODE_BITS; bit_index++) begin
      flip_entry(1101, 0, bit_index, -1);
      entry_op(port_vif(bit_index), 1'b0, 1101);
      flip_entry(1101, 0, bit_index, -1);
    end
    wait_cycles(12);
    check_true(corrected_seen == ENTRY_WORDS * WORD_CODE_BITS && uncorrectable_seen == 0, $sformatf(
               "tail word single-bit errors: %0d corrected, %0d uncorrectable", corrected_seen,
               uncorrectable_seen));
    check_true(dut.u_entry.u_ram.backdoor.peek(1101) == saved_entry, "tail entry row restored");

    $display("shadow: the walk writes back corrected head and tail entries");
    flip_entry(1101, TAIL_WORD, 40, -1);
    walk_row(WALK_SHADOW, 1101, corrected, uncorrectable, dropped);
    check_true(corrected && !uncorrectable, "tail entry walk outcome for one bit");
    check_true(dut.u_entry.u_ram.backdoor.peek(1101) == saved_entry, "tail entry written back");
    saved_entry = dut.u_entry.u_ram.backdoor.peek(1102);
    flip_entry(1102, TAIL_WORD, 3, -1);
    walk_row(WALK_SHADOW, 1102, corrected, uncorrectable, dropped);
    check_true(corrected && !uncorrectable, "head entry walk outcome for one bit");
    check_true(dut.u_entry.u_ram.backdoor.peek(1102) == saved_entry, "head entry written back");
    read_all_ports(1101);
    read_all_ports(1102);

    $display("shadow: a double-bit error in a tail entry's last word");
    clear_tallies();
    flip_entry(1103, TAIL_WORD, 2, 50);
    entry_op(scrub_shadow, 1'b0, 1103);
    wait_cycles(12);
    check_true(records_seen.size() == 1 && records_seen[0].code == FLT_ECC_SHADOW &&
               records_seen[0].slot == 12'(1103) && records_seen[0].region_valid &&
               records_seen[0].region == 3'(5) &&
               records_seen[0].detail == FAULT_DETAIL_W'(1 << TAIL_WORD),
               "tail entry loss record");
    check_true(degrade_seen == REGION_COUNT'(1 << 5), "tail entry loss degrades its region");

    $display("shadow: a flush clears head and tail entries");
    flush_region(5, rebuilt, cycles);
    check_true(!rebuilt, "flush of the wide region reports a rebuild");
    for (int slot = 1100; slot < 1108; slot++) read_all_ports(slot);
    check_true(!entry_model[1101].tail, "flushed tail entry keeps its tail bit");
    region_cfg = '0;
  endtask

  // Count the ECC_SHADOW records of one slot taken since the last clear
  function automatic int shadow_records_for(int slot);
    return shadow_records_of.exists(slot) ? shadow_records_of[slot] : 0;
  endfunction

  // Unreadable entries are reported once per spell, across reads on every port and the walk, and
  // a spell ends when the entry is written or read clean
  task automatic lost_once_test();
    bit corrected;
    bit uncorrectable;
    bit dropped;
    longint read_cycle;
    region_cfg = '0;
    region_cfg[1].enable = 1'b1;
    region_cfg[1].acl = 1'b1;
    region_cfg[1].wide = 1'b1;
    region_cfg[1].base = 12'd1200;
    region_cfg[1].size = 13'd64;

    $display("shadow: an unreadable tail entry read on every port and walked three times");
    write_entry_tail(shuf_port, 1200, 1, 1'b0);
    write_entry_tail(shuf_port, 1201, 1, 1'b1);
    clear_tallies();
    flip_entry(1201, 5, 10, 11);
    for (int round = 0; round < 3; round++) begin
      read_all_ports(1201);
      walk_row(WALK_SHADOW, 1201, corrected, uncorrectable, dropped);
      check_true(uncorrectable, "walk of the unreadable tail entry");
    end
    wait_cycles(12);
    check_true(uncorrectable_seen == 12, $sformatf(
               "uncorrectable count %0d for twelve reads, expected 12", uncorrectable_seen));
    check_true(shadow_records_for(1201) == 1 && records_seen.size() == 1, $sformatf(
               "unreadable tail entry: %0d records over twelve reads, expected 1",
               records_seen.size()));
    check_true(degrade_seen == REGION_COUNT'(1 << 1), "unreadable tail entry degrades its region");

    $display("shadow: a write ends the spell, and a new loss is reported again");
    write_entry_tail(check_port, 1201, 1, 1'b1);
    read_all_ports(1201);
    flip_entry(1201, 2, 0, 70);
    read_all_ports(1201);
    wait_cycles(12);
    check_true(shadow_records_for(1201) == 2, $sformatf(
               "tail entry lost again after a write: %0d records, expected 2",
               shadow_records_for(1201)));

    $display("shadow: a clean read ends the spell");
    flip_entry(1201, 2, 0, -1);
    flip_entry(1201, 2, 70, -1);
    entry_poison[1201] = 1'b0;
    entry_op(scrub_shadow, 1'b0, 1201);
    flip_entry(1201, 2, 0, 70);
    read_all_ports(1201);
    wait_cycles(12);
    check_true(shadow_records_for(1201) == 3, $sformatf(
               "tail entry lost after a clean read: %0d records, expected 3",
               shadow_records_for(1201)));

    $display("shadow: a write in the cycle after a read of an unreadable head entry");
    flip_entry(1200, 0, 20, 21);
    @(posedge clk);
    #1 load_entry(check_port, 1'b0, 1200);
    do @(posedge clk); while (!(check_port.entry_req_valid && check_port.entry_req_ready));
    read_cycle = cycle;
    #1 check_port.entry_req_valid = 1'b0;
    load_entry(shuf_port, 1'b1, 1200);
    shuf_port.entry_wr_valid  = 1'b1;
    shuf_port.entry_wr_region = 3'd1;
    shuf_port.entry_wr_tail   = 1'b0;
    do @(posedge clk); while (!(shuf_port.entry_req_valid && shuf_port.entry_req_ready));
    check_true(cycle == read_cycle + 1, "write not taken in the cycle after the read");
    #1 shuf_port.entry_req_valid = 1'b0;
    flip_entry(1200, 3, 20, 21);
    entry_op(check_port, 1'b0, 1200);
    entry_op(scrub_shadow, 1'b0, 1200);
    wait_cycles(12);
    check_true(shadow_records_for(1200) == 2, $sformatf(
               "head entry rewritten right after its read: %0d records, expected 2",
               shadow_records_for(1200)));
    write_entry_tail(shuf_port, 1200, 1, 1'b0);
    write_entry_tail(shuf_port, 1201, 1, 1'b1);

    $display("shadow: a region leaving degraded has its unreadable entries reported afresh");
    write_entry_tail(check_port, 1230, 1, 1'b1);
    flip_entry(1230, 4, 1, 2);
    entry_op(check_port, 1'b0, 1230);
    entry_op(shuf_port, 1'b0, 1230);
    @(posedge clk);
    #1 region_degraded[1] = 1'b1;
    wait_cycles(4);
    entry_op(scrub_shadow, 1'b0, 1230);
    wait_cycles(12);
    check_true(shadow_records_for(1230) == 1, $sformatf(
               "unreadable entry in a degraded region: %0d records, expected 1",
               shadow_records_for(1230)));
    #1 region_degraded[1] = 1'b0;
    wait_cycles(4);
    ref_lost.delete();
    entry_op(scrub_shadow, 1'b0, 1230);
    walk_row(WALK_SHADOW, 1230, corrected, uncorrectable, dropped);
    wait_cycles(12);
    check_true(shadow_records_for(1230) == 2, $sformatf(
               "unreadable entry after its region recovered: %0d records, expected 2",
               shadow_records_for(1230)));
    write_entry_tail(check_port, 1230, 1, 1'b1);

    $display("shadow: nine unreadable entries, one more than are remembered");
    clear_tallies();
    for (int index = 0; index < LOST_LIMIT + 1; index++) begin
      write_entry_tail(port_vif(index % 2), 1210 + index, 1, 1'(index % 2));
      flip_entry(1210 + index, index % ENTRY_WORDS, 30, 31);
    end
    for (int index = 0; index < LOST_LIMIT + 1; index++) entry_op(check_port, 1'b0, 1210 + index);
    wait_cycles(12);
    check_true(shadow_records_seen == LOST_LIMIT + 1, $sformatf(
               "first reads of nine lost entries: %0d records, expected 9", shadow_records_seen));
    for (int index = 0; index < LOST_LIMIT + 1; index++) entry_op(scrub_shadow, 1'b0, 1210 + index);
    wait_cycles(12);
    check_true(shadow_records_seen == LOST_LIMIT + 2 && shadow_records_for(1210 + LOST_LIMIT) == 2,
               $sformatf("second reads: %0d records, expected one more for the ninth entry",
                         shadow_records_seen));
    write_entry_tail(shuf_port, 1210, 1, 1'b0);
    for (int index = 1; index < LOST_LIMIT + 1; index++) entry_op(shuf_port, 1'b0, 1210 + index);
    wait_cycles(12);
    check_true(shadow_records_seen == LOST_LIMIT + 3 && shadow_records_for(1210 + LOST_LIMIT) == 3,
               $sformatf("reads after a place was freed: %0d records, expected one more",
                         shadow_records_seen));
    for (int index = 0; index < LOST_LIMIT + 1; index++) begin
      walk_row(WALK_SHADOW, 1210 + index, corrected, uncorrectable, dropped);
    end
    wait_cycles(12);
    check_true(shadow_records_seen == LOST_LIMIT + 3, $sformatf(
               "walk of the remembered entries: %0d records, expected no more", shadow_records_seen));
    clear_tallies();

    $display("shadow: a reset forgets every remembered entry, since the sweep rewrites them");
    reset_and_sweep(2);
    region_cfg[1].enable = 1'b1;
    write_entry_tail(shuf_port, 1211, 1, 1'b1);
    flip_entry(1211, 1, 5, 6);
    entry_op(check_port, 1'b0, 1211);
    wait_cycles(12);
    check_true(shadow_records_for(1211) == 1, "loss after a reset not reported");
    write_entry_tail(shuf_port, 1211, 1, 1'b1);
    clear_tallies();
    region_cfg = '0;
  endtask

  // Read corrected words faster than the counters take them and check none is lost
  task automatic backlog_test();
    int taken;
    int held;
    int lookups;
    $display("shadow: ECC tallies stay exact under a burst of corrected words");
    for (int index = 0; index < 200; index++) begin
      write_known_entry(1000 + index, 2);
      for (int word = 0; word < ENTRY_WORDS; word++) flip_entry(1000 + index, word, 11 + word, -1);
    end
    action_op(1'b1, 1'b0, 1300);
    flip_action(1300, 4, -1);
    clear_tallies();
    taken = 0;
    held = 0;
    lookups = 0;
    fork
      begin
        @(posedge clk);
        #1 load_entry(shuf_port, 1'b0, 1000);
        while (taken < 200) begin
          @(posedge clk);
          if (shuf_port.entry_req_ready) begin
            taken++;
            #1;
            if (taken < 200) load_entry(shuf_port, 1'b0, 1000 + taken);
            else shuf_port.entry_req_valid = 1'b0;
          end else begin
            held++;
          end
        end
      end
      begin
        for (int step = 0; step < 600; step++) begin
          @(posedge clk);
          #1;
          action.rd_valid = (step % 16) != 15;
          action.rd_slot  = SLOT_BITS'(1300);
          lookups += int'(action.rd_valid);
        end
        @(posedge clk);
        #1 action.rd_valid = 1'b0;
      end
    join
    wait_cycles(1500);
    $display("shadow: %0d reads held for %0d cycles, %0d lookups, %0d corrected strobes", taken,
             held, lookups, corrected_seen);
    check_true(held > 0, "the burst never held the port");
    check_true(corrected_seen == 200 * ENTRY_WORDS + lookups, $sformatf(
               "corrected count %0d, expected %0d", corrected_seen, 200 * ENTRY_WORDS + lookups));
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
    idle_port(scrub_shadow);
    region_cfg = '0;
    region_degraded = '0;
    walk_shadow.req_valid = 1'b0;
    walk_shadow.req_ram = WALK_SHADOW;
    walk_shadow.req_row = '0;
    action.wr_valid = 1'b0;
    action.wr_slot = '0;
    action.wr_action = '0;
    action.rd_valid = 1'b0;
    action.rd_slot = '0;
    fault.rec_ready = 1'b1;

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

    $display("shadow: random traffic on all three ports");
    fork
      random_port(shuf_port, RANDOM_CYCLES, 64, 40);
      random_port(check_port, RANDOM_CYCLES, 64, 50);
      random_port(scrub_shadow, RANDOM_CYCLES, 64, 90, 1'b1);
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

    $display("shadow: double-bit error in the action bank is flagged and counted, not recorded");
    clear_tallies();
    action_op(1'b1, 1'b0, 500);
    flip_action(500, 3, 30);
    action_op(1'b0, 1'b1, 500);
    wait_cycles(12);
    check_true(uncorrectable_seen == 1 && records_seen.size() == 0 && degrade_seen == '0,
               "action bank loss is counted here and recorded by the lookup unit");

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

    reset_and_sweep(2);
    walk_test();
    backlog_test();
    flush_test();
    region_test();
    tail_test();
    lost_once_test();
    wait_cycles(8);
    clear_tallies();

    check_true(
        check_entry_q.size() == 0 && shuf_entry_q.size() == 0 && scrub_entry_q.size() == 0 &&
                   check_map_q.size() == 0 && shuf_map_q.size() == 0,
        "responses left outstanding");

    // Take the results of the reduced-size walk
    wait (reduced_walk.done);
    checks += reduced_walk.checks;
    errors += reduced_walk.errors;
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
