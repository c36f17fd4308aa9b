// Update engine unit testbench

module tb_atc_shuf #(
    parameter int SEED = 32'h5eed_0001
);
  import atc_pkg::*;

  localparam int SC = 64;
  localparam int KW = 12;
  localparam int DL = 4;
  localparam int SW = $clog2(SC);
  localparam int WW = KW + TABLE_W + 1;
  localparam int PW = (KW < ROUTE_KEY_MAX) ? KW : ROUTE_KEY_MAX;
  localparam int PLW = $clog2(PW + 1);
  localparam int LOOKUP_WAIT = DL + (LOOKUP_LATENCY_MAX - atc_pkg::DEVICE_LATENCY_MAX);
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_COMMANDS = 400;
  localparam int NODE_FIRST = 100;

  // Log of every state-changing request, in issue order
  typedef enum logic [3:0] {
    LG_ACTION,
    LG_DEV,
    LG_ENTRY_READ,
    LG_ENTRY_WRITE,
    LG_HANDLE_WRITE,
    LG_TRIE,
    LG_FREE
  } log_kind_e;

  typedef struct packed {
    log_kind_e kind;
    logic [7:0] op;
    logic [15:0] slot;
    logic [WW-1:0] value;
  } log_t;

  typedef struct packed {
    logic valid;
    logic [REGION_W-1:0] region;
    logic [KW-1:0] key;
    logic [KW-1:0] mask;
    logic [ACTION_W-1:0] action;
    logic [HANDLE_W-1:0] handle;
    logic [PRIORITY_W-1:0] rule_priority;
    logic [NODE_W-1:0] node;
  } entry_t;

  typedef struct packed {
    atc_opcode_e opcode;
    atc_reason_e reason;
    logic [REGION_W-1:0] region;
    logic acl;
    logic [HANDLE_W-1:0] handle;
    logic [PRIORITY_W-1:0] rule_priority;
    logic [ACTION_W-1:0] action;
    logic [KW-1:0] key;
    logic [KW-1:0] mask;
    logic [SW-1:0] slot;
  } cmd_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int checks;
  int errors;

  atc_plan_if #(
      .SLOT_COUNT(SC),
      .KEY_WIDTH (KW)
  ) plan ();
  atc_cpl_if cpl ();
  atc_exec_if exec ();
  atc_region_if region ();
  atc_dev_if #(
      .SLOT_COUNT(SC),
      .KEY_WIDTH (KW)
  ) dev ();
  atc_shadow_if #(
      .SLOT_COUNT(SC),
      .KEY_WIDTH (KW)
  ) shadow ();
  atc_action_if #(.SLOT_COUNT(SC)) action ();
  atc_trie_if #(
      .SLOT_COUNT(SC),
      .KEY_WIDTH (KW)
  ) trie ();
  atc_free_if #(.SLOT_COUNT(SC)) free ();
  atc_override_if override ();
  atc_fault_if fault ();

  atc_repair_if repair ();
  assign repair.req_valid = 1'b0;
  assign repair.req_slot = '0;
  assign repair.req_cause = '0;

  atc_shuf #(
      .SLOT_COUNT        (SC),
      .KEY_WIDTH         (KW),
      .DEVICE_LATENCY_MAX(DL)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .plan    (plan),
      .cpl     (cpl),
      .exec    (exec),
      .region  (region),
      .dev     (dev),
      .shadow  (shadow),
      .action  (action),
      .trie    (trie),
      .free    (free),
      .override(override),
      .repair  (repair),
      .fault   (fault)
  );

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Fixed-seed random numbers, one stream per responder
  function automatic logic [31:0] xorshift(logic [31:0] x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  logic [31:0] rng_main;
  logic [31:0] rng_dev;
  logic [31:0] rng_shadow;
  logic [31:0] rng_trie;
  logic [31:0] rng_free;
  logic [31:0] rng_sink;
  int ready_pct;

  function automatic int main_rand(int range);
    rng_main = xorshift(rng_main);
    return int'(rng_main % range);
  endfunction

  // Region configuration is not read by the engine
  assign region.cfg = '0;
  assign region.global_fail_action = '0;
  assign region.device_latency = LATENCY_W'(DL);
  assign region.started = 1'b1;
  assign region.scrub_enable = 1'b0;
  assign region.degraded = '0;
  assign region.fail_closed = '0;

  // Plan move list, unused while moves are not built
  assign plan.move_count = '0;
  assign plan.first_dst = '0;
  assign plan.move_src = '0;

  log_t log_q[$];

  function automatic log_t mk(log_kind_e kind, int op, int slot, logic [WW-1:0] value);
    log_t l;
    l.kind = kind;
    l.op = 8'(op);
    l.slot = 16'(slot);
    l.value = value;
    return l;
  endfunction

  // ------------------------------------------------------------------
  // TCAM device model with error injection
  // ------------------------------------------------------------------
  logic dv_valid[SC];
  logic [WW-1:0] dv_data[SC];
  logic [WW-1:0] dv_mask[SC];
  int fail_count[8];
  logic fail_taken[8];
  logic fail_missing;
  logic readback_corrupt;
  int dev_errors_injected;

  logic dev_pending;
  int dev_delay;
  logic dev_pending_error;
  logic dev_pending_missing;
  logic [WW-1:0] dev_pending_data;
  logic dev_pending_entry_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      dev.req_ready <= 1'b0;
      dev.rsp_valid <= 1'b0;
      dev.rsp_error <= 1'b0;
      dev.rsp_missing <= 1'b0;
      dev.rsp_hit <= 1'b0;
      dev.rsp_index <= '0;
      dev.rsp_data <= '0;
      dev.rsp_entry_valid <= 1'b0;
      dev_pending <= 1'b0;
    end else begin
      rng_dev = xorshift(rng_dev);
      dev.req_ready <= (int'(rng_dev % 100) < ready_pct);
      dev.rsp_valid <= 1'b0;
      dev.rsp_error <= 1'b0;
      dev.rsp_missing <= 1'b0;
      dev.rsp_data <= '0;
      dev.rsp_entry_valid <= 1'b0;
      if (dev_pending) begin
        if (dev_delay == 0) begin
          dev.rsp_valid <= 1'b1;
          dev.rsp_error <= dev_pending_error;
          dev.rsp_missing <= dev_pending_missing;
          dev.rsp_data <= dev_pending_data;
          dev.rsp_entry_valid <= dev_pending_entry_valid;
          dev_pending <= 1'b0;
        end else begin
          dev_delay <= dev_delay - 1;
        end
      end
      if (dev.req_valid && dev.req_ready) begin
        automatic int   op = int'(dev.req_op);
        automatic int   idx = int'(dev.req_index);
        automatic logic err = (fail_count[op] > 0);
        automatic logic apply = !err || fail_taken[op];
        log_q.push_back(mk(LG_DEV, op, idx, dev.req_data));
        if (dev_pending) begin
          $error("device op issued while one is pending");
          errors++;
        end
        if (err) begin
          fail_count[op] = fail_count[op] - 1;
          dev_errors_injected++;
        end
        dev_pending <= 1'b1;
        dev_delay <= 1 + int'(rng_dev % (DL + 2));
        dev_pending_error <= err;
        dev_pending_missing <= err && fail_missing;
        dev_pending_data <= '0;
        dev_pending_entry_valid <= 1'b0;
        unique case (dev.req_op)
          TCAM_WRITE_DATA: begin
            if (apply) dv_data[idx] = dev.req_data;
          end
          TCAM_WRITE_MASK_VALID: begin
            if (apply) begin
              dv_mask[idx]  = dev.req_data;
              dv_valid[idx] = 1'b1;
            end
          end
          TCAM_INVALIDATE: begin
            if (apply) dv_valid[idx] = 1'b0;
          end
          TCAM_READ: begin
            dev_pending_entry_valid <= dv_valid[idx];
            if (dev.req_word_sel == WORD_SEL_MASK) begin
              dev_pending_data <= dv_mask[idx] ^ WW'(readback_corrupt);
            end else begin
              dev_pending_data <= dv_data[idx];
            end
          end
          default: begin
            $error("unexpected device op %0d", op);
            errors++;
          end
        endcase
      end
    end
  end

  // ------------------------------------------------------------------
  // Action bank model
  // ------------------------------------------------------------------
  logic [ACTION_W-1:0] act_bank[SC];
  longint unsigned last_action_cycle;
  int q_left[SC];
  int force_busy_slot;
  int force_busy_left;

  always @(posedge clk) begin
    if (rst_n && action.wr_valid) begin
      log_q.push_back(mk(LG_ACTION, 0, int'(action.wr_slot), WW'(action.wr_action)));
      act_bank[action.wr_slot] = action.wr_action;
      last_action_cycle = cycle;
      if ((q_left[action.wr_slot] > 0)
          || ((force_busy_left > 0) && (int'(action.wr_slot) == force_busy_slot))) begin
        $error("action written at quarantined slot %0d", action.wr_slot);
        errors++;
      end
    end
  end

  // ------------------------------------------------------------------
  // Shadow entry and handle map model
  // ------------------------------------------------------------------
  entry_t sh_entry[SC];
  logic sh_uncorrectable[SC];
  logic hm_mapped[HANDLE_COUNT];
  logic [SW-1:0] hm_slot[HANDLE_COUNT];
  logic sh_pending;
  int sh_delay;
  logic [SW-1:0] sh_pending_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.entry_req_ready <= 1'b0;
      shadow.handle_req_ready <= 1'b0;
      shadow.entry_rsp_valid <= 1'b0;
      shadow.handle_rsp_valid <= 1'b0;
      shadow.handle_rsp_uncorrectable <= 1'b0;
      shadow.handle_rsp_mapped <= 1'b0;
      shadow.handle_rsp_slot <= '0;
      sh_pending <= 1'b0;
    end else begin
      rng_shadow = xorshift(rng_shadow);
      shadow.entry_req_ready  <= (int'(rng_shadow % 100) < ready_pct);
      shadow.handle_req_ready <= (int'((rng_shadow >> 8) % 100) < ready_pct);
      shadow.entry_rsp_valid  <= 1'b0;
      if (sh_pending) begin
        if (sh_delay == 0) begin
          automatic entry_t e = sh_entry[sh_pending_slot];
          shadow.entry_rsp_valid <= 1'b1;
          shadow.entry_rsp_uncorrectable <= sh_uncorrectable[sh_pending_slot];
          shadow.entry_rsp_entry_valid <= e.valid;
          shadow.entry_rsp_region <= e.region;
          shadow.entry_rsp_key <= e.key;
          shadow.entry_rsp_mask <= e.mask;
          shadow.entry_rsp_action <= e.action;
          shadow.entry_rsp_handle <= e.handle;
          shadow.entry_rsp_priority <= e.rule_priority;
          shadow.entry_rsp_node <= e.node;
          sh_pending <= 1'b0;
        end else begin
          sh_delay <= sh_delay - 1;
        end
      end
      if (shadow.entry_req_valid && shadow.entry_req_ready) begin
        automatic int s = int'(shadow.entry_req_slot);
        if (shadow.entry_req_write) begin
          automatic entry_t e;
          e.valid = shadow.entry_wr_valid;
          e.region = shadow.entry_wr_region;
          e.key = shadow.entry_wr_key;
          e.mask = shadow.entry_wr_mask;
          e.action = shadow.entry_wr_action;
          e.handle = shadow.entry_wr_handle;
          e.rule_priority = shadow.entry_wr_priority;
          e.node = shadow.entry_wr_node;
          sh_entry[s] = e;
          sh_uncorrectable[s] = 1'b0;
          log_q.push_back(mk(LG_ENTRY_WRITE, int'(e.valid), s, WW'(e.action)));
        end else begin
          log_q.push_back(mk(LG_ENTRY_READ, 0, s, '0));
          sh_pending <= 1'b1;
          sh_delay <= int'(rng_shadow % 3);
          sh_pending_slot <= SW'(s);
        end
      end
      if (shadow.handle_req_valid && shadow.handle_req_ready) begin
        if (!shadow.handle_req_write) begin
          $error("engine read the handle map");
          errors++;
        end
        hm_mapped[shadow.handle_req_handle] = shadow.handle_wr_mapped;
        hm_slot[shadow.handle_req_handle]   = shadow.handle_wr_slot;
        log_q.push_back(mk(
                        LG_HANDLE_WRITE,
                        int'(shadow.handle_wr_mapped),
                        int'(shadow.handle_wr_slot),
                        WW'(shadow.handle_req_handle)
                        ));
      end
    end
  end

  // ------------------------------------------------------------------
  // Trie model
  // ------------------------------------------------------------------
  int next_node;
  logic trie_full_next;
  logic trie_pending;
  int trie_delay;
  logic trie_pending_full;
  logic [NODE_W-1:0] trie_pending_node;
  logic [PW-1:0] trie_last_prefix;
  logic [PLW-1:0] trie_last_len;

  always @(posedge clk) begin
    if (!rst_n) begin
      trie.req_ready <= 1'b0;
      trie.rsp_valid <= 1'b0;
      trie.chain_valid <= 1'b0;
      trie.chain_slot <= '0;
      trie.chain_node <= '0;
      trie.rsp_duplicate <= 1'b0;
      trie.rsp_lo_valid <= 1'b0;
      trie.rsp_lo <= '0;
      trie.rsp_hi_valid <= 1'b0;
      trie.rsp_hi <= '0;
      trie.rsp_uncorrectable <= 1'b0;
      trie.rsp_full <= 1'b0;
      trie.rsp_node <= '0;
      trie_pending <= 1'b0;
    end else begin
      rng_trie = xorshift(rng_trie);
      trie.req_ready <= (int'(rng_trie % 100) < ready_pct);
      trie.rsp_valid <= 1'b0;
      trie.rsp_full  <= 1'b0;
      if (trie_pending) begin
        if (trie_delay == 0) begin
          trie.rsp_valid <= 1'b1;
          trie.rsp_full  <= trie_pending_full;
          trie.rsp_node  <= trie_pending_node;
          trie_pending   <= 1'b0;
        end else begin
          trie_delay <= trie_delay - 1;
        end
      end
      if (trie.req_valid && trie.req_ready) begin
        log_q.push_back(mk(LG_TRIE, int'(trie.req_op), int'(trie.req_slot), WW'(trie.req_node)));
        trie_pending <= 1'b1;
        trie_delay <= 1 + int'(rng_trie % 4);
        trie_pending_full <= 1'b0;
        trie_pending_node <= '0;
        if (trie.req_op == TRIE_INSERT) begin
          trie_last_prefix <= trie.req_prefix;
          trie_last_len <= trie.req_len;
          if (trie_full_next) begin
            trie_pending_full <= 1'b1;
            trie_full_next = 1'b0;
          end else begin
            trie_pending_node <= NODE_W'(next_node);
            next_node++;
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Free map and quarantine model
  // ------------------------------------------------------------------
  logic used[SC];

  always_comb begin
    free.q_busy = (q_left[free.q_slot] > 0)
        || ((force_busy_left > 0) && (int'(free.q_slot) == force_busy_slot));
  end

  assign free.q_full = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      free.req_ready <= 1'b0;
      free.rsp_valid <= 1'b0;
      free.rsp_found <= 1'b0;
      free.rsp_slot <= '0;
      free.rsp_lo_valid <= 1'b0;
      free.rsp_lo <= '0;
      free.rsp_hi_valid <= 1'b0;
      free.rsp_hi <= '0;
      free.rsp_uncorrectable <= 1'b0;
    end else begin
      rng_free = xorshift(rng_free);
      free.req_ready <= (int'(rng_free % 100) < ready_pct);
      // Count quarantine down with nonblocking updates, the engine samples q_busy at this edge
      for (int i = 0; i < SC; i++) begin
        if (q_left[i] > 0) q_left[i] <= q_left[i] - 1;
      end
      if (force_busy_left > 0) force_busy_left <= force_busy_left - 1;
      if (free.req_valid && free.req_ready) begin
        log_q.push_back(mk(
                        LG_FREE,
                        int'(free.req_op),
                        int'(free.req_slot),
                        WW'({
                          free.req_region, free.req_priority
                        })
                        ));
        unique case (free.req_op)
          FREE_ALLOC: used[free.req_slot] = 1'b1;
          FREE_RELEASE: begin
            used[free.req_slot] = 1'b0;
            q_left[free.req_slot] <= QUARANTINE_CYCLES + 2;
          end
          FREE_BAND_ADD, FREE_BAND_REMOVE: begin
          end
          default: begin
            $error("unexpected free op %0d", free.req_op);
            errors++;
          end
        endcase
      end
    end
  end

  // ------------------------------------------------------------------
  // Completion, exec done and fault sinks
  // ------------------------------------------------------------------
  atc_cpl_t cpl_log[$];
  longint unsigned cpl_cycle[$];
  int done_count;
  logic done_expected;
  atc_fault_t rec_log[$];
  int drop_count;
  int event_count[EVENT_COUNT];
  logic [REGION_COUNT-1:0] degraded_seen;
  logic [REGION_COUNT-1:0] fail_closed_seen;
  longint unsigned accept_cycle;
  int plan_count;
  logic rec_stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl.ready <= 1'b0;
      fault.rec_ready <= 1'b0;
      done_expected <= 1'b0;
    end else begin
      rng_sink = xorshift(rng_sink);
      cpl.ready <= (int'(rng_sink % 100) < ready_pct);
      fault.rec_ready <= !rec_stall && (int'((rng_sink >> 8) % 100) < ready_pct);
      done_expected <= cpl.valid && cpl.ready;
      if (exec.done) begin
        done_count++;
        if (!done_expected) begin
          $error("exec done without a completion in the cycle before");
          errors++;
        end
      end
      if (cpl.valid && cpl.ready) begin
        cpl_log.push_back(cpl.cpl);
        cpl_cycle.push_back(cycle);
      end
      if (plan.valid && plan.ready) begin
        accept_cycle = cycle;
        plan_count++;
      end
      if (fault.rec_valid && fault.rec_ready) rec_log.push_back(fault.rec);
      if (fault.rec_drop) drop_count++;
      for (int i = 0; i < EVENT_COUNT; i++) begin
        if (fault.event_strobe[i]) event_count[i]++;
      end
      degraded_seen = degraded_seen | fault.degrade;
      fail_closed_seen = fail_closed_seen | fault.fail_close;
    end
  end

  // ------------------------------------------------------------------
  // Checks and drivers
  // ------------------------------------------------------------------
  task automatic check(input logic ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  task automatic check_log(input log_t expected[$], input string what);
    check(log_q.size() == expected.size(), $sformatf(
          "%s: %0d logged requests, expected %0d", what, log_q.size(), expected.size()));
    for (int i = 0; i < expected.size() && i < log_q.size(); i++) begin
      check(log_q[i] == expected[i], $sformatf(
            "%s: request %0d kind %0d op %0d slot %0d value %h, expected kind %0d op %0d slot %0d value %h",
            what,
            i,
            log_q[i].kind,
            log_q[i].op,
            log_q[i].slot,
            log_q[i].value,
            expected[i].kind,
            expected[i].op,
            expected[i].slot,
            expected[i].value
            ));
    end
  endtask

  function automatic logic [WW-1:0] data_word(cmd_t c);
    return {1'b0, TABLE_W'(c.region), c.key};
  endfunction

  function automatic logic [WW-1:0] mask_word(cmd_t c);
    return {{(WW - KW) {1'b1}}, c.mask};
  endfunction

  function automatic logic [PW-1:0] prefix_of(cmd_t c);
    return c.key[KW-1-:PW];
  endfunction

  function automatic int prefix_len_of(cmd_t c);
    return $countones(c.mask[KW-1-:PW]);
  endfunction

  // Drive the plan fields of a command
  task automatic drive_plan(input cmd_t c);
    plan.valid = 1'b1;
    plan.index = CMD_INDEX_W'(plan_count + 7);
    plan.opcode = c.opcode;
    plan.reason = c.reason;
    plan.region = c.region;
    plan.acl = c.acl;
    plan.handle_field = 16'(c.handle);
    plan.handle = c.handle;
    plan.rule_priority = c.rule_priority;
    plan.action = c.action;
    plan.key = c.key;
    plan.mask = c.mask;
    plan.prefix = prefix_of(c);
    plan.prefix_len = PLW'(prefix_len_of(c));
    plan.slot = (c.opcode == OPC_INSERT) ? '0 : c.slot;
    plan.target = (c.opcode == OPC_INSERT) ? c.slot : '0;
  endtask

  // Offer one plan and wait for its completion
  task automatic run_cmd(input cmd_t c, output atc_cpl_t result, input bit aligned = 1'b0);
    int seen;
    seen = cpl_log.size();
    log_q.delete();
    if (!aligned) @(negedge clk);
    drive_plan(c);
    do @(posedge clk); while (!plan.ready);
    @(negedge clk);
    plan.valid = 1'b0;
    plan.key = '1;
    plan.mask = '1;
    plan.target = '1;
    plan.slot = '1;
    while (cpl_log.size() == seen) @(posedge clk);
    result = cpl_log[seen];

    // Let a record raised at the end of the command reach the sink
    while (fault.rec_valid) @(posedge clk);
    check(result.index == CMD_INDEX_W'(plan_count + 6), "completion index");
    check(result.opcode == c.opcode, "completion opcode");
    check(result.handle == 16'(c.handle), "completion handle field");
    check(result.moves == '0, "completion moves");
    repeat (2) @(posedge clk);
  endtask

  // Put a live rule into the models
  task automatic place_rule(input cmd_t c, input int node);
    entry_t e;
    e.valid = 1'b1;
    e.region = c.region;
    e.key = c.key;
    e.mask = c.mask;
    e.action = c.action;
    e.handle = c.handle;
    e.rule_priority = c.rule_priority;
    e.node = NODE_W'(node);
    sh_entry[c.slot] = e;
    sh_uncorrectable[c.slot] = 1'b0;
    hm_mapped[c.handle] = 1'b1;
    hm_slot[c.handle] = c.slot;
    dv_valid[c.slot] = 1'b1;
    dv_data[c.slot] = data_word(c);
    dv_mask[c.slot] = mask_word(c);
    act_bank[c.slot] = c.action;
    used[c.slot] = 1'b1;
  endtask

  function automatic cmd_t route_rule(int slot, int handle, int len);
    cmd_t c;
    logic [KW-1:0] m;
    m = '0;
    for (int i = 0; i < len; i++) m[KW-1-i] = 1'b1;
    c = '0;
    c.opcode = OPC_INSERT;
    c.reason = RSN_OK;
    c.region = 3'd2;
    c.acl = 1'b0;
    c.handle = HANDLE_W'(handle);
    c.action = 32'hA000_0000 + 32'(handle);
    c.mask = m;
    c.key = KW'(handle * 37 + 11) & m;
    c.slot = SW'(slot);
    return c;
  endfunction

  function automatic cmd_t acl_rule(int slot, int handle, int rule_priority);
    cmd_t c;
    c = '0;
    c.opcode = OPC_INSERT;
    c.reason = RSN_OK;
    c.region = 3'd5;
    c.acl = 1'b1;
    c.handle = HANDLE_W'(handle);
    c.rule_priority = PRIORITY_W'(rule_priority);
    c.action = 32'hC000_0000 + 32'(handle);
    c.mask = KW'(32'h0F0F);
    c.key = KW'(handle) & c.mask;
    c.slot = SW'(slot);
    return c;
  endfunction

  function automatic logic entry_matches(int slot, cmd_t c, int node);
    entry_t e;
    e = sh_entry[slot];
    return e.valid && (e.region == c.region) && (e.key == c.key) && (e.mask == c.mask)
        && (e.action == c.action) && (e.handle == c.handle)
        && (e.rule_priority == c.rule_priority) && (e.node == NODE_W'(node));
  endfunction

  // Expected request sequences
  task automatic expect_install(inout log_t q[$], input cmd_t c);
    q.push_back(mk(LG_ACTION, 0, c.slot, WW'(c.action)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_DATA, c.slot, data_word(c)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, c.slot, mask_word(c)));
  endtask

  task automatic expect_insert_commit(inout log_t q[$], input cmd_t c, input int node);
    if (!c.acl) q.push_back(mk(LG_TRIE, TRIE_INSERT, c.slot, '0));
    q.push_back(mk(LG_ENTRY_WRITE, 1, c.slot, WW'(c.action)));
    q.push_back(mk(LG_HANDLE_WRITE, 1, c.slot, WW'(c.handle)));
    q.push_back(mk(LG_FREE, FREE_ALLOC, c.slot, WW'({c.region, 8'h00})));
    if (c.acl) q.push_back(mk(LG_FREE, FREE_BAND_ADD, c.slot, WW'({c.region, c.rule_priority})));
  endtask

  task automatic expect_delete_commit(inout log_t q[$], input cmd_t c, input int node);
    q.push_back(mk(LG_FREE, FREE_RELEASE, c.slot, WW'({c.region, 8'h00})));
    q.push_back(mk(LG_HANDLE_WRITE, 0, 0, WW'(c.handle)));
    if (c.acl) begin
      q.push_back(mk(LG_FREE, FREE_BAND_REMOVE, c.slot, WW'({c.region, c.rule_priority})));
    end else begin
      q.push_back(mk(LG_TRIE, TRIE_DELETE, 0, WW'(node)));
    end
    q.push_back(mk(LG_ENTRY_WRITE, 0, c.slot, '0));
  endtask

  task automatic clear_models();
    for (int i = 0; i < SC; i++) begin
      dv_valid[i] = 1'b0;
      dv_data[i] = '0;
      dv_mask[i] = '0;
      sh_entry[i] = '0;
      sh_uncorrectable[i] = 1'b0;
      act_bank[i] = '0;
      q_left[i] = 0;
      used[i] = 1'b0;
    end
    for (int i = 0; i < HANDLE_COUNT; i++) begin
      hm_mapped[i] = 1'b0;
      hm_slot[i]   = '0;
    end
    for (int i = 0; i < 8; i++) begin
      fail_count[i] = 0;
      fail_taken[i] = 1'b0;
    end
    fail_missing = 1'b0;
    readback_corrupt = 1'b0;
    trie_full_next = 1'b0;
    force_busy_left = 0;
  endtask

  task automatic reset_dut(input int cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    plan.valid = 1'b0;
    repeat (cycles_low) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ------------------------------------------------------------------
  // Directed tests
  // ------------------------------------------------------------------
  task automatic test_rejected();
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int rejected_before;
    $display("[%0d] test: rejected commands", cycle);
    rejected_before = event_count[EV_COMMANDS_REJECTED];
    c = route_rule(9, 40, 8);
    c.reason = RSN_DUPLICATE_HANDLE;
    run_cmd(c, r);
    check(r.reason == RSN_DUPLICATE_HANDLE, "rejected insert keeps its reason");
    check(r.slot == 0, "rejected insert reports slot 0");
    check_log(exp, "rejected insert");
    c.opcode = OPC_DELETE;
    c.reason = RSN_UNKNOWN_HANDLE;
    run_cmd(c, r);
    check(r.reason == RSN_UNKNOWN_HANDLE, "rejected delete keeps its reason");
    check_log(exp, "rejected delete");
    check(event_count[EV_COMMANDS_REJECTED] == rejected_before + 2, "rejected count");
  endtask

  task automatic test_insert(input logic acl);
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int ok_before;
    int node;
    $display("[%0d] test: %s insert", cycle, acl ? "ACL" : "route");
    ok_before = event_count[EV_COMMANDS_OK];
    c = acl ? acl_rule(13, 61, 7) : route_rule(12, 60, 9);
    c.rule_priority = acl ? c.rule_priority : 8'd0;
    node = acl ? 0 : next_node;
    run_cmd(c, r);
    check(r.reason == RSN_OK, "insert OK");
    check(r.slot == 16'(c.slot), "insert reports its slot");
    check(r.key == '0 && r.action == '0, "insert completion carries no rule");
    expect_install(exp, c);
    expect_insert_commit(exp, c, node);
    check_log(exp, "insert");
    check(entry_matches(c.slot, c, node), "shadow entry written with the trie node");
    check(hm_mapped[c.handle] && hm_slot[c.handle] == c.slot, "handle mapped");
    check(dv_valid[c.slot] && dv_data[c.slot] == data_word(c) && dv_mask[c.slot] == mask_word(c),
          "device slot holds the rule");
    check(act_bank[c.slot] == c.action, "action bank holds the action");
    if (!acl) begin
      check(trie_last_prefix == prefix_of(c) && int'(trie_last_len) == prefix_len_of(c),
            "trie prefix and length");
    end
    check(event_count[EV_COMMANDS_OK] == ok_before + 1, "OK count");
  endtask

  task automatic test_insert_data_error();
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int rec_before;
    int failed_before;
    int err_before;
    $display("[%0d] test: insert with WRITE_DATA error", cycle);
    rec_before = rec_log.size() + drop_count;
    failed_before = event_count[EV_COMMANDS_FAILED];
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    c = route_rule(20, 70, 6);
    fail_count[TCAM_WRITE_DATA] = 1;
    fail_missing = 1'b1;
    run_cmd(c, r);
    fail_missing = 1'b0;
    check(r.reason == RSN_DEVICE_ERROR, "WRITE_DATA error fails the insert");
    check(r.slot == 0, "failed insert reports slot 0");
    exp.push_back(mk(LG_ACTION, 0, c.slot, WW'(c.action)));
    exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, c.slot, data_word(c)));
    exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, c.slot, '0));
    check_log(exp, "insert with WRITE_DATA error");
    check(!sh_entry[c.slot].valid && !hm_mapped[c.handle] && !used[c.slot], "nothing committed");
    check(!dv_valid[c.slot], "device slot invalid");
    check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + 1, "update error counted");
    check(event_count[EV_COMMANDS_FAILED] == failed_before + 1, "failed count");
    check(rec_log.size() + drop_count == rec_before + 1, "one fault record");
    if (rec_log.size() > 0) begin
      atc_fault_t f = rec_log[rec_log.size()-1];
      check(
          f.code == FLT_UPDATE_DEVICE_ERROR && f.region == c.region && f.region_valid
            && f.slot == 12'(c.slot) && f.detail[2:0] == TCAM_WRITE_DATA && f.detail[8],
          "update error record fields");
    end
  endtask

  task automatic test_insert_mask_error(input int mode);
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int err_before;
    int node;
    string name;
    name = (mode == 0) ? "taken" : (mode == 1) ? "not taken" : (mode == 2) ? "read error" :
        "wrong mask";
    $display("[%0d] test: insert with WRITE_MASK_VALID error, %s", cycle, name);
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    c = route_rule(24 + mode, 80 + mode, 5 + mode);
    node = next_node;
    fail_count[TCAM_WRITE_MASK_VALID] = 1;
    fail_taken[TCAM_WRITE_MASK_VALID] = (mode != 1);
    fail_count[TCAM_READ] = (mode == 2) ? 1 : 0;
    readback_corrupt = (mode == 3);
    run_cmd(c, r);
    readback_corrupt = 1'b0;
    fail_taken[TCAM_WRITE_MASK_VALID] = 1'b0;
    expect_install(exp, c);
    exp.push_back(mk(LG_DEV, TCAM_READ, c.slot, '0));
    if (mode == 0) begin
      check(r.reason == RSN_OK, "mask write taken: insert committed");
      check(r.slot == 16'(c.slot), "committed insert slot");
      expect_insert_commit(exp, c, node);
      check(entry_matches(c.slot, c, node), "shadow entry written");
      check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + 1, "one update error");
    end else begin
      check(r.reason == RSN_DEVICE_ERROR, "mask write failed: device error");
      check(!sh_entry[c.slot].valid && !hm_mapped[c.handle], "nothing committed");
      check(!dv_valid[c.slot], "device slot left invalid");
      if (mode >= 2) exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, c.slot, '0));
      check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + ((mode == 2) ? 2 : 1),
            "update errors counted");
    end
    check_log(exp, {"insert with mask error, ", name});
  endtask

  task automatic test_delete(input logic acl, input int failures);
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int node;
    int err_before;
    int rec_before;
    $display("[%0d] test: %s delete, %0d INVALIDATE failures", cycle, acl ? "ACL" : "route",
             failures);
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    rec_before = rec_log.size() + drop_count;
    degraded_seen = '0;
    fail_closed_seen = '0;
    c = acl ? acl_rule(30 + failures, 90 + failures, 3) :
        route_rule(30 + failures, 90 + failures, 7);
    node = 500 + failures;
    place_rule(c, node);
    c.opcode = OPC_DELETE;
    fail_count[TCAM_INVALIDATE] = failures;
    run_cmd(c, r);
    fail_count[TCAM_INVALIDATE] = 0;
    exp.push_back(mk(LG_ENTRY_READ, 0, c.slot, '0));
    for (
        int i = 0; i < ((failures < INVALIDATE_ATTEMPTS) ? failures + 1 : INVALIDATE_ATTEMPTS); i++
    ) begin
      exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, c.slot, '0));
    end
    check(r.slot == 16'(c.slot), "delete reports its slot");
    check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + failures, "update errors counted");
    if (failures < INVALIDATE_ATTEMPTS) begin
      check(r.reason == RSN_OK, "delete OK");
      expect_delete_commit(exp, c, node);
      check(!sh_entry[c.slot].valid && !hm_mapped[c.handle] && !used[c.slot], "delete committed");
      check(!dv_valid[c.slot], "device slot invalid");
      check(degraded_seen == '0, "region not degraded");
    end else begin
      check(r.reason == RSN_DEVICE_ERROR, "stuck INVALIDATE fails the delete");
      check(entry_matches(c.slot, c, node) && hm_mapped[c.handle] && used[c.slot],
            "shadow unchanged");
      check(degraded_seen == REGION_COUNT'(1 << c.region), "region degraded");
      check(fail_closed_seen == REGION_COUNT'(1 << c.region), "region fail-closed");
      check(rec_log.size() + drop_count == rec_before + INVALIDATE_ATTEMPTS + 1,
            "records for each failure and the stuck slot");
      check(rec_log.size() > 0 && rec_log[rec_log.size()-1].code == FLT_INVALIDATE_FAILED,
            "INVALIDATE_FAILED record goes last and is never dropped");
    end
    check_log(exp, "delete");
  endtask

  task automatic test_delete_ecc();
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    $display("[%0d] test: delete meets an uncorrectable entry", cycle);
    c = route_rule(40, 100, 4);
    place_rule(c, 600);
    sh_uncorrectable[c.slot] = 1'b1;
    c.opcode = OPC_DELETE;
    run_cmd(c, r);
    check(r.reason == RSN_ECC_ERROR, "ECC error reason");
    exp.push_back(mk(LG_ENTRY_READ, 0, c.slot, '0));
    check_log(exp, "delete with ECC error");
    check(dv_valid[c.slot] && hm_mapped[c.handle], "nothing changed");
  endtask

  task automatic test_modify();
    cmd_t c;
    cmd_t m;
    atc_cpl_t r;
    log_t exp[$];
    longint unsigned accepted;
    $display("[%0d] test: modify action", cycle);
    c = acl_rule(41, 101, 9);
    place_rule(c, 0);
    m = c;
    m.opcode = OPC_MODIFY_ACTION;
    m.action = 32'h1234_5678;
    m.key = '0;
    m.mask = '0;
    m.rule_priority = '0;
    run_cmd(m, r);
    accepted = accept_cycle;
    check(r.reason == RSN_OK && r.slot == 16'(c.slot), "modify OK with its slot");
    exp.push_back(mk(LG_ENTRY_READ, 0, c.slot, '0));
    exp.push_back(mk(LG_ACTION, 0, c.slot, WW'(m.action)));
    exp.push_back(mk(LG_ENTRY_WRITE, 1, c.slot, WW'(m.action)));
    check_log(exp, "modify");
    check(last_action_cycle >= accepted + LOOKUP_WAIT, "action written after the lookup latency");
    c.action = m.action;
    check(entry_matches(c.slot, c, 0), "shadow keeps the rule with the new action");
    check(act_bank[c.slot] == m.action, "action bank updated");
  endtask

  task automatic test_read(input logic uncorrectable);
    cmd_t c;
    cmd_t q;
    atc_cpl_t r;
    log_t exp[$];
    $display("[%0d] test: read%s", cycle, uncorrectable ? " with ECC error" : "");
    c = acl_rule(42, 102, 17);
    place_rule(c, 0);
    sh_uncorrectable[c.slot] = uncorrectable;
    q = '0;
    q.opcode = OPC_READ;
    q.region = c.region;
    q.acl = 1'b1;
    q.handle = c.handle;
    q.slot = c.slot;
    run_cmd(q, r);
    exp.push_back(mk(LG_ENTRY_READ, 0, c.slot, '0));
    check_log(exp, "read");
    check(r.slot == 16'(c.slot), "read reports its slot");
    if (uncorrectable) begin
      check(r.reason == RSN_ECC_ERROR, "read ECC error");
      check(r.key == '0 && r.mask == '0 && r.action == '0 && r.rule_priority == '0,
            "no rule returned");
    end else begin
      check(r.reason == RSN_OK, "read OK");
      check(
          r.key == 140'(c.key) && r.mask == 140'(c.mask) && r.action == c.action
            && r.rule_priority == c.rule_priority,
          "read returns the rule");
    end
  endtask

  task automatic test_fence_flush();
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int failed_before;
    $display("[%0d] test: fence and flush", cycle);
    c = '0;
    c.opcode = OPC_FENCE;
    run_cmd(c, r);
    check(r.reason == RSN_OK && r.slot == 0, "fence OK");
    check(cpl_cycle[cpl_cycle.size()-1] >= accept_cycle + LOOKUP_WAIT,
          "fence waits the lookup latency");
    check_log(exp, "fence");
    failed_before = event_count[EV_COMMANDS_FAILED];
    c.opcode = OPC_FLUSH_REGION;
    c.region = 3'd1;
    run_cmd(c, r);
    check(r.reason == RSN_UNSUPPORTED, "flush unsupported");
    check(event_count[EV_COMMANDS_FAILED] == failed_before + 1, "flush counted failed");
    check_log(exp, "flush");
  endtask

  task automatic test_quarantine();
    cmd_t c;
    cmd_t n;
    atc_cpl_t r;
    log_t exp[$];
    int node;
    longint unsigned freed;
    $display("[%0d] test: insert into a slot in quarantine", cycle);
    c = route_rule(44, 110, 10);
    place_rule(c, 700);
    c.opcode  = OPC_DELETE;
    ready_pct = 100;
    run_cmd(c, r);
    check(r.reason == RSN_OK, "delete before reuse");
    n = route_rule(44, 111, 10);
    run_cmd(n, r);
    check(r.reason == RSN_OK && r.slot == 44, "reuse of the released slot");
    check(log_q.size() > 0 && log_q[0].kind == LG_ACTION, "insert begins with the action");
    exp.delete();
    expect_install(exp, n);
    expect_insert_commit(exp, n, next_node - 1);
    check_log(exp, "insert into a released slot");
    n = route_rule(45, 112, 3);
    force_busy_slot = 45;
    force_busy_left = 40;
    freed = cycle + 40;
    node = next_node;
    run_cmd(n, r);
    check(r.reason == RSN_OK, "insert after a long quarantine");
    check(last_action_cycle >= freed, "action waits for the quarantine to end");
    exp.delete();
    expect_install(exp, n);
    expect_insert_commit(exp, n, node);
    check_log(exp, "insert after a long quarantine");
    ready_pct = 70;
  endtask

  task automatic test_trie_full();
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    $display("[%0d] test: trie full at commit", cycle);
    c = route_rule(46, 113, 12);
    trie_full_next = 1'b1;
    run_cmd(c, r);
    check(r.reason == RSN_TRIE_FULL && r.slot == 0, "trie full reported");
    expect_install(exp, c);
    exp.push_back(mk(LG_TRIE, TRIE_INSERT, c.slot, '0));
    exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, c.slot, '0));
    check_log(exp, "trie full");
    check(!dv_valid[c.slot] && !sh_entry[c.slot].valid && !hm_mapped[c.handle], "rule taken back");
  endtask

  // Take back an insert whose INVALIDATE never comes back clean
  task automatic test_insert_stuck(input logic after_trie_full);
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int rec_before;
    $display("[%0d] test: insert taken back, INVALIDATE stuck%s", cycle,
             after_trie_full ? " after trie full" : "");
    rec_before = rec_log.size() + drop_count;
    degraded_seen = '0;
    fail_closed_seen = '0;
    c = route_rule(after_trie_full ? 54 : 53, after_trie_full ? 131 : 130, 5);
    if (after_trie_full) begin
      trie_full_next = 1'b1;
    end else begin
      fail_count[TCAM_WRITE_DATA] = 1;
    end
    fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS;
    run_cmd(c, r);
    check(r.reason == RSN_DEVICE_ERROR && r.slot == 0, "stuck take-back fails the insert");
    exp.push_back(mk(LG_ACTION, 0, c.slot, WW'(c.action)));
    exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, c.slot, data_word(c)));
    if (after_trie_full) begin
      exp.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, c.slot, mask_word(c)));
      exp.push_back(mk(LG_TRIE, TRIE_INSERT, c.slot, '0));
    end
    for (int i = 0; i < INVALIDATE_ATTEMPTS; i++) begin
      exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, c.slot, '0));
    end
    check_log(exp, "insert taken back, INVALIDATE stuck");
    check(!sh_entry[c.slot].valid && !hm_mapped[c.handle] && !used[c.slot], "nothing committed");
    check(degraded_seen == REGION_COUNT'(1 << c.region), "region degraded");
    check(fail_closed_seen == REGION_COUNT'(1 << c.region), "region fail-closed");
    check(
        rec_log.size() + drop_count == rec_before + INVALIDATE_ATTEMPTS + (after_trie_full ? 1 : 2),
        "records for each failure and the stuck slot");
    check(rec_log.size() > 0 && rec_log[rec_log.size()-1].code == FLT_INVALIDATE_FAILED,
          "INVALIDATE_FAILED record delivered");
  endtask

  // Fault records behind a stalled sink: one kept, the rest dropped, the stuck record waits
  task automatic test_record_backpressure();
    cmd_t c;
    atc_cpl_t r;
    int rec_before;
    int drop_before;
    $display("[%0d] test: fault records with the sink stalled", cycle);
    rec_before = rec_log.size();
    drop_before = drop_count;
    c = route_rule(47, 114, 6);
    place_rule(c, 800);
    c.opcode = OPC_DELETE;
    fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS;
    rec_stall = 1'b1;
    fork
      run_cmd(c, r);
      begin
        while (fail_count[TCAM_INVALIDATE] != 0 || dev_pending) @(posedge clk);
        repeat (20) @(posedge clk);
        check(cpl_log.size() == plan_count - 1, "stuck delete waits for its record to go out");
        rec_stall = 1'b0;
      end
    join
    check(r.reason == RSN_DEVICE_ERROR, "stuck delete fails");
    check(drop_count == drop_before + INVALIDATE_ATTEMPTS - 1,
          "records behind the held one dropped");
    check(rec_log.size() == rec_before + 2, "held record and stuck record delivered");
    if (rec_log.size() == rec_before + 2) begin
      check(
          rec_log[rec_before].code == FLT_UPDATE_DEVICE_ERROR
            && rec_log[rec_before].detail[2:0] == TCAM_INVALIDATE,
          "first error record kept");
      check(
          rec_log[rec_before+1].code == FLT_INVALIDATE_FAILED
            && rec_log[rec_before+1].slot == 12'(c.slot),
          "stuck record delivered");
    end
  endtask

  // Reuse a rolled-back slot at once, the next write must wait out the lookup pipeline
  task automatic test_rollback_reuse();
    cmd_t c;
    cmd_t n;
    int   seen;
    $display("[%0d] test: rolled-back slot reused back to back", cycle);
    ready_pct = 100;
    c = route_rule(48, 115, 7);
    n = route_rule(48, 116, 7);
    fail_count[TCAM_WRITE_MASK_VALID] = 1;
    fail_taken[TCAM_WRITE_MASK_VALID] = 1'b1;
    readback_corrupt = 1'b1;
    seen = cpl_log.size();
    @(negedge clk);
    drive_plan(c);
    do @(posedge clk); while (!plan.ready);
    @(negedge clk);
    drive_plan(n);
    do @(posedge clk); while (!plan.ready);
    @(negedge clk);
    plan.valid = 1'b0;
    readback_corrupt = 1'b0;
    fail_taken[TCAM_WRITE_MASK_VALID] = 1'b0;
    while (cpl_log.size() < seen + 2) @(posedge clk);
    check(cpl_log[seen].reason == RSN_DEVICE_ERROR, "first insert rolled back");
    check(cpl_log[seen+1].reason == RSN_OK && cpl_log[seen+1].slot == 48, "second insert placed");
    check(dv_valid[48] && dv_mask[48] == mask_word(n) && act_bank[48] == n.action,
          "slot holds the second rule");
    ready_pct = 70;
    repeat (2) @(posedge clk);
  endtask

  // Reset in the middle of an insert, then a command in the first cycle after reset
  task automatic test_reset();
    cmd_t c;
    atc_cpl_t r;
    int seen;
    $display("[%0d] test: reset under traffic", cycle);
    c = route_rule(50, 120, 8);
    @(negedge clk);
    plan.valid = 1'b1;
    plan.reason = RSN_OK;
    plan.opcode = OPC_INSERT;
    plan.target = c.slot;
    plan.key = c.key;
    plan.mask = c.mask;
    do @(posedge clk); while (!plan.ready);
    @(negedge clk);
    plan.valid = 1'b0;
    wait (dev.req_valid === 1'b1);
    repeat (3) @(posedge clk);
    seen = cpl_log.size();
    reset_dut(3);
    clear_models();
    c = route_rule(51, 121, 8);
    c.opcode = OPC_FENCE;
    run_cmd(c, r, 1'b1);
    check(cpl_log.size() == seen + 1, "only the command after reset completes");
    check(r.reason == RSN_OK, "fence after reset");
    c = route_rule(52, 122, 8);
    run_cmd(c, r);
    check(r.reason == RSN_OK && r.slot == 52, "insert after reset");
  endtask

  // ------------------------------------------------------------------
  // Random commands against a reference of live rules
  // ------------------------------------------------------------------
  task automatic test_random();
    cmd_t live[int];
    int live_node[int];
    cmd_t c;
    atc_cpl_t r;
    int handle_next;
    int choice;
    int outcomes[4];
    $display("[%0d] test: %0d random commands", cycle, RANDOM_COMMANDS);
    clear_models();
    handle_next = 1000;
    for (int n = 0; n < RANDOM_COMMANDS; n++) begin
      choice = main_rand(100);
      if ((choice < 40 || live.num() == 0) && live.num() < SC - 8) begin
        // Insert into a free slot, maybe with an injected error
        int slot;
        int fault_kind;
        int node;
        slot = main_rand(SC);
        while (used[slot] || live.exists(slot)) slot = (slot + 1) % SC;
        c = main_rand(2) ? acl_rule(slot, handle_next, main_rand(256)) :
            route_rule(slot, handle_next, main_rand(KW + 1));
        handle_next++;
        fault_kind = main_rand(10);
        if (fault_kind == 0) fail_count[TCAM_WRITE_DATA] = 1;
        if (fault_kind == 1) begin
          fail_count[TCAM_WRITE_MASK_VALID] = 1;
          fail_taken[TCAM_WRITE_MASK_VALID] = (main_rand(2) == 1);
        end
        node = c.acl ? 0 : next_node;
        run_cmd(c, r);
        if (fault_kind == 0 || (fault_kind == 1 && !fail_taken[TCAM_WRITE_MASK_VALID])) begin
          check(r.reason == RSN_DEVICE_ERROR, "random insert fails on its injected error");
          check(!sh_entry[slot].valid && !dv_valid[slot], "failed random insert left nothing");
          outcomes[1]++;
        end else begin
          check(r.reason == RSN_OK && r.slot == 16'(slot), "random insert OK");
          check(entry_matches(slot, c, node) && dv_valid[slot], "random insert committed");
          live[slot] = c;
          live_node[slot] = node;
          outcomes[0]++;
        end
        fail_taken[TCAM_WRITE_MASK_VALID] = 1'b0;
      end else begin
        // Pick a live rule
        int keys [$];
        int slot;
        foreach (live[s]) keys.push_back(s);
        slot = keys[main_rand(keys.size())];
        c = live[slot];
        if (choice < 65) begin
          int failures;
          failures = (main_rand(6) == 0) ? 1 + main_rand(INVALIDATE_ATTEMPTS) : 0;
          fail_count[TCAM_INVALIDATE] = failures;
          c.opcode = OPC_DELETE;
          run_cmd(c, r);
          if (failures == INVALIDATE_ATTEMPTS) begin
            check(r.reason == RSN_DEVICE_ERROR, "random delete stuck");
            check(sh_entry[slot].valid, "stuck delete keeps the shadow");
            outcomes[2]++;
          end else begin
            check(r.reason == RSN_OK && r.slot == 16'(slot), "random delete OK");
            check(!sh_entry[slot].valid && !dv_valid[slot] && !hm_mapped[c.handle],
                  "random delete committed");
            live.delete(slot);
            outcomes[0]++;
          end
        end else if (choice < 80) begin
          c.opcode = OPC_MODIFY_ACTION;
          c.action = 32'(main_rand(1 << 30));
          run_cmd(c, r);
          check(r.reason == RSN_OK, "random modify OK");
          check(act_bank[slot] == c.action && sh_entry[slot].action == c.action,
                "random modify applied");
          c.opcode   = OPC_INSERT;
          live[slot] = c;
          outcomes[0]++;
        end else if (choice < 92) begin
          c.opcode = OPC_READ;
          run_cmd(c, r);
          check(
              r.reason == RSN_OK && r.key == 140'(c.key) && r.mask == 140'(c.mask)
                && r.action == c.action,
              "random read returns the rule");
          outcomes[0]++;
        end else begin
          c.opcode = OPC_DELETE;
          c.reason = RSN_HANDLE_REGION;
          run_cmd(c, r);
          check(r.reason == RSN_HANDLE_REGION && sh_entry[slot].valid, "random reject");
          outcomes[3]++;
        end
      end
      fail_count[TCAM_WRITE_DATA] = 0;
      fail_count[TCAM_WRITE_MASK_VALID] = 0;
      fail_count[TCAM_INVALIDATE] = 0;
      if (n % 100 == 99) $display("[%0d]   %0d random commands done", cycle, n + 1);
    end
    $display("[%0d]   outcomes: %0d ok, %0d device error, %0d stuck, %0d rejected", cycle,
             outcomes[0], outcomes[1], outcomes[2], outcomes[3]);
    check(outcomes[1] > 0 && outcomes[2] > 0 && outcomes[3] > 0,
          "random mix reached every outcome");
  endtask

  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------
  initial begin
    int plans_before;
    checks = 0;
    errors = 0;
    cycle = 0;
    done_count = 0;
    drop_count = 0;
    plan_count = 0;
    next_node = NODE_FIRST;
    ready_pct = 70;
    degraded_seen = '0;
    fail_closed_seen = '0;
    dev_errors_injected = 0;
    rec_stall = 1'b0;
    for (int i = 0; i < EVENT_COUNT; i++) event_count[i] = 0;
    rng_main = SEED;
    rng_dev = SEED ^ 32'h1111_1111;
    rng_shadow = SEED ^ 32'h2222_2222;
    rng_trie = SEED ^ 32'h3333_3333;
    rng_free = SEED ^ 32'h4444_4444;
    rng_sink = SEED ^ 32'h5555_5555;
    plan.valid = 1'b0;
    plan.index = '0;
    plan.opcode = OPC_NONE;
    plan.reason = RSN_OK;
    plan.region = '0;
    plan.acl = 1'b0;
    plan.handle_field = '0;
    plan.handle = '0;
    plan.rule_priority = '0;
    plan.action = '0;
    plan.key = '0;
    plan.mask = '0;
    plan.prefix = '0;
    plan.prefix_len = '0;
    plan.slot = '0;
    plan.target = '0;
    clear_models();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_rejected();
    test_insert(1'b0);
    test_insert(1'b1);
    test_insert_data_error();
    for (int mode = 0; mode < 4; mode++) test_insert_mask_error(mode);
    for (int f = 0; f <= INVALIDATE_ATTEMPTS; f++) test_delete(1'b0, f);
    test_delete(1'b1, 0);
    test_delete(1'b1, INVALIDATE_ATTEMPTS);
    test_delete_ecc();
    test_modify();
    test_read(1'b0);
    test_read(1'b1);
    test_fence_flush();
    test_quarantine();
    test_trie_full();
    test_insert_stuck(1'b0);
    test_insert_stuck(1'b1);
    test_record_backpressure();
    test_rollback_reuse();
    plans_before = plan_count;
    test_random();
    check(
        event_count[EV_COMMANDS_OK] + event_count[EV_COMMANDS_FAILED]
          + event_count[EV_COMMANDS_REJECTED] == plan_count,
        "one count per completion");
    check(done_count == plan_count, "one exec done per command");
    check(cpl_log.size() == plan_count, "one completion per command");
    test_reset();

    check(dut.u_atc_shuf_chk.failures == 0, "no assertion failed");
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
