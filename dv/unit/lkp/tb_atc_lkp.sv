// Lookup pipeline unit testbench

module tb_atc_lkp;
  import atc_pkg::*;

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int PHASE_COUNT = 3;

  typedef struct {
    int                 accept_cycle;
    logic [TAG_W-1:0]   tag;
    logic [TABLE_W-1:0] table_id;
    bit                 parity_error;
    bit                 no_table;
    bit                 fail_closed;
    bit                 flush;
    bit                 rsp_driven;
    bit                 rsp_hit;
    bit                 rsp_missing;
    bit                 rsp_parity_error;
    logic [SLOT_W-1:0]  rsp_index;
    bit                 uncorrectable;
  } lookup_t;

  typedef struct {
    atc_fault_code_e  code;
    logic [TAG_W-1:0] tag;
  } record_t;

  logic                 clk;
  logic                 rst_n;
  logic                 lookup_valid;
  logic                 lookup_ready;
  logic [KEY_WIDTH-1:0] lookup_key;
  logic [  TABLE_W-1:0] lookup_table;
  logic                 lookup_parity;
  logic [    TAG_W-1:0] lookup_tag;
  logic                 result_valid;
  logic                 result_hit;
  logic [   SLOT_W-1:0] result_slot;
  logic [ ACTION_W-1:0] result_action;
  logic [    TAG_W-1:0] result_tag;
  logic [ STATUS_W-1:0] result_status;

  atc_search_if search ();
  atc_action_if action ();
  atc_region_if region ();
  atc_override_if override ();
  atc_init_if init ();
  atc_fault_if fault ();

  atc_lkp dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_valid (lookup_valid),
      .lookup_ready (lookup_ready),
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
      .region       (region),
      .override     (override),
      .init         (init),
      .fault        (fault)
  );

  int                   cycle;
  int                   checks;
  int                   failures;
  int                   latency;
  int                   phase_latency         [PHASE_COUNT] = '{2, 7, 12};
  int                   slot_counter;
  int                   next_tag;

  // Traffic mix, percentages
  int                   request_percent;
  int                   bad_parity_percent;
  int                   override_percent;
  int                   missing_percent;
  int                   device_parity_percent;
  int                   hit_percent;
  int                   ecc_percent;
  int                   ready_percent;

  lookup_t              in_flight             [          $];
  record_t              record_expect         [          $];
  int                   records_expected;
  int                   records_received;
  int                   records_dropped;
  int                   status_count          [          6];
  int                   results;

  // Action bank model
  bit                   bank_read_q;
  logic    [SLOT_W-1:0] bank_slot_q;
  bit                   bank_uncorrectable_q;

  function automatic logic [ACTION_W-1:0] bank_action(logic [SLOT_W-1:0] slot);
    return {8'hA5, 12'(slot), 12'(~slot)};
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Region setup for a phase
  task automatic configure_regions();
    atc_region_cfg_t [REGION_COUNT-1:0] cfg;
    cfg = '0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      cfg[r].enable = (r != 5) && chance(85);
      cfg[r].acl = 1'($urandom());
      cfg[r].key_width = 8'd32;
      cfg[r].default_action = $urandom();
      cfg[r].fail_action = $urandom();
    end
    region.cfg = cfg;
    region.global_fail_action = $urandom();
  endtask

  // Reference result selection
  task automatic expected_result(
      input lookup_t lookup, output bit hit, output logic [SLOT_W-1:0] slot,
      output logic [ACTION_W-1:0] action_value, output atc_status_e status);
    atc_region_cfg_t cfg;
    cfg  = region.cfg[lookup.table_id];
    hit  = 1'b0;
    slot = '0;
    if (lookup.no_table) begin
      action_value = region.global_fail_action;
      status = ST_NO_TABLE;
    end else if (lookup.parity_error) begin
      action_value = cfg.fail_action;
      status = ST_KEY_PARITY;
    end else if (lookup.fail_closed) begin
      action_value = cfg.fail_action;
      status = ST_FAIL_CLOSED;
    end else if (lookup.rsp_missing || lookup.rsp_parity_error) begin
      action_value = cfg.fail_action;
      status = ST_DEVICE_ERROR;
    end else if (lookup.flush) begin
      action_value = cfg.default_action;
      status = ST_OK;
    end else if (lookup.rsp_hit && lookup.uncorrectable) begin
      action_value = cfg.fail_action;
      status = ST_ECC;
    end else if (lookup.rsp_hit) begin
      hit = 1'b1;
      slot = lookup.rsp_index;
      action_value = bank_action(lookup.rsp_index);
      status = ST_OK;
    end else begin
      action_value = cfg.default_action;
      status = ST_OK;
    end
  endtask

  // Sample before each clock edge
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    if (!rst_n) begin
      check(lookup_ready !== 1'b1, "lookup_ready during reset");
      in_flight.delete();
      record_expect.delete();
      records_expected = 0;
      records_received = 0;
      records_dropped = 0;
      bank_read_q = 1'b0;
      slot_counter = 0;
    end else begin
      // Ready rule
      check(lookup_ready == (init.all_done && search.slot_open), "lookup_ready rule broken");

      // Accepted request goes to the arbiter as it is
      check(search.req_valid == (lookup_valid && lookup_ready), "search request not in step");
      if (lookup_valid && lookup_ready) begin
        lookup_t lookup;
        check(search.req_word == {1'b0, lookup_table, lookup_key}, "search word wrong");
        lookup.accept_cycle = cycle;
        lookup.tag = lookup_tag;
        lookup.table_id = lookup_table;
        lookup.parity_error = ^{lookup_key, lookup_table, lookup_parity};
        lookup.no_table = !region.cfg[lookup_table].enable;
        lookup.fail_closed = region.fail_closed[lookup_table] || override.repair[lookup_table];
        lookup.flush = override.flush[lookup_table];
        lookup.rsp_driven = 1'b0;
        lookup.uncorrectable = 1'b0;
        in_flight.push_back(lookup);
      end

      // Action read at the response cycle, only for a hit whose result takes its action
      bank_read_q = 1'b0;
      foreach (in_flight[i]) begin
        if (in_flight[i].accept_cycle + latency + 2 == cycle) begin
          bit uses_action;
          uses_action = in_flight[i].rsp_hit && !in_flight[i].rsp_missing &&
              !in_flight[i].rsp_parity_error && !in_flight[i].no_table &&
              !in_flight[i].parity_error && !in_flight[i].fail_closed && !in_flight[i].flush;
          check(in_flight[i].rsp_driven, "response not driven");
          check(action.rd_valid == uses_action, $sformatf(
                "action read %0b for hit %0b, result using it %0b", action.rd_valid,
                in_flight[i].rsp_hit, uses_action));
          if (action.rd_valid) begin
            check(action.rd_slot == in_flight[i].rsp_index, "action read at the wrong slot");
            in_flight[i].uncorrectable = chance(ecc_percent);
            bank_read_q = 1'b1;
            bank_slot_q = action.rd_slot;
            bank_uncorrectable_q = in_flight[i].uncorrectable;
          end
        end
      end

      // Result in cycle L+4, nothing otherwise
      if (in_flight.size() != 0 && in_flight[0].accept_cycle + latency + 4 == cycle) begin
        lookup_t                    lookup;
        bit                         hit;
        logic        [  SLOT_W-1:0] slot;
        logic        [ACTION_W-1:0] action_value;
        atc_status_e                status;
        lookup = in_flight.pop_front();
        expected_result(lookup, hit, slot, action_value, status);
        check(result_valid == 1'b1, $sformatf(
              "no result for the lookup of cycle %0d", lookup.accept_cycle));
        check(result_tag == lookup.tag, "result tag");
        check(result_status == status, $sformatf("status %0d, expected %0d", result_status, status
              ));
        check(result_hit == hit, "result hit");
        check(result_slot == slot, "result slot");
        check(result_action == action_value, $sformatf(
              "action %08h, expected %08h", result_action, action_value));
        status_count[status]++;
        results++;

        // Counters and region status
        check(fault.event_strobe[EV_SEARCHES] == 1'b1, "EV_SEARCHES not strobed");
        check(fault.event_strobe[EV_NO_TABLE] == (status == ST_NO_TABLE), "EV_NO_TABLE");
        check(fault.event_strobe[EV_KEY_PARITY] == (status == ST_KEY_PARITY), "EV_KEY_PARITY");
        check(fault.event_strobe[EV_FAIL_CLOSED_RESULTS] == (status == ST_FAIL_CLOSED),
              "EV_FAIL_CLOSED_RESULTS");
        check(fault.event_strobe[EV_SEARCH_DEVICE_ERROR] == (status == ST_DEVICE_ERROR),
              "EV_SEARCH_DEVICE_ERROR");
        check(fault.event_strobe[EV_ACTION_ECC] == (status == ST_ECC), "EV_ACTION_ECC");
        check(fault.degrade == ((status == ST_ECC) ? REGION_COUNT'(1) << lookup.table_id : '0),
              "degrade pulse");
        if (status == ST_KEY_PARITY || status == ST_DEVICE_ERROR || status == ST_ECC) begin
          record_t record;
          record.code = (status == ST_KEY_PARITY) ? FLT_KEY_PARITY :
              (status == ST_DEVICE_ERROR) ? FLT_SEARCH_DEVICE_ERROR : FLT_ECC_ACTION;
          record.tag = lookup.tag;
          record_expect.push_back(record);
          records_expected++;
        end
      end else begin
        check(result_valid == 1'b0, "result without a lookup");
        check(fault.event_strobe == '0, "event strobe without a result");
        check(fault.degrade == '0, "degrade without a result");
      end
      check(fault.fail_close == '0 && fault.recover == '0, "lookup drives fail_close or recover");

      // Fault records, in order, some dropped
      if (fault.rec_valid && fault.rec_ready) begin
        bit found;
        records_received++;
        found = 1'b0;
        while (record_expect.size() != 0 && !found) begin
          record_t expected;
          expected = record_expect.pop_front();
          found = (expected.code == fault.rec.code) &&
              (expected.tag == fault.rec.detail[TAG_W-1:0]);
        end
        check(found, $sformatf(
              "fault record %0h tag %0d not expected", fault.rec.code, fault.rec.detail[TAG_W-1:0]
              ));
        check(fault.rec.region_valid == 1'b1, "record without a region");
      end
      if (fault.rec_drop) begin
        records_dropped++;
      end

      slot_counter = (slot_counter == SLOT_PERIOD - 1) ? 0 : slot_counter + 1;
    end
    cycle++;
  end

  // Drive inputs for the cycle just begun
  always @(negedge clk) begin
    // Arbiter side: slot pattern and search responses
    search.slot_open = (slot_counter != SLOT_PERIOD - 1);
    search.rsp_valid = 1'b0;
    search.rsp_hit = 1'b0;
    search.rsp_index = '0;
    search.rsp_parity_error = 1'b0;
    search.rsp_missing = 1'b0;
    foreach (in_flight[i]) begin
      if (in_flight[i].accept_cycle + latency + 2 == cycle) begin
        in_flight[i].rsp_driven = 1'b1;
        in_flight[i].rsp_missing = chance(missing_percent);
        in_flight[i].rsp_parity_error = !in_flight[i].rsp_missing && chance(device_parity_percent);
        in_flight[i].rsp_hit = !in_flight[i].rsp_missing && chance(hit_percent);
        in_flight[i].rsp_index = SLOT_W'($urandom());
        search.rsp_valid = 1'b1;
        search.rsp_hit = in_flight[i].rsp_hit;
        search.rsp_index = in_flight[i].rsp_index;
        search.rsp_parity_error = in_flight[i].rsp_parity_error;
        search.rsp_missing = in_flight[i].rsp_missing;
      end
    end

    // Action bank, one cycle after the read
    action.rd_action = bank_read_q ? bank_action(bank_slot_q) : ACTION_W'($urandom());
    action.rd_uncorrectable = bank_read_q ? bank_uncorrectable_q : 1'($urandom());

    // Overrides change every cycle
    region.fail_closed = chance(override_percent) ? REGION_COUNT'($urandom()) : '0;
    override.flush = chance(override_percent) ? REGION_COUNT'($urandom()) : '0;
    override.repair = chance(override_percent) ? REGION_COUNT'($urandom()) : '0;

    // Lookup requests
    lookup_valid = chance(request_percent);
    lookup_key = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    lookup_table = TABLE_W'($urandom());
    lookup_tag = TAG_W'(next_tag);
    next_tag++;
    lookup_parity = ^{lookup_key, lookup_table};
    if (chance(bad_parity_percent)) begin
      lookup_parity = !lookup_parity;
    end

    fault.rec_ready = chance(ready_percent);
  end

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain_and_check(string label);
    request_percent = 0;
    ready_percent   = 100;
    run_cycles(DEVICE_LATENCY_MAX + 10);
    check(in_flight.size() == 0, $sformatf(
          "%s: %0d lookups without a result", label, in_flight.size()));
    check(records_received + records_dropped == records_expected, $sformatf(
          "%s: records received %0d + dropped %0d != expected %0d",
          label,
          records_received,
          records_dropped,
          records_expected
          ));
    $display("cycle %0d: %s drained, %0d results, records %0d received %0d dropped", cycle, label,
             results, records_received, records_dropped);
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    failures = 0;
    next_tag = 0;
    results = 0;
    rst_n = 1'b0;
    request_percent = 0;
    bad_parity_percent = 0;
    override_percent = 0;
    missing_percent = 0;
    device_parity_percent = 0;
    hit_percent = 50;
    ecc_percent = 0;
    ready_percent = 100;
    region.started = 1'b0;
    region.device_latency = LATENCY_W'(DEVICE_LATENCY_MAX);
    region.scrub_enable = 1'b0;
    region.degraded = '0;
    override.busy_valid = 1'b0;
    override.busy_slot = '0;
    init.arb_done = 1'b0;
    init.arb_error = 1'b0;
    init.shadow_done = 1'b0;
    init.trie_done = 1'b0;
    init.free_done = 1'b0;
    bank_read_q = 1'b0;
    configure_regions();

    for (int phase = 0; phase < PHASE_COUNT; phase++) begin
      // Reset under traffic, then init not yet done
      latency = phase_latency[phase];
      rst_n = 1'b0;
      region.started = 1'b0;
      region.device_latency = LATENCY_W'(latency);
      init.arb_done = 1'b0;
      init.shadow_done = 1'b0;
      run_cycles(2);
      @(negedge clk);
      rst_n = 1'b1;
      configure_regions();
      $display("cycle %0d: phase %0d, latency %0d", cycle, phase, latency);
      request_percent = 100;
      run_cycles(5);
      region.started = 1'b1;
      run_cycles(10);
      init.arb_done  = 1'b1;
      init.trie_done = 1'b1;
      init.free_done = 1'b1;
      run_cycles(10);
      @(negedge clk);
      init.shadow_done = 1'b1;

      // Clean full-rate traffic
      request_percent  = 100;
      run_cycles(500);

      // Every error source at once, slow fault sink
      bad_parity_percent = 10;
      override_percent = 15;
      missing_percent = 8;
      device_parity_percent = 8;
      ecc_percent = 15;
      ready_percent = 50;
      request_percent = 80;
      run_cycles(4000);
      drain_and_check($sformatf("phase %0d", phase));

      // Traffic the next reset cuts
      request_percent = 90;
      run_cycles(100 + $urandom_range(50));
    end

    drain_and_check("last phase");
    $display(
        "statuses: ok %0d, key parity %0d, device error %0d, no table %0d, ecc %0d, fail closed %0d",
        status_count[ST_OK], status_count[ST_KEY_PARITY], status_count[ST_DEVICE_ERROR],
        status_count[ST_NO_TABLE], status_count[ST_ECC], status_count[ST_FAIL_CLOSED]);
    foreach (status_count[i]) begin
      check(status_count[i] > 20, $sformatf("status %0d seen only %0d times", i, status_count[i]));
    end
    if (failures != 0) begin
      $fatal(1, "FAIL: %0d of %0d checks failed", failures, checks);
    end
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
