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
    int latency;
    int chain_slot[$];
    int chain_node[$];
  } response_t;

  logic clk;
  logic rst_n;
  int full_count;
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
  int dut_sel;
  int port_sel;
  bit drive_now;
  logic small_fault_ready;

  atc_trie_if #(
      .SLOT_COUNT(TB_SLOT_COUNT),
      .KEY_WIDTH (TB_KEY_WIDTH)
  )
      big_plan (), big_shuf (), small_plan (), small_shuf ();
  atc_usage_if #(.SLOT_COUNT(TB_SLOT_COUNT)) big_usage (), small_usage ();
  atc_region_if big_region (), small_region ();
  atc_init_if big_init (), small_init ();
  atc_fault_if big_fault (), small_fault ();

  // Full-size trie
  atc_walk_if walk_small ();
  assign walk_small.req_valid = 1'b0;
  assign walk_small.req_ram = atc_pkg::WALK_TRIE;
  assign walk_small.req_row = '0;
  atc_walk_if walk_big ();
  assign walk_big.req_valid = 1'b0;
  assign walk_big.req_ram = atc_pkg::WALK_SHADOW;
  assign walk_big.req_row = '0;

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
      .walk(walk_big),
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
      .walk(walk_small),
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
  assign small_region.cfg = '0;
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

  // Count degrade pulses of the small trie
  int degrade_count[REGION_COUNT];
  int drop_count;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < REGION_COUNT; r++) begin
        if (small_fault.degrade[r]) degrade_count[r]++;
      end
      if (small_fault.rec_drop) drop_count++;
      if ((big_fault.degrade != '0) || big_fault.rec_valid) begin
        errors++;
        $error("unexpected fault from the full-size trie");
      end
    end
  end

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
        insert_check(m, prefix, len, $urandom_range(0, TB_SLOT_COUNT - 1), PORT_SHUF);
      end else if (choice < 80) begin
        pick_entry(m, key);
        delete_check(m, key, PORT_SHUF);
      end else begin
        pick_entry(m, key);
        set_slot_check(m, key, $urandom_range(0, TB_SLOT_COUNT - 1), PORT_SHUF);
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

  int seed;
  int start_latency;
  int latency_long;
  int latency_short;
  response_t rsp;
  bit [MODEL_KEY_W-1:0] any_key;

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

    // Move planner query answers with nothing
    request(TRIE_MAX_DESC, int'(MODEL_REGION[0]), '0, 0, 0, 0, rsp);
    check(!rsp.lo_valid && !rsp.hi_valid && !rsp.duplicate && !rsp.full, "max-desc answers empty");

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
    $display("[%0t] deleting %0d prefixes", $time, model[0].num() + model[1].num());
    delete_all();
    check(free_nodes(DUT_BIG) == BIG_NODE_COUNT, "free list full again after deleting all");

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
      force dut_small.u_engine.u_nodes.g_word[0].u_dec.code =
          dut_small.u_engine.u_nodes.u_ram.rdata[WORD_CODE_W-1:0] ^
          WORD_CODE_W'(UPSET_ONE);
      walk_some(region_index, 3);
      check(degrade_count[MODEL_REGION[region_index]] == 0, "corrected upset degrades nothing");
      check(!small_fault.rec_valid, "corrected upset queues no record");

      // Flip two bits of one word: the root read fails
      force dut_small.u_engine.u_nodes.g_word[0].u_dec.code =
          dut_small.u_engine.u_nodes.u_ram.rdata[WORD_CODE_W-1:0] ^
          WORD_CODE_W'(UPSET_TWO);
      small_fault_ready = 1'b0;
      port_sel = PORT_PLAN;
      request(TRIE_WALK, int'(MODEL_REGION[region_index]), '0, 0, 0, 0, rsp);
      check(rsp.uncorrectable, "double-bit upset reported on the response");
      @(negedge clk);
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
      release dut_small.u_engine.u_nodes.g_word[0].u_dec.code;
      walk_some(region_index, 3);
    end
    delete_all();
    check_free_nodes("small trie emptied");
    check(free_nodes(DUT_SMALL) == SMALL_NODE_COUNT, "small free list full again");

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

    // Drop every ready in the first cycle of a reset taken while idle
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(
        (big_plan.req_ready || big_shuf.req_ready || small_plan.req_ready ||
           small_shuf.req_ready) == 1'b0,
        "ready low as soon as reset is asserted");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait_init();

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
