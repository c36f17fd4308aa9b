// Trie unit testbench

module tb_atc_trie;
  import atc_pkg::*;

  localparam int TB_SLOT_COUNT = 4096;
  localparam int TB_KEY_WIDTH = 140;
  localparam int TB_SLOT_W = $clog2(TB_SLOT_COUNT);
  localparam int PREFIX_W = (TB_KEY_WIDTH < ROUTE_KEY_MAX) ? TB_KEY_WIDTH : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);
  localparam int MODEL_KEY_W = PREFIX_W + PREFIX_LEN_W;
  localparam int BIG_NODE_COUNT = NODE_COUNT;
  localparam int SMALL_NODE_COUNT = 16;
  localparam int MODEL_COUNT = 2;
  localparam int IPV4_LEN_MAX = 32;
  localparam int BASE_COUNT = 6;
  localparam int RANDOM_OPS = 1500;
  localparam int SMALL_OPS = 300;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int TB_SEED = 1;
  localparam int DUT_BIG = 0;
  localparam int DUT_SMALL = 1;
  localparam int PORT_PLAN = 0;
  localparam int PORT_SHUF = 1;
  localparam int CHAIN_LEN_MAX = 32;
  localparam int CHAIN_LEN_MID = 16;
  localparam int WORD_CODE_W = 72;
  localparam logic [31:0] UPSET_ONE = 32'h0000_0020;
  localparam logic [31:0] UPSET_TWO = 32'h0002_0020;
  localparam logic [REGION_W-1:0] SPARE_REGION = 3'd7;
  localparam int CODE_WORD_W = 72;

  // Regions of the two reference models
  localparam logic [REGION_W-1:0] MODEL_REGION[MODEL_COUNT] = '{3'd2, 3'd5};

  typedef struct {
    int slot;
    int node;
  } entry_t;

  typedef struct {
    bit duplicate;
    bit lo_valid;
    int lo;
    bit hi_valid;
    int hi;
    int node;
    bit full;
    bit uncorrectable;
    bit capped;
    int latency;
    int chain_slot[$];
    int chain_node[$];
  } response_t;

  logic clk;
  logic rst_n;
  int full_count;
  int desc_count;
  int flush_cycles;
  longint walk_grant_cycle;
  longint last_accept_cycle;
  longint last_rsp_cycle;
  int duplicate_count;
  longint op_cycles[TRIE_MAX_DESC+1];
  int op_count[TRIE_MAX_DESC+1];
  longint cycle;
  int checks;
  int errors;

  // Reference model, one per route region, keyed by {prefix, length}
  entry_t model[MODEL_COUNT][bit [MODEL_KEY_W-1:0]];
  bit [PREFIX_W-1:0] bases[MODEL_COUNT][BASE_COUNT];

  // Request driver
  logic drv_valid;
  atc_trie_op_e drv_op;
  logic [REGION_W-1:0] drv_region;
  logic [PREFIX_W-1:0] drv_prefix;
  logic [PREFIX_LEN_W-1:0] drv_len;
  logic [TB_SLOT_W-1:0] drv_slot;
  logic [NODE_W-1:0] drv_node;
  logic [MOVE_COUNT_W-1:0] drv_count;
  int dut_sel;
  int port_sel;
  bit drive_now;
  logic small_fault_ready;
  atc_region_cfg_t [REGION_COUNT-1:0] small_cfg = '0;

  atc_trie_if #(
      .SLOT_COUNT(TB_SLOT_COUNT),
      .KEY_WIDTH (TB_KEY_WIDTH)
  )
      big_plan (), big_shuf (), small_plan (), small_shuf ();
  atc_usage_if #(.SLOT_COUNT(TB_SLOT_COUNT)) big_usage (), small_usage ();
  atc_region_if big_region (), small_region ();
  atc_init_if big_init (), small_init ();
  atc_fault_if big_fault (), small_fault ();

  // ECC walk drivers, node rows only on the full-size trie
  logic walk_valid;
  atc_walk_ram_e walk_ram;
  logic [WALK_ROW_W-1:0] walk_row;
  atc_walk_if walk_small ();
  assign walk_small.req_valid = walk_valid;
  assign walk_small.req_ram   = walk_ram;
  assign walk_small.req_row   = walk_row;
  logic big_walk_valid = 1'b0;
  logic [WALK_ROW_W-1:0] big_walk_row = '0;
  atc_walk_if walk_big ();
  assign walk_big.req_valid = big_walk_valid;
  assign walk_big.req_ram   = atc_pkg::WALK_TRIE;
  assign walk_big.req_row   = big_walk_row;

  atc_trie #(
      .SLOT_COUNT(TB_SLOT_COUNT),
      .KEY_WIDTH (TB_KEY_WIDTH),
      .NODE_COUNT(BIG_NODE_COUNT)
  ) dut_big (
      .clk      (clk),
      .rst_n    (rst_n),
      .plan_port(big_plan),
      .shuf_port(big_shuf),
      .usage    (big_usage),
      .region   (big_region),
      .init     (big_init),
      .walk     (walk_big),
      .fault    (big_fault)
  );

  // Trie with few nodes for exhaustion and ECC tests
  atc_trie #(
      .SLOT_COUNT(TB_SLOT_COUNT),
      .KEY_WIDTH (TB_KEY_WIDTH),
      .NODE_COUNT(SMALL_NODE_COUNT)
  ) dut_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .plan_port(small_plan),
      .shuf_port(small_shuf),
      .usage    (small_usage),
      .region   (small_region),
      .init     (small_init),
      .walk     (walk_small),
      .fault    (small_fault)
  );

  // Tie off the unused interface sides
  assign big_region.cfg = '0;
  assign big_region.global_fail_action = '0;
  assign big_region.device_latency = '0;
  assign big_region.started = 1'b0;
  assign big_region.scrub_enable = 1'b0;
  assign big_region.degraded = '0;
  assign big_region.fail_closed = '0;
  assign small_region.cfg = small_cfg;
  assign small_region.global_fail_action = '0;
  assign small_region.device_latency = '0;
  assign small_region.started = 1'b0;
  assign small_region.scrub_enable = 1'b0;
  assign small_region.degraded = '0;
  assign small_region.fail_closed = '0;
  assign big_init.arb_done = 1'b1;
  assign big_init.arb_error = 1'b0;
  assign big_init.shadow_done = 1'b1;
  assign big_init.free_done = 1'b1;
  assign small_init.arb_done = 1'b1;
  assign small_init.arb_error = 1'b0;
  assign small_init.shadow_done = 1'b1;
  assign small_init.free_done = 1'b1;
  assign big_fault.rec_ready = 1'b1;
  assign small_fault.rec_ready = small_fault_ready;

  // Route the driver to one port of one trie
  assign big_plan.req_valid = drv_valid && (dut_sel == DUT_BIG) && (port_sel == PORT_PLAN);
  assign big_shuf.req_valid = drv_valid && (dut_sel == DUT_BIG) && (port_sel == PORT_SHUF);
  assign small_plan.req_valid = drv_valid && (dut_sel == DUT_SMALL) && (port_sel == PORT_PLAN);
  assign small_shuf.req_valid = drv_valid && (dut_sel == DUT_SMALL) && (port_sel == PORT_SHUF);
  assign big_plan.req_op = drv_op;
  assign big_shuf.req_op = drv_op;
  assign small_plan.req_op = drv_op;
  assign small_shuf.req_op = drv_op;
  assign big_plan.req_region = drv_region;
  assign big_shuf.req_region = drv_region;
  assign small_plan.req_region = drv_region;
  assign small_shuf.req_region = drv_region;
  assign big_plan.req_prefix = drv_prefix;
  assign big_shuf.req_prefix = drv_prefix;
  assign small_plan.req_prefix = drv_prefix;
  assign small_shuf.req_prefix = drv_prefix;
  assign big_plan.req_len = drv_len;
  assign big_shuf.req_len = drv_len;
  assign small_plan.req_len = drv_len;
  assign small_shuf.req_len = drv_len;
  assign big_plan.req_slot = drv_slot;
  assign big_shuf.req_slot = drv_slot;
  assign small_plan.req_slot = drv_slot;
  assign small_shuf.req_slot = drv_slot;
  assign big_plan.req_node = drv_node;
  assign big_shuf.req_node = drv_node;
  assign small_plan.req_node = drv_node;
  assign small_shuf.req_node = drv_node;
  assign big_plan.req_count = drv_count;
  assign big_shuf.req_count = drv_count;
  assign small_plan.req_count = drv_count;
  assign small_shuf.req_count = drv_count;

  // Selected port outputs
  logic sel_ready;
  logic sel_chain_valid;
  logic [TB_SLOT_W-1:0] sel_chain_slot;
  logic [NODE_W-1:0] sel_chain_node;
  logic sel_rsp_valid;
  logic sel_rsp_duplicate;
  logic sel_rsp_lo_valid;
  logic [TB_SLOT_W-1:0] sel_rsp_lo;
  logic sel_rsp_hi_valid;
  logic [TB_SLOT_W-1:0] sel_rsp_hi;
  logic [NODE_W-1:0] sel_rsp_node;
  logic sel_rsp_full;
  logic sel_rsp_uncorrectable;
  logic sel_rsp_capped;
  logic [3:0] all_rsp_valid;
  logic [3:0] all_chain_valid;
  logic [3:0] sel_onehot;

  always_comb begin
    unique case ({
      dut_sel[0], port_sel[0]
    })
      2'b00: begin
        sel_ready = big_plan.req_ready;
        sel_chain_valid = big_plan.chain_valid;
        sel_chain_slot = big_plan.chain_slot;
        sel_chain_node = big_plan.chain_node;
        sel_rsp_valid = big_plan.rsp_valid;
        sel_rsp_duplicate = big_plan.rsp_duplicate;
        sel_rsp_lo_valid = big_plan.rsp_lo_valid;
        sel_rsp_lo = big_plan.rsp_lo;
        sel_rsp_hi_valid = big_plan.rsp_hi_valid;
        sel_rsp_hi = big_plan.rsp_hi;
        sel_rsp_node = big_plan.rsp_node;
        sel_rsp_full = big_plan.rsp_full;
        sel_rsp_uncorrectable = big_plan.rsp_uncorrectable;
        sel_rsp_capped = big_plan.rsp_capped;
      end
      2'b01: begin
        sel_ready = big_shuf.req_ready;
        sel_chain_valid = big_shuf.chain_valid;
        sel_chain_slot = big_shuf.chain_slot;
        sel_chain_node = big_shuf.chain_node;
        sel_rsp_valid = big_shuf.rsp_valid;
        sel_rsp_duplicate = big_shuf.rsp_duplicate;
        sel_rsp_lo_valid = big_shuf.rsp_lo_valid;
        sel_rsp_lo = big_shuf.rsp_lo;
        sel_rsp_hi_valid = big_shuf.rsp_hi_valid;
        sel_rsp_hi = big_shuf.rsp_hi;
        sel_rsp_node = big_shuf.rsp_node;
        sel_rsp_full = big_shuf.rsp_full;
        sel_rsp_uncorrectable = big_shuf.rsp_uncorrectable;
        sel_rsp_capped = big_shuf.rsp_capped;
      end
      2'b10: begin
        sel_ready = small_plan.req_ready;
        sel_chain_valid = small_plan.chain_valid;
        sel_chain_slot = small_plan.chain_slot;
        sel_chain_node = small_plan.chain_node;
        sel_rsp_valid = small_plan.rsp_valid;
        sel_rsp_duplicate = small_plan.rsp_duplicate;
        sel_rsp_lo_valid = small_plan.rsp_lo_valid;
        sel_rsp_lo = small_plan.rsp_lo;
        sel_rsp_hi_valid = small_plan.rsp_hi_valid;
        sel_rsp_hi = small_plan.rsp_hi;
        sel_rsp_node = small_plan.rsp_node;
        sel_rsp_full = small_plan.rsp_full;
        sel_rsp_uncorrectable = small_plan.rsp_uncorrectable;
        sel_rsp_capped = small_plan.rsp_capped;
      end
      default: begin
        sel_ready = small_shuf.req_ready;
        sel_chain_valid = small_shuf.chain_valid;
        sel_chain_slot = small_shuf.chain_slot;
        sel_chain_node = small_shuf.chain_node;
        sel_rsp_valid = small_shuf.rsp_valid;
        sel_rsp_duplicate = small_shuf.rsp_duplicate;
        sel_rsp_lo_valid = small_shuf.rsp_lo_valid;
        sel_rsp_lo = small_shuf.rsp_lo;
        sel_rsp_hi_valid = small_shuf.rsp_hi_valid;
        sel_rsp_hi = small_shuf.rsp_hi;
        sel_rsp_node = small_shuf.rsp_node;
        sel_rsp_full = small_shuf.rsp_full;
        sel_rsp_uncorrectable = small_shuf.rsp_uncorrectable;
        sel_rsp_capped = small_shuf.rsp_capped;
      end
    endcase
  end

  assign all_rsp_valid = {
    small_shuf.rsp_valid, small_plan.rsp_valid, big_shuf.rsp_valid, big_plan.rsp_valid
  };
  assign all_chain_valid = {
    small_shuf.chain_valid, small_plan.chain_valid, big_shuf.chain_valid, big_plan.chain_valid
  };
  assign sel_onehot = 4'b0001 << (2 * dut_sel + port_sel);

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  // Flag traffic on ports that no request is using, sampled mid-cycle
  always @(negedge clk) begin
    if (rst_n && (((all_rsp_valid | all_chain_valid) & ~sel_onehot) != '0)) begin
      errors++;
      $error("response or chain beat on an idle port (rsp %b chain %b)", all_rsp_valid,
             all_chain_valid);
    end
  end

  // Count degrade pulses, ECC events and the fault records of the small trie
  localparam logic [EVENT_COUNT-1:0] ECC_EVENTS = (EVENT_COUNT'(1) << EV_ECC_CORRECTED) |
      (EVENT_COUNT'(1) << EV_ECC_UNCORRECTABLE);
  int degrade_count[REGION_COUNT];
  int drop_count;
  int corrected_events;
  int uncorrectable_events;
  atc_fault_t small_records[$];
  bit big_events_allowed = 1'b0;
  int big_corrected_events;
  int big_uncorrectable_events;
  int big_records;
  int big_drops;
  int big_hold_cycles;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < REGION_COUNT; r++) begin
        if (small_fault.degrade[r]) degrade_count[r]++;
      end
      if (small_fault.rec_drop) drop_count++;
      if (small_fault.rec_valid && small_fault.rec_ready) small_records.push_back(small_fault.rec);
      if (small_fault.event_strobe[EV_ECC_CORRECTED]) corrected_events++;
      if (small_fault.event_strobe[EV_ECC_UNCORRECTABLE]) uncorrectable_events++;
      if ((small_fault.event_strobe & ~ECC_EVENTS) != '0) begin
        errors++;
        $error("small trie strobes an event other than the ECC ones");
      end
      if (big_events_allowed) begin
        if (big_fault.event_strobe[EV_ECC_CORRECTED]) big_corrected_events++;
        if (big_fault.event_strobe[EV_ECC_UNCORRECTABLE]) big_uncorrectable_events++;
        if (big_fault.rec_valid && big_fault.rec_ready) big_records++;
        if (big_fault.rec_drop) big_drops++;
        if (big_plan.req_valid && !big_plan.req_ready && dut_big.tally_high) big_hold_cycles++;
        if (big_plan.req_valid && big_plan.req_ready && dut_big.tally_high) begin
          errors++;
          $error("full-size trie took a request with 128 or more ECC events waiting");
        end
        if ((big_fault.degrade != '0) || ((big_fault.event_strobe & ~ECC_EVENTS) != '0)) begin
          errors++;
          $error("unexpected degrade or event from the full-size trie");
        end
      end else if ((big_fault.degrade != '0) || big_fault.rec_valid ||
                   (big_fault.event_strobe != '0)) begin
        errors++;
        $error("unexpected fault or event from the full-size trie");
      end
    end
  end

  // Let the event tallies drain, then compare the counts since a mark
  task automatic events_check(int corrected_mark, int uncorrectable_mark, int corrected,
                              int uncorrectable, string what);
    int corrected_seen;
    int uncorrectable_seen;
    repeat (8) @(negedge clk);
    corrected_seen = corrected_events - corrected_mark;
    uncorrectable_seen = uncorrectable_events - uncorrectable_mark;
    check(corrected_seen == corrected, $sformatf(
          "%s: %0d corrected events, expected %0d", what, corrected_seen, corrected));
    check(uncorrectable_seen == uncorrectable, $sformatf(
          "%s: %0d uncorrectable events, expected %0d", what, uncorrectable_seen, uncorrectable));
  endtask

  // Compare one value and count the check
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endfunction

  // Top-aligned mask of len bits
  function automatic bit [PREFIX_W-1:0] lead_mask(int len);
    bit [PREFIX_W-1:0] mask;
    for (int i = 0; i < PREFIX_W; i++) mask[PREFIX_W-1-i] = i < len;
    return mask;
  endfunction

  function automatic bit [MODEL_KEY_W-1:0] model_key(bit [PREFIX_W-1:0] prefix, int len);
    return {prefix, PREFIX_LEN_W'(len)};
  endfunction

  // Common leading bits of two prefixes, up to the shorter length
  function automatic int common_len(bit [PREFIX_W-1:0] a, int a_len, bit [PREFIX_W-1:0] b,
                                    int b_len);
    int limit;
    bit [PREFIX_W-1:0] diff;
    limit = (a_len < b_len) ? a_len : b_len;
    diff  = a ^ b;
    for (int i = 0; i < limit; i++) begin
      if (diff[PREFIX_W-1-i]) return i;
    end
    return limit;
  endfunction

  // Nodes a path-compressed trie needs: one per prefix plus one per branch point
  function automatic int model_nodes();
    int total;
    total = 0;
    for (int m = 0; m < MODEL_COUNT; m++) begin
      bit [MODEL_KEY_W-1:0] key;
      bit [MODEL_KEY_W-1:0] previous;
      bit have_previous;
      have_previous = 0;
      if (model[m].first(key) != 0) begin
        do begin
          total++;
          if (have_previous) begin
            bit [PREFIX_W-1:0] prev_prefix;
            bit [PREFIX_W-1:0] cur_prefix;
            int prev_len;
            int cur_len;
            int shared;
            prev_prefix = previous[MODEL_KEY_W-1-:PREFIX_W];
            prev_len = int'(previous[PREFIX_LEN_W-1:0]);
            cur_prefix = key[MODEL_KEY_W-1-:PREFIX_W];
            cur_len = int'(key[PREFIX_LEN_W-1:0]);
            shared = common_len(prev_prefix, prev_len, cur_prefix, cur_len);
            if ((shared < prev_len) && !model[m].exists(
                    model_key(prev_prefix & lead_mask(shared), shared)
                )) begin
              total++;
            end
          end
          previous = key;
          have_previous = 1;
        end while (model[m].next(
            key
        ) != 0);
      end
    end
    return total;
  endfunction

  // Run one request on the selected port and collect its chain and response
  task automatic request(input atc_trie_op_e op, input int region, input bit [PREFIX_W-1:0] prefix,
                         input int len, input int slot, input int node, output response_t rsp);
    longint accepted;
    rsp.chain_slot.delete();
    rsp.chain_node.delete();
    if (drive_now) drive_now = 1'b0;
    else @(negedge clk);
    drv_valid = 1'b1;
    drv_op = op;
    drv_region = REGION_W'(region);
    drv_prefix = prefix;
    drv_len = PREFIX_LEN_W'(len);
    drv_slot = TB_SLOT_W'(slot);
    drv_node = NODE_W'(node);
    forever begin
      @(posedge clk);
      if (sel_ready) break;
    end
    accepted = cycle;
    last_accept_cycle = cycle;
    @(negedge clk);
    drv_valid  = 1'b0;
    drv_prefix = {PREFIX_W{1'b1}} ^ prefix;
    forever begin
      @(posedge clk);
      if (sel_chain_valid) begin
        rsp.chain_slot.push_back(int'(sel_chain_slot));
        rsp.chain_node.push_back(int'(sel_chain_node));
      end
      if (sel_rsp_valid) break;
    end
    rsp.duplicate = sel_rsp_duplicate;
    rsp.lo_valid = sel_rsp_lo_valid;
    rsp.lo = int'(sel_rsp_lo);
    rsp.hi_valid = sel_rsp_hi_valid;
    rsp.hi = int'(sel_rsp_hi);
    rsp.node = int'(sel_rsp_node);
    rsp.full = sel_rsp_full;
    rsp.uncorrectable = sel_rsp_uncorrectable;
    rsp.capped = sel_rsp_capped;
    last_rsp_cycle = cycle;
    rsp.latency = int'(cycle - accepted);
    op_cycles[op] += longint'(rsp.latency);
    op_count[op]++;
  endtask

  // Random idle cycles between requests
  task automatic idle_gap();
    repeat ($urandom_range(0, 3)) @(negedge clk);
  endtask

  // Walk a prefix and compare everything with the model
  task automatic walk_check(int m, bit [PREFIX_W-1:0] prefix, int len, int port,
                            output int latency);
    response_t rsp;
    bit expect_dup;
    int expect_node;
    int expect_slots[$];
    int expect_nodes[$];
    bit expect_lo_valid;
    int expect_lo;
    bit [MODEL_KEY_W-1:0] key;

    prefix = prefix & lead_mask(len);
    expect_dup = model[m].exists(model_key(prefix, len));
    expect_node = expect_dup ? model[m][model_key(prefix, len)].node : -1;
    for (int l = 0; l < len; l++) begin
      bit [MODEL_KEY_W-1:0] ancestor;
      ancestor = model_key(prefix & lead_mask(l), l);
      if (model[m].exists(ancestor)) begin
        expect_slots.push_back(model[m][ancestor].slot);
        expect_nodes.push_back(model[m][ancestor].node);
      end
    end
    expect_lo_valid = 0;
    expect_lo = 0;
    if (model[m].first(key) != 0) begin
      do begin
        int key_len;
        key_len = int'(key[PREFIX_LEN_W-1:0]);
        if ((key_len > len) && ((key[MODEL_KEY_W-1-:PREFIX_W] & lead_mask(len)) == prefix)) begin
          if (!expect_lo_valid || (model[m][key].slot > expect_lo)) expect_lo = model[m][key].slot;
          expect_lo_valid = 1;
        end
      end while (model[m].next(
          key
      ) != 0);
    end

    port_sel = port;
    request(TRIE_WALK, int'(MODEL_REGION[m]), prefix, len, 0, 0, rsp);
    latency = rsp.latency;

    check(rsp.duplicate == expect_dup, $sformatf(
          "walk /%0d %h duplicate %0b expected %0b", len, prefix, rsp.duplicate, expect_dup));
    check(!rsp.uncorrectable && !rsp.full, "walk flags");
    check(rsp.chain_slot.size() == expect_slots.size(), $sformatf(
          "walk /%0d %h chain length %0d expected %0d",
          len,
          prefix,
          rsp.chain_slot.size(),
          expect_slots.size()
          ));
    if (rsp.chain_slot.size() == expect_slots.size()) begin
      for (int i = 0; i < expect_slots.size(); i++) begin
        check(
            rsp.chain_slot[i] == expect_slots[i], $sformatf(
            "walk /%0d chain[%0d] slot %0d expected %0d", len, i, rsp.chain_slot[i], expect_slots[i]
            ));
        check(
            rsp.chain_node[i] == expect_nodes[i], $sformatf(
            "walk /%0d chain[%0d] node %0d expected %0d", len, i, rsp.chain_node[i], expect_nodes[i]
            ));
      end
    end
    check(rsp.hi_valid == (expect_slots.size() != 0), $sformatf(
          "walk /%0d hi_valid %0b", len, rsp.hi_valid));
    if (rsp.hi_valid && (expect_slots.size() != 0)) begin
      check(rsp.hi == expect_slots[$], $sformatf(
            "walk /%0d hi %0d expected %0d", len, rsp.hi, expect_slots[$]));
    end
    check(rsp.lo_valid == expect_lo_valid, $sformatf(
          "walk /%0d %h lo_valid %0b expected %0b", len, prefix, rsp.lo_valid, expect_lo_valid));
    if (rsp.lo_valid && expect_lo_valid) begin
      check(rsp.lo == expect_lo, $sformatf(
            "walk /%0d %h lo %0d expected %0d", len, prefix, rsp.lo, expect_lo));
    end
    if (expect_dup) begin
      check(rsp.node == expect_node, $sformatf(
            "walk /%0d node %0d expected duplicate node %0d", len, rsp.node, expect_node));
    end else if (expect_nodes.size() != 0) begin
      check(rsp.node == expect_nodes[$], $sformatf(
            "walk /%0d node %0d expected ancestor %0d", len, rsp.node, expect_nodes[$]));
    end
  endtask

  // Free nodes of the selected trie
  function automatic int free_nodes(int dut);
    return (dut == DUT_BIG) ? int'(big_usage.free_nodes) : int'(small_usage.free_nodes);
  endfunction

  function automatic int node_count(int dut);
    return (dut == DUT_BIG) ? BIG_NODE_COUNT : SMALL_NODE_COUNT;
  endfunction

  task automatic check_free_nodes(string where);
    @(negedge clk);
    check(free_nodes(dut_sel) == node_count(dut_sel) - model_nodes(), $sformatf(
          "%s: free nodes %0d expected %0d",
          where,
          free_nodes(
              dut_sel
          ),
          node_count(
              dut_sel
          ) - model_nodes()
          ));
  endtask

  // Insert a prefix and update the model
  task automatic insert_check(int m, bit [PREFIX_W-1:0] prefix, int len, int slot, int port);
    response_t rsp;
    bit exists;
    bit expect_full;
    prefix = prefix & lead_mask(len);
    exists = model[m].exists(model_key(prefix, len));
    expect_full = free_nodes(dut_sel) < 2;
    port_sel = port;
    request(TRIE_INSERT, int'(MODEL_REGION[m]), prefix, len, slot, 0, rsp);
    check(rsp.full == expect_full, $sformatf(
          "insert /%0d full %0b expected %0b", len, rsp.full, expect_full));
    check(rsp.duplicate == (exists && !expect_full), $sformatf(
          "insert /%0d %h duplicate %0b expected %0b", len, prefix, rsp.duplicate, exists));
    check(!rsp.uncorrectable, "insert uncorrectable");
    check(rsp.chain_slot.size() == 0, "insert streams no chain");
    if (rsp.full) full_count++;
    if (rsp.duplicate) duplicate_count++;
    if (!exists && !expect_full) begin
      model[m][model_key(prefix, len)] = '{slot: slot, node: rsp.node};
    end
  endtask

  // Slot that no prefix of the model holds, so the max-descendant chain has no ties
  function automatic int fresh_slot(int m);
    int slot;
    bit taken;
    do begin
      bit [MODEL_KEY_W-1:0] key;
      slot  = $urandom_range(0, TB_SLOT_COUNT - 1);
      taken = 0;
      if (model[m].first(key) != 0) begin
        do begin if (model[m][key].slot == slot) taken = 1;
            end while (!taken && (model[m].next(key) != 0));
      end
    end while (taken);
    return slot;
  endfunction

  // Max-descendant chain from the model: the highest slot under the prefix, then the
  // highest under that one, kept while above the bound and within the count
  task automatic model_desc(int m, bit [PREFIX_W-1:0] prefix, int len, int bound, int limit,
                            output int slots[$], output int nodes[$], output bit capped);
    bit [PREFIX_W-1:0] from_prefix;
    int from_len;
    slots.delete();
    nodes.delete();
    capped = 0;
    from_prefix = prefix & lead_mask(len);
    from_len = len;
    forever begin
      bit [MODEL_KEY_W-1:0] key;
      bit [MODEL_KEY_W-1:0] best_key;
      bit found;
      int best_slot;
      found = 0;
      best_slot = -1;
      if (model[m].first(key) != 0) begin
        do begin
          int key_len;
          key_len = int'(key[PREFIX_LEN_W-1:0]);
          if ((key_len > from_len) && ((key[MODEL_KEY_W-1-:PREFIX_W] & lead_mask(
                  from_len
              )) == from_prefix) && (model[m][key].slot > best_slot)) begin
            best_slot = model[m][key].slot;
            best_key = key;
            found = 1;
          end
        end while (model[m].next(
            key
        ) != 0);
      end
      if (!found || (best_slot <= bound)) break;
      if (slots.size() == limit) begin
        capped = 1;
        break;
      end
      slots.push_back(best_slot);
      nodes.push_back(model[m][best_key].node);
      from_prefix = best_key[MODEL_KEY_W-1-:PREFIX_W];
      from_len = int'(best_key[PREFIX_LEN_W-1:0]);
    end
  endtask

  // Ask for the max-descendant chain and compare it with the model
  task automatic desc_check(int m, bit [PREFIX_W-1:0] prefix, int len, int bound, int limit,
                            int port);
    response_t rsp;
    int expect_slots[$];
    int expect_nodes[$];
    bit expect_capped;
    prefix = prefix & lead_mask(len);
    model_desc(m, prefix, len, bound, limit, expect_slots, expect_nodes, expect_capped);
    port_sel  = port;
    drv_count = MOVE_COUNT_W'(limit);
    request(TRIE_MAX_DESC, int'(MODEL_REGION[m]), prefix, len, bound, 0, rsp);
    desc_count++;
    check(!rsp.uncorrectable && !rsp.full, "max-desc flags");
    check(rsp.capped == expect_capped, $sformatf(
          "max-desc /%0d %h bound %0d limit %0d capped %0b expected %0b",
          len,
          prefix,
          bound,
          limit,
          rsp.capped,
          expect_capped
          ));
    check(rsp.chain_slot.size() == expect_slots.size(), $sformatf(
          "max-desc /%0d %h bound %0d limit %0d length %0d expected %0d",
          len,
          prefix,
          bound,
          limit,
          rsp.chain_slot.size(),
          expect_slots.size()
          ));
    if (rsp.chain_slot.size() == expect_slots.size()) begin
      for (int i = 0; i < expect_slots.size(); i++) begin
        check(rsp.chain_slot[i] == expect_slots[i], $sformatf(
              "max-desc /%0d entry %0d slot %0d expected %0d",
              len,
              i,
              rsp.chain_slot[i],
              expect_slots[i]
              ));
        check(rsp.chain_node[i] == expect_nodes[i], $sformatf(
              "max-desc /%0d entry %0d node %0d expected %0d",
              len,
              i,
              rsp.chain_node[i],
              expect_nodes[i]
              ));
      end
    end
  endtask

  // Flip one stored bit of a node word in the full-size trie's RAM model
  task automatic flip_big(int node, int position);
    if ((node % 2) == 0) begin
      dut_big.u_nodes.g_bank[0].u_ram.backdoor.flip(node / 2, position);
    end else begin
      dut_big.u_nodes.g_bank[1].u_ram.backdoor.flip(node / 2, position);
    end
  endtask

  // Flip one stored bit of a node word in the small trie's RAM model
  task automatic flip_small(int node, int position);
    if ((node % 2) == 0) begin
      dut_small.u_nodes.g_bank[0].u_ram.backdoor.flip(node / 2, position);
    end else begin
      dut_small.u_nodes.g_bank[1].u_ram.backdoor.flip(node / 2, position);
    end
  endtask

  // One ECC walk request on the small trie
  task automatic walk_row_check(int row, output bit corrected, output bit uncorrectable);
    @(negedge clk);
    walk_valid = 1'b1;
    walk_ram   = WALK_TRIE;
    walk_row   = WALK_ROW_W'(row);
    do @(posedge clk); while (!walk_small.req_ready);
    walk_grant_cycle = cycle;
    @(negedge clk);
    walk_valid = 1'b0;
    do @(posedge clk); while (!walk_small.rsp_valid);
    corrected = walk_small.rsp_corrected;
    uncorrectable = walk_small.rsp_uncorrectable;
    check(!walk_small.rsp_dropped, "no write-back dropped under the lock");
    check(cycle - walk_grant_cycle == 3, "walk answers three cycles after the grant");
  endtask

  // Walk every row of the small trie and count what was found
  task automatic walk_all_rows(output int corrected_count, output int uncorrectable_count);
    corrected_count = 0;
    uncorrectable_count = 0;
    for (int row = 0; row < SMALL_NODE_COUNT; row++) begin
      bit corrected;
      bit uncorrectable;
      walk_row_check(row, corrected, uncorrectable);
      corrected_count += int'(corrected);
      uncorrectable_count += int'(uncorrectable);
    end
  endtask

  // Check the one record queued since the mark
  task automatic record_check(int mark, int node, bit region_valid, int region, string what);
    repeat (3) @(negedge clk);
    check(small_records.size() == mark + 1, $sformatf(
          "%s: %0d records, expected one", what, small_records.size() - mark));
    if (small_records.size() == mark + 1) begin
      check(small_records[mark].code == FLT_ECC_TRIE, {what, ": record code"});
      check(int'(small_records[mark].detail) == node, $sformatf(
            "%s: record node %0d expected %0d", what, small_records[mark].detail, node));
      check(small_records[mark].region_valid == region_valid, {what, ": record region valid"});
      if (region_valid)
        check(int'(small_records[mark].region) == region, {what, ": record region"});
    end
  endtask

  // Flush a region and forget its prefixes
  task automatic flush_check(int region, bit expect_uncorrectable, string what);
    response_t rsp;
    port_sel = PORT_SHUF;
    request(TRIE_FLUSH, region, '0, 0, 0, 0, rsp);
    check(rsp.uncorrectable == expect_uncorrectable, $sformatf(
          "%s: flush uncorrectable %0b expected %0b", what, rsp.uncorrectable, expect_uncorrectable
          ));
    check(rsp.chain_slot.size() == 0 && !rsp.full, {what, ": flush flags"});
    check(rsp.latency <= node_count(dut_sel) + 8, $sformatf(
          "%s: flush took %0d cycles for %0d nodes", what, rsp.latency, node_count(dut_sel)));
    flush_cycles = rsp.latency;
    for (int m = 0; m < MODEL_COUNT; m++) begin
      if (int'(MODEL_REGION[m]) == region) model[m].delete();
    end
  endtask

  // Walk and max-descendant checks along a prefix after a move
  task automatic move_checks(int m, bit [PREFIX_W-1:0] prefix, int len_max);
    int latency;
    int len;
    len = $urandom_range(0, len_max);
    walk_check(m, prefix, len_max, PORT_PLAN, latency);
    walk_check(m, prefix, len, PORT_PLAN, latency);
    desc_check(m, prefix, 0, 0, MOVE_MAX, PORT_PLAN);
    desc_check(m, prefix, len, $urandom_range(900, 1010), $urandom_range(0, len_max), PORT_PLAN);
  endtask

  // Random bound and count for a max-descendant query
  task automatic desc_random(int m, bit [PREFIX_W-1:0] prefix, int len, int port);
    int bound;
    int limit;
    unique case ($urandom_range(
        0, 3
    ))
      0: bound = 0;
      1: bound = $urandom_range(0, TB_SLOT_COUNT - 1);
      2: bound = $urandom_range(0, TB_SLOT_COUNT / 4);
      default: bound = $urandom_range(TB_SLOT_COUNT / 2, TB_SLOT_COUNT - 1);
    endcase
    unique case ($urandom_range(
        0, 3
    ))
      0: limit = 0;
      1: limit = $urandom_range(1, 3);
      2: limit = $urandom_range(4, 12);
      default: limit = MOVE_MAX;
    endcase
    desc_check(m, prefix, len, bound, limit, port);
  endtask

  // Delete or renumber the k-th prefix of a model
  task automatic pick_entry(int m, output bit [MODEL_KEY_W-1:0] key);
    int index;
    index = $urandom_range(0, model[m].num() - 1);
    void'(model[m].first(key));
    repeat (index) void'(model[m].next(key));
  endtask

  task automatic delete_check(int m, bit [MODEL_KEY_W-1:0] key, int port);
    response_t rsp;
    port_sel = port;
    request(TRIE_DELETE, int'(MODEL_REGION[m]), '0, 0, 0, model[m][key].node, rsp);
    check(!rsp.uncorrectable && !rsp.full && !rsp.duplicate, "delete flags");
    model[m].delete(key);
  endtask

  task automatic set_slot_check(int m, bit [MODEL_KEY_W-1:0] key, int slot, int port);
    response_t rsp;
    port_sel = port;
    request(TRIE_SET_SLOT, int'(MODEL_REGION[m]), '0, 0, slot, model[m][key].node, rsp);
    check(!rsp.uncorrectable && !rsp.full && !rsp.duplicate, "set-slot flags");
    model[m][key].slot = slot;
  endtask

  // Random nested prefix from a small pool of bases
  function automatic void random_prefix(int m, output bit [PREFIX_W-1:0] prefix, output int len);
    int limit;
    limit = (m == 0) ? IPV4_LEN_MAX : PREFIX_W;
    if ($urandom_range(0, 3) == 0) len = $urandom_range(0, limit);
    else len = $urandom_range(limit / 4, limit);
    prefix = bases[m][$urandom_range(0, BASE_COUNT-1)];
    if ((len > 0) && ($urandom_range(0, 1) == 1))
      prefix[PREFIX_W-1-$urandom_range(0, len-1)] ^= 1'b1;
    if ((len > 0) && ($urandom_range(0, 3) == 1))
      prefix[PREFIX_W-1-$urandom_range(0, len-1)] ^= 1'b1;
    prefix &= lead_mask(len);
  endfunction

  // Walk a few prefixes near the model's contents
  task automatic walk_some(int m, int count);
    int latency;
    for (int i = 0; i < count; i++) begin
      bit [PREFIX_W-1:0] prefix;
      int len;
      if ((i == 0) && (model[m].num() != 0)) begin
        bit [MODEL_KEY_W-1:0] key;
        pick_entry(m, key);
        prefix = key[MODEL_KEY_W-1-:PREFIX_W];
        len = int'(key[PREFIX_LEN_W-1:0]);
      end else begin
        random_prefix(m, prefix, len);
      end
      idle_gap();
      walk_check(m, prefix, len, ($urandom_range(0, 4) == 0) ? PORT_SHUF : PORT_PLAN, latency);
      desc_random(m, prefix, len, ($urandom_range(0, 4) == 0) ? PORT_SHUF : PORT_PLAN);
    end
  endtask

  // Delete every prefix of both models
  task automatic delete_all();
    bit [MODEL_KEY_W-1:0] key;
    for (int m = 0; m < MODEL_COUNT; m++) begin
      while (model[m].num() != 0) begin
        pick_entry(m, key);
        delete_check(m, key, PORT_SHUF);
      end
    end
  endtask

  // Random operations on one trie
  task automatic random_ops(int count, int walks);
    bit [MODEL_KEY_W-1:0] key;
    for (int op = 0; op < count; op++) begin
      int m;
      int choice;
      m = $urandom_range(0, MODEL_COUNT - 1);
      choice = $urandom_range(0, 99);
      idle_gap();
      if ((choice < 55) || (model[m].num() == 0)) begin
        bit [PREFIX_W-1:0] prefix;
        int len;
        random_prefix(m, prefix, len);
        insert_check(m, prefix, len, fresh_slot(m), PORT_SHUF);
      end else if (choice < 80) begin
        pick_entry(m, key);
        delete_check(m, key, PORT_SHUF);
      end else begin
        pick_entry(m, key);
        set_slot_check(m, key, fresh_slot(m), PORT_SHUF);
      end
      check_free_nodes($sformatf("op %0d", op));
      walk_some(m, walks);
      if ((op % 250) == 249) begin
        $display("[%0t] %0d operations, %0d and %0d prefixes, %0d free nodes, %0d checks", $time,
                 op + 1, model[0].num(), model[1].num(), free_nodes(dut_sel), checks);
      end
    end
  endtask

  // Wait for both start-up sweeps
  task automatic wait_init();
    while (!(big_init.trie_done && small_init.trie_done)) @(negedge clk);
  endtask

  // Fill both regions of the small trie with a few prefixes
  task automatic fill_small(int count);
    for (int i = 0; i < count; i++) begin
      bit [PREFIX_W-1:0] prefix;
      int len;
      int m;
      m = i % MODEL_COUNT;
      if (free_nodes(DUT_SMALL) < 4) break;
      random_prefix(m, prefix, len);
      insert_check(m, prefix, len, fresh_slot(m), PORT_SHUF);
    end
    check_free_nodes("small trie filled");
  endtask

  // Prefix of one model entry
  function automatic bit [PREFIX_W-1:0] key_prefix(bit [MODEL_KEY_W-1:0] key);
    return key[MODEL_KEY_W-1-:PREFIX_W];
  endfunction

  function automatic int key_len(bit [MODEL_KEY_W-1:0] key);
    return int'(key[PREFIX_LEN_W-1:0]);
  endfunction

  // A flush sweep over many spoiled words at the end of the node RAM leaves 128 or more ECC
  // events waiting: the next request is held until they drain, and every event is counted
  task automatic event_hold_tests();
    localparam int BIG_WORD_COUNT = 4;
    int spoiled;
    bit [MODEL_KEY_W-1:0] key;
    response_t rsp;
    for (int pass = 0; pass < 2; pass++) begin
      // Single-bit errors in every word of the last 96 nodes, then double-bit ones in the last 64
      spoiled = (pass == 0) ? 96 : 64;
      $display("[%0t] ECC event hold, %0d nodes with %s errors in every word", $time, spoiled,
               (pass == 0) ? "single-bit" : "double-bit");
      big_corrected_events = 0;
      big_uncorrectable_events = 0;
      big_records = 0;
      big_drops = 0;
      big_hold_cycles = 0;
      big_events_allowed = 1'b1;
      for (int n = BIG_NODE_COUNT - spoiled; n < BIG_NODE_COUNT; n++) begin
        for (int w = 0; w < BIG_WORD_COUNT; w++) begin
          flip_big(n, w * CODE_WORD_W + (n % 50));
          if (pass == 1) flip_big(n, w * CODE_WORD_W + (n % 50) + 1);
        end
      end
      dut_sel = DUT_BIG;
      flush_check(int'(SPARE_REGION), pass == 1, "flush over spoiled words");
      check(dut_big.tally_high, "ECC events waiting at the end of the flush below the hold");
      port_sel = PORT_PLAN;
      request(TRIE_WALK, int'(MODEL_REGION[0]), '0, 0, 0, 0, rsp);
      check(big_hold_cycles > 0, "request after the flush not held by the waiting ECC events");
      repeat (BIG_WORD_COUNT * spoiled) @(negedge clk);
      check(
          big_corrected_events == ((pass == 0) ? BIG_WORD_COUNT * spoiled : 0) &&
            big_uncorrectable_events == ((pass == 1) ? BIG_WORD_COUNT * spoiled : 0),
          $sformatf(
          "ECC events after the hold: %0d corrected, %0d uncorrectable, expected %0d",
          big_corrected_events,
          big_uncorrectable_events,
          BIG_WORD_COUNT * spoiled
          ));
      check(big_records == ((pass == 1) ? spoiled : 0) && big_drops == 0, $sformatf(
            "ECC_TRIE records after the hold: %0d taken, %0d dropped", big_records, big_drops));
      check(
          !dut_big.tally_high && dut_big.corrected_tally_q == '0 &&
            dut_big.uncorrectable_tally_q == '0,
          "ECC event tallies drained");
      check(free_nodes(DUT_BIG) == BIG_NODE_COUNT, "flush over spoiled words keeps every node");
      $display("[%0t] request held %0d cycles", $time, big_hold_cycles);
      big_events_allowed = 1'b0;
    end
  endtask

  // Route regions 2, 5 and 7 and ACL region 3 of the small trie
  task automatic set_small_regions();
    @(negedge clk);
    small_cfg = '0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      small_cfg[r].enable = (r == int'(MODEL_REGION[0])) || (r == int'(MODEL_REGION[1])) ||
          (r == int'(SPARE_REGION)) || (r == 3);
      small_cfg[r].acl = (r == 3);
    end
  endtask

  // A node whose owner word cannot be read stays allocated, degrades every other route region
  // once, and is freed by the flush that leaves no region that may own it
  task automatic orphan_tests();
    bit [MODEL_KEY_W-1:0] key;
    int node;
    int mark;
    int corrected_count;
    int uncorrectable_count;
    int degrade_before[REGION_COUNT];
    logic [REGION_COUNT-1:0] suspects;

    $display("[%0t] node whose owner cannot be read", $time);
    set_small_regions();
    fill_small(6);
    if (model[0].num() == 0) begin
      check(1'b0, "no prefix in region 2 to spoil");
      return;
    end
    pick_entry(0, key);
    node = model[0][key].node;
    flip_small(node, 2 * CODE_WORD_W + 1);
    flip_small(node, 2 * CODE_WORD_W + 2);
    suspects = '0;
    suspects[MODEL_REGION[0]] = 1'b1;
    suspects[SPARE_REGION] = 1'b1;

    // The first flush to meet it degrades every other enabled route region
    degrade_before = degrade_count;
    mark = small_records.size();
    flush_check(int'(MODEL_REGION[1]), 1'b1, "flush over an orphan");
    record_check(mark, node, 1'b0, 0, "orphan met by a flush");
    for (int r = 0; r < REGION_COUNT; r++) begin
      check(degrade_count[r] == degrade_before[r] + int'(suspects[r]), $sformatf(
            "orphan: region %0d degraded %0d times, expected %0d",
            r,
            degrade_count[r] - degrade_before[r],
            suspects[r]
            ));
    end
    check_free_nodes("orphan kept");

    // Later flushes degrade nothing more, and the node stays until the last suspect is flushed
    degrade_before = degrade_count;
    flush_check(int'(MODEL_REGION[1]), 1'b1, "second flush over the orphan");
    flush_check(int'(MODEL_REGION[0]), 1'b1, "flush of a region that may own the orphan");
    @(negedge clk);
    check(free_nodes(DUT_SMALL) == SMALL_NODE_COUNT - 1, $sformatf(
          "orphan kept while region 7 may own it: %0d free nodes", free_nodes(DUT_SMALL)));
    mark = small_records.size();
    flush_check(int'(SPARE_REGION), 1'b1, "flush of the last region that may own the orphan");
    record_check(mark, node, 1'b0, 0, "orphan freed");
    check(degrade_count == degrade_before, "orphan degrades nothing more");
    check(free_nodes(DUT_SMALL) == SMALL_NODE_COUNT, "orphan freed");
    walk_all_rows(corrected_count, uncorrectable_count);
    check(corrected_count == 0 && uncorrectable_count == 0, "RAM clean after the orphan is freed");

    // With no other route region enabled, the flush frees the node at once
    fill_small(4);
    if (model[0].num() != 0) begin
      pick_entry(0, key);
      node = model[0][key].node;
      flip_small(node, 2 * CODE_WORD_W + 3);
      flip_small(node, 2 * CODE_WORD_W + 4);
      @(negedge clk);
      small_cfg[MODEL_REGION[1]].enable = 1'b0;
      small_cfg[SPARE_REGION].enable = 1'b0;
      degrade_before = degrade_count;
      flush_check(int'(MODEL_REGION[0]), 1'b1, "flush of the only route region over its orphan");
      check(degrade_count == degrade_before, "orphan of the only route region degrades nothing");
      flush_check(int'(MODEL_REGION[1]), 1'b0, "flush of a disabled region's leftovers");
      check(free_nodes(DUT_SMALL) == SMALL_NODE_COUNT, "orphan of the only route region freed");
    end
    @(negedge clk);
    small_cfg = '0;
  endtask

  // ECC walk of the node words, and flushes that meet unreadable words
  task automatic ecc_tests();
    bit [MODEL_KEY_W-1:0] key;
    bit corrected;
    bit uncorrectable;
    int corrected_count;
    int uncorrectable_count;
    int node;
    int mark;
    int corrected_mark;
    int uncorrectable_mark;
    int degrade_before[REGION_COUNT];
    response_t rsp;

    $display("[%0t] ECC walk of the node words", $time);
    dut_sel = DUT_SMALL;
    fill_small(6);
    walk_all_rows(corrected_count, uncorrectable_count);
    check(corrected_count == 0 && uncorrectable_count == 0, "clean RAM walks clean");

    // Single-bit error in a live node is written back and counted once
    corrected_mark = corrected_events;
    uncorrectable_mark = uncorrectable_events;
    pick_entry(1, key);
    node = model[1][key].node;
    flip_small(node, CODE_WORD_W + 11);
    walk_row_check(node, corrected, uncorrectable);
    check(corrected && !uncorrectable, "single-bit error corrected and written back");
    walk_row_check(node, corrected, uncorrectable);
    check(!corrected && !uncorrectable, "word clean after its write-back");
    walk_some(1, 3);
    events_check(corrected_mark, uncorrectable_mark, 1, 0, "walk write-back");

    // Every corrected codeword of a node counts at every read: the request's
    // walk reads the node once and does not rewrite it, the ECC walk does
    corrected_mark = corrected_events;
    pick_entry(1, key);
    node = model[1][key].node;
    flip_small(node, 3);
    flip_small(node, 2 * CODE_WORD_W + 20);
    port_sel = PORT_PLAN;
    request(TRIE_WALK, int'(MODEL_REGION[1]), key_prefix(key), key_len(key), 0, 0, rsp);
    check(rsp.duplicate && !rsp.uncorrectable, "walk through two corrected words");
    events_check(corrected_mark, uncorrectable_mark, 2, 0, "request reads two corrected words");
    walk_row_check(node, corrected, uncorrectable);
    check(corrected && !uncorrectable, "two corrected words written back");
    walk_row_check(node, corrected, uncorrectable);
    check(!corrected && !uncorrectable, "two words clean after the write-back");
    events_check(corrected_mark, uncorrectable_mark, 4, 0, "ECC walk of two corrected words");

    // Single-bit error in a free node is written back too
    corrected_mark = corrected_events;
    node = int'(dut_small.u_free.head);
    flip_small(node, 2 * CODE_WORD_W + 70);
    walk_row_check(node, corrected, uncorrectable);
    check(corrected && !uncorrectable, "single-bit error of a free node written back");
    walk_all_rows(corrected_count, uncorrectable_count);
    check(corrected_count == 0 && uncorrectable_count == 0, "RAM clean after the write-backs");
    events_check(corrected_mark, uncorrectable_mark, 1, 0, "free node write-back");

    // Double-bit error is reported without a region and left alone
    corrected_mark = corrected_events;
    uncorrectable_mark = uncorrectable_events;
    degrade_before = degrade_count;
    mark = small_records.size();
    flip_small(node, 5);
    flip_small(node, 9);
    walk_row_check(node, corrected, uncorrectable);
    check(!corrected && uncorrectable, "double-bit error reported by the walk");
    record_check(mark, node, 1'b0, 0, "walk of an unreadable word");
    check(degrade_count == degrade_before, "walk of an unreadable word degrades nothing");
    walk_row_check(node, corrected, uncorrectable);
    check(uncorrectable, "unreadable word is not rewritten by the walk");

    // A flush of any region rewrites it and puts it back on the free list
    repeat (3) @(negedge clk);
    mark = small_records.size();
    flush_check(int'(SPARE_REGION), 1'b1, "flush over an unreadable free node");
    record_check(mark, node, 1'b0, 0, "flush over an unreadable free node");
    check(degrade_count == degrade_before, "flush degrades nothing");
    check_free_nodes("unreadable free node recovered");
    walk_all_rows(corrected_count, uncorrectable_count);
    check(corrected_count == 0 && uncorrectable_count == 0, "RAM clean after the flush");
    events_check(corrected_mark, uncorrectable_mark, 0, 3, "two walks and a flush sweep");
    walk_some(0, 2);
    walk_some(1, 2);

    // Unreadable live node: a walk of its region degrades the region, the flush frees it
    pick_entry(1, key);
    node = model[1][key].node;
    flip_small(node, 2 * CODE_WORD_W + 1);
    flip_small(node, 2 * CODE_WORD_W + 2);
    mark = small_records.size();
    port_sel = PORT_PLAN;
    request(TRIE_WALK, int'(MODEL_REGION[1]), key_prefix(key), key_len(key), 0, 0, rsp);
    check(rsp.uncorrectable, "walk through an unreadable node fails");
    repeat (2) @(negedge clk);
    check(degrade_count[MODEL_REGION[1]] == degrade_before[MODEL_REGION[1]] + 1,
          "walk through an unreadable node degrades its region");
    check(
        small_records.size() == mark + 1 && small_records[mark].region_valid &&
            (small_records[mark].region == MODEL_REGION[1]),
        "record names the walked region");
    degrade_before = degrade_count;
    flush_check(int'(MODEL_REGION[1]), 1'b1, "flush of the degraded region");
    check_free_nodes("degraded region flushed");
    walk_some(0, 3);
    walk_all_rows(corrected_count, uncorrectable_count);
    check(corrected_count == 0 && uncorrectable_count == 0, "RAM clean after the region flush");

    // A flush keeps an unreadable node of another region whose owner word reads, and degrades
    // that region at once; its own flush frees the node
    fill_small(6);
    if (model[0].num() != 0) begin
      pick_entry(0, key);
      node = model[0][key].node;
      flip_small(node, 7);
      flip_small(node, 8);
      degrade_before = degrade_count;
      mark = small_records.size();
      flush_check(int'(MODEL_REGION[1]), 1'b1, "flush over another region's unreadable node");
      record_check(mark, node, 1'b1, int'(MODEL_REGION[0]), "another region's unreadable node");
      check(degrade_count[MODEL_REGION[0]] == degrade_before[MODEL_REGION[0]] + 1,
            "flush degrades the owner of an unreadable node it keeps");
      check_free_nodes("another region's unreadable node kept");
      request(TRIE_WALK, int'(MODEL_REGION[0]), key_prefix(key), key_len(key), 0, 0, rsp);
      check(rsp.uncorrectable, "walk to the kept unreadable node fails");
      flush_check(int'(MODEL_REGION[0]), 1'b1, "flush of the owner");
      check_free_nodes("owner flushed");
    end
    orphan_tests();
    check(free_nodes(DUT_SMALL) == SMALL_NODE_COUNT, "small free list full after the ECC tests");
  endtask

  // Unreadable free-list word met by an insert
  task automatic free_list_tests();
    bit [MODEL_KEY_W-1:0] key;
    bit [PREFIX_W-1:0] prefix;
    int len;
    int node;
    int mark;
    int used_before;
    int corrected_count;
    int uncorrectable_count;
    int degrade_before[REGION_COUNT];
    response_t rsp;

    $display("[%0t] unreadable free-list word", $time);
    dut_sel = DUT_SMALL;
    fill_small(5);
    degrade_before = degrade_count;
    node = int'(dut_small.u_free.head);
    flip_small(node, CODE_WORD_W + 30);
    flip_small(node, CODE_WORD_W + 31);

    // The insert fails with nothing changed, the rest of the list is set aside
    do begin
      random_prefix(1, prefix, len);
    end while (model[1].exists(
        model_key(prefix, len)
    ));
    mark = small_records.size();
    port_sel = PORT_SHUF;
    request(TRIE_INSERT, int'(MODEL_REGION[1]), prefix, len, fresh_slot(1), 0, rsp);
    check(rsp.uncorrectable && !rsp.full && !rsp.duplicate, "insert over an unreadable free word");
    record_check(mark, node, 1'b0, 0, "unreadable free-list word");
    check(degrade_count == degrade_before, "unreadable free-list word degrades nothing");
    check(free_nodes(DUT_SMALL) == 0, "free list set aside");
    walk_some(1, 2);
    walk_some(0, 2);

    // Later inserts are refused as full until deletes return nodes
    insert_check(1, prefix, len, fresh_slot(1), PORT_SHUF);
    check(full_count != 0, "insert refused while the list is set aside");
    used_before = model_nodes();
    pick_entry(0, key);
    delete_check(0, key, PORT_SHUF);
    check(free_nodes(DUT_SMALL) == used_before - model_nodes(),
          "a delete returns its nodes to the set-aside list");
    if (free_nodes(DUT_SMALL) >= 2) begin
      random_prefix(0, prefix, len);
      insert_check(0, prefix, len, fresh_slot(0), PORT_SHUF);
    end

    // A flush of any route region, here an unused one, rebuilds the list
    flush_check(int'(SPARE_REGION), 1'b0, "flush rebuilds the free list");
    check_free_nodes("free list rebuilt");
    walk_all_rows(corrected_count, uncorrectable_count);
    check(corrected_count == 0 && uncorrectable_count == 0, "RAM clean after the rebuild");
    random_ops(60, 1);
    delete_all();
    check(free_nodes(DUT_SMALL) == SMALL_NODE_COUNT, "small free list full after rebuilding");
  endtask

  // The ECC walk never writes back over a newer engine write
  task automatic lock_tests();
    bit [MODEL_KEY_W-1:0] key;
    bit corrected;
    bit uncorrectable;
    int node;
    longint first_rsp;
    response_t rsp;

    $display("[%0t] ECC walk against engine writes", $time);
    dut_sel = DUT_SMALL;
    fill_small(6);

    // Walk and renumbering issued together: the engine goes first and rewrites the word
    pick_entry(1, key);
    node = model[1][key].node;
    flip_small(node, 40);
    fork
      set_slot_check(1, key, fresh_slot(1), PORT_SHUF);
      walk_row_check(node, corrected, uncorrectable);
    join
    check(walk_grant_cycle > last_rsp_cycle, "walk waits for the request in flight");
    check(!corrected && !uncorrectable, "walk reads the engine's newer word");
    move_checks(1, key_prefix(key), key_len(key));

    // Walk first: the request waits for the write-back, then its own write stands
    pick_entry(1, key);
    node = model[1][key].node;
    flip_small(node, 41);
    fork
      walk_row_check(node, corrected, uncorrectable);
      begin
        @(negedge clk);
        set_slot_check(1, key, fresh_slot(1), PORT_SHUF);
      end
    join
    check(last_accept_cycle > walk_grant_cycle + 3, "request waits for the write-back");
    check(corrected && !uncorrectable, "walk wrote back its correction first");
    move_checks(1, key_prefix(key), key_len(key));
    walk_row_check(node, corrected, uncorrectable);
    check(!corrected && !uncorrectable, "node clean after both writes");

    // A waiting walk gets its turn between two back-to-back requests
    pick_entry(0, key);
    fork
      begin
        set_slot_check(0, key, fresh_slot(0), PORT_SHUF);
        first_rsp = last_rsp_cycle;
        set_slot_check(0, key, fresh_slot(0), PORT_SHUF);
      end
      begin
        @(negedge clk);
        walk_row_check(int'(model[0][key].node), corrected, uncorrectable);
      end
    join
    check((walk_grant_cycle > first_rsp) && (walk_grant_cycle < last_accept_cycle),
          "walk served between two requests");
    move_checks(0, key_prefix(key), key_len(key));
  endtask

  int seed;
  int start_latency;
  int latency_long;
  int latency_short;
  response_t rsp;
  bit [MODEL_KEY_W-1:0] any_key;

  // One ECC walk request on the full-size trie, where the node rows fill the whole row field
  task automatic big_walk_row_check(int row, output bit corrected, output bit uncorrectable);
    @(negedge clk);
    big_walk_valid = 1'b1;
    big_walk_row   = WALK_ROW_W'(row);
    do @(posedge clk); while (!walk_big.req_ready);
    walk_grant_cycle = cycle;
    @(negedge clk);
    big_walk_valid = 1'b0;
    do @(posedge clk); while (!walk_big.rsp_valid);
    corrected = walk_big.rsp_corrected;
    uncorrectable = walk_big.rsp_uncorrectable;
    check(!walk_big.rsp_dropped, "full-size walk: no write-back dropped under the lock");
    check(cycle - walk_grant_cycle == 3, "full-size walk answers three cycles after the grant");
  endtask

  // Correct a single-bit error in the first and the last node row of the full-size trie
  task automatic big_walk_tests();
    int rows[2] = '{0, BIG_NODE_COUNT - 1};
    bit corrected;
    bit uncorrectable;
    $display("[%0t] ECC walk of the full-size trie's first and last node rows", $time);
    big_corrected_events = 0;
    big_uncorrectable_events = 0;
    big_records = 0;
    big_drops = 0;
    big_events_allowed = 1'b1;
    foreach (rows[i]) begin
      flip_big(rows[i], 3);
      big_walk_row_check(rows[i], corrected, uncorrectable);
      check(corrected && !uncorrectable, $sformatf(
            "full-size walk of node %0d reports its single-bit error corrected", rows[i]));
      big_walk_row_check(rows[i], corrected, uncorrectable);
      check(!corrected && !uncorrectable, $sformatf(
            "full-size walk of node %0d finds it clean after the write-back", rows[i]));
    end
    repeat (4) @(negedge clk);
    check(big_corrected_events > 0 && big_uncorrectable_events == 0 && big_records == 0,
          "full-size walk strobes corrected events only");
    big_events_allowed = 1'b0;
  endtask

  initial begin
    // Take the fixed seed unless the run names another
    seed = TB_SEED;
    void'($value$plusargs("trie_seed=%d", seed));
    $display("seed %0d", seed);
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    errors = 0;
    drop_count = 0;
    full_count = 0;
    duplicate_count = 0;
    foreach (op_count[op]) begin
      op_count[op]  = 0;
      op_cycles[op] = 0;
    end
    drv_valid = 1'b0;
    drv_op = TRIE_WALK;
    drv_region = '0;
    drv_prefix = '0;
    drv_len = '0;
    drv_slot = '0;
    drv_node = '0;
    drv_count = '0;
    walk_valid = 1'b0;
    walk_ram = WALK_TRIE;
    walk_row = '0;
    dut_sel = DUT_BIG;
    port_sel = PORT_PLAN;
    small_fault_ready = 1'b1;
    drive_now = 1'b0;
    for (int m = 0; m < MODEL_COUNT; m++) begin
      for (int b = 0; b < BASE_COUNT; b++) begin
        bases[m][b] = {$urandom, $urandom, $urandom, $urandom};
      end
    end

    // Reset, then request in the first cycle after it
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("[%0t] start-up sweep", $time);
    check(!big_plan.req_ready && !big_shuf.req_ready, "not ready before the sweep");
    drive_now = 1'b1;
    walk_check(0, '0, 0, PORT_PLAN, start_latency);
    check(big_init.trie_done, "first request waits for the sweep");
    wait_init();
    check(free_nodes(DUT_BIG) == BIG_NODE_COUNT, "full-size free list after the sweep");
    check(free_nodes(DUT_SMALL) == SMALL_NODE_COUNT, "small free list after the sweep");

    // Nested chain /0 to /32, longer prefixes at lower slots
    $display("[%0t] nested chain and cycles per level", $time);
    dut_sel = DUT_BIG;
    for (int len = 0; len <= CHAIN_LEN_MAX; len++) begin
      insert_check(0, bases[0][0], len, 1000 - len, PORT_SHUF);
      check_free_nodes("chain insert");
    end
    walk_check(0, bases[0][0], CHAIN_LEN_MAX, PORT_PLAN, latency_long);
    walk_check(0, bases[0][0], CHAIN_LEN_MID, PORT_PLAN, latency_short);
    $display("walk latency: /%0d %0d cycles, /%0d %0d cycles, %0.2f cycles per level",
             CHAIN_LEN_MAX, latency_long, CHAIN_LEN_MID, latency_short,
             real'(latency_long - latency_short) / real'(CHAIN_LEN_MAX - CHAIN_LEN_MID));
    check((latency_long - latency_short) <= 3 * (CHAIN_LEN_MAX - CHAIN_LEN_MID),
          "at most three cycles per level");
    walk_some(0, 8);

    // Duplicate insert changes nothing
    insert_check(0, bases[0][0], CHAIN_LEN_MID, 5, PORT_SHUF);
    check_free_nodes("duplicate insert");

    // Delete with the wrong region changes nothing
    any_key  = model_key(bases[0][0] & lead_mask(CHAIN_LEN_MID), CHAIN_LEN_MID);
    port_sel = PORT_SHUF;
    request(TRIE_DELETE, int'(MODEL_REGION[1]), '0, 0, 0, model[0][any_key].node, rsp);
    check_free_nodes("delete in the wrong region");
    walk_check(0, bases[0][0], CHAIN_LEN_MAX, PORT_PLAN, latency_long);

    // Max-descendant chain of the nested chain, bounded and capped
    $display("[%0t] max-descendant chain", $time);
    for (int len = 0; len <= CHAIN_LEN_MAX; len += 4) begin
      desc_check(0, bases[0][0], len, 0, MOVE_MAX, PORT_PLAN);
      desc_check(0, bases[0][0], len, 980, MOVE_MAX, PORT_PLAN);
      desc_check(0, bases[0][0], len, 1000 - CHAIN_LEN_MID, MOVE_MAX, PORT_SHUF);
      desc_check(0, bases[0][0], len, 0, 5, PORT_PLAN);
      desc_check(0, bases[0][0], len, 0, 1, PORT_PLAN);
      desc_check(0, bases[0][0], len, 990, 0, PORT_PLAN);
    end
    begin
      bit [PREFIX_W-1:0] off;
      off = bases[0][0];
      off[PREFIX_W-1-25] ^= 1'b1;
      desc_check(0, off, 26, 0, MOVE_MAX, PORT_PLAN);
      desc_check(0, bases[0][0], CHAIN_LEN_MAX + 8, 0, MOVE_MAX, PORT_PLAN);
      desc_check(1, bases[1][0], 0, 0, MOVE_MAX, PORT_PLAN);
    end

    // Shift the whole chain up one position into the free slot above it, highest
    // first, then back down lowest first, checking after every move
    $display("[%0t] chain moves up and down", $time);
    for (int len = 0; len <= CHAIN_LEN_MAX; len++) begin
      set_slot_check(0, model_key(bases[0][0] & lead_mask(len), len), 1000 - len + 1, PORT_SHUF);
      move_checks(0, bases[0][0], CHAIN_LEN_MAX);
    end
    for (int len = CHAIN_LEN_MAX; len >= 0; len--) begin
      set_slot_check(0, model_key(bases[0][0] & lead_mask(len), len), 1000 - len, PORT_SHUF);
      move_checks(0, bases[0][0], CHAIN_LEN_MAX);
    end
    check_free_nodes("chain moves");

    // Delete the middle of the chain, then the rest
    delete_check(0, any_key, PORT_SHUF);
    check_free_nodes("chain middle delete");
    walk_check(0, bases[0][0], CHAIN_LEN_MAX, PORT_PLAN, latency_long);
    delete_all();
    check_free_nodes("chain deleted");
    walk_check(1, '0, 0, PORT_PLAN, latency_long);

    // Random traffic on both regions
    $display("[%0t] random traffic, %0d operations", $time, RANDOM_OPS);
    random_ops(RANDOM_OPS, 3);
    // Flush one region of the full-size trie, the other keeps its prefixes
    $display("[%0t] flush of region %0d with %0d prefixes, %0d kept in region %0d", $time,
             MODEL_REGION[0], model[0].num(), model[1].num(), MODEL_REGION[1]);
    flush_check(int'(MODEL_REGION[0]), 1'b0, "full-size flush");
    $display("flush sweep of %0d nodes took %0d cycles", BIG_NODE_COUNT, flush_cycles);
    check_free_nodes("after the flush");
    walk_some(0, 4);
    walk_some(1, 8);
    flush_check(int'(MODEL_REGION[0]), 1'b0, "flush of an empty region");
    check_free_nodes("after the empty flush");
    random_ops(150, 2);
    $display("[%0t] deleting %0d prefixes", $time, model[0].num() + model[1].num());
    delete_all();
    check(free_nodes(DUT_BIG) == BIG_NODE_COUNT, "free list full again after deleting all");
    event_hold_tests();

    // Node exhaustion on the small trie
    $display("[%0t] node exhaustion with %0d nodes", $time, SMALL_NODE_COUNT);
    dut_sel = DUT_SMALL;
    random_ops(SMALL_OPS, 2);
    while (free_nodes(
        DUT_SMALL
    ) >= 2) begin
      bit [PREFIX_W-1:0] prefix;
      int len;
      random_prefix(1, prefix, len);
      insert_check(1, prefix, len, $urandom_range(0, TB_SLOT_COUNT - 1), PORT_SHUF);
      check_free_nodes("filling");
    end
    for (int i = 0; i < 8; i++) begin
      bit [PREFIX_W-1:0] prefix;
      int len;
      random_prefix(i % MODEL_COUNT, prefix, len);
      insert_check(i % MODEL_COUNT, prefix, len, 7, PORT_SHUF);
      check_free_nodes("full");
      walk_some(i % MODEL_COUNT, 2);
    end

    // Single-bit upset is corrected, double-bit upset is reported
    $display("[%0t] node word upsets", $time);
    begin
      int node;
      int region_index;
      region_index = (model[0].num() != 0) ? 0 : 1;
      node = int'(dut_small.u_engine.root_id_q[MODEL_REGION[region_index]]);

      // Flip one bit of every node word read: corrected, nothing reported
      force dut_small.u_nodes.g_word[0].u_dec.code =
          dut_small.u_nodes.ram_rdata[WORD_CODE_W-1:0] ^
          WORD_CODE_W'(UPSET_ONE);
      walk_some(region_index, 3);
      check(degrade_count[MODEL_REGION[region_index]] == 0, "corrected upset degrades nothing");
      check(!small_fault.rec_valid, "corrected upset queues no record");

      // Flip two bits of one word: the root read fails
      force dut_small.u_nodes.g_word[0].u_dec.code =
          dut_small.u_nodes.ram_rdata[WORD_CODE_W-1:0] ^
          WORD_CODE_W'(UPSET_TWO);
      small_fault_ready = 1'b0;
      port_sel = PORT_PLAN;
      request(TRIE_WALK, int'(MODEL_REGION[region_index]), '0, 0, 0, 0, rsp);
      check(rsp.uncorrectable, "double-bit upset reported on the response");
      repeat (2) @(negedge clk);
      check(
          small_fault.rec_valid && (small_fault.rec.code == FLT_ECC_TRIE) &&
            small_fault.rec.region_valid &&
            (small_fault.rec.region == MODEL_REGION[region_index]) &&
            (int'(small_fault.rec.detail) == node),
          "fault record of the upset");
      check(degrade_count[MODEL_REGION[region_index]] == 1, "upset degrades its region");
      port_sel = PORT_SHUF;
      request(TRIE_WALK, int'(MODEL_REGION[region_index]), '0, 0, 0, 0, rsp);
      repeat (2) @(negedge clk);
      check(rsp.uncorrectable && (drop_count == 1), "second record dropped while one waits");
      small_fault_ready = 1'b1;
      repeat (2) @(negedge clk);
      check(!small_fault.rec_valid, "fault record taken");
      release dut_small.u_nodes.g_word[0].u_dec.code;
      walk_some(region_index, 3);
    end
    delete_all();
    check_free_nodes("small trie emptied");
    check(free_nodes(DUT_SMALL) == SMALL_NODE_COUNT, "small free list full again");
    ecc_tests();
    free_list_tests();
    lock_tests();
    delete_all();
    flush_check(int'(SPARE_REGION), 1'b0, "small trie rebuilt");
    check(free_nodes(DUT_SMALL) == SMALL_NODE_COUNT, "small free list full after the tests");

    // Reset in the middle of an insert
    $display("[%0t] reset under traffic", $time);
    dut_sel = DUT_BIG;
    for (int i = 0; i < 20; i++) begin
      bit [PREFIX_W-1:0] prefix;
      int len;
      random_prefix(1, prefix, len);
      insert_check(1, prefix, len, i, PORT_SHUF);
    end
    @(negedge clk);
    drv_valid = 1'b1;
    drv_op = TRIE_INSERT;
    drv_region = MODEL_REGION[1];
    drv_prefix = bases[1][1];
    drv_len = PREFIX_LEN_W'(PREFIX_W);
    port_sel = PORT_SHUF;
    do @(posedge clk); while (!sel_ready);
    @(negedge clk);
    drv_valid = 1'b0;
    repeat (7) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check(!big_shuf.req_ready && !big_plan.req_ready && !big_shuf.rsp_valid, "quiet in reset");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int m = 0; m < MODEL_COUNT; m++) model[m].delete();
    drive_now = 1'b1;
    walk_check(1, bases[1][1], PREFIX_W, PORT_PLAN, start_latency);
    check(free_nodes(DUT_BIG) == BIG_NODE_COUNT, "free list full after the reset");
    random_ops(20, 1);

    // Reset in the middle of a flush, with an ECC walk request waiting on the small trie
    $display("[%0t] reset in the middle of a flush", $time);
    for (int i = 0; i < 20; i++) begin
      bit [PREFIX_W-1:0] prefix;
      int len;
      random_prefix(0, prefix, len);
      insert_check(0, prefix, len, fresh_slot(0), PORT_SHUF);
    end
    @(negedge clk);
    drv_valid = 1'b1;
    drv_op = TRIE_FLUSH;
    drv_region = MODEL_REGION[0];
    port_sel = PORT_SHUF;
    do @(posedge clk); while (!sel_ready);
    @(negedge clk);
    drv_valid  = 1'b0;
    walk_valid = 1'b1;
    walk_ram   = WALK_TRIE;
    walk_row   = WALK_ROW_W'(SMALL_NODE_COUNT - 1);
    repeat (BIG_NODE_COUNT / 2) @(negedge clk);
    check(dut_big.flush_busy, "flush sweep still running");
    rst_n = 1'b0;
    #1;
    check(
        !big_shuf.req_ready && !big_plan.req_ready && !big_shuf.rsp_valid &&
            !walk_small.req_ready && !walk_small.rsp_valid,
        "quiet as soon as reset is asserted");
    repeat (2) @(negedge clk);
    check(!walk_small.req_ready && !walk_small.rsp_valid, "ECC walk port quiet in reset");
    rst_n = 1'b1;
    for (int m = 0; m < MODEL_COUNT; m++) model[m].delete();
    fork
      begin
        drive_now = 1'b1;
        walk_check(0, bases[0][0], IPV4_LEN_MAX, PORT_PLAN, start_latency);
      end
      begin
        do @(posedge clk); while (!walk_small.req_ready);
        check(small_init.trie_done, "ECC walk waits for the start-up sweep");
        @(negedge clk);
        walk_valid = 1'b0;
        do @(posedge clk); while (!walk_small.rsp_valid);
        check(!walk_small.rsp_corrected && !walk_small.rsp_uncorrectable,
              "walk after reset finds a clean word");
      end
    join
    check(free_nodes(DUT_BIG) == BIG_NODE_COUNT, "free list full after the reset in a flush");
    random_ops(20, 1);

    // Drop every ready in the first cycle of a reset taken while idle
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(
        (big_plan.req_ready || big_shuf.req_ready || small_plan.req_ready ||
           small_shuf.req_ready || walk_small.req_ready) == 1'b0,
        "ready low as soon as reset is asserted");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait_init();

    big_walk_tests();

    $display("[%0t] done after %0d cycles", $time, cycle);
    $display("inserts refused full %0d, duplicate %0d", full_count, duplicate_count);
    $display("average cycles: walk %0.1f, insert %0.1f, delete %0.1f, set-slot %0.1f",
             real'(op_cycles[TRIE_WALK]) / op_count[TRIE_WALK],
             real'(op_cycles[TRIE_INSERT]) / op_count[TRIE_INSERT],
             real'(op_cycles[TRIE_DELETE]) / op_count[TRIE_DELETE],
             real'(op_cycles[TRIE_SET_SLOT]) / op_count[TRIE_SET_SLOT]);
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d of %0d checks failed", errors, checks);
    end
  end

endmodule
