// Placement unit testbench

module tb_atc_plan;
  import atc_pkg::*;

  localparam int TB_SLOT_COUNT = 4096;
  localparam int TB_KEY_WIDTH = 140;
  localparam int TB_SLOT_W = $clog2(TB_SLOT_COUNT);
  localparam int PREFIX_W = (TB_KEY_WIDTH < ROUTE_KEY_MAX) ? TB_KEY_WIDTH : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);
  localparam int MOVE_INDEX_W = $clog2(MOVE_MAX);
  localparam int BAND_DATA_W = 3 * TB_SLOT_W + 1;
  localparam int BAND_CODE_W = BAND_DATA_W + atc_secded_check_w(BAND_DATA_W) + 1;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int OUTPUT_TIMEOUT = 6000;
  localparam int CHAIN_MAX = 12;
  localparam int LATENCY_MAX = 6;
  localparam int RANDOM_COMMANDS = 1200;
  localparam int NO_SLOT = -1;
  localparam int NO_BAND = -1;
  localparam logic [31:0] MAIN_SEED = 32'h5EED_0001;
  localparam logic [31:0] SINK_SEED = 32'h5EED_0002;
  localparam logic [31:0] TRIE_SEED = 32'h5EED_0003;

  // Region map
  localparam int R_IPV4 = 0;
  localparam int R_IPV6 = 1;
  localparam int R_ACL = 2;
  localparam int R_ACL_SMALL = 3;
  localparam int R_ROUTE_SMALL = 4;
  localparam int R_ACL_ODD = 5;
  localparam int R_ROUTE_ODD = 6;
  localparam int R_EMPTY = 7;
  localparam int REGION_BASE[REGION_COUNT] = '{0, 1024, 2048, 3072, 3088, 3100, 3400, 3600};
  localparam int REGION_SIZE[REGION_COUNT] = '{1024, 512, 1024, 16, 8, 300, 200, 0};
  localparam int REGION_WIDTH[REGION_COUNT] = '{32, 128, 104, 104, 32, 40, 24, 32};
  localparam bit REGION_ACL[REGION_COUNT] = '{0, 0, 1, 1, 0, 1, 0, 0};

  typedef struct {
    logic [CMD_INDEX_W-1:0]  index;
    atc_opcode_e             opcode;
    atc_reason_e             reason;
    int                      region;
    bit                      acl;
    logic [15:0]             handle_field;
    logic [HANDLE_W-1:0]     handle;
    logic [PRIORITY_W-1:0]   rule_priority;
    logic [ACTION_W-1:0]     action;
    logic [TB_KEY_WIDTH-1:0] key;
    logic [TB_KEY_WIDTH-1:0] mask;
    logic [PREFIX_W-1:0]     prefix;
    int                      prefix_len;
    logic [TB_SLOT_W-1:0]    slot;
  } command_t;

  typedef struct {
    bit duplicate;
    bit uncorrectable;
    bit lo_valid;
    int lo;
    bit hi_valid;
    int hi;
    int latency;
    int chain_count;
    int chain_slot[CHAIN_MAX];
  } reply_t;

  typedef struct {
    atc_reason_e reason;
    int          target;
  } expect_t;

  typedef struct {
    logic [CMD_INDEX_W-1:0]  index;
    atc_opcode_e             opcode;
    atc_reason_e             reason;
    logic [REGION_W-1:0]     region;
    logic                    acl;
    logic [15:0]             handle_field;
    logic [HANDLE_W-1:0]     handle;
    logic [PRIORITY_W-1:0]   rule_priority;
    logic [ACTION_W-1:0]     action;
    logic [TB_KEY_WIDTH-1:0] key;
    logic [TB_KEY_WIDTH-1:0] mask;
    logic [PREFIX_W-1:0]     prefix;
    logic [PREFIX_LEN_W-1:0] prefix_len;
    logic [TB_SLOT_W-1:0]    slot;
    logic [TB_SLOT_W-1:0]    target;
    logic [MOVE_COUNT_W-1:0] move_count;
    logic [TB_SLOT_W-1:0]    first_dst;
  } output_t;

  logic clk;
  logic rst_n;

  atc_cmd_if #(
      .SLOT_COUNT(TB_SLOT_COUNT),
      .KEY_WIDTH (TB_KEY_WIDTH)
  ) cmd ();
  atc_plan_if #(
      .SLOT_COUNT(TB_SLOT_COUNT),
      .KEY_WIDTH (TB_KEY_WIDTH)
  ) plan ();
  atc_trie_if #(
      .SLOT_COUNT(TB_SLOT_COUNT),
      .KEY_WIDTH (TB_KEY_WIDTH)
  ) trie ();
  atc_free_if #(.SLOT_COUNT(TB_SLOT_COUNT)) plan_free ();
  atc_free_if #(.SLOT_COUNT(TB_SLOT_COUNT)) shuf_free ();
  atc_usage_if #(.SLOT_COUNT(TB_SLOT_COUNT)) usage ();
  atc_region_if region ();
  atc_init_if init ();
  atc_fault_if free_fault ();

  atc_plan #(
      .SLOT_COUNT(TB_SLOT_COUNT),
      .KEY_WIDTH (TB_KEY_WIDTH)
  ) u_plan (
      .clk   (clk),
      .rst_n (rst_n),
      .cmd   (cmd),
      .plan  (plan),
      .region(region),
      .trie  (trie),
      .free  (plan_free)
  );

  atc_walk_if walk_free ();
  assign walk_free.req_valid = 1'b0;
  assign walk_free.req_ram = atc_pkg::WALK_SHADOW;
  assign walk_free.req_row = '0;

  atc_free #(
      .SLOT_COUNT(TB_SLOT_COUNT)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .plan_port(plan_free),
      .shuf_port(shuf_free),
      .usage    (usage),
      .region   (region),
      .init     (init),
      .walk(walk_free),
      .fault    (free_fault)
  );

  // Reference state
  bit              model_used         [TB_SLOT_COUNT];
  int              model_band         [TB_SLOT_COUNT];
  logic     [31:0] main_random;
  logic     [31:0] sink_random;
  logic     [31:0] trie_random;
  int              cycle;
  int              checks;
  int              errors;
  int              next_index;

  // Current command, its trie reply and what came out
  command_t        current;
  reply_t          reply;
  bit              expect_walk;
  bit              sink_hold;
  bit              band_broken;
  output_t         got;
  int              got_count;
  int              trie_requests;
  int              free_requests;

  // Trie responder state
  bit              trie_busy;
  int              trie_wait;
  int              trie_beat;

  // Statistics
  int              placed_count;
  int              no_placement_count;
  int              duplicate_count;
  int              ecc_count;
  int              pass_count;
  int              acl_out_of_order;

  // Free-running clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "plan: watchdog expired at cycle %0d", cycle);
    end
  end

  // Tie off the configuration that placement does not read
  assign region.global_fail_action = '0;
  assign region.device_latency = LATENCY_W'(DEVICE_LATENCY_MAX);
  assign region.started = 1'b1;
  assign region.scrub_enable = 1'b0;
  assign region.degraded = '0;
  assign region.fail_closed = '0;
  assign init.arb_done = 1'b1;
  assign init.arb_error = 1'b0;
  assign init.shadow_done = 1'b1;
  assign init.trie_done = 1'b1;
  assign free_fault.rec_ready = 1'b1;
  assign shuf_free.q_slot = '0;

  // Configure every region
  always_comb begin
    for (int index = 0; index < REGION_COUNT; index++) begin
      region.cfg[index].enable = 1'b1;
      region.cfg[index].acl = REGION_ACL[index];
      region.cfg[index].key_width = KEY_WIDTH_W'(REGION_WIDTH[index]);
      region.cfg[index].base = 12'(REGION_BASE[index]);
      region.cfg[index].size = 13'(REGION_SIZE[index]);
      region.cfg[index].default_action = 32'(index);
      region.cfg[index].fail_action = 32'(index + 100);
    end
  end

  // Draw a pseudo-random number
  function automatic logic [31:0] step(ref logic [31:0] state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic int unsigned draw(int unsigned range);
    logic [31:0] value;
    value = step(main_random);
    return (range == 0) ? 0 : value % range;
  endfunction

  function automatic logic [TB_KEY_WIDTH-1:0] draw_wide();
    logic [159:0] value;
    for (int word = 0; word < 5; word++) begin
      value[word*32+:32] = step(main_random);
    end
    return value[TB_KEY_WIDTH-1:0];
  endfunction

  // Count one check
  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("plan: cycle %0d: %s", cycle, message);
    end
  endfunction

  // Reference target of a route prefix: weight (width-len) over width rounded up to a power of two
  function automatic int route_target(int region_id, int prefix_len);
    int width;
    int depth;
    int scale;
    width = REGION_WIDTH[region_id];
    depth = (prefix_len > width) ? 0 : width - prefix_len;
    scale = 1;
    while (scale < width) scale = scale * 2;
    return REGION_BASE[region_id] + ((REGION_SIZE[region_id] - 1) * depth) / scale;
  endfunction

  // Reference target of an ACL rule
  function automatic int acl_target(int region_id, int rule_priority);
    return REGION_BASE[region_id] + (((REGION_SIZE[region_id] - 1) * rule_priority) >> PRIORITY_W);
  endfunction

  // Reference placement: nearest free slot at or above the target, else nearest below
  function automatic int place(int region_id, bit lo_valid, int lo, bit hi_valid, int hi,
                               int target);
    int first;
    int last;
    if (REGION_SIZE[region_id] == 0) return NO_SLOT;
    first = REGION_BASE[region_id];
    last  = REGION_BASE[region_id] + REGION_SIZE[region_id] - 1;
    if (last > TB_SLOT_COUNT - 1) last = TB_SLOT_COUNT - 1;
    if (lo_valid && (lo + 1 > first)) first = lo + 1;
    if (hi_valid && (hi - 1 < last)) last = hi - 1;
    for (int slot = (target > first) ? target : first; slot <= last; slot++) begin
      if (!model_used[slot]) return slot;
    end
    for (int slot = (target - 1 < last) ? target - 1 : last; slot >= first; slot--) begin
      if (!model_used[slot]) return slot;
    end
    return NO_SLOT;
  endfunction

  // Reference band window of an ACL priority
  function automatic void band_window(int region_id, int rule_priority, output bit lo_valid,
                                      output int lo, output bit hi_valid, output int hi);
    int below;
    int above;
    below = NO_BAND;
    above = NO_BAND;
    lo_valid = 1'b0;
    hi_valid = 1'b0;
    lo = 0;
    hi = 0;
    for (
        int slot = REGION_BASE[region_id];
        slot < REGION_BASE[region_id] + REGION_SIZE[region_id];
        slot++
    ) begin
      if (model_band[slot] != NO_BAND) begin
        if (model_band[slot] < rule_priority) begin
          if ((model_band[slot] > below) || ((model_band[slot] == below) && (slot > lo))) begin
            below = model_band[slot];
            lo = slot;
          end
        end
        if (model_band[slot] > rule_priority) begin
          if ((above == NO_BAND) || (model_band[slot] < above) ||
              ((model_band[slot] == above) && (slot < hi))) begin
            above = model_band[slot];
            hi = slot;
          end
        end
      end
    end
    lo_valid = (below != NO_BAND);
    hi_valid = (above != NO_BAND);
  endfunction

  // Forget the whole free map, as a reset does
  function automatic void model_clear();
    for (int slot = 0; slot < TB_SLOT_COUNT; slot++) begin
      model_used[slot] = 1'b0;
      model_band[slot] = NO_BAND;
    end
  endfunction

  function automatic int region_used(int region_id);
    int count;
    count = 0;
    for (
        int slot = REGION_BASE[region_id];
        slot < REGION_BASE[region_id] + REGION_SIZE[region_id];
        slot++
    ) begin
      count += model_used[slot];
    end
    return count;
  endfunction

  // Build a command with random fields
  function automatic command_t new_command(int region_id, atc_opcode_e opcode);
    command_t command;
    command.index = CMD_INDEX_W'(next_index);
    next_index++;
    command.opcode = opcode;
    command.reason = RSN_OK;
    command.region = region_id;
    command.acl = REGION_ACL[region_id];
    command.handle_field = 16'(draw(65536));
    command.handle = HANDLE_W'(draw(HANDLE_COUNT));
    command.rule_priority = PRIORITY_W'(draw(PRIORITY_COUNT));
    command.action = step(main_random);
    command.key = draw_wide();
    command.mask = draw_wide();
    command.prefix = PREFIX_W'(draw_wide());
    command.prefix_len = draw(REGION_WIDTH[region_id] + 1);
    command.slot = TB_SLOT_W'(draw(TB_SLOT_COUNT));
    return command;
  endfunction

  // Build a random trie reply around a region
  function automatic reply_t new_reply(int region_id);
    reply_t answer;
    int     base;
    int     size;
    base = REGION_BASE[region_id];
    size = REGION_SIZE[region_id];
    answer.duplicate = (draw(12) == 0);
    answer.uncorrectable = (draw(20) == 0);
    answer.lo_valid = (draw(4) != 0);
    answer.lo = base - 2 + draw(size + 3);
    if (answer.lo < 0) answer.lo = 0;
    if (answer.lo > TB_SLOT_COUNT - 1) answer.lo = TB_SLOT_COUNT - 1;
    answer.hi_valid = (draw(4) != 0);
    case (draw(
        8
    ))
      0: answer.hi = answer.lo;
      1: answer.hi = answer.lo + 1;
      2: answer.hi = answer.lo + 2;
      default: answer.hi = answer.lo + 1 + draw(size + 2);
    endcase
    if (!answer.lo_valid) begin
      answer.hi = base + draw(size + 2);
    end
    if (answer.hi > TB_SLOT_COUNT - 1) answer.hi = TB_SLOT_COUNT - 1;
    answer.latency = draw(LATENCY_MAX + 1);
    answer.chain_count = draw(CHAIN_MAX + 1);
    for (int beat = 0; beat < CHAIN_MAX; beat++) begin
      answer.chain_slot[beat] = draw(TB_SLOT_COUNT);
    end
    return answer;
  endfunction

  // Trie responder: WALK answered after a chosen latency, chain beats first
  always begin
    @(negedge clk);
    #1;
    trie.chain_valid = 1'b0;
    trie.chain_slot  = '0;
    trie.chain_node  = '0;
    trie.rsp_valid   = 1'b0;
    if (!rst_n) begin
      trie.req_ready = 1'b0;
      trie_busy = 1'b0;
    end else if (trie_busy) begin
      trie.req_ready = 1'b0;
      if (trie_wait > 0) begin
        trie_wait--;
      end else if (trie_beat < reply.chain_count) begin
        trie.chain_valid = 1'b1;
        trie.chain_slot  = TB_SLOT_W'(reply.chain_slot[trie_beat]);
        trie.chain_node  = NODE_W'(trie_beat + 1);
        trie_beat++;
      end else begin
        trie.rsp_valid = 1'b1;
        trie.rsp_duplicate = reply.duplicate;
        trie.rsp_uncorrectable = reply.uncorrectable;
        trie.rsp_lo_valid = reply.lo_valid;
        trie.rsp_lo = TB_SLOT_W'(reply.lo);
        trie.rsp_hi_valid = reply.hi_valid;
        trie.rsp_hi = TB_SLOT_W'(reply.hi);
        trie.rsp_node = NODE_W'(step(trie_random) % NODE_COUNT);
        trie.rsp_full = 1'b0;
        trie_busy = 1'b0;
      end
    end else begin
      trie.req_ready = (step(trie_random) % 4) != 0;
      if (trie.req_valid && trie.req_ready) begin
        trie_requests++;
        check(expect_walk, "trie request without a route insert");
        check(trie.req_op == TRIE_WALK, "trie request is not a walk");
        check(trie.req_region == REGION_W'(current.region), "walk region differs");
        check(trie.req_len == PREFIX_LEN_W'(current.prefix_len), "walk length differs");
        check(trie.req_prefix == current.prefix, "walk prefix differs");
        trie_busy = 1'b1;
        trie_wait = reply.latency;
        trie_beat = 0;
      end
    end
  end

  // Plan sink with random backpressure, reading the chain buffer while the plan waits
  always begin
    @(negedge clk);
    #1;
    if (!rst_n) begin
      plan.ready = 1'b0;
      plan.move_index = '0;
    end else begin
      plan.ready = !sink_hold && ((step(sink_random) % 3) != 0);
      plan.move_index = MOVE_INDEX_W'(step(sink_random) % CHAIN_MAX);
    end
    #1;
    if (!rst_n) begin
      check(!plan.valid, "plan offered during reset");
      check(!cmd.ready, "command ready during reset");
    end else begin
      if (plan.valid && expect_walk && !current.acl &&
          (int'(plan.move_index) < reply.chain_count)) begin
        check(plan.move_src == TB_SLOT_W'(reply.chain_slot[int'(plan.move_index)]), $sformatf(
              "chain entry %0d is %0d, expected %0d",
              plan.move_index,
              plan.move_src,
              reply.chain_slot[int'(plan.move_index)]
              ));
      end
      if (plan_free.req_valid && plan_free.req_ready) begin
        free_requests++;
      end
      if (plan.valid && plan.ready) begin
        got.index = plan.index;
        got.opcode = plan.opcode;
        got.reason = plan.reason;
        got.region = plan.region;
        got.acl = plan.acl;
        got.handle_field = plan.handle_field;
        got.handle = plan.handle;
        got.rule_priority = plan.rule_priority;
        got.action = plan.action;
        got.key = plan.key;
        got.mask = plan.mask;
        got.prefix = plan.prefix;
        got.prefix_len = plan.prefix_len;
        got.slot = plan.slot;
        got.target = plan.target;
        got.move_count = plan.move_count;
        got.first_dst = plan.first_dst;
        got_count++;
      end
    end
  end

  // Run one request on the free map's second port and wait for its answer
  task automatic free_op(atc_free_op_e op, int slot, int region_id, int rule_priority);
    int waited;
    @(negedge clk);
    shuf_free.req_valid = 1'b1;
    shuf_free.req_op = op;
    shuf_free.req_slot = TB_SLOT_W'(slot);
    shuf_free.req_region = REGION_W'(region_id);
    shuf_free.req_priority = PRIORITY_W'(rule_priority);
    shuf_free.req_lo = '0;
    shuf_free.req_hi = '0;
    shuf_free.req_first = 1'b1;
    shuf_free.req_used = 1'b0;
    #1;
    while (!shuf_free.req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    shuf_free.req_valid = 1'b0;
    waited = 0;
    while (!shuf_free.rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > OUTPUT_TIMEOUT) $fatal(1, "plan: free map did not answer op %s", op.name());
    end
  endtask

  // Take a slot, with its band for an ACL region
  task automatic occupy(int slot, int region_id, int rule_priority);
    free_op(FREE_ALLOC, slot, region_id, rule_priority);
    model_used[slot] = 1'b1;
    if (REGION_ACL[region_id]) begin
      free_op(FREE_BAND_ADD, slot, region_id, rule_priority);
      model_band[slot] = rule_priority;
    end
  endtask

  // Give a slot back, with its band for an ACL region
  task automatic vacate(int slot, int region_id);
    free_op(FREE_RELEASE, slot, region_id, 0);
    model_used[slot] = 1'b0;
    if (REGION_ACL[region_id] && (model_band[slot] != NO_BAND)) begin
      free_op(FREE_BAND_REMOVE, slot, region_id, model_band[slot]);
      model_band[slot] = NO_BAND;
    end
  endtask

  // Offer a command, now or at the next falling edge, until it is taken
  task automatic offer(command_t command, bit now, output int waited);
    if (!now) @(negedge clk);
    cmd.valid = 1'b1;
    cmd.index = command.index;
    cmd.opcode = command.opcode;
    cmd.reason = command.reason;
    cmd.region = REGION_W'(command.region);
    cmd.acl = command.acl;
    cmd.handle_field = command.handle_field;
    cmd.handle = command.handle;
    cmd.rule_priority = command.rule_priority;
    cmd.action = command.action;
    cmd.key = command.key;
    cmd.mask = command.mask;
    cmd.prefix = command.prefix;
    cmd.prefix_len = PREFIX_LEN_W'(command.prefix_len);
    cmd.slot = command.slot;
    waited = 0;
    #1;
    while (!cmd.ready) begin
      @(negedge clk);
      #1;
      waited++;
      if (waited > OUTPUT_TIMEOUT) $fatal(1, "plan: command %0d never taken", command.index);
    end
    @(negedge clk);
    cmd.valid = 1'b0;
  endtask

  // Work out what the plan must say for a command
  function automatic expect_t predict(command_t command);
    expect_t result;
    bit      lo_valid;
    int      lo;
    bit      hi_valid;
    int      hi;
    result.reason = command.reason;
    result.target = NO_SLOT;
    if ((command.opcode != OPC_INSERT) || (command.reason != RSN_OK)) return result;
    if (command.acl && band_broken) begin
      result.reason = RSN_ECC_ERROR;
      return result;
    end else if (command.acl) begin
      band_window(command.region, int'(command.rule_priority), lo_valid, lo, hi_valid, hi);
      result.target = place(
          command.region,
          lo_valid,
          lo,
          hi_valid,
          hi,
          acl_target(
              command.region, int'(command.rule_priority))
      );
    end else if (reply.uncorrectable) begin
      result.reason = RSN_ECC_ERROR;
      return result;
    end else if (reply.duplicate) begin
      result.reason = RSN_DUPLICATE_PREFIX;
      return result;
    end else begin
      result.target = place(
          command.region,
          reply.lo_valid,
          reply.lo,
          reply.hi_valid,
          reply.hi,
          route_target(
              command.region, command.prefix_len)
      );
    end
    if (result.target == NO_SLOT) result.reason = RSN_NO_PLACEMENT;
    return result;
  endfunction

  // Compare the plan with the command and the expected outcome
  function automatic void compare(command_t command, expect_t expected);
    string tag;
    tag = $sformatf("command %0d (%s region %0d)", command.index, command.opcode.name(),
                    command.region);
    check(got.index == command.index, {tag, ": index differs"});
    check(got.opcode == command.opcode, {tag, ": opcode differs"});
    check(got.reason == expected.reason, $sformatf(
          "%s: reason %s, expected %s", tag, got.reason.name(), expected.reason.name()));
    check(got.region == REGION_W'(command.region), {tag, ": region differs"});
    check(got.acl == command.acl, {tag, ": acl flag differs"});
    check(got.handle_field == command.handle_field, {tag, ": handle field differs"});
    check(got.handle == command.handle, {tag, ": handle differs"});
    check(got.rule_priority == command.rule_priority, {tag, ": priority differs"});
    check(got.action == command.action, {tag, ": action differs"});
    check(got.key == command.key, {tag, ": key differs"});
    check(got.mask == command.mask, {tag, ": mask differs"});
    check(got.prefix == command.prefix, {tag, ": prefix differs"});
    check(got.prefix_len == PREFIX_LEN_W'(command.prefix_len), {tag, ": prefix length differs"});
    check(got.slot == command.slot, {tag, ": slot differs"});
    check(got.move_count == '0, {tag, ": moves planned"});
    check(got.first_dst == got.target, {tag, ": first destination differs from the target"});
    if ((expected.reason == RSN_OK) && (expected.target != NO_SLOT)) begin
      check(got.target == TB_SLOT_W'(expected.target), $sformatf(
            "%s: placed at %0d, expected %0d", tag, got.target, expected.target));
    end
  endfunction

  // Run one command through the unit and check its plan
  task automatic run(command_t command, output expect_t expected);
    bit walks;
    if (!command.acl && (command.opcode == OPC_INSERT) && (command.reason == RSN_OK)) begin
      reply = new_reply(command.region);
    end else begin
      reply.chain_count = 0;
    end
    walks = !command.acl && (command.opcode == OPC_INSERT) && (command.reason == RSN_OK);
    run_with_reply(command, walks, expected);
  endtask

  task automatic run_with_reply(command_t command, bit walks, output expect_t expected);
    int count_before;
    int trie_before;
    int free_before;
    int waited;
    current = command;
    expect_walk = walks;
    expected = predict(command);
    count_before = got_count;
    trie_before = trie_requests;
    free_before = free_requests;
    offer(command, 1'b0, waited);
    waited = 0;
    while (got_count == count_before) begin
      @(negedge clk);
      waited++;
      if (waited > OUTPUT_TIMEOUT) $fatal(1, "plan: no plan for command %0d", command.index);
    end
    compare(command, expected);
    check(trie_requests - trie_before == (walks ? 1 : 0), "wrong number of trie walks");
    if ((command.opcode != OPC_INSERT) || (command.reason != RSN_OK)) begin
      check(free_requests == free_before, "free map asked for a passed-through command");
    end else begin
      check(free_requests - free_before <= (command.acl ? 3 : 2), "too many free map requests");
    end
    expect_walk = 1'b0;
    case (got.reason)
      RSN_OK: if (command.opcode == OPC_INSERT) placed_count++;
      RSN_NO_PLACEMENT: no_placement_count++;
      RSN_DUPLICATE_PREFIX: duplicate_count++;
      RSN_ECC_ERROR: ecc_count++;
      default: ;
    endcase
    if ((command.opcode != OPC_INSERT) || (command.reason != RSN_OK)) pass_count++;
  endtask

  // Run an insert and commit it to the free map as the update engine would
  task automatic insert(command_t command, output expect_t expected);
    run(command, expected);
    if ((got.reason == RSN_OK) && (command.opcode == OPC_INSERT)) begin
      check(!model_used[got.target], $sformatf("placed on used slot %0d", got.target));
      occupy(int'(got.target), command.region, int'(command.rule_priority));
    end
  endtask

  // Put the whole unit and the free map into reset for a few cycles
  task automatic reset_begin();
    @(negedge clk);
    rst_n = 1'b0;
    cmd.valid = 1'b0;
    shuf_free.req_valid = 1'b0;
    expect_walk = 1'b0;
    repeat (3) @(negedge clk);
    model_clear();
  endtask

  // Offer a command in the first cycle after reset ends and check it is taken there
  task automatic reset_end_with(command_t command, bit walks, output expect_t expected);
    int count_before;
    int waited;
    if (walks) reply = new_reply(command.region);
    else reply.chain_count = 0;
    current = command;
    expect_walk = walks;
    expected = predict(command);
    count_before = got_count;
    rst_n = 1'b1;
    offer(command, 1'b1, waited);
    check(waited == 0, "command not taken in the first cycle after reset");
    waited = 0;
    while (got_count == count_before) begin
      @(negedge clk);
      waited++;
      if (waited > OUTPUT_TIMEOUT) $fatal(1, "plan: no plan after reset");
    end
    compare(command, expected);
    expect_walk = 1'b0;
  endtask

  // Fill a share of a route region at random
  task automatic scatter(int region_id, int percent);
    for (
        int slot = REGION_BASE[region_id];
        slot < REGION_BASE[region_id] + REGION_SIZE[region_id];
        slot++
    ) begin
      if (!model_used[slot] && (draw(100) < percent)) begin
        occupy(slot, region_id, 0);
      end
    end
  endtask

  // Directed route cases
  task automatic route_directed();
    command_t command;
    expect_t  expected;
    int       base;
    $display("plan: route directed cases");

    // Insert with an open window into an empty region
    for (int len = 0; len <= 32; len += 8) begin
      command = new_command(R_IPV4, OPC_INSERT);
      command.prefix_len = len;
      reply = new_reply(R_IPV4);
      reply.duplicate = 1'b0;
      reply.uncorrectable = 1'b0;
      reply.lo_valid = 1'b0;
      reply.hi_valid = 1'b0;
      run_with_reply(command, 1'b1, expected);
      check(expected.reason == RSN_OK, "open window must place");
      check(got.target == TB_SLOT_W'(route_target(R_IPV4, len)), "open window misses the target");
    end

    // Duplicate prefix and uncorrectable walk
    command = new_command(R_IPV6, OPC_INSERT);
    reply = new_reply(R_IPV6);
    reply.duplicate = 1'b1;
    reply.uncorrectable = 1'b0;
    run_with_reply(command, 1'b1, expected);
    check(got.reason == RSN_DUPLICATE_PREFIX, "duplicate prefix not reported");
    command = new_command(R_IPV6, OPC_INSERT);
    reply = new_reply(R_IPV6);
    reply.duplicate = 1'b0;
    reply.uncorrectable = 1'b1;
    run_with_reply(command, 1'b1, expected);
    check(got.reason == RSN_ECC_ERROR, "uncorrectable walk not reported");

    // Fill the small region, then walk windows of every width over it
    base = REGION_BASE[R_ROUTE_SMALL];
    for (int slot = base; slot < base + REGION_SIZE[R_ROUTE_SMALL]; slot++) begin
      if (slot != base + 5) occupy(slot, R_ROUTE_SMALL, 0);
    end
    for (int lo = base - 1; lo < base + 8; lo++) begin
      for (int hi = lo + 1; hi <= base + 8; hi++) begin
        command = new_command(R_ROUTE_SMALL, OPC_INSERT);
        reply = new_reply(R_ROUTE_SMALL);
        reply.duplicate = 1'b0;
        reply.uncorrectable = 1'b0;
        reply.lo_valid = 1'b1;
        reply.lo = lo;
        reply.hi_valid = 1'b1;
        reply.hi = hi;
        run_with_reply(command, 1'b1, expected);
        check((got.reason == RSN_NO_PLACEMENT) == ((lo >= base + 5) || (hi <= base + 5)), $sformatf(
              "window (%0d, %0d) over one free slot", lo, hi));
      end
    end

    // A region with no slots never places
    command = new_command(R_EMPTY, OPC_INSERT);
    reply = new_reply(R_EMPTY);
    reply.duplicate = 1'b0;
    reply.uncorrectable = 1'b0;
    run_with_reply(command, 1'b1, expected);
    check(got.reason == RSN_NO_PLACEMENT, "empty region placed a rule");
  endtask

  // Directed ACL cases
  task automatic acl_directed();
    command_t                   command;
    expect_t                    expected;
    int                         order    [10] = '{200, 150, 100, 50, 10, 220, 5, 128, 64, 32};
    int                         slot;
    int                         address;
    logic     [BAND_CODE_W-1:0] saved;
    $display("plan: ACL directed cases");

    // Priorities in falling order into an empty region all place
    for (int step_index = 0; step_index < 10; step_index++) begin
      command = new_command(R_ACL, OPC_INSERT);
      command.rule_priority = PRIORITY_W'(order[step_index]);
      insert(command, expected);
      check(expected.reason == RSN_OK, $sformatf(
            "out-of-order priority %0d must place in an emptyish region", order[step_index]));
      if (got.reason == RSN_OK) acl_out_of_order++;
    end

    // Extreme priorities in a region whose size is no power of two
    for (int rule_priority = 0; rule_priority < PRIORITY_COUNT; rule_priority += 255) begin
      command = new_command(R_ACL_ODD, OPC_INSERT);
      command.rule_priority = PRIORITY_W'(rule_priority);
      insert(command, expected);
      check(got.target == TB_SLOT_W'(acl_target(R_ACL_ODD, rule_priority)), $sformatf(
            "priority %0d misses its target in an empty region", rule_priority));
    end

    // Fill the small region until nothing fits
    for (int count = 0; count < 24; count++) begin
      command = new_command(R_ACL_SMALL, OPC_INSERT);
      command.rule_priority = PRIORITY_W'(count * 10);
      insert(command, expected);
    end
    check(region_used(R_ACL_SMALL) == REGION_SIZE[R_ACL_SMALL], "small ACL region not filled");
    command = new_command(R_ACL_SMALL, OPC_INSERT);
    insert(command, expected);
    check(got.reason == RSN_NO_PLACEMENT, "full ACL region placed a rule");

    // Free one slot and place a rule of the same band into it
    slot = REGION_BASE[R_ACL_SMALL] + 7;
    command = new_command(R_ACL_SMALL, OPC_INSERT);
    command.rule_priority = PRIORITY_W'(model_band[slot]);
    vacate(slot, R_ACL_SMALL);
    insert(command, expected);
    check(got.reason == RSN_OK && got.target == TB_SLOT_W'(slot), "freed ACL slot not reused");

    // An uncorrectable neighbour band gives ECC_ERROR and changes nothing
    address = (R_ACL << PRIORITY_W) | 100;
    saved = u_free.u_band.u_ram.mem[address];
    u_free.u_band.u_ram.mem[address] = saved ^ BAND_CODE_W'(3);
    command = new_command(R_ACL, OPC_INSERT);
    command.rule_priority = PRIORITY_W'(110);
    band_broken = 1'b1;
    run(command, expected);
    check(got.reason == RSN_ECC_ERROR, "uncorrectable band word not reported");
    u_free.u_band.u_ram.mem[address] = saved;
    band_broken = 1'b0;
  endtask

  // Reset in the middle of a command, then a command in the first cycle after it
  task automatic reset_cases();
    command_t command;
    expect_t  expected;
    int       count_before;
    int       waited;
    $display("plan: reset cases");

    // Reset during the trie walk
    command = new_command(R_IPV4, OPC_INSERT);
    reply = new_reply(R_IPV4);
    reply.latency = LATENCY_MAX;
    reply.uncorrectable = 1'b0;
    current = command;
    expect_walk = 1'b1;
    count_before = got_count;
    offer(command, 1'b0, waited);
    while (!trie_busy) @(negedge clk);
    reset_begin();
    command = new_command(R_IPV4, OPC_INSERT);
    reset_end_with(command, 1'b1, expected);
    check(got_count == count_before + 1, "aborted command produced a plan");

    // Reset while the plan waits at the output, then an ACL command after it
    scatter(R_IPV6, 30);
    command = new_command(R_IPV6, OPC_READ);
    current = command;
    reply.chain_count = 0;
    count_before = got_count;
    sink_hold = 1'b1;
    offer(command, 1'b0, waited);
    repeat (5) @(negedge clk);
    check(plan.valid, "plan not offered while held");
    reset_begin();
    sink_hold = 1'b0;
    command   = new_command(R_ACL, OPC_INSERT);
    reset_end_with(command, 1'b0, expected);
    check(got_count == count_before + 1, "held plan survived reset");
    check(got.reason == RSN_OK, "ACL insert after reset not placed");
    occupy(int'(got.target), R_ACL, int'(command.rule_priority));

    // Reset while a free map search is outstanding
    scatter(R_IPV4, 50);
    command = new_command(R_IPV4, OPC_INSERT);
    reply = new_reply(R_IPV4);
    reply.uncorrectable = 1'b0;
    reply.duplicate = 1'b0;
    reply.lo_valid = 1'b0;
    reply.hi_valid = 1'b0;
    current = command;
    expect_walk = 1'b1;
    count_before = got_count;
    begin
      int free_before;
      free_before = free_requests;
      offer(command, 1'b0, waited);
      waited = 0;
      while ((free_requests == free_before) && (got_count == count_before) && (waited < 200)) begin
        @(negedge clk);
        waited++;
      end
    end
    reset_begin();
    command = new_command(R_IPV4, OPC_FENCE);
    reset_end_with(command, 1'b0, expected);
    check(got_count == count_before + 1, "command aborted in a search produced a plan");

    // Reset during a band window, then a route insert at once
    while (!init.free_done) @(negedge clk);
    command = new_command(R_ACL, OPC_INSERT);
    current = command;
    reply.chain_count = 0;
    count_before = got_count;
    offer(command, 1'b0, waited);
    repeat (3) @(negedge clk);
    reset_begin();
    command = new_command(R_ROUTE_ODD, OPC_INSERT);
    reset_end_with(command, 1'b1, expected);
    check(got_count == count_before + 1, "command aborted in a band lookup produced a plan");
    while (!init.free_done) @(negedge clk);
  endtask

  // Pick a used ACL slot of a region, if any
  function automatic int pick_used(int region_id);
    int start;
    int size;
    size  = REGION_SIZE[region_id];
    start = draw(size);
    for (int offset = 0; offset < size; offset++) begin
      if (model_used[REGION_BASE[region_id]+((start+offset)%size)]) begin
        return REGION_BASE[region_id] + ((start + offset) % size);
      end
    end
    return NO_SLOT;
  endfunction

  // Random mix of every command kind
  task automatic random_mix();
    command_t command;
    expect_t expected;
    int region_id;
    int choice;
    int slot;
    atc_opcode_e opcodes[5] = '{
        OPC_DELETE,
        OPC_MODIFY_ACTION,
        OPC_READ,
        OPC_FLUSH_REGION,
        OPC_FENCE
    };
    atc_reason_e reasons[6] = '{
        RSN_DUPLICATE_HANDLE,
        RSN_REGION_FULL,
        RSN_TRIE_FULL,
        RSN_PREFIX_TOO_LONG,
        RSN_HANDLE_REGION,
        RSN_TABLE_INVALID
    };
    $display("plan: random mix of %0d commands", RANDOM_COMMANDS);
    for (int count = 0; count < RANDOM_COMMANDS; count++) begin
      region_id = draw(REGION_COUNT);
      choice = draw(20);
      if (choice < 3) begin
        command = new_command(region_id, opcodes[draw(5)]);
        if (draw(3) == 0) command.reason = reasons[draw(6)];
        run(command, expected);
      end else if (choice < 5) begin
        command = new_command(region_id, OPC_INSERT);
        command.reason = reasons[draw(6)];
        run(command, expected);
      end else if (choice < 7) begin
        slot = pick_used(region_id);
        if (slot != NO_SLOT) vacate(slot, region_id);
      end else begin
        command = new_command(region_id, OPC_INSERT);
        insert(command, expected);
      end
      if ((count % 200) == 199) begin
        $display("plan: %0d commands, %0d placed, %0d without placement, %0d checks", count + 1,
                 placed_count, no_placement_count, checks);
      end
    end
  endtask

  // Main sequence
  initial begin
    command_t command;
    expect_t  expected;
    main_random = MAIN_SEED;
    sink_random = SINK_SEED;
    trie_random = TRIE_SEED;
    cycle = 0;
    checks = 0;
    errors = 0;
    next_index = 1;
    got_count = 0;
    trie_requests = 0;
    free_requests = 0;
    trie_busy = 1'b0;
    expect_walk = 1'b0;
    sink_hold = 1'b0;
    reply.chain_count = 0;
    rst_n = 1'b0;
    cmd.valid = 1'b0;
    shuf_free.req_valid = 1'b0;
    shuf_free.req_op = FREE_FIND;
    plan.ready = 1'b0;
    plan.move_index = '0;
    trie.req_ready = 1'b0;
    trie.chain_valid = 1'b0;
    trie.rsp_valid = 1'b0;
    trie.rsp_duplicate = 1'b0;
    trie.rsp_uncorrectable = 1'b0;
    trie.rsp_lo_valid = 1'b0;
    trie.rsp_lo = '0;
    trie.rsp_hi_valid = 1'b0;
    trie.rsp_hi = '0;
    trie.rsp_node = '0;
    trie.rsp_full = 1'b0;
    band_broken = 1'b0;
    model_clear();
    $display("plan: reset");
    repeat (4) @(negedge clk);

    // A route insert in the first cycle after the first reset
    command = new_command(R_IPV4, OPC_INSERT);
    reset_end_with(command, 1'b1, expected);

    // Pass-through of every other opcode and of rejected inserts
    $display("plan: pass-through");
    for (int opcode = int'(OPC_NONE); opcode <= int'(OPC_FENCE); opcode++) begin
      if (opcode != int'(OPC_INSERT)) begin
        command = new_command(draw(REGION_COUNT), atc_opcode_e'(opcode));
        run(command, expected);
        command = new_command(draw(REGION_COUNT), atc_opcode_e'(opcode));
        command.reason = RSN_UNKNOWN_HANDLE;
        run(command, expected);
      end
    end
    command = new_command(R_ACL, OPC_INSERT);
    command.reason = RSN_DUPLICATE_HANDLE;
    run(command, expected);
    command = new_command(R_IPV4, OPC_INSERT);
    command.reason = RSN_MASK_NONCONTIG;
    run(command, expected);

    route_directed();
    $display("plan: waiting for the band table sweep");
    while (!init.free_done) @(negedge clk);
    acl_directed();
    reset_cases();

    // Random traffic over a partly filled map
    scatter(R_IPV4, 40);
    scatter(R_IPV6, 20);
    scatter(R_ROUTE_ODD, 60);
    random_mix();

    repeat (10) @(negedge clk);
    $display(
        "plan: %0d placed (%0d out-of-order ACL), %0d no placement, %0d duplicate, %0d ECC, %0d passed through",
        placed_count, acl_out_of_order, no_placement_count, duplicate_count, ecc_count, pass_count);
    check(placed_count > 0 && no_placement_count > 0 && duplicate_count > 0 && ecc_count > 0,
          "some outcome never seen");
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d of %0d checks failed", errors, checks);
    end
  end

endmodule
