// Bus arbiter unit testbench

module tb_atc_arb
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    parameter int SLOT_PERIOD = atc_pkg::SLOT_PERIOD,
    parameter int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int WORD_W = KEY_WIDTH + TABLE_W + 1
);

  localparam int WATCHDOG_CYCLES = 600000;
  localparam int START_WAIT = DEVICE_LATENCY_MAX + 2;
  localparam int PASS_CYCLES_MAX = 640000;
  localparam int PHASE_COUNT = 12;
  localparam int FOLLOW_MAX = 16;
  localparam int RANDOM_PHASES = 3;
  localparam int LAST_PASS = SWEEP_PASSES - 1;

  // Response kinds of the device model
  localparam int KIND_NORMAL = 0;
  localparam int KIND_DROP = 1;
  localparam int KIND_WRONG_TAG = 2;
  localparam int KIND_PARITY = 3;

  // Owners as the testbench sees them
  localparam int OWNER_NONE = 0;
  localparam int OWNER_SEARCH = 1;
  localparam int OWNER_SHUF = 2;
  localparam int OWNER_SCRUB = 3;
  localparam int OWNER_SWEEP = 4;

  // Event bits in the expected-event map
  localparam int EVENT_MISSING = 0;
  localparam int EVENT_EXTRA = 1;
  localparam int EVENT_WRONG_TAG = 2;

  typedef struct {
    int                    due;
    logic [TCAM_TAG_W-1:0] tag;
    logic [TCAM_TAG_W-1:0] bad_tag;
    int                    kind;
    logic                  hit;
    logic [SLOT_W-1:0]     index;
    logic [WORD_W-1:0]     data;
    logic                  entry_valid;
    bit                    stale;
  } device_rsp_t;

  typedef struct {
    int                due;
    bit                missing;
    bit                error;
    logic              hit;
    logic [SLOT_W-1:0] index;
    logic [WORD_W-1:0] data;
    logic              entry_valid;
  } owner_rsp_t;

  typedef struct {
    int                    at_cycle;
    atc_fault_code_e       code;
    logic [11:0]           slot;
    logic                  region_valid;
    logic [REGION_W-1:0]   region;
    logic [TCAM_TAG_W-1:0] expected_tag;
    logic [TCAM_TAG_W-1:0] received_tag;
    logic [TCAM_OP_W-1:0]  op;
  } record_t;

  typedef struct {
    bit                   valid;
    int                   owner;
    logic [TCAM_OP_W-1:0] op;
    logic [SLOT_W-1:0]    index;
    logic [WORD_W-1:0]    data;
    logic                 word_sel;
  } bus_op_t;

  logic                  clk;
  logic                  rst_n;

  logic                  tcam_cmd_valid;
  logic [ TCAM_OP_W-1:0] tcam_cmd_op;
  logic [    SLOT_W-1:0] tcam_cmd_index;
  logic [TCAM_TAG_W-1:0] tcam_cmd_tag;
  logic [    WORD_W-1:0] tcam_cmd_data;
  logic                  tcam_cmd_word_sel;
  logic                  tcam_cmd_parity;
  logic                  tcam_rsp_valid;
  logic [TCAM_TAG_W-1:0] tcam_rsp_tag;
  logic                  tcam_rsp_hit;
  logic [    SLOT_W-1:0] tcam_rsp_index;
  logic [    WORD_W-1:0] tcam_rsp_data;
  logic                  tcam_rsp_entry_valid;
  logic                  tcam_rsp_parity_error;

  atc_search_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) search ();
  atc_dev_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) shuf_dev ();
  atc_dev_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) scrub_dev ();
  atc_region_if region ();
  atc_init_if init ();
  atc_sweep_hold_if #(.SLOT_COUNT(SLOT_COUNT)) sweep_hold ();
  atc_fault_if fault ();

  atc_arb #(
      .SLOT_COUNT        (SLOT_COUNT),
      .KEY_WIDTH         (KEY_WIDTH),
      .SLOT_PERIOD       (SLOT_PERIOD),
      .DEVICE_LATENCY_MAX(DEVICE_LATENCY_MAX)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tcam_cmd_valid       (tcam_cmd_valid),
      .tcam_cmd_op          (tcam_cmd_op),
      .tcam_cmd_index       (tcam_cmd_index),
      .tcam_cmd_tag         (tcam_cmd_tag),
      .tcam_cmd_data        (tcam_cmd_data),
      .tcam_cmd_word_sel    (tcam_cmd_word_sel),
      .tcam_cmd_parity      (tcam_cmd_parity),
      .tcam_rsp_valid       (tcam_rsp_valid),
      .tcam_rsp_tag         (tcam_rsp_tag),
      .tcam_rsp_hit         (tcam_rsp_hit),
      .tcam_rsp_index       (tcam_rsp_index),
      .tcam_rsp_data        (tcam_rsp_data),
      .tcam_rsp_entry_valid (tcam_rsp_entry_valid),
      .tcam_rsp_parity_error(tcam_rsp_parity_error),
      .search               (search),
      .shuf_port            (shuf_dev),
      .scrub_port           (scrub_dev),
      .region               (region),
      .init                 (init),
      .sweep_hold           (sweep_hold),
      .fault                (fault)
  );

  // Test state
  int cycle;
  int checks;
  int failures;
  int latency;
  int phase_latency[PHASE_COUNT] = '{2, 7, 12, 8, 5, 12, 2, 12, 7, 3, 5, 12};
  int phase_fail_passes[PHASE_COUNT] = '{0, 2, 4, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int phase_failures_start;

  // Traffic mix, percentages
  int search_percent;
  int shuf_percent;
  int scrub_percent;
  int drop_percent;
  int wrong_tag_percent;
  int parity_percent;
  int extra_percent;
  int stale_extra_percent;
  int ready_percent;

  // Device model and expectations
  device_rsp_t device_queue[$];
  owner_rsp_t search_expect[$];
  owner_rsp_t shuf_expect[$];
  owner_rsp_t scrub_expect[$];
  record_t record_expect[$];
  bit [2:0] event_expect[int];
  bus_op_t bus_expect;

  // Accounting per reset
  int records_expected;
  int records_received;
  int records_dropped;
  int records_skipped;
  int sweep_records_expected;
  int sweep_records_received;

  // Schedule model
  int slot_model;
  int credit_model;
  int earn_model;
  bit credit_taken_model;

  // Sweep model
  int started_cycle;
  int sweep_next_index;
  int sweep_passes_done;
  int sweep_fail_passes;
  int sweep_error_index[SWEEP_PASSES];
  int sweep_pass_errors;
  int sweep_op_pass;
  bit sweep_pass_failed[SWEEP_PASSES];
  bit done_seen;

  // Planned sweep failures, kind by pass * SLOT_COUNT + slot
  int sweep_plan[int];

  // Slots that failed the last sweep pass and the free map has not taken yet
  bit sweep_failures[int];
  bit hold_expect[int];
  bit hold_known;
  bit hold_lost_expect;
  int hold_kept;
  int hold_taken;
  bit hold_wait;
  logic [SLOT_W-1:0] hold_wait_slot;
  int hold_ready_percent;
  bit hold_long_stalls;
  bit hold_stretch_low;
  int hold_stretch_left;
  int hold_low_cycles;
  int last_sweep_cycle;

  // Region status requests after a lost sweep: the cycle the lost flag rose, and the pulses seen
  bit lost_seen;
  int lost_rise_cycle;
  int lost_pulses;

  // Measurements
  int reserved_busy_slots;
  int reserved_scrub_grants;
  int shuf_wait;
  int shuf_wait_max;
  int pass_cycles;
  int search_count;
  int open_cycles;
  int fault_injected;

  // Requesters
  bit search_drive;
  logic [WORD_W-1:0] search_word;
  atc_tcam_op_e search_op;
  bit search_pairs;
  bit shuf_hold;
  bit scrub_hold;

  // Response kinds seen on each lookup op: SEARCH, LOAD_KEY, SEARCH_WIDE
  int search_op_kinds[3][4];

  function automatic logic [WORD_W-1:0] random_word();
    logic [159:0] bits;
    bits = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    return bits[WORD_W-1:0];
  endfunction

  function automatic logic [TCAM_OP_W-1:0] random_update_op();
    case ($urandom_range(
        3
    ))
      0: return TCAM_WRITE_DATA;
      1: return TCAM_WRITE_MASK_VALID;
      2: return TCAM_READ;
      default: return TCAM_INVALIDATE;
    endcase
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Lookup ops: mostly LOAD_KEY then SEARCH_WIDE as the lookup pipeline pairs them, some of
  // every op in any order
  function automatic atc_tcam_op_e next_search_op(atc_tcam_op_e last_op);
    if (search_pairs) begin
      return (last_op == TCAM_LOAD_KEY) ? TCAM_SEARCH_WIDE : TCAM_LOAD_KEY;
    end
    if (last_op == TCAM_LOAD_KEY && chance(80)) begin
      return TCAM_SEARCH_WIDE;
    end
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3, 4: return TCAM_SEARCH;
      5, 6, 7: return TCAM_LOAD_KEY;
      default: return TCAM_SEARCH_WIDE;
    endcase
  endfunction

  function automatic int search_op_number(logic [TCAM_OP_W-1:0] op);
    case (op)
      TCAM_LOAD_KEY: return 1;
      TCAM_SEARCH_WIDE: return 2;
      default: return 0;
    endcase
  endfunction

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Constant inputs
  assign region.cfg = '0;
  assign region.global_fail_action = '0;
  assign region.scrub_enable = 1'b0;
  assign region.degraded = '0;
  assign region.fail_closed = '0;
  assign init.shadow_done = 1'b1;
  assign init.trie_done = 1'b1;
  assign init.free_done = 1'b1;

  // Clear expectations that a reset cancels
  task automatic forget_in_flight();
    foreach (device_queue[i]) device_queue[i].stale = 1'b1;
    search_expect.delete();
    shuf_expect.delete();
    scrub_expect.delete();
    record_expect.delete();
    event_expect.delete();
    bus_expect.valid = 1'b0;
    records_expected = 0;
    records_received = 0;
    records_dropped = 0;
    records_skipped = 0;
    sweep_records_expected = 0;
    sweep_records_received = 0;
    slot_model = 0;
    credit_model = 0;
    earn_model = 0;
    credit_taken_model = 1'b0;
    shuf_wait = 0;
    started_cycle = -1;
    sweep_next_index = 0;
    sweep_passes_done = 0;
    sweep_pass_errors = 0;
    foreach (sweep_pass_failed[i]) sweep_pass_failed[i] = 1'b0;
    done_seen = 1'b0;
    sweep_failures.delete();
    hold_expect.delete();
    hold_known = 1'b0;
    hold_lost_expect = 1'b0;
    hold_kept = 0;
    hold_taken = 0;
    hold_wait = 1'b0;
    hold_low_cycles = 0;
    last_sweep_cycle = -1;
    lost_seen = 1'b0;
    lost_rise_cycle = -1;
    lost_pulses = 0;
  endtask

  task automatic add_event(int at_cycle, int event_bit);
    bit [2:0] events;
    events = event_expect.exists(at_cycle) ? event_expect[at_cycle] : 3'b000;
    events[event_bit] = 1'b1;
    event_expect[at_cycle] = events;
  endtask

  // Queue an expected record in the order the arbiter reports them
  task automatic add_record(record_t record);
    int position;
    position = record_expect.size();
    while (position > 0 && record_expect[position-1].at_cycle > record.at_cycle) begin
      position--;
    end
    record_expect.insert(position, record);
    records_expected++;
  endtask

  // Record what an injected response fault must produce
  task automatic expect_fault(int at_cycle, int kind, int owner, logic [TCAM_OP_W-1:0] op,
                              logic [SLOT_W-1:0] index, logic [WORD_W-1:0] data,
                              logic [TCAM_TAG_W-1:0] tag, logic [TCAM_TAG_W-1:0] bad_tag);
    record_t record;
    record.at_cycle = at_cycle;
    record.code = (kind == KIND_DROP) ? FLT_MISSING_RSP : FLT_WRONG_TAG;
    record.slot = 12'(index);
    record.region_valid = (owner == OWNER_SEARCH);
    record.region = data[KEY_WIDTH+:TABLE_W];
    record.expected_tag = tag;
    record.received_tag = bad_tag;
    record.op = op;
    add_record(record);
    add_event(at_cycle, (kind == KIND_DROP) ? EVENT_MISSING : EVENT_WRONG_TAG);
    fault_injected++;
  endtask

  // Compare a delivered response with the front of its owner queue
  task automatic check_owner(string name, ref owner_rsp_t queue[$], input logic valid,
                             input logic error, input logic missing, input logic hit,
                             input logic [SLOT_W-1:0] index, input logic [WORD_W-1:0] data,
                             input logic entry_valid, input bit full_fields);
    owner_rsp_t expected;
    if (queue.size() != 0 && queue[0].due < cycle) begin
      check(1'b0, $sformatf("%s response due in cycle %0d not delivered", name, queue[0].due));
      void'(queue.pop_front());
    end
    if (valid !== 1'b1) begin
      return;
    end
    if (queue.size() == 0) begin
      check(1'b0, $sformatf("%s response with nothing expected", name));
      return;
    end
    expected = queue.pop_front();
    check(expected.due == cycle, $sformatf(
          "%s response in cycle %0d, expected %0d", name, cycle, expected.due));
    check(missing == expected.missing, $sformatf(
          "%s missing %0b, expected %0b", name, missing, expected.missing));
    check(error == expected.error, $sformatf(
          "%s error %0b, expected %0b", name, error, expected.error));
    if (!expected.missing) begin
      check(hit == expected.hit, $sformatf("%s hit mismatch", name));
      check(index == expected.index, $sformatf(
            "%s index %0d, expected %0d", name, index, expected.index));
      if (full_fields) begin
        check(data == expected.data, $sformatf("%s data mismatch", name));
        check(entry_valid == expected.entry_valid, $sformatf("%s entry valid mismatch", name));
      end
    end else begin
      check(hit == 1'b0, $sformatf("%s hit set on a missing response", name));
    end
  endtask

  // Take a fault record from the arbiter
  task automatic receive_record(atc_fault_t record);
    bit found;
    records_received++;
    if (record.code == FLT_INIT_SWEEP_ERROR) begin
      sweep_records_received++;
      check(sweep_records_received <= sweep_records_expected, "unexpected INIT_SWEEP_ERROR");
      check(record.detail == sweep_pass_errors, $sformatf(
            "sweep record counts %0d failed slots, expected %0d", record.detail, sweep_pass_errors
            ));
      return;
    end
    found = 1'b0;
    while (record_expect.size() != 0 && !found) begin
      record_t expected;
      expected = record_expect.pop_front();
      // Match on every field, tags included, since dropped records leave gaps
      if (expected.code == record.code && expected.slot == record.slot &&
          expected.region_valid == record.region_valid &&
          (!expected.region_valid || expected.region == record.region) &&
          (record.code == FLT_EXTRA_RSP ||
           record.detail[8+:TCAM_TAG_W] == expected.expected_tag) &&
          (record.code == FLT_MISSING_RSP ||
           record.detail[TCAM_TAG_W-1:0] == expected.received_tag) &&
          record.detail[16+:TCAM_OP_W] == expected.op) begin
        found = 1'b1;
      end else begin
        records_skipped++;
      end
    end
    check(found, $sformatf("fault record code %0h slot %0d not expected", record.code, record.slot
          ));
  endtask

  // Sample every cycle just before the clock edge
  always @(posedge clk) begin
    bit            running;
    bit            reserved;
    bit            search_take;
    bit            expect_credit;
    bit            expect_shuf;
    bit            expect_scrub;
    bus_op_t       next_bus;
    bit      [2:0] events_seen;
    bit      [2:0] events_wanted;

    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    if (!rst_n) begin
      check(shuf_dev.req_ready !== 1'b1 && scrub_dev.req_ready !== 1'b1, "grant during reset");
      check(sweep_hold.valid !== 1'b1, "slot offered to the free map during reset");
      forget_in_flight();
      if (tcam_cmd_valid === 1'b1) begin
        device_rsp_t stale_rsp;
        stale_rsp.due = cycle + latency;
        stale_rsp.tag = tcam_cmd_tag;
        stale_rsp.bad_tag = tcam_cmd_tag;
        stale_rsp.kind = KIND_NORMAL;
        stale_rsp.hit = 1'b0;
        stale_rsp.index = '0;
        stale_rsp.data = '0;
        stale_rsp.entry_valid = 1'b0;
        stale_rsp.stale = 1'b1;
        device_queue.push_back(stale_rsp);
      end
    end else begin
      running  = (init.arb_done === 1'b1);
      reserved = (slot_model == SLOT_PERIOD - 1);

      // Slot counter seen by the lookup side
      check(search.slot_open == !reserved, "slot_open out of step with the slot period");

      // Bus command against the granted op or the sweep
      if (tcam_cmd_valid) begin
        check(tcam_cmd_parity == ^{tcam_cmd_op, tcam_cmd_index, tcam_cmd_data},
              "bad command parity");
        foreach (device_queue[i]) begin
          if (!device_queue[i].stale && device_queue[i].due >= cycle) begin
            check(device_queue[i].tag != tcam_cmd_tag, "tag reused while in flight");
          end
        end
      end
      if (bus_expect.valid) begin
        check(tcam_cmd_valid == 1'b1, "granted op missing from the bus");
        check(tcam_cmd_op == bus_expect.op, $sformatf(
              "bus op %0d, expected %0d", tcam_cmd_op, bus_expect.op));
        check(tcam_cmd_data == bus_expect.data, "bus data differs from the request");
        if (bus_expect.owner != OWNER_SEARCH) begin
          check(tcam_cmd_index == bus_expect.index, "bus index differs from the request");
          check(tcam_cmd_word_sel == bus_expect.word_sel, "bus word select differs");
        end
      end else if (tcam_cmd_valid) begin
        // Only the sweep may use the bus without a grant
        bus_expect.owner = OWNER_SWEEP;
        check(!done_seen, "ungranted bus op after the sweep");
        check(started_cycle >= 0 && cycle - started_cycle > START_WAIT,
              "bus op before START or inside the stale-response wait");
        check(tcam_cmd_op == TCAM_INVALIDATE, "sweep op is not INVALIDATE");
        check(tcam_cmd_index == SLOT_W'(sweep_next_index), $sformatf(
              "sweep index %0d, expected %0d", tcam_cmd_index, sweep_next_index));
        sweep_op_pass = sweep_passes_done;
        if (sweep_next_index == 0) begin
          sweep_pass_errors = 0;
        end else begin
          check(cycle == last_sweep_cycle + 1, $sformatf(
                "sweep pass %0d paused before slot %0d", sweep_op_pass, sweep_next_index));
        end
        last_sweep_cycle = cycle;
        if (sweep_next_index == SLOT_COUNT - 1) begin
          sweep_next_index = 0;
          sweep_passes_done++;
        end else begin
          sweep_next_index++;
        end
      end

      // Device model takes the op
      if (tcam_cmd_valid) begin
        device_rsp_t rsp;
        owner_rsp_t  owner_rsp;
        int          owner;
        owner = bus_expect.valid ? bus_expect.owner : OWNER_SWEEP;
        rsp.due = cycle + latency;
        rsp.tag = tcam_cmd_tag;
        rsp.bad_tag = tcam_cmd_tag ^ TCAM_TAG_W'(1 + $urandom_range(30));
        rsp.hit = 1'($urandom());
        rsp.index = SLOT_W'($urandom());
        rsp.data = random_word();
        rsp.entry_valid = 1'($urandom());
        rsp.stale = 1'b0;
        rsp.kind = KIND_NORMAL;
        if (owner == OWNER_SWEEP) begin
          int plan_key;
          plan_key = sweep_op_pass * SLOT_COUNT + int'(tcam_cmd_index);
          if (sweep_plan.exists(plan_key)) begin
            rsp.kind = sweep_plan[plan_key];
          end else if (sweep_op_pass < sweep_fail_passes &&
                       (int'(tcam_cmd_index) == sweep_error_index[sweep_op_pass] || chance(
                  1
              ))) begin
            rsp.kind = 1 + $urandom_range(2);
          end

          // Record every failed INVALIDATE, the kept slots follow from them
          if (rsp.kind != KIND_NORMAL) begin
            sweep_pass_failed[sweep_op_pass] = 1'b1;
            sweep_failures[plan_key] = 1'b1;
          end
          if (sweep_op_pass == LAST_PASS && int'(tcam_cmd_index) == SLOT_COUNT - 1) begin
            expect_kept();
          end
        end else begin
          int roll;
          roll = $urandom_range(99);
          if (roll < drop_percent) begin
            rsp.kind = KIND_DROP;
          end else if (roll < drop_percent + wrong_tag_percent) begin
            rsp.kind = KIND_WRONG_TAG;
          end else if (roll < drop_percent + wrong_tag_percent + parity_percent) begin
            rsp.kind = KIND_PARITY;
          end
        end
        device_queue.push_back(rsp);
        if (owner == OWNER_SEARCH) begin
          search_op_kinds[search_op_number(bus_expect.op)][rsp.kind]++;
        end

        // What the owner must see
        owner_rsp.due = rsp.due + 1;
        owner_rsp.missing = (rsp.kind == KIND_DROP || rsp.kind == KIND_WRONG_TAG);
        owner_rsp.error = (rsp.kind != KIND_NORMAL);
        owner_rsp.hit = rsp.hit;
        owner_rsp.index = rsp.index;
        owner_rsp.data = rsp.data;
        owner_rsp.entry_valid = rsp.entry_valid;
        case (owner)
          OWNER_SEARCH: search_expect.push_back(owner_rsp);
          OWNER_SHUF:   shuf_expect.push_back(owner_rsp);
          OWNER_SCRUB:  scrub_expect.push_back(owner_rsp);
          default: begin
            if (rsp.kind != KIND_NORMAL) begin
              sweep_pass_errors++;
            end
          end
        endcase
        if (owner_rsp.missing) begin
          expect_fault(rsp.due + 1, rsp.kind, owner, tcam_cmd_op,
                       (owner == OWNER_SEARCH) ? '0 : tcam_cmd_index, tcam_cmd_data, rsp.tag,
                       rsp.bad_tag);
        end
      end

      // Slots offered to the free map against the failures of the last pass
      if (hold_wait) begin
        check(sweep_hold.valid === 1'b1 && sweep_hold.slot == hold_wait_slot, $sformatf(
              "offered slot %0d withdrawn or changed before it was taken", hold_wait_slot));
      end
      if (sweep_hold.valid === 1'b1) begin
        check(!running, $sformatf("slot %0d offered after the sweep was done", sweep_hold.slot));
        check(hold_known && hold_expect.exists(int'(sweep_hold.slot)), $sformatf(
              "slot %0d offered, but it did not fail every followed pass or was taken already",
              sweep_hold.slot
              ));
        if (sweep_hold.ready === 1'b1) begin
          hold_expect.delete(int'(sweep_hold.slot));
          hold_taken++;
        end
      end
      if (running) begin
        check(sweep_hold.lost === hold_lost_expect, "lost flag changed after the sweep");
      end else begin
        check(sweep_hold.lost !== 1'b1 || (hold_known && hold_lost_expect),
              "lost flag raised without a lost last pass");
      end
      hold_wait = (sweep_hold.valid === 1'b1) && (sweep_hold.ready !== 1'b1);
      hold_wait_slot = sweep_hold.slot;

      // Sweep end
      if (running && !done_seen) begin
        int passes_wanted;
        done_seen = 1'b1;
        passes_wanted = 1;
        while (passes_wanted < SWEEP_PASSES && sweep_pass_failed[passes_wanted-1]) begin
          passes_wanted++;
        end
        check(sweep_passes_done == passes_wanted, $sformatf(
              "sweep ran %0d passes, expected %0d", sweep_passes_done, passes_wanted));
        check(sweep_next_index == 0, "sweep ended inside a pass");
        check(init.arb_error == sweep_pass_failed[LAST_PASS], "arb_error wrong");
        check(lost_pulses == (hold_lost_expect ? 1 : 0), $sformatf(
              "%0d region degrade pulses before the sweep was done, lost %0b",
              lost_pulses,
              hold_lost_expect
              ));
        check(
            sweep_hold.lost === hold_lost_expect, $sformatf(
            "lost flag %0b at the end of the sweep, expected %0b", sweep_hold.lost, hold_lost_expect
            ));
        if (hold_lost_expect) begin
          check(hold_taken <= FOLLOW_MAX, $sformatf(
                "free map took %0d slots of a lost pass, at most %0d", hold_taken, FOLLOW_MAX));
        end else begin
          check(hold_expect.num() == 0, $sformatf(
                "sweep done with %0d kept slots not taken by the free map", hold_expect.num()));
          check(hold_taken == hold_kept, $sformatf(
                "free map took %0d slots, %0d failed every followed pass", hold_taken, hold_kept));
        end
        $display("cycle %0d: sweep done after %0d passes, error %0b, %0d slots kept, lost %0b",
                 cycle, sweep_passes_done, init.arb_error, hold_taken, sweep_hold.lost);
      end
      if (!running) begin
        check(init.arb_error == 1'b0, "arb_error before done");
      end

      // Schedule model
      search_take = running && (search.req_valid == 1'b1);
      expect_credit = running && !search_take && reserved && credit_model > 0 &&
          !credit_taken_model && shuf_dev.req_valid && scrub_dev.req_valid;
      expect_shuf = running && !search_take && !expect_credit && shuf_dev.req_valid;
      expect_scrub = expect_credit ||
          (running && !search_take && !shuf_dev.req_valid && scrub_dev.req_valid);
      check(shuf_dev.req_ready == expect_shuf, $sformatf(
            "shuf grant %0b, expected %0b", shuf_dev.req_ready, expect_shuf));
      check(scrub_dev.req_ready == expect_scrub, $sformatf(
            "scrub grant %0b, expected %0b", scrub_dev.req_ready, expect_scrub));

      // Every scrub read spends a credit, and each SCRUB_CREDIT_PERIODS reserved slots earn one
      if (expect_scrub) begin
        credit_model--;
      end
      if (running && reserved) begin
        credit_taken_model = expect_credit;
        earn_model++;
        if (earn_model == SCRUB_CREDIT_PERIODS) begin
          earn_model = 0;
          credit_model++;
        end
        if (shuf_dev.req_valid && scrub_dev.req_valid) begin
          reserved_busy_slots++;
          if (expect_scrub) begin
            reserved_scrub_grants++;
          end
        end
      end
      if (credit_model < 0) begin
        credit_model = 0;
      end else if (credit_model > SCRUB_CREDIT_MAX) begin
        credit_model = SCRUB_CREDIT_MAX;
      end
      if (running && !reserved) begin
        open_cycles++;
        if (search_take) begin
          search_count++;
        end
      end
      if (search.req_valid) begin
        check(!reserved && running, "testbench search in a closed slot");
      end

      // Op expected on the bus next cycle
      next_bus.valid = 1'b0;
      next_bus.owner = OWNER_NONE;
      next_bus.op = TCAM_SEARCH;
      next_bus.index = '0;
      next_bus.data = '0;
      next_bus.word_sel = 1'b0;
      if (search_take) begin
        next_bus.valid = 1'b1;
        next_bus.owner = OWNER_SEARCH;
        next_bus.op    = search_op;
        next_bus.data  = search.req_word;
      end else if (expect_shuf) begin
        next_bus.valid = 1'b1;
        next_bus.owner = OWNER_SHUF;
        next_bus.op = shuf_dev.req_op;
        next_bus.index = shuf_dev.req_index;
        next_bus.data = shuf_dev.req_data;
        next_bus.word_sel = shuf_dev.req_word_sel;
      end else if (expect_scrub) begin
        next_bus.valid = 1'b1;
        next_bus.owner = OWNER_SCRUB;
        next_bus.op = scrub_dev.req_op;
        next_bus.index = scrub_dev.req_index;
        next_bus.data = scrub_dev.req_data;
        next_bus.word_sel = scrub_dev.req_word_sel;
      end
      bus_expect = next_bus;

      // Measure how long an update op waits after start-up
      if (running && shuf_dev.req_valid && !shuf_dev.req_ready) begin
        shuf_wait++;
        if (shuf_wait > shuf_wait_max) shuf_wait_max = shuf_wait;
        check(shuf_wait < 2 * SLOT_PERIOD, $sformatf("update op waited %0d cycles", shuf_wait));
      end else begin
        shuf_wait = 0;
      end

      // Requests granted this cycle
      if (shuf_dev.req_valid && shuf_dev.req_ready) shuf_hold = 1'b0;
      if (scrub_dev.req_valid && scrub_dev.req_ready) scrub_hold = 1'b0;

      // Responses to each owner
      check_owner("search", search_expect, search.rsp_valid,
                  search.rsp_parity_error || search.rsp_missing, search.rsp_missing, search.rsp_hit,
                  search.rsp_index, '0, 1'b0, 1'b0);
      if (search.rsp_valid) begin
        check(search.rsp_parity_error == 1'b0 || search.rsp_missing == 1'b0,
              "search parity flag on a missing response");
      end
      check_owner("shuf", shuf_expect, shuf_dev.rsp_valid, shuf_dev.rsp_error, shuf_dev.rsp_missing,
                  shuf_dev.rsp_hit, shuf_dev.rsp_index, shuf_dev.rsp_data, shuf_dev.rsp_entry_valid,
                  1'b1);
      check_owner("scrub", scrub_expect, scrub_dev.rsp_valid, scrub_dev.rsp_error,
                  scrub_dev.rsp_missing, scrub_dev.rsp_hit, scrub_dev.rsp_index, scrub_dev.rsp_data,
                  scrub_dev.rsp_entry_valid, 1'b1);

      // Event strobes in their exact cycle
      events_seen = {
        fault.event_strobe[EV_WRONG_TAG],
        fault.event_strobe[EV_EXTRA_RSP],
        fault.event_strobe[EV_MISSING_RSP]
      };
      events_wanted = event_expect.exists(cycle) ? event_expect[cycle] : 3'b000;
      check(events_seen == events_wanted, $sformatf(
            "events %03b, expected %03b", events_seen, events_wanted));
      if (event_expect.exists(cycle)) event_expect.delete(cycle);
      begin
        logic [EVENT_COUNT-1:0] other_events;
        other_events = fault.event_strobe;
        other_events[EV_MISSING_RSP] = 1'b0;
        other_events[EV_EXTRA_RSP] = 1'b0;
        other_events[EV_WRONG_TAG] = 1'b0;
        check(other_events == '0, "arbiter strobes an event it does not own");
      end

      // Every region degraded and closed for one cycle, the cycle after the lost flag rose
      begin
        logic [REGION_COUNT-1:0] status_wanted;
        status_wanted = (lost_rise_cycle >= 0 && cycle == lost_rise_cycle + 1) ? '1 : '0;
        check(fault.degrade === status_wanted && fault.fail_close === status_wanted, $sformatf(
              "degrade %0h fail-close %0h, expected %0h",
              fault.degrade,
              fault.fail_close,
              status_wanted
              ));
        check(fault.recover === '0, "arbiter recovers a region");
        if (fault.degrade != '0) begin
          lost_pulses++;
          check(!running, "regions degraded after the sweep was done");
          check(hold_known && hold_lost_expect, "regions degraded without a lost last pass");
        end
        if (sweep_hold.lost === 1'b1 && !lost_seen) begin
          lost_rise_cycle = cycle;
        end
        lost_seen = (sweep_hold.lost === 1'b1);
      end

      // Fault records
      if (fault.rec_valid && fault.rec_ready) begin
        receive_record(fault.rec);
      end
      if (fault.rec_drop) begin
        records_dropped++;
      end

      // Sweep error record once the sweep gives up
      if (running && init.arb_error && sweep_records_expected == 0) begin
        sweep_records_expected = 1;
        records_expected++;
      end

      if (region.started && started_cycle < 0) begin
        started_cycle = cycle;
      end

      // Advance the slot model
      slot_model = (slot_model == SLOT_PERIOD - 1) ? 0 : slot_model + 1;
    end

    // Retire device responses already driven
    while (device_queue.size() != 0 && device_queue[0].due < cycle) begin
      void'(device_queue.pop_front());
    end

    cycle++;
  end

  // Drive inputs for the cycle just begun
  always @(negedge clk) begin
    bit drive_extra;

    // Device responses
    tcam_rsp_valid = 1'b0;
    tcam_rsp_tag = '0;
    tcam_rsp_hit = 1'b0;
    tcam_rsp_index = '0;
    tcam_rsp_data = '0;
    tcam_rsp_entry_valid = 1'b0;
    tcam_rsp_parity_error = 1'b0;
    drive_extra = 1'b1;
    foreach (device_queue[i]) begin
      if (device_queue[i].due == cycle) begin
        drive_extra = 1'b0;
        if (device_queue[i].kind != KIND_DROP) begin
          tcam_rsp_valid = 1'b1;
          tcam_rsp_tag = device_queue[i].tag;
          tcam_rsp_hit = device_queue[i].hit;
          tcam_rsp_index = device_queue[i].index;
          tcam_rsp_data = device_queue[i].data;
          tcam_rsp_entry_valid = device_queue[i].entry_valid;
          tcam_rsp_parity_error = (device_queue[i].kind == KIND_PARITY);
          if (device_queue[i].kind == KIND_WRONG_TAG) begin
            tcam_rsp_tag = device_queue[i].bad_tag;
          end
        end
      end
    end

    // Extra responses: reported once running, silent before START
    if (drive_extra && rst_n) begin
      if (init.arb_done && chance(extra_percent)) begin
        record_t record;
        tcam_rsp_valid = 1'b1;
        tcam_rsp_tag = TCAM_TAG_W'($urandom());
        tcam_rsp_index = SLOT_W'($urandom());
        tcam_rsp_hit = 1'($urandom());
        record.at_cycle = cycle + 1;
        record.code = FLT_EXTRA_RSP;
        record.slot = 12'(tcam_rsp_index);
        record.region_valid = 1'b0;
        record.region = '0;
        record.expected_tag = '0;
        record.received_tag = tcam_rsp_tag;
        record.op = '0;
        add_record(record);
        add_event(cycle + 1, EVENT_EXTRA);
        fault_injected++;
      end else if (!region.started && chance(stale_extra_percent)) begin
        tcam_rsp_valid = 1'b1;
        tcam_rsp_tag   = TCAM_TAG_W'($urandom());
        tcam_rsp_index = SLOT_W'($urandom());
      end
    end

    // Search requests in open slots
    search_drive = 1'b0;
    if (rst_n && init.arb_done && slot_model != SLOT_PERIOD - 1 && chance(search_percent)) begin
      search_drive = 1'b1;
      search_op = next_search_op(search_op);
      search_word = random_word();
      search_word[WORD_W-1] = (search_op == TCAM_SEARCH_WIDE) ? WORD_TAIL : WORD_HEAD;
    end
    search.req_valid = search_drive;
    search.req_op    = search_op;
    search.req_word  = search_word;

    // Update requester holds its op until granted
    if (!shuf_hold && chance(shuf_percent)) begin
      shuf_hold = 1'b1;
      shuf_dev.req_op = atc_tcam_op_e'(random_update_op());
      shuf_dev.req_index = SLOT_W'($urandom());
      shuf_dev.req_data = random_word();
      shuf_dev.req_word_sel = 1'($urandom());
    end
    shuf_dev.req_valid = shuf_hold;

    // Scrub requester reads
    if (!scrub_hold && chance(scrub_percent)) begin
      scrub_hold = 1'b1;
      scrub_dev.req_op = TCAM_READ;
      scrub_dev.req_index = SLOT_W'($urandom());
      scrub_dev.req_data = '0;
      scrub_dev.req_word_sel = 1'($urandom());
    end
    scrub_dev.req_valid = scrub_hold;

    // Fault sink readiness
    fault.rec_ready = chance(ready_percent);

    // Free map readiness, or long stretches of refusal with short openings
    if (hold_long_stalls) begin
      if (hold_stretch_left == 0) begin
        hold_stretch_low  = !hold_stretch_low;
        hold_stretch_left = hold_stretch_low ? $urandom_range(3000, 400) : $urandom_range(60, 4);
      end
      hold_stretch_left--;
      sweep_hold.ready = !hold_stretch_low;
    end else begin
      sweep_hold.ready = chance(hold_ready_percent);
    end
    if (region.started && !sweep_hold.ready) begin
      hold_low_cycles++;
    end
  end

  task automatic set_mix(int search_p, int shuf_p, int scrub_p, int fault_p, int ready_p);
    search_percent = search_p;
    shuf_percent = shuf_p;
    scrub_percent = scrub_p;
    drop_percent = fault_p;
    wrong_tag_percent = fault_p;
    parity_percent = fault_p;
    extra_percent = fault_p;
    ready_percent = ready_p;
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Stop traffic, let everything land, then balance the books
  task automatic drain_and_check(string label);
    set_mix(0, 0, 0, 0, 100);
    while (shuf_hold || scrub_hold) @(posedge clk);
    run_cycles(DEVICE_LATENCY_MAX + 12);
    check(search_expect.size() == 0, $sformatf(
          "%s: %0d search responses outstanding", label, search_expect.size()));
    check(shuf_expect.size() == 0, $sformatf(
          "%s: %0d update responses outstanding", label, shuf_expect.size()));
    check(scrub_expect.size() == 0, $sformatf(
          "%s: %0d scrub responses outstanding", label, scrub_expect.size()));
    check(event_expect.num() == 0, $sformatf(
          "%s: %0d event strobes outstanding", label, event_expect.num()));
    check(records_received + records_dropped == records_expected, $sformatf(
          "%s: records received %0d + dropped %0d != expected %0d",
          label,
          records_received,
          records_dropped,
          records_expected
          ));
    check(records_skipped + record_expect.size() == records_dropped, $sformatf(
          "%s: records skipped %0d + left %0d != dropped %0d",
          label,
          records_skipped,
          record_expect.size(),
          records_dropped
          ));
    check(
        sweep_records_received == sweep_records_expected, $sformatf(
        "%s: sweep records %0d, expected %0d", label, sweep_records_received, sweep_records_expected
        ));
    check(hold_lost_expect || hold_expect.num() == 0, $sformatf(
          "%s: %0d kept slots never taken by the free map", label, hold_expect.num()));
    $display("cycle %0d: %s drained, records %0d received %0d dropped, checks %0d", cycle, label,
             records_received, records_dropped, checks);
    $display("cycle %0d: %s, %0d failed checks", cycle, label, failures - phase_failures_start);
  endtask

  // Reset, set the latency, START and sweep
  task automatic start_phase(int phase, int reset_cycles);
    latency = (phase_latency[phase] > DEVICE_LATENCY_MAX) ? DEVICE_LATENCY_MAX :
        phase_latency[phase];
    sweep_fail_passes = phase_fail_passes[phase];
    foreach (sweep_error_index[i]) sweep_error_index[i] = $urandom_range(SLOT_COUNT - 1);
    rst_n = 1'b0;
    region.started = 1'b0;
    region.device_latency = LATENCY_W'(latency);
    run_cycles(reset_cycles);
    @(negedge clk);
    rst_n = 1'b1;
    $display("cycle %0d: phase %0d, latency %0d, failing sweep passes %0d, planned failures %0d",
             cycle, phase, latency, sweep_fail_passes, sweep_plan.num());

    // Stale responses before START must stay silent
    stale_extra_percent = 20;
    run_cycles(20 + $urandom_range(10));
    stale_extra_percent = 0;
    @(negedge clk);
    region.started = 1'b1;
  endtask

  // Each cycle that the free map refuses a slot may hold the sweep one cycle longer
  // Work out the kept slots from the recorded failures. A pass follows every slot when it is the
  // first or when the pass before it followed every slot and failed on more than FOLLOW_MAX.
  task automatic expect_kept();
    bit follow_all;
    bit kept[int];
    follow_all = 1'b1;
    for (int pass = 0; pass < SWEEP_PASSES; pass++) begin
      bit failed_again  [int];
      int failures_seen;
      failures_seen = 0;
      for (int slot = 0; slot < SLOT_COUNT; slot++) begin
        if (sweep_failures.exists(pass * SLOT_COUNT + slot)) begin
          failures_seen++;
          if (follow_all || kept.exists(slot)) failed_again[slot] = 1'b1;
        end
      end
      kept = failed_again;
      hold_lost_expect = follow_all && (failures_seen > FOLLOW_MAX);
      follow_all = hold_lost_expect;
    end
    hold_expect = kept;
    hold_kept   = kept.num();
    hold_known  = 1'b1;
    $display("cycle %0d: last pass issued, %0d slots to keep, lost %0b", cycle, hold_kept,
             hold_lost_expect);
  endtask

  // Plan a sweep failure, of a random kind when kind is negative
  task automatic plan_fail(int pass, int slot, int kind);
    sweep_plan[pass*SLOT_COUNT+slot] = (kind < 0) ? 1 + $urandom_range(2) : kind;
  endtask

  task automatic plan_random(int pass, int count, int low, int high, int kind);
    repeat (count) plan_fail(pass, $urandom_range(high, low), kind);
  endtask

  task automatic wait_done();
    int limit;
    limit = cycle + SWEEP_PASSES * (SLOT_COUNT + 2 * DEVICE_LATENCY_MAX + 8) + 100;
    while (init.arb_done !== 1'b1) begin
      @(posedge clk);
      if (cycle > limit + hold_low_cycles) $fatal(1, "sweep did not finish");
    end
  endtask

  // Sweep with planned failures, then traffic. With reset_in_hold, reset once while a kept slot
  // waits for the free map, then sweep again.
  task automatic run_hold_phase(int phase, string label, int ready_percent, bit long_stalls,
                                bit reset_in_hold);
    phase_failures_start = failures;
    hold_ready_percent = ready_percent;
    hold_long_stalls = long_stalls;
    $display("cycle %0d: %s", cycle, label);
    start_phase(phase, 2);
    if (reset_in_hold) begin
      while (!(sweep_hold.valid === 1'b1 && sweep_hold.ready !== 1'b1) && init.arb_done !== 1'b1)
      begin
        @(posedge clk);
      end
      check(init.arb_done !== 1'b1, "no kept slot waited for the free map");
      $display("cycle %0d: reset while slot %0d waits, %0d of %0d kept slots taken", cycle,
               sweep_hold.slot, hold_taken, hold_kept);
      start_phase(phase, 1);
    end
    wait_done();

    set_mix(70, 40, 30, 3, 60);
    run_cycles(1500);
    drain_and_check(label);

    // Traffic again, the next phase resets under it
    set_mix(80, 50, 40, 3, 70);
    run_cycles(200 + $urandom_range(100));
  endtask

  // Fail count distinct slots in each of the passes from first to last, none of them twice
  task automatic plan_distinct(int first, int last, int count);
    int next_slot;
    next_slot = $urandom_range(SLOT_COUNT / 2);
    for (int pass = first; pass <= last; pass++) begin
      for (int i = 0; i < count; i++) begin
        plan_fail(pass, next_slot % SLOT_COUNT, -1);
        next_slot = next_slot + 1 + $urandom_range(SLOT_COUNT / (4 * count * SWEEP_PASSES));
      end
    end
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    failures = 0;
    rst_n = 1'b0;
    region.started = 1'b0;
    region.device_latency = LATENCY_W'(DEVICE_LATENCY_MAX);
    search.req_valid = 1'b0;
    search.req_op = TCAM_SEARCH;
    search.req_word = '0;
    search_op = TCAM_SEARCH;
    search_pairs = 1'b0;
    shuf_dev.req_valid = 1'b0;
    scrub_dev.req_valid = 1'b0;
    fault.rec_ready = 1'b1;
    tcam_rsp_valid = 1'b0;
    shuf_hold = 1'b0;
    scrub_hold = 1'b0;
    stale_extra_percent = 0;
    fault_injected = 0;
    shuf_wait_max = 0;
    sweep_hold.ready = 1'b1;
    hold_ready_percent = 70;
    hold_long_stalls = 1'b0;
    hold_stretch_low = 1'b0;
    hold_stretch_left = 0;
    forget_in_flight();
    set_mix(0, 0, 0, 0, 100);
    bus_expect.valid = 1'b0;

    for (int phase = 0; phase < RANDOM_PHASES; phase++) begin
      // Reset under traffic from the phase before
      phase_failures_start = failures;
      start_phase(phase, (phase == 0) ? 5 : 2);

      // Reset once in the middle of the sweep
      if (phase == 1) begin
        run_cycles(START_WAIT + 40 + $urandom_range(100));
        $display("cycle %0d: reset in the middle of the sweep", cycle);
        start_phase(phase, 1);
      end
      wait_done();

      // Full search rate with both op sources busy
      set_mix(100, 100, 100, 0, 100);
      run_cycles(2);
      reserved_busy_slots = 0;
      reserved_scrub_grants = 0;
      search_count = 0;
      open_cycles = 0;
      run_cycles(3200);
      $display(
          "cycle %0d: full rate, searches %0d of %0d open cycles, scrub %0d of %0d busy reserved slots",
          cycle, search_count, open_cycles, reserved_scrub_grants, reserved_busy_slots);
      check(search_count == open_cycles, "a search was refused in an open slot");
      check(
          reserved_scrub_grants * SCRUB_CREDIT_PERIODS >= reserved_busy_slots - SCRUB_CREDIT_PERIODS &&
            reserved_scrub_grants * SCRUB_CREDIT_PERIODS <= reserved_busy_slots + SCRUB_CREDIT_PERIODS,
          "scrub share of busy reserved slots is not one in four");

      // Scale the share to a pass of two reads per slot at 64 MHz
      pass_cycles = (reserved_scrub_grants > 0) ? (2 * 4096 * 3200) / reserved_scrub_grants :
          PASS_CYCLES_MAX + 1;
      $display("cycle %0d: scrub pass at this share %0d cycles (%0.2f ms), limit %0d cycles",
               cycle, pass_cycles, pass_cycles / 64000.0, PASS_CYCLES_MAX);
      check(pass_cycles <= PASS_CYCLES_MAX, "scrub pass over 10 ms with update ops back to back");

      // Scrub idle while credit saturates, then busy
      set_mix(100, 100, 0, 0, 100);
      run_cycles(SLOT_PERIOD * SCRUB_CREDIT_PERIODS * (SCRUB_CREDIT_MAX + 2));
      set_mix(100, 100, 100, 0, 100);
      run_cycles(SLOT_PERIOD * 12);

      // Random mix with response faults and a slow fault sink
      set_mix(70, 40, 30, 3, 60);
      run_cycles(6000);

      // No searches, ops fill idle cycles
      set_mix(0, 60, 60, 2, 80);
      run_cycles(2000);

      // Mixed bursts
      set_mix(95, 80, 50, 5, 30);
      run_cycles(3000);

      // Wide lookups only, LOAD_KEY and SEARCH_WIDE in turn at full rate, with response faults
      search_pairs = 1'b1;
      set_mix(100, 70, 50, 6, 60);
      run_cycles(3000);
      search_pairs = 1'b0;
      drain_and_check($sformatf("phase %0d", phase));

      // Traffic again, the next phase resets under it
      set_mix(80, 50, 40, 3, 70);
      run_cycles(300 + $urandom_range(200));
    end

    // Slot 308 fails every pass with the parity flag, the case of the issue
    sweep_plan.delete();
    for (int pass = 0; pass < SWEEP_PASSES; pass++) begin
      plan_fail(pass, 308 % SLOT_COUNT, KIND_PARITY);
    end
    run_hold_phase(3, "one slot failing every pass", 100, 1'b0, 1'b0);
    check(hold_taken == 1, $sformatf("free map took %0d slots, expected one", hold_taken));

    // Nine other slots fail in each pass, so no slot is kept and nothing is lost
    sweep_plan.delete();
    plan_distinct(0, LAST_PASS, 9);
    run_hold_phase(4, "failures that never repeat", 50, 1'b0, 1'b0);
    check(hold_taken == 0, $sformatf("free map took %0d slots, expected none", hold_taken));

    // The same slots fail every pass, the end slots and a burst among them, with other
    // failures that do not repeat
    sweep_plan.delete();
    plan_distinct(0, LAST_PASS, 3);
    for (int pass = 0; pass < SWEEP_PASSES; pass++) begin
      plan_fail(pass, 0, -1);
      plan_fail(pass, SLOT_COUNT - 1, -1);
      for (int i = 0; i < 6; i++) begin
        plan_fail(pass, SLOT_COUNT / 4 + i, -1);
      end
    end
    run_hold_phase(5, "failures in every pass", 100, 1'b0, 1'b0);

    // Slots that fail every pass, missing their response in the last
    sweep_plan.delete();
    for (int pass = 0; pass < SWEEP_PASSES; pass++) begin
      int kind;
      kind = (pass == LAST_PASS) ? KIND_DROP : -1;
      plan_fail(pass, 0, kind);
      plan_fail(pass, SLOT_COUNT - 1, kind);
      for (int i = 0; i < 4; i++) begin
        plan_fail(pass, SLOT_COUNT / 2 + i, kind);
      end
    end
    plan_distinct(0, LAST_PASS, 2);
    run_hold_phase(6, "missing responses in the last pass", 80, 1'b0, 1'b0);

    // A full list of sixteen slots that fail every pass, with others that do not repeat, while
    // the free map refuses for long stretches, and a reset while a kept slot waits
    sweep_plan.delete();
    for (int i = 0; i < FOLLOW_MAX; i++) begin
      int slot;
      slot = (i < 4) ? SLOT_COUNT - 1 - i : $urandom_range(SLOT_COUNT - 5);
      for (int pass = 0; pass < SWEEP_PASSES; pass++) begin
        plan_fail(pass, slot, -1);
      end
    end
    plan_distinct(1, LAST_PASS, 20);
    run_hold_phase(7, "sixteen kept slots with the free map refusing", 0, 1'b1, 1'b1);

    // Many failures in the first two passes, which then follow every slot again, and a third
    // pass that the last one follows
    sweep_plan.delete();
    for (int burst = 0; burst < 10; burst++) begin
      int first;
      first = $urandom_range(SLOT_COUNT - 61);
      for (int i = 0; i < 60; i++) begin
        plan_fail(0, first + i, -1);
      end
    end
    plan_distinct(1, 1, FOLLOW_MAX + 1);
    for (int i = 0; i < 14; i++) begin
      int slot;
      slot = $urandom_range(SLOT_COUNT - 1);
      plan_fail(2, slot, -1);
      if (i < 10) plan_fail(LAST_PASS, slot, -1);
    end
    plan_random(LAST_PASS, 300, 0, SLOT_COUNT - 1, -1);
    run_hold_phase(8, "failures that overflow the list and then repeat", 50, 1'b0, 1'b0);

    // Every pass fails on more slots than the list holds, so the last pass is lost
    sweep_plan.delete();
    plan_distinct(0, LAST_PASS - 1, FOLLOW_MAX + 1);
    plan_random(LAST_PASS, 200, 0, SLOT_COUNT - 1, -1);
    run_hold_phase(9, "more failures than the list holds in every pass", 0, 1'b1, 1'b0);
    check(sweep_hold.lost === 1'b1, "lost flag not raised");
    check(lost_pulses == 1, $sformatf("%0d region degrade pulses, expected one", lost_pulses));

    // Three passes overflow the list and the last fails on exactly as many slots as it holds, so
    // every one is kept and no region is degraded
    sweep_plan.delete();
    plan_distinct(0, LAST_PASS - 1, FOLLOW_MAX + 1);
    plan_distinct(LAST_PASS, LAST_PASS, FOLLOW_MAX);
    run_hold_phase(10, "a full list in the last open pass", 100, 1'b0, 1'b0);
    check(sweep_hold.lost === 1'b0, "lost flag raised for a full list");
    check(hold_taken == FOLLOW_MAX, $sformatf(
          "free map took %0d slots, expected %0d", hold_taken, FOLLOW_MAX));
    check(lost_pulses == 0, $sformatf("%0d region degrade pulses, expected none", lost_pulses));

    // One slot more in every pass loses count. Reset after the regions were degraded while a
    // kept slot waits, and degrade them once more in the next start-up.
    sweep_plan.delete();
    plan_distinct(0, LAST_PASS, FOLLOW_MAX + 1);
    phase_failures_start = failures;
    hold_ready_percent = 0;
    hold_long_stalls = 1'b1;
    $display("cycle %0d: one failure more than the list holds in every pass", cycle);
    start_phase(11, 2);
    while (!(lost_pulses != 0 && sweep_hold.valid === 1'b1 && sweep_hold.ready !== 1'b1) &&
           init.arb_done !== 1'b1) begin
      @(posedge clk);
    end
    check(init.arb_done !== 1'b1 && lost_pulses == 1, $sformatf(
          "done %0b with %0d region degrade pulses before a kept slot waited",
          init.arb_done,
          lost_pulses
          ));
    $display("cycle %0d: reset while slot %0d waits, regions degraded %0d times", cycle,
             sweep_hold.slot, lost_pulses);
    start_phase(11, 1);
    wait_done();
    check(sweep_hold.lost === 1'b1, "lost flag not raised after the reset");
    set_mix(70, 40, 30, 3, 60);
    run_cycles(1500);
    check(lost_pulses == 1, $sformatf(
          "%0d region degrade pulses after the reset, expected one", lost_pulses));
    drain_and_check("one failure more than the list holds in every pass");
    hold_long_stalls   = 1'b0;
    hold_ready_percent = 70;
    sweep_plan.delete();

    drain_and_check("last phase");
    $display("fault injections %0d", fault_injected);
    foreach (search_op_kinds[op]) begin
      $display("lookup op %0d: normal %0d, dropped %0d, wrong tag %0d, parity %0d", op,
               search_op_kinds[op][KIND_NORMAL], search_op_kinds[op][KIND_DROP],
               search_op_kinds[op][KIND_WRONG_TAG], search_op_kinds[op][KIND_PARITY]);
      foreach (search_op_kinds[op][kind]) begin
        check(search_op_kinds[op][kind] >= 10, $sformatf(
              "lookup op %0d saw response kind %0d only %0d times",
              op,
              kind,
              search_op_kinds[op][kind]
              ));
      end
    end
    $display("longest update wait %0d cycles, bound %0d", shuf_wait_max, 2 * SLOT_PERIOD - 1);
    check(shuf_wait_max == 2 * SLOT_PERIOD - 1, "the longest update wait was not reached");
    if (checks < 1000) begin
      $fatal(1, "too few checks: %0d", checks);
    end
    if (failures != 0) begin
      $fatal(1, "FAIL: %0d of %0d checks failed", failures, checks);
    end
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
