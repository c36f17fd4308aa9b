// Lookup pipeline unit testbench

module tb_atc_lkp;
  import atc_pkg::*;

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int PHASE_COUNT = 3;
  localparam int STATUS_COUNT = 7;

  // Results of the reference model
  localparam int RESULT_NARROW = 0;
  localparam int RESULT_WIDE = 1;
  localparam int RESULT_FRAMING = 2;

  // Request shapes of the stimulus
  localparam int SHAPE_NARROW = 0;
  localparam int SHAPE_PAIR = 1;
  localparam int SHAPE_LONE_FIRST = 2;
  localparam int SHAPE_LONE_SECOND = 3;
  localparam int SHAPE_TAG_MISMATCH = 4;
  localparam int SHAPE_TABLE_MISMATCH = 5;
  localparam int SHAPE_NARROW_PAIR = 6;
  localparam int SHAPE_COUNT = 7;

  // Device response kinds forced by the directed cases
  localparam int FORCE_NONE = 0;
  localparam int FORCE_CLEAN = 1;
  localparam int FORCE_MISSING = 2;
  localparam int FORCE_PARITY = 3;

  // Where a device hit lands against the searched region
  localparam int PLACE_RULE = 0;
  localparam int PLACE_BELOW = 1;
  localparam int PLACE_ABOVE = 2;
  localparam int PLACE_KEPT = 3;

  // Cases the reference model saw
  typedef enum int {
    CASE_NARROW,
    CASE_GOOD_PAIR,
    CASE_WIDE_HIT,
    CASE_TWO_FIRST,
    CASE_LONE_SECOND,
    CASE_TAG_MISMATCH,
    CASE_TABLE_MISMATCH,
    CASE_NOT_WIDE_PAIR,
    CASE_DISABLED_PAIR,
    CASE_BACK_TO_BACK,
    CASE_READY_LOW_BETWEEN,
    CASE_GAP_BETWEEN,
    CASE_FIRST_PARITY,
    CASE_SECOND_PARITY,
    CASE_LOAD_MISSING,
    CASE_LOAD_PARITY,
    CASE_WIDE_MISSING,
    CASE_WIDE_PARITY,
    CASE_OVERRIDE_CHANGED,
    CASE_ENABLE_CHANGED,
    CASE_RESET_HELD,
    CASE_MAPPED_NARROW,
    CASE_MAP_MOVED_NARROW,
    CASE_MAPPED_NO_TABLE,
    CASE_PAIR_MAP_MOVED,
    CASE_PAIR_MAP_MOVED_READY_LOW,
    CASE_PAIR_MAP_MOVED_GAP,
    CASE_PAIR_MAP_NARROWED,
    CASE_PAIR_MAP_WIDENED,
    CASE_HELD_END_MAP_MOVED,
    CASE_HIT_BELOW,
    CASE_HIT_ABOVE,
    CASE_HIT_KEPT,
    CASE_WIDE_HIT_BELOW,
    CASE_WIDE_HIT_ABOVE,
    CASE_WIDE_HIT_KEPT,
    CASE_WIDE_TAIL_KEPT,
    CASE_HIT_RANGE_EDGE,
    CASE_KEPT_UNCORRECTABLE,
    CASE_NO_RULE_FLUSH,
    CASE_NO_RULE_FAIL_CLOSED,
    CASE_NO_RULE_DEVICE_ERROR,
    CASE_NO_RULE_KEY_PARITY,
    CASE_COUNT
  } case_e;

  typedef struct {
    bit                   more;
    logic [KEY_WIDTH-1:0] key;
    logic [TABLE_W-1:0]   table_id;
    logic                 parity;
    logic [TAG_W-1:0]     tag;
    int                   gap;
    bit                   new_map_valid;
    atc_table_map_t       new_map;
  } beat_t;

  // Lookup op on the bus and the response the arbiter side gave it
  typedef struct {
    int                  accept_cycle;
    atc_tcam_op_e        op;
    bit                  rsp_driven;
    bit                  rsp_hit;
    bit                  rsp_missing;
    bit                  rsp_parity_error;
    logic [SLOT_W-1:0]   rsp_index;
    bit                  uncorrectable;
    logic [REGION_W-1:0] region;
    bit                  kept;
    bit                  tail_kept;
  } bus_op_t;

  typedef struct {
    int                  accept_cycle;
    int                  kind;
    logic [TAG_W-1:0]    tag;
    logic [REGION_W-1:0] region;
    bit                  parity_error;
    bit                  no_table;
    bit                  fail_closed;
    bit                  flush;
    int                  op_id;
    int                  load_id;
  } result_t;

  typedef struct {
    atc_fault_code_e     code;
    logic [TAG_W-1:0]    tag;
    logic [REGION_W-1:0] region;
    logic                region_valid;
    logic [11:0]         slot;
    logic [1:0]          device_flags;
  } record_t;

  logic                 clk;
  logic                 rst_n;
  logic                 lookup_valid;
  logic                 lookup_ready;
  logic                 lookup_more;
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
  atc_held_if held_map ();
  atc_region_if region ();
  atc_override_if override ();
  atc_init_if init ();
  atc_fault_if fault ();

  atc_lkp dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lookup_valid (lookup_valid),
      .lookup_ready (lookup_ready),
      .lookup_more  (lookup_more),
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
      .held         (held_map),
      .region       (region),
      .override     (override),
      .init         (init),
      .fault        (fault)
  );

  int                         cycle;
  int                         checks;
  int                         failures;
  int                         latency;
  int                         phase_latency         [ PHASE_COUNT] = '{2, 7, 12};
  int                         slot_counter;
  int                         next_tag;

  // Traffic mix, percentages
  int                         request_percent;
  int                         bad_parity_percent;
  int                         override_percent;
  int                         missing_percent;
  int                         device_parity_percent;
  int                         hit_percent;
  int                         ecc_percent;
  int                         ready_percent;
  int                         gap_percent;
  int                         enable_flip_percent;
  int                         map_change_percent;
  int                         shape_weight          [ SHAPE_COUNT];

  // Directed overrides of the environment
  logic    [REGION_COUNT-1:0] force_fail_closed;
  logic    [REGION_COUNT-1:0] force_flush;
  int                         force_load;
  int                         force_wide;
  int                         force_search;
  int                         force_index;
  bit                         force_uncorrectable;
  int                         outside_percent;

  // Stimulus and reference model
  beat_t                      beats                 [           $];
  bus_op_t                    bus_ops               [int];
  int                         op_order              [           $];
  int                         next_op_id;
  result_t                    in_flight             [           $];
  record_t                    record_expect         [           $];
  bit                         held;
  beat_t                      held_beat;
  bit                         held_parity_error;
  int                         held_load_id;
  int                         held_cycle;
  bit                         held_fail_closed;
  bit                         held_flush;
  bit                         held_enable;
  logic    [    REGION_W-1:0] held_region;
  bit                         held_wide;
  logic    [    REGION_W-1:0] last_narrow_region    [REGION_COUNT];
  int                         ready_low_cycle;
  bit                         wide_issued_q;

  int                         records_expected;
  int                         records_received;
  int                         records_dropped;
  int                         status_count          [STATUS_COUNT];
  int                         case_count            [  CASE_COUNT];
  int                         results;

  // Action bank model
  bit                         bank_read_q;
  logic    [      SLOT_W-1:0] bank_slot_q;
  bit                         bank_uncorrectable_q;

  // Free map model: slots counted as used after a failed INVALIDATE
  bit                         kept_slot             [  SLOT_COUNT];
  bit                         held_read_q;
  logic    [      SLOT_W-1:0] held_slot_q;

  // A region's base moved in one chosen cycle
  int                         last_accept_cycle;
  int                         range_move_cycle;
  logic    [    REGION_W-1:0] range_move_region;
  logic    [            11:0] range_move_base;

  function automatic logic [ACTION_W-1:0] bank_action(logic [SLOT_W-1:0] slot);
    return {8'hA5, 12'(slot), 12'(~slot)};
  endfunction

  function automatic bit in_range(logic [SLOT_W-1:0] slot, atc_region_cfg_t cfg);
    return (int'(slot) >= int'(cfg.base)) && (int'(slot) < int'(cfg.base) + int'(cfg.size));
  endfunction

  function automatic int hit_place(logic [SLOT_W-1:0] slot, bit kept, atc_region_cfg_t cfg);
    if (int'(slot) < int'(cfg.base)) begin
      return PLACE_BELOW;
    end else if (int'(slot) >= int'(cfg.base) + int'(cfg.size)) begin
      return PLACE_ABOVE;
    end
    return kept ? PLACE_KEPT : PLACE_RULE;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [KEY_WIDTH-1:0] random_key();
    logic [159:0] bits;
    bits = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    return bits[KEY_WIDTH-1:0];
  endfunction

  function automatic bit table_is_wide(logic [TABLE_W-1:0] table_id);
    atc_region_cfg_t cfg;
    cfg = region.cfg[region.table_map[table_id]];
    return cfg.enable && cfg.acl && cfg.wide;
  endfunction

  // Table that the current map sends to a region
  function automatic logic [TABLE_W-1:0] table_of(logic [REGION_W-1:0] region_id);
    for (int t = 0; t < REGION_COUNT; t++) begin
      if (region.table_map[t] == region_id) begin
        return TABLE_W'(t);
      end
    end
    return TABLE_W'(region_id);
  endfunction

  // Shuffle the eight regions into a new permutation
  function automatic atc_table_map_t random_map();
    atc_table_map_t map;
    map = TABLE_MAP_IDENTITY;
    for (int t = REGION_COUNT - 1; t > 0; t--) begin
      int                  other;
      logic [REGION_W-1:0] entry;
      other = $urandom_range(t);
      entry = map[t];
      map[t] = map[other];
      map[other] = entry;
    end
    return map;
  endfunction

  // Current map with two entries exchanged
  function automatic atc_table_map_t exchanged_map(logic [TABLE_W-1:0] first,
                                                   logic [TABLE_W-1:0] second);
    atc_table_map_t map;
    map = region.table_map;
    map[first] = region.table_map[second];
    map[second] = region.table_map[first];
    return map;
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

  // Region setup for a phase: region 5 disabled, region 6 ACL_WIDE, region 7 narrow ACL, the
  // rest random
  task automatic configure_regions();
    atc_region_cfg_t [REGION_COUNT-1:0] cfg;
    cfg = '0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      cfg[r].enable = (r != 5) && chance(85);
      cfg[r].acl = 1'($urandom());
      cfg[r].wide = cfg[r].acl && chance(50);
      cfg[r].key_width = 9'd32;
      cfg[r].base = 12'(r * SLOT_COUNT / REGION_COUNT + 2 * $urandom_range(63));
      cfg[r].size = 13'(2 * $urandom_range(8, 96));
      cfg[r].default_action = $urandom();
      cfg[r].fail_action = $urandom();
    end
    cfg[5].acl = 1'b1;
    cfg[5].wide = 1'b1;
    cfg[6].enable = 1'b1;
    cfg[6].acl = 1'b1;
    cfg[6].wide = 1'b1;
    cfg[7].enable = 1'b1;
    cfg[7].acl = 1'b1;
    cfg[7].wide = 1'b0;

    // Give the narrow region 7 an odd base and size, to test both ends off the pair grid
    cfg[7].base = cfg[7].base + 12'd1;
    cfg[7].size = cfg[7].size + 13'd1;
    region.cfg = cfg;
    region.global_fail_action = $urandom();

    // Keep two slots inside every range and eight stray slots anywhere
    foreach (kept_slot[i]) kept_slot[i] = 1'b0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      repeat (2) kept_slot[int'(cfg[r].base)+$urandom_range(int'(cfg[r].size)-1)] = 1'b1;
    end
    repeat (8) kept_slot[$urandom_range(SLOT_COUNT-1)] = 1'b1;
  endtask

  // Stimulus: queue the beats of one request
  function automatic beat_t make_beat(bit more, logic [TABLE_W-1:0] table_id, logic [TAG_W-1:0] tag,
                                      bit bad_parity, int gap);
    beat_t beat;
    beat.more = more;
    beat.key = random_key();
    beat.table_id = table_id;
    beat.tag = tag;
    beat.parity = ^{beat.key, table_id} ^ bad_parity;
    beat.gap = gap;
    beat.new_map_valid = 1'b0;
    beat.new_map = TABLE_MAP_IDENTITY;
    return beat;
  endfunction

  function automatic logic [TABLE_W-1:0] pick_wide_table();
    logic [TABLE_W-1:0] candidates[$];
    for (int t = 0; t < REGION_COUNT; t++) begin
      int r;
      r = region.table_map[t];
      if (region.cfg[r].acl && region.cfg[r].wide && (r != 5 || chance(10))) begin
        candidates.push_back(TABLE_W'(t));
      end
    end
    return (candidates.size() == 0) ? table_of(6) : candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic logic [TABLE_W-1:0] pick_narrow_table();
    logic [TABLE_W-1:0] candidates[$];
    for (int r = 0; r < REGION_COUNT; r++) begin
      if (!table_is_wide(TABLE_W'(r))) begin
        candidates.push_back(TABLE_W'(r));
      end
    end
    return (candidates.size() == 0) ? table_of(7) : candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int random_gap();
    return chance(gap_percent) ? 1 + $urandom_range(4) : 0;
  endfunction

  task automatic queue_request(int shape, logic [TABLE_W-1:0] table_id, logic [TAG_W-1:0] tag);
    logic [TABLE_W-1:0] other_table;
    other_table = table_id ^ TABLE_W'(1 + $urandom_range(REGION_COUNT - 2));
    case (shape)
      SHAPE_NARROW, SHAPE_LONE_SECOND: begin
        beats.push_back(make_beat(1'b0, table_id, tag, chance(bad_parity_percent), random_gap()));
      end
      SHAPE_LONE_FIRST: begin
        beats.push_back(make_beat(1'b1, table_id, tag, chance(bad_parity_percent), random_gap()));
      end
      SHAPE_TAG_MISMATCH: begin
        beats.push_back(make_beat(1'b1, table_id, tag, chance(bad_parity_percent), random_gap()));
        beats.push_back(make_beat(
                        1'b0,
                        table_id,
                        tag ^ TAG_W'(1 << $urandom_range(
                            TAG_W - 1
                        )),
                        chance(
                            bad_parity_percent
                        ),
                        random_gap()
                        ));
      end
      SHAPE_TABLE_MISMATCH: begin
        beats.push_back(make_beat(1'b1, table_id, tag, chance(bad_parity_percent), random_gap()));
        beats.push_back(make_beat(1'b0, other_table, tag, chance(bad_parity_percent), random_gap()
                        ));
      end
      default: begin
        beats.push_back(make_beat(1'b1, table_id, tag, chance(bad_parity_percent), random_gap()));
        beats.push_back(make_beat(1'b0, table_id, tag, chance(bad_parity_percent), random_gap()));
      end
    endcase
  endtask

  task automatic generate_request();
    int total;
    int roll;
    int shape;
    logic [TAG_W-1:0] tag;
    total = 0;
    foreach (shape_weight[i]) total += shape_weight[i];
    if (total == 0) begin
      return;
    end
    roll  = $urandom_range(total - 1);
    shape = 0;
    while (roll >= shape_weight[shape]) begin
      roll -= shape_weight[shape];
      shape++;
    end
    tag = TAG_W'(next_tag);
    next_tag++;
    case (shape)
      SHAPE_NARROW: queue_request(shape, TABLE_W'($urandom()), tag);
      SHAPE_NARROW_PAIR: queue_request(shape, pick_narrow_table(), tag);
      default: queue_request(shape, chance(85) ? pick_wide_table() : TABLE_W'($urandom()), tag);
    endcase
  endtask

  // Reference result selection
  task automatic expected_result(
      input result_t lookup, output bit hit, output logic [SLOT_W-1:0] slot,
      output logic [ACTION_W-1:0] action_value, output atc_status_e status, output bit missing,
      output bit device_parity);
    atc_region_cfg_t cfg;
    bus_op_t         op;
    bit              rsp_hit;
    cfg = region.cfg[lookup.region];
    hit = 1'b0;
    slot = '0;
    missing = 1'b0;
    device_parity = 1'b0;
    rsp_hit = 1'b0;
    if (lookup.op_id >= 0) begin
      op = bus_ops[lookup.op_id];
      missing = op.rsp_missing;
      device_parity = op.rsp_parity_error;
      rsp_hit = op.rsp_hit;
    end
    if (lookup.load_id >= 0) begin
      missing = missing || bus_ops[lookup.load_id].rsp_missing;
      device_parity = device_parity || bus_ops[lookup.load_id].rsp_parity_error;
    end
    if (lookup.kind == RESULT_FRAMING) begin
      action_value = lookup.no_table ? region.global_fail_action : cfg.fail_action;
      status = ST_FRAMING;
    end else if (lookup.no_table) begin
      action_value = region.global_fail_action;
      status = ST_NO_TABLE;
    end else if (lookup.parity_error) begin
      action_value = cfg.fail_action;
      status = ST_KEY_PARITY;
    end else if (lookup.fail_closed) begin
      action_value = cfg.fail_action;
      status = ST_FAIL_CLOSED;
    end else if (missing || device_parity) begin
      action_value = cfg.fail_action;
      status = ST_DEVICE_ERROR;
    end else if (lookup.flush) begin
      action_value = cfg.default_action;
      status = ST_OK;
    end else if (rsp_hit && (!in_range(op.rsp_index, cfg) || op.kept)) begin
      action_value = cfg.fail_action;
      status = ST_FAIL_CLOSED;
    end else if (rsp_hit && op.uncorrectable) begin
      action_value = cfg.fail_action;
      status = ST_ECC;
    end else if (rsp_hit) begin
      hit = 1'b1;
      slot = op.rsp_index;
      action_value = bank_action(op.rsp_index);
      status = ST_OK;
    end else begin
      action_value = cfg.default_action;
      status = ST_OK;
    end
  endtask

  // Count the hits that hold no rule of the region, by the row that decided them
  task automatic count_place_cases(result_t lookup, atc_status_e status, bit hit, bit missing,
                                   bit device_parity);
    bus_op_t         op;
    atc_region_cfg_t cfg;
    int              place;
    bit              wide;
    if ((lookup.kind == RESULT_FRAMING) || (lookup.op_id < 0)) begin
      return;
    end
    op = bus_ops[lookup.op_id];
    if (!op.rsp_hit || lookup.no_table) begin
      return;
    end
    cfg   = region.cfg[lookup.region];
    place = hit_place(op.rsp_index, op.kept, cfg);
    wide  = (lookup.kind == RESULT_WIDE);
    if (hit) begin
      if ((int'(op.rsp_index) == int'(cfg.base)) ||
          (int'(op.rsp_index) == int'(cfg.base) + int'(cfg.size) - (wide ? 2 : 1))) begin
        case_count[CASE_HIT_RANGE_EDGE]++;
      end
      case_count[CASE_WIDE_TAIL_KEPT] += wide && op.tail_kept;
    end else if (place == PLACE_RULE) begin
      return;
    end else if (status == ST_KEY_PARITY) begin
      case_count[CASE_NO_RULE_KEY_PARITY]++;
    end else if (lookup.fail_closed) begin
      case_count[CASE_NO_RULE_FAIL_CLOSED]++;
    end else if (missing || device_parity) begin
      case_count[CASE_NO_RULE_DEVICE_ERROR]++;
    end else if (lookup.flush) begin
      case_count[CASE_NO_RULE_FLUSH]++;
    end else begin
      case (place)
        PLACE_BELOW: case_count[wide?CASE_WIDE_HIT_BELOW : CASE_HIT_BELOW]++;
        PLACE_ABOVE: case_count[wide?CASE_WIDE_HIT_ABOVE : CASE_HIT_ABOVE]++;
        default: begin
          case_count[wide?CASE_WIDE_HIT_KEPT : CASE_HIT_KEPT]++;
          case_count[CASE_KEPT_UNCORRECTABLE] += op.uncorrectable;
        end
      endcase
    end
  endtask

  // Does the result of this lookup read the action bank at its response
  function automatic bit uses_action(result_t lookup);
    bus_op_t op;
    bit      load_error;
    op = bus_ops[lookup.op_id];
    load_error = (lookup.load_id >= 0) &&
        (bus_ops[lookup.load_id].rsp_missing || bus_ops[lookup.load_id].rsp_parity_error);
    return op.rsp_hit && !op.rsp_missing && !op.rsp_parity_error && !load_error &&
        !lookup.no_table && !lookup.parity_error && !lookup.fail_closed && !lookup.flush &&
        in_range(
        op.rsp_index, region.cfg[lookup.region]
    );
  endfunction

  // Reference pairing of an accepted beat
  task automatic accept_beat();
    atc_region_cfg_t                cfg;
    logic            [REGION_W-1:0] beat_region;
    bit                             parity_error;
    bit                             wide_table;
    bit                             expect_valid;
    atc_tcam_op_e                   expect_op;
    logic            [  WORD_W-1:0] expect_word;
    bit                             make_result;
    result_t                        lookup;
    bus_op_t                        op;

    beat_region = region.table_map[lookup_table];
    cfg = region.cfg[beat_region];
    parity_error = ^{lookup_key, lookup_table, lookup_parity};
    wide_table = cfg.enable && cfg.acl && cfg.wide;
    expect_valid = 1'b1;
    expect_op = TCAM_SEARCH;
    expect_word = {WORD_HEAD, beat_region, lookup_key};
    make_result = 1'b1;

    lookup.accept_cycle = cycle;
    lookup.kind = RESULT_NARROW;
    lookup.tag = lookup_tag;
    lookup.region = beat_region;
    lookup.parity_error = parity_error;
    lookup.no_table = !cfg.enable;
    lookup.fail_closed = region.fail_closed[beat_region] || override.repair[beat_region];
    lookup.flush = override.flush[beat_region];
    lookup.op_id = -1;
    lookup.load_id = -1;

    if (lookup_more) begin
      // First half: LOAD_KEY, and a held beat ends alone
      expect_op   = TCAM_LOAD_KEY;
      make_result = held;
      if (held) begin
        lookup.kind = RESULT_FRAMING;
        lookup.tag = held_beat.tag;
        lookup.region = region.table_map[held_beat.table_id];
        lookup.no_table = !region.cfg[lookup.region].enable;
        case_count[CASE_TWO_FIRST]++;
        if (lookup.region != held_region) begin
          case_count[CASE_HELD_END_MAP_MOVED]++;
        end
      end
      held = 1'b1;
      held_beat.tag = lookup_tag;
      held_beat.table_id = lookup_table;
      held_parity_error = parity_error;
      held_load_id = next_op_id;
      held_cycle = cycle;
      held_fail_closed = lookup.fail_closed;
      held_flush = override.flush[beat_region];
      held_enable = cfg.enable;
      held_region = beat_region;
      held_wide = wide_table;
    end else if (held) begin
      // Second half completes the pair
      held = 1'b0;
      if ((lookup_table == held_beat.table_id) && (lookup_tag == held_beat.tag) && wide_table) begin
        expect_op = TCAM_SEARCH_WIDE;
        expect_word = {WORD_TAIL, beat_region, lookup_key};
        lookup.kind = RESULT_WIDE;
        lookup.parity_error = parity_error || held_parity_error;
        lookup.load_id = held_load_id;
        case_count[CASE_GOOD_PAIR]++;
        case_count[CASE_FIRST_PARITY] += held_parity_error;
        case_count[CASE_SECOND_PARITY] += parity_error;
        if (cycle == held_cycle + 1) begin
          case_count[CASE_BACK_TO_BACK]++;
        end else if (ready_low_cycle > held_cycle) begin
          case_count[CASE_READY_LOW_BETWEEN]++;
        end else begin
          case_count[CASE_GAP_BETWEEN]++;
        end
        if ((lookup.fail_closed != held_fail_closed) || (lookup.flush != held_flush)) begin
          case_count[CASE_OVERRIDE_CHANGED]++;
        end
        if (!held_enable) begin
          case_count[CASE_ENABLE_CHANGED]++;
        end
        if (beat_region != held_region) begin
          case_count[CASE_PAIR_MAP_MOVED]++;
          if (!held_wide) begin
            case_count[CASE_PAIR_MAP_WIDENED]++;
          end
          if (cycle != held_cycle + 1) begin
            if (ready_low_cycle > held_cycle) begin
              case_count[CASE_PAIR_MAP_MOVED_READY_LOW]++;
            end else begin
              case_count[CASE_PAIR_MAP_MOVED_GAP]++;
            end
          end
        end
      end else begin
        expect_valid = 1'b0;
        lookup.kind  = RESULT_FRAMING;
        if (lookup_tag != held_beat.tag) begin
          case_count[CASE_TAG_MISMATCH]++;
        end else if (lookup_table != held_beat.table_id) begin
          case_count[CASE_TABLE_MISMATCH]++;
        end else if (!cfg.enable) begin
          case_count[CASE_DISABLED_PAIR]++;
          if (held_enable) begin
            case_count[CASE_ENABLE_CHANGED]++;
          end
        end else begin
          case_count[CASE_NOT_WIDE_PAIR]++;
        end
        if ((lookup_tag == held_beat.tag) && (lookup_table == held_beat.table_id) && held_wide &&
            (beat_region != held_region)) begin
          case_count[CASE_PAIR_MAP_NARROWED]++;
        end
      end
    end else if (wide_table) begin
      // Lone second half of a wide table
      expect_valid = 1'b0;
      lookup.kind  = RESULT_FRAMING;
      case_count[CASE_LONE_SECOND]++;
    end else begin
      case_count[CASE_NARROW]++;
      if (beat_region != REGION_W'(lookup_table)) begin
        case_count[CASE_MAPPED_NARROW]++;
        if (!cfg.enable) begin
          case_count[CASE_MAPPED_NO_TABLE]++;
        end
      end
      if (beat_region != last_narrow_region[lookup_table]) begin
        case_count[CASE_MAP_MOVED_NARROW]++;
      end
      last_narrow_region[lookup_table] = beat_region;
    end

    check(search.req_valid == expect_valid, $sformatf(
          "search request %0b, expected %0b", search.req_valid, expect_valid));
    if (expect_valid && search.req_valid) begin
      check(search.req_op == expect_op, $sformatf(
            "search op %0d, expected %0d", search.req_op, expect_op));
      check(search.req_word == expect_word, "search word wrong");
    end
    if (expect_valid) begin
      op.accept_cycle = cycle;
      op.op = expect_op;
      op.rsp_driven = 1'b0;
      op.rsp_hit = 1'b0;
      op.rsp_missing = 1'b0;
      op.rsp_parity_error = 1'b0;
      op.rsp_index = '0;
      op.uncorrectable = 1'b0;
      op.region = beat_region;
      op.kept = 1'b0;
      op.tail_kept = 1'b0;
      bus_ops[next_op_id] = op;
      op_order.push_back(next_op_id);
      if (expect_op != TCAM_LOAD_KEY) begin
        lookup.op_id = next_op_id;
      end
      next_op_id++;
    end
    wide_issued_q = expect_valid && (expect_op == TCAM_SEARCH_WIDE);
    if (make_result) begin
      in_flight.push_back(lookup);
    end
  endtask

  // Forget what a reset cancels
  task automatic forget_in_flight();
    if (held) begin
      case_count[CASE_RESET_HELD]++;
    end
    held = 1'b0;
    in_flight.delete();
    op_order.delete();
    bus_ops.delete();
    record_expect.delete();
    records_expected = 0;
    records_received = 0;
    records_dropped = 0;
    bank_read_q = 1'b0;
    held_read_q = 1'b0;
    slot_counter = 0;
    wide_issued_q = 1'b0;
  endtask

  // Sample before each clock edge
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    if (!rst_n) begin
      check(lookup_ready !== 1'b1, "lookup_ready during reset");
      forget_in_flight();
    end else begin
      bit wide_issued_before;

      // Ready rule
      check(lookup_ready == (init.all_done && search.slot_open), "lookup_ready rule broken");
      if (!lookup_ready) begin
        ready_low_cycle = cycle;
      end

      // Pairing and bus op of an accepted beat
      wide_issued_before = wide_issued_q;
      wide_issued_q = 1'b0;
      if (lookup_valid && lookup_ready) begin
        accept_beat();
        last_accept_cycle = cycle;
        void'(beats.pop_front());
      end else begin
        check(search.req_valid == 1'b0, "search request without a beat");
      end

      // SEARCH_WIDE counted in the cycle it is on the bus
      check(fault.event_strobe[EV_WIDE_SEARCHES] == wide_issued_before, $sformatf(
            "EV_WIDE_SEARCHES %0b, expected %0b",
            fault.event_strobe[EV_WIDE_SEARCHES],
            wide_issued_before
            ));

      // Action read at the response cycle, only for a hit whose result takes its action
      bank_read_q = 1'b0;
      if (op_order.size() != 0 && bus_ops[op_order[0]].accept_cycle + latency + 2 == cycle) begin
        int      op_id;
        bus_op_t op;
        bit      wanted;
        op_id  = op_order.pop_front();
        op     = bus_ops[op_id];
        wanted = 1'b0;
        check(op.rsp_driven, "response not driven");
        foreach (in_flight[i]) begin
          if (in_flight[i].op_id == op_id) begin
            wanted = uses_action(in_flight[i]);
          end
        end
        check(action.rd_valid == wanted, $sformatf(
              "action read %0b for op %0d hit %0b, result using it %0b",
              action.rd_valid,
              op.op,
              op.rsp_hit,
              wanted
              ));
        if (action.rd_valid) begin
          check(action.rd_slot == op.rsp_index, "action read at the wrong slot");
          op.uncorrectable = force_uncorrectable || chance(ecc_percent);
          bus_ops[op_id] = op;
          bank_read_q = 1'b1;
          bank_slot_q = action.rd_slot;
          bank_uncorrectable_q = op.uncorrectable;
        end
      end else begin
        check(action.rd_valid == 1'b0, "action read without a response");
      end

      // Kept bit read with the action word, at the same slot
      check(held_map.rd_valid == action.rd_valid, $sformatf(
            "kept-slot read %0b, action read %0b", held_map.rd_valid, action.rd_valid));
      held_read_q = held_map.rd_valid;
      if (held_map.rd_valid) begin
        check(held_map.rd_slot == action.rd_slot, "kept-slot read at the wrong slot");
        held_slot_q = held_map.rd_slot;
      end

      // Result in cycle L+4 after its beat, nothing otherwise
      if (in_flight.size() != 0 && in_flight[0].accept_cycle + latency + 4 == cycle) begin
        result_t                    lookup;
        bit                         hit;
        logic        [  SLOT_W-1:0] slot;
        logic        [ACTION_W-1:0] action_value;
        atc_status_e                status;
        bit                         missing;
        bit                         device_parity;
        lookup = in_flight.pop_front();
        expected_result(lookup, hit, slot, action_value, status, missing, device_parity);
        check(result_valid == 1'b1, $sformatf(
              "no result for the beat of cycle %0d", lookup.accept_cycle));
        check(result_tag == lookup.tag, $sformatf(
              "result tag %0d, expected %0d", result_tag, lookup.tag));
        check(result_status == status, $sformatf(
              "status %0d, expected %0d (kind %0d)", result_status, status, lookup.kind));
        check(result_hit == hit, "result hit");
        check(result_slot == slot, "result slot");
        check(result_action == action_value, $sformatf(
              "action %08h, expected %08h", result_action, action_value));
        status_count[status]++;
        results++;
        count_place_cases(lookup, status, hit, missing, device_parity);
        if (lookup.kind == RESULT_WIDE) begin
          case_count[CASE_WIDE_HIT] += hit;
          if (lookup.load_id >= 0) begin
            case_count[CASE_LOAD_MISSING] += bus_ops[lookup.load_id].rsp_missing;
            case_count[CASE_LOAD_PARITY] += bus_ops[lookup.load_id].rsp_parity_error;
          end
          case_count[CASE_WIDE_MISSING] += bus_ops[lookup.op_id].rsp_missing;
          case_count[CASE_WIDE_PARITY] += bus_ops[lookup.op_id].rsp_parity_error;
        end
        // Counters and region status
        check(fault.event_strobe[EV_SEARCHES] == 1'b1, "EV_SEARCHES not strobed");
        check(fault.event_strobe[EV_NO_TABLE] == (status == ST_NO_TABLE), "EV_NO_TABLE");
        check(fault.event_strobe[EV_KEY_PARITY] == (status == ST_KEY_PARITY), "EV_KEY_PARITY");
        check(fault.event_strobe[EV_FAIL_CLOSED_RESULTS] == (status == ST_FAIL_CLOSED),
              "EV_FAIL_CLOSED_RESULTS");
        check(fault.event_strobe[EV_SEARCH_DEVICE_ERROR] == (status == ST_DEVICE_ERROR),
              "EV_SEARCH_DEVICE_ERROR");
        check(fault.event_strobe[EV_ACTION_ECC] == (status == ST_ECC), "EV_ACTION_ECC");
        check(fault.event_strobe[EV_FRAMING] == (status == ST_FRAMING), "EV_FRAMING");
        check(fault.degrade == ((status == ST_ECC) ? REGION_COUNT'(1) << lookup.region : '0),
              "degrade pulse");
        if (status == ST_KEY_PARITY || status == ST_DEVICE_ERROR || status == ST_ECC ||
            status == ST_FRAMING) begin
          record_t record;
          case (status)
            ST_KEY_PARITY: record.code = FLT_KEY_PARITY;
            ST_DEVICE_ERROR: record.code = FLT_SEARCH_DEVICE_ERROR;
            ST_ECC: record.code = FLT_ECC_ACTION;
            default: record.code = FLT_FRAMING;
          endcase
          record.tag = lookup.tag;
          record.region = lookup.region;
          record.region_valid = !lookup.no_table;
          record.slot = (status == ST_ECC) ? 12'(bus_ops[lookup.op_id].rsp_index) : '0;
          record.device_flags = (status == ST_DEVICE_ERROR) ? {device_parity, missing} : 2'b00;
          record_expect.push_back(record);
          records_expected++;
        end
        if (lookup.op_id >= 0) begin
          bus_ops.delete(lookup.op_id);
        end
        if (lookup.load_id >= 0) begin
          bus_ops.delete(lookup.load_id);
        end
      end else begin
        logic [EVENT_COUNT-1:0] result_events;
        result_events = fault.event_strobe;
        result_events[EV_WIDE_SEARCHES] = 1'b0;
        check(result_valid == 1'b0, "result without a lookup");
        check(result_events == '0, "event strobe without a result");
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
              (expected.tag == fault.rec.detail[TAG_W-1:0]) &&
              (expected.region_valid == fault.rec.region_valid) &&
              (expected.region == fault.rec.region) && (expected.slot == fault.rec.slot) &&
              (expected.device_flags == fault.rec.detail[TAG_W+:2]);
        end
        check(found, $sformatf(
              "fault record %0h tag %0d not expected", fault.rec.code, fault.rec.detail[TAG_W-1:0]
              ));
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
    // Arbiter side: slot pattern and responses to lookup ops
    search.slot_open = (slot_counter != SLOT_PERIOD - 1);
    search.rsp_valid = 1'b0;
    search.rsp_hit = 1'($urandom());
    search.rsp_index = SLOT_W'($urandom());
    search.rsp_parity_error = 1'($urandom());
    search.rsp_missing = 1'($urandom());
    if (op_order.size() != 0 && bus_ops[op_order[0]].accept_cycle + latency + 2 == cycle) begin
      bus_op_t op;
      int      forced;
      op = bus_ops[op_order[0]];
      forced = (op.op == TCAM_LOAD_KEY) ? force_load : (op.op == TCAM_SEARCH_WIDE) ? force_wide :
          force_search;
      op.rsp_driven = 1'b1;
      if (forced == FORCE_NONE) begin
        op.rsp_missing = chance(missing_percent);
        op.rsp_parity_error = !op.rsp_missing && chance(device_parity_percent);
      end else begin
        op.rsp_missing = (forced == FORCE_MISSING);
        op.rsp_parity_error = (forced == FORCE_PARITY);
      end
      op.rsp_hit   = !op.rsp_missing && chance(hit_percent);
      op.rsp_index = SLOT_W'($urandom());
      if ((op.op != TCAM_LOAD_KEY) && !chance(outside_percent)) begin
        atc_region_cfg_t cfg;
        cfg = region.cfg[op.region];
        op.rsp_index = SLOT_W'(int'(cfg.base) + $urandom_range(int'(cfg.size) - 1));
      end
      if ((op.op != TCAM_LOAD_KEY) && (force_index >= 0)) begin
        op.rsp_hit   = !op.rsp_missing;
        op.rsp_index = SLOT_W'(force_index);
      end
      if (op.op == TCAM_SEARCH_WIDE) begin
        op.rsp_index[0] = 1'b0;
      end
      op.kept = kept_slot[op.rsp_index];
      op.tail_kept = kept_slot[op.rsp_index|SLOT_W'(1)];
      bus_ops[op_order[0]] = op;
      search.rsp_valid = 1'b1;
      search.rsp_hit = op.rsp_hit;
      search.rsp_index = op.rsp_index;
      search.rsp_parity_error = op.rsp_parity_error;
      search.rsp_missing = op.rsp_missing;
    end

    // Action bank, one cycle after the read
    action.rd_action = bank_read_q ? bank_action(bank_slot_q) : ACTION_W'($urandom());
    action.rd_uncorrectable = bank_read_q ? bank_uncorrectable_q :
        (force_uncorrectable || 1'($urandom()));

    // Free map, one cycle after the read
    held_map.rd_held = held_read_q ? kept_slot[held_slot_q] : 1'($urandom());

    // Overrides change every cycle
    region.fail_closed = (chance(override_percent) ? REGION_COUNT'($urandom()) : '0) |
        force_fail_closed;
    override.flush = (chance(override_percent) ? REGION_COUNT'($urandom()) : '0) | force_flush;
    override.repair = chance(override_percent) ? REGION_COUNT'($urandom()) : '0;

    // Move a range in the cycle a result is selected
    if (cycle == range_move_cycle) begin
      region.cfg[range_move_region].base = range_move_base;
    end

    // Regions enabled and disabled under traffic
    if (chance(enable_flip_percent)) begin
      int r;
      r = $urandom_range(REGION_COUNT - 1);
      if (r != 5) begin
        region.cfg[r].enable = !region.cfg[r].enable;
      end
    end

    // Table map changed under traffic, always to a permutation
    if (chance(map_change_percent)) begin
      region.table_map = random_map();
    end

    // Lookup beats, with gaps in valid
    if (beats.size() == 0) begin
      generate_request();
    end
    lookup_valid = 1'b0;
    lookup_more = 1'($urandom());
    lookup_key = random_key();
    lookup_table = TABLE_W'($urandom());
    lookup_tag = TAG_W'($urandom());
    lookup_parity = 1'($urandom());
    if (beats.size() != 0) begin
      if (beats[0].gap > 0) begin
        beats[0].gap--;
      end else begin
        // A directed map change takes effect in the cycle the beat is first offered
        if (beats[0].new_map_valid) begin
          region.table_map = beats[0].new_map;
          beats[0].new_map_valid = 1'b0;
        end
        lookup_valid = chance(request_percent);
        lookup_more = beats[0].more;
        lookup_key = beats[0].key;
        lookup_table = beats[0].table_id;
        lookup_tag = beats[0].tag;
        lookup_parity = beats[0].parity;
      end
    end

    fault.rec_ready = chance(ready_percent);
  end

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_shapes(int narrow, int pair, int malformed);
    shape_weight[SHAPE_NARROW] = narrow;
    shape_weight[SHAPE_PAIR] = pair;
    shape_weight[SHAPE_LONE_FIRST] = malformed;
    shape_weight[SHAPE_LONE_SECOND] = malformed;
    shape_weight[SHAPE_TAG_MISMATCH] = malformed;
    shape_weight[SHAPE_TABLE_MISMATCH] = malformed;
    shape_weight[SHAPE_NARROW_PAIR] = malformed;
  endtask

  task automatic quiet_errors();
    bad_parity_percent = 0;
    override_percent = 0;
    missing_percent = 0;
    device_parity_percent = 0;
    ecc_percent = 0;
    gap_percent = 0;
    outside_percent = 0;
    enable_flip_percent = 0;
    map_change_percent = 0;
    ready_percent = 100;
  endtask

  // Stop the generator and let every beat in the queue go
  task automatic flush_beats();
    set_shapes(0, 0, 0);
    request_percent = 100;
    while (beats.size() != 0) begin
      @(posedge clk);
    end
  endtask

  task automatic drain_and_check(string label);
    flush_beats();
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

  // Directed cases: queue beats in the cycle just begun and wait until the last is taken
  task automatic send(beat_t stream[$]);
    @(posedge clk);
    #1;
    foreach (stream[i]) beats.push_back(stream[i]);
    while (beats.size() != 0) begin
      @(posedge clk);
    end
    #1;
  endtask

  function automatic logic [TAG_W-1:0] new_tag();
    next_tag++;
    return TAG_W'(next_tag - 1);
  endfunction

  // Send a good pair whose first beat lands two cycles before the reserved cycle
  task automatic send_pair_around_reserved(logic [TABLE_W-1:0] table_id);
    send_pair_moved_around_reserved(table_id, 1'b0, TABLE_MAP_IDENTITY);
  endtask

  // The same, with a new map taking effect when the second beat is first offered
  task automatic send_pair_moved_around_reserved(logic [TABLE_W-1:0] table_id, bit move,
                                                 atc_table_map_t new_map);
    logic  [TAG_W-1:0] tag;
    beat_t             second;
    tag = new_tag();
    @(posedge clk);
    #1;
    while (slot_counter != SLOT_PERIOD - 2) begin
      @(posedge clk);
      #1;
    end
    second = make_beat(1'b0, table_id, tag, 1'b0, 0);
    second.new_map_valid = move;
    second.new_map = new_map;
    beats.push_back(make_beat(1'b1, table_id, tag, 1'b0, 0));
    beats.push_back(second);
    while (beats.size() != 0) begin
      @(posedge clk);
    end
  endtask

  // Send a first beat, change the environment, then send the second beat
  task automatic send_pair_with_change(logic [TABLE_W-1:0] table_id, int change);
    logic  [   TAG_W-1:0] tag;
    beat_t                first     [$];
    beat_t                second    [$];
    logic  [REGION_W-1:0] region_id;
    tag = new_tag();
    region_id = region.table_map[table_id];
    first.push_back(make_beat(1'b1, table_id, tag, 1'b0, 0));
    second.push_back(make_beat(1'b0, table_id, tag, 1'b0, 1));
    send(first);
    case (change)
      0: force_fail_closed[region_id] = 1'b1;
      1: force_flush[region_id] = 1'b1;
      2: region.cfg[region_id].enable = 1'b0;
      3: region.cfg[region_id].enable = 1'b1;
      default: begin
        force_fail_closed = '0;
        force_flush = '0;
      end
    endcase
    send(second);
    force_fail_closed = '0;
    force_flush = '0;
  endtask

  task automatic run_directed(string label);
    logic  [  TAG_W-1:0] tag_a;
    logic  [  TAG_W-1:0] tag_b;
    logic  [TABLE_W-1:0] wide_table;
    logic  [TABLE_W-1:0] narrow_table;
    logic  [TABLE_W-1:0] disabled_table;
    beat_t               stream         [$];
    $display("cycle %0d: %s directed wide cases", cycle, label);
    quiet_errors();
    flush_beats();
    request_percent = 100;
    hit_percent = 100;
    region.cfg[6].enable = 1'b1;
    region.cfg[7].enable = 1'b1;

    // Reach regions 6, 7 and 5 through a shuffled map
    region.table_map = random_map();
    wide_table = table_of(6);
    narrow_table = table_of(7);
    disabled_table = table_of(5);

    // Good pair back to back, and after a gap
    tag_a = new_tag();
    stream = {
      make_beat(1'b1, wide_table, tag_a, 1'b0, 0), make_beat(1'b0, wide_table, tag_a, 1'b0, 0)
    };
    send(stream);
    tag_a = new_tag();
    stream = {
      make_beat(1'b1, wide_table, tag_a, 1'b0, 0), make_beat(1'b0, wide_table, tag_a, 1'b0, 3)
    };
    send(stream);

    // Good pair split by the cycle with ready low
    send_pair_around_reserved(wide_table);

    // Lost second beat: A1, B1, B2
    tag_a = new_tag();
    tag_b = new_tag();
    stream = {
      make_beat(1'b1, wide_table, tag_a, 1'b0, 0),
      make_beat(1'b1, wide_table, tag_b, 1'b0, 0),
      make_beat(1'b0, wide_table, tag_b, 1'b0, 0)
    };
    send(stream);

    // Lost first beat, and a lone second beat on a disabled wide table
    stream = {make_beat(1'b0, wide_table, new_tag(), 1'b0, 0)};
    send(stream);
    stream = {make_beat(1'b0, disabled_table, new_tag(), 1'b0, 0)};
    send(stream);

    // First beat followed by a narrow request, which completes it as a bad pair
    stream = {
      make_beat(1'b1, wide_table, new_tag(), 1'b0, 0),
      make_beat(1'b0, narrow_table, new_tag(), 1'b0, 0)
    };
    send(stream);

    // Tag and table mismatch
    tag_a = new_tag();
    stream = {
      make_beat(1'b1, wide_table, tag_a, 1'b0, 0),
      make_beat(1'b0, wide_table, tag_a ^ 16'h0100, 1'b0, 0)
    };
    send(stream);
    tag_a = new_tag();
    stream = {
      make_beat(1'b1, wide_table, tag_a, 1'b0, 0), make_beat(1'b0, narrow_table, tag_a, 1'b0, 0)
    };
    send(stream);

    // Narrow table and disabled table sent as a pair
    tag_a = new_tag();
    stream = {
      make_beat(1'b1, narrow_table, tag_a, 1'b0, 0), make_beat(1'b0, narrow_table, tag_a, 1'b0, 0)
    };
    send(stream);
    tag_a = new_tag();
    stream = {
      make_beat(1'b1, disabled_table, tag_a, 1'b0, 0),
      make_beat(1'b0, disabled_table, tag_a, 1'b0, 0)
    };
    send(stream);

    // Key parity on each beat and on both
    for (int bad = 1; bad < 4; bad++) begin
      tag_a = new_tag();
      stream = {
        make_beat(1'b1, wide_table, tag_a, bad[0], 0), make_beat(1'b0, wide_table, tag_a, bad[1], 0)
      };
      send(stream);
    end

    // Device errors on LOAD_KEY and SEARCH_WIDE
    for (int kind = 0; kind < 4; kind++) begin
      force_load = (kind == 0) ? FORCE_MISSING : (kind == 1) ? FORCE_PARITY : FORCE_CLEAN;
      force_wide = (kind == 2) ? FORCE_MISSING : (kind == 3) ? FORCE_PARITY : FORCE_CLEAN;
      tag_a = new_tag();
      stream = {
        make_beat(1'b1, wide_table, tag_a, 1'b0, 0), make_beat(1'b0, wide_table, tag_a, 1'b0, 0)
      };
      send(stream);
      run_cycles(DEVICE_LATENCY_MAX + 4);
    end

    // A LOAD_KEY error of a pair ended by FRAMING stays out of the next pair
    force_load = FORCE_MISSING;
    force_wide = FORCE_CLEAN;
    stream = {make_beat(1'b1, wide_table, new_tag(), 1'b0, 0)};
    send(stream);
    run_cycles(DEVICE_LATENCY_MAX + 4);
    force_load = FORCE_CLEAN;
    tag_a = new_tag();
    stream = {
      make_beat(1'b1, wide_table, tag_a, 1'b0, 0), make_beat(1'b0, wide_table, tag_a, 1'b0, 0)
    };
    send(stream);
    run_cycles(DEVICE_LATENCY_MAX + 4);
    force_load = FORCE_NONE;
    force_wide = FORCE_NONE;

    // Overrides and enable sampled at the second beat
    send_pair_with_change(wide_table, 0);
    send_pair_with_change(wide_table, 1);
    force_fail_closed[6] = 1'b1;
    send_pair_with_change(wide_table, 4);
    send_pair_with_change(wide_table, 2);
    send_pair_with_change(wide_table, 3);
    hit_percent = 50;
  endtask

  // A pair on one table whose map entry moves to another table's region before the second beat:
  // back to back, across the cycle with ready low, or after a gap
  task automatic send_pair_moved(logic [TABLE_W-1:0] table_id, logic [TABLE_W-1:0] other_table,
                                 int spacing);
    logic  [TAG_W-1:0] tag;
    beat_t             second;
    beat_t             stream [$];
    if (spacing == 1) begin
      send_pair_moved_around_reserved(table_id, 1'b1, exchanged_map(table_id, other_table));
    end else begin
      tag = new_tag();
      second = make_beat(1'b0, table_id, tag, 1'b0, (spacing == 0) ? 0 : 3);
      second.new_map_valid = 1'b1;
      second.new_map = exchanged_map(table_id, other_table);
      stream = {make_beat(1'b1, table_id, tag, 1'b0, 0), second};
      send(stream);
    end
  endtask

  // Map changes between narrow requests and between the beats of a pair
  task automatic run_map_directed(string label);
    logic  [TAG_W-1:0] tag;
    beat_t             second;
    beat_t             stream [$];
    $display("cycle %0d: %s directed map cases", cycle, label);
    quiet_errors();
    flush_beats();
    request_percent = 100;
    hit_percent = 100;

    // Set regions 4 and 6 wide, 7 narrow and 5 disabled, under a shuffled map
    region.cfg[4].enable = 1'b1;
    region.cfg[4].acl = 1'b1;
    region.cfg[4].wide = 1'b1;
    region.cfg[6].enable = 1'b1;
    region.cfg[7].enable = 1'b1;
    region.table_map = random_map();

    // Send a narrow request to every table
    for (int t = 0; t < REGION_COUNT; t++) begin
      if (!table_is_wide(TABLE_W'(t))) begin
        stream = {make_beat(1'b0, TABLE_W'(t), new_tag(), 1'b0, 0)};
        send(stream);
      end
    end

    // Move a narrow table to another region between two of its requests, back to back
    second = make_beat(1'b0, table_of(7), new_tag(), 1'b0, 0);
    second.new_map_valid = 1'b1;
    second.new_map = exchanged_map(table_of(7), table_of(0));
    stream = {make_beat(1'b0, table_of(7), new_tag(), 1'b0, 0), second};
    send(stream);

    // Map table 2 to the disabled region 5 and search it, narrow and as a pair
    region.table_map = exchanged_map(3'd2, table_of(5));
    stream = {make_beat(1'b0, 3'd2, new_tag(), 1'b0, 0)};
    send(stream);
    tag = new_tag();
    stream = {make_beat(1'b1, 3'd2, tag, 1'b0, 0), make_beat(1'b0, 3'd2, tag, 1'b0, 0)};
    send(stream);

    // Move a wide table between the beats: to the other wide region, to a narrow one, and from
    // a narrow region to a wide one, each back to back, across ready low and after a gap
    for (int spacing = 0; spacing < 3; spacing++) begin
      send_pair_moved(table_of(6), table_of(4), spacing);
      send_pair_moved(table_of(4), table_of(6), spacing);
      send_pair_moved(table_of(6), table_of(7), spacing);
      send_pair_moved(table_of(7), table_of(6), spacing);
    end

    // End a held first beat after its table moved, with a new first beat that then completes
    tag = new_tag();
    second = make_beat(1'b1, table_of(4), tag, 1'b0, 1);
    second.new_map_valid = 1'b1;
    second.new_map = exchanged_map(table_of(6), table_of(7));
    stream = {
      make_beat(1'b1, table_of(6), new_tag(), 1'b0, 0),
      second,
      make_beat(1'b0, table_of(4), tag, 1'b0, 0)
    };
    send(stream);
    hit_percent = 50;
  endtask

  // One request whose search hits a given slot, then its result
  task automatic held_case(string label, string name, logic [TABLE_W-1:0] table_id, bit wide,
                           int index, bit bad_parity, bit uncorrectable, bit move = 1'b0);
    int                failures_before;
    logic  [TAG_W-1:0] tag;
    beat_t             stream          [$];
    failures_before = failures;
    force_index = index;
    force_uncorrectable = uncorrectable;
    tag = new_tag();
    if (wide) begin
      stream = {
        make_beat(1'b1, table_id, tag, 1'b0, 0), make_beat(1'b0, table_id, tag, bad_parity, 0)
      };
    end else begin
      stream = {make_beat(1'b0, table_id, tag, bad_parity, 0)};
    end
    send(stream);

    // Move the range one slot up as the result is selected, after the action read
    if (move) begin
      range_move_region = region.table_map[table_id];
      range_move_base   = 12'(index + 1);
      range_move_cycle  = last_accept_cycle + latency + 3;
    end
    run_cycles(latency + 6);
    force_index = -1;
    force_uncorrectable = 1'b0;
    $display("cycle %0d: %s kept-slot case %s: %s", cycle, label, name,
             (failures == failures_before) ? "pass" : $sformatf("FAIL, %0d checks",
                                                                failures - failures_before));
  endtask

  // Hits at slots that hold no rule of the searched region, with the rows around them
  task automatic run_held_directed(string label);
    atc_region_cfg_t               saved;
    int                            narrow_first;
    int                            narrow_end;
    int                            narrow_kept;
    int                            wide_first;
    int                            wide_end;
    int                            wide_kept;
    int                            tail_kept;
    logic            [TABLE_W-1:0] narrow_table;
    logic            [TABLE_W-1:0] wide_table;
    $display("cycle %0d: %s directed kept-slot cases", cycle, label);
    quiet_errors();
    flush_beats();
    request_percent = 100;
    hit_percent = 100;
    force_load = FORCE_NONE;
    force_wide = FORCE_NONE;
    force_search = FORCE_NONE;
    region.cfg[6].enable = 1'b1;
    region.cfg[7].enable = 1'b1;
    region.table_map = random_map();
    narrow_table = table_of(7);
    wide_table = table_of(6);

    // Mark one kept slot in each range and the tail of a pair, and clear the slots around them
    narrow_first = int'(region.cfg[7].base);
    narrow_end = narrow_first + int'(region.cfg[7].size);
    narrow_kept = narrow_first + 2;
    wide_first = int'(region.cfg[6].base);
    wide_end = wide_first + int'(region.cfg[6].size);
    wide_kept = wide_first + 2;
    tail_kept = wide_first + 5;
    for (int i = 0; i < 8; i++) begin
      kept_slot[narrow_first+i] = 1'b0;
      kept_slot[wide_first+i]   = 1'b0;
    end
    kept_slot[narrow_end-1] = 1'b0;
    kept_slot[wide_end-2] = 1'b0;
    kept_slot[narrow_kept] = 1'b1;
    kept_slot[wide_kept] = 1'b1;
    kept_slot[tail_kept] = 1'b1;

    // Narrow: both ends of the range, one slot past each, a kept slot and its neighbour
    held_case(label, "narrow hit at the first slot", narrow_table, 1'b0, narrow_first, 1'b0, 1'b0);
    held_case(label, "narrow hit at the last slot", narrow_table, 1'b0, narrow_end - 1, 1'b0, 1'b0);
    held_case(label, "narrow hit below the range", narrow_table, 1'b0, narrow_first - 1, 1'b0,
              1'b0);
    held_case(label, "narrow hit above the range", narrow_table, 1'b0, narrow_end, 1'b0, 1'b0);
    held_case(label, "narrow hit on a kept slot", narrow_table, 1'b0, narrow_kept, 1'b0, 1'b0);
    held_case(label, "narrow hit next to a kept slot", narrow_table, 1'b0, narrow_kept + 1, 1'b0,
              1'b0);

    // Uncorrectable action words: a kept slot fails closed without the ECC row's effects
    held_case(label, "narrow kept slot, word uncorrectable", narrow_table, 1'b0, narrow_kept, 1'b0,
              1'b1);
    held_case(label, "narrow hit below, word uncorrectable", narrow_table, 1'b0, narrow_first - 1,
              1'b0, 1'b1);
    held_case(label, "narrow rule slot, word uncorrectable", narrow_table, 1'b0, narrow_first, 1'b0,
              1'b1);

    // Earlier rows win: key parity, fail-closed, device error and flush
    held_case(label, "narrow hit above, bad key parity", narrow_table, 1'b0, narrow_end, 1'b1,
              1'b0);
    force_fail_closed[7] = 1'b1;
    held_case(label, "narrow kept slot, region fail-closed", narrow_table, 1'b0, narrow_kept, 1'b0,
              1'b1);
    force_fail_closed = '0;
    force_search = FORCE_PARITY;
    held_case(label, "narrow hit below, device parity", narrow_table, 1'b0, narrow_first - 1, 1'b0,
              1'b0);
    force_search   = FORCE_NONE;
    force_flush[7] = 1'b1;
    held_case(label, "narrow kept slot, flush", narrow_table, 1'b0, narrow_kept, 1'b0, 1'b1);
    held_case(label, "narrow hit above, flush", narrow_table, 1'b0, narrow_end, 1'b0, 1'b0);
    force_flush = '0;

    // The range is read again with the actions: a slot that leaves it after the read fails closed
    saved = region.cfg[7];
    held_case(label, "narrow first slot, range moved at selection", narrow_table, 1'b0,
              narrow_first, 1'b0, 1'b0, 1'b1);
    region.cfg[7] = saved;

    // Wide: the head slot is the one tested
    held_case(label, "wide hit at the first pair", wide_table, 1'b1, wide_first, 1'b0, 1'b0);
    held_case(label, "wide hit at the last pair", wide_table, 1'b1, wide_end - 2, 1'b0, 1'b0);
    held_case(label, "wide hit below the range", wide_table, 1'b1, wide_first - 2, 1'b0, 1'b0);
    held_case(label, "wide hit above the range", wide_table, 1'b1, wide_end, 1'b0, 1'b0);
    held_case(label, "wide hit on a kept head", wide_table, 1'b1, wide_kept, 1'b0, 1'b0);
    held_case(label, "wide hit with a kept tail", wide_table, 1'b1, tail_kept - 1, 1'b0, 1'b0);
    held_case(label, "wide kept head, word uncorrectable", wide_table, 1'b1, wide_kept, 1'b0, 1'b1);
    held_case(label, "wide hit above, bad key parity", wide_table, 1'b1, wide_end, 1'b1, 1'b0);
    force_load = FORCE_MISSING;
    held_case(label, "wide hit below, LOAD_KEY missing", wide_table, 1'b1, wide_first - 2, 1'b0,
              1'b0);
    force_load = FORCE_NONE;
    force_fail_closed[6] = 1'b1;
    held_case(label, "wide hit above, region fail-closed", wide_table, 1'b1, wide_end, 1'b0, 1'b0);
    force_fail_closed = '0;
    force_flush[6] = 1'b1;
    held_case(label, "wide kept head, flush", wide_table, 1'b1, wide_kept, 1'b0, 1'b1);
    force_flush = '0;

    // A stray slot outside every region: region 2 of 16 slots below slot 2048, searched by
    // table 2, hit at the stray slot 2448
    saved = region.cfg[2];
    region.cfg[2].enable = 1'b1;
    region.cfg[2].acl = 1'b1;
    region.cfg[2].wide = 1'b0;
    region.cfg[2].key_width = 9'd140;
    region.cfg[2].base = 12'd2032;
    region.cfg[2].size = 13'd16;
    region.cfg[2].default_action = 32'hd2;
    region.cfg[2].fail_action = 32'hf2;
    region.table_map = exchanged_map(3'd2, table_of(2));
    kept_slot[2448] = 1'b1;
    held_case(label, "stray slot outside every region", 3'd2, 1'b0, 2448, 1'b0, 1'b0);
    region.cfg[2] = saved;
    hit_percent   = 50;
  endtask

  // Reset with a first beat held, then the second beat alone
  task automatic reset_between_beats(logic [TABLE_W-1:0] table_id);
    logic  [TAG_W-1:0] tag;
    beat_t             stream[$];
    request_percent = 100;
    tag = new_tag();
    stream = {make_beat(1'b1, table_id, tag, 1'b0, 0)};
    send(stream);
    run_cycles($urandom_range(3));
    @(negedge clk);
    rst_n = 1'b0;
    region.started = 1'b0;
    init.arb_done = 1'b0;
    run_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    run_cycles(2);
    region.started = 1'b1;
    run_cycles(2);
    init.arb_done = 1'b1;
    stream = {make_beat(1'b0, table_id, tag, 1'b0, 0)};
    send(stream);
    run_cycles(DEVICE_LATENCY_MAX + 6);
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    failures = 0;
    next_tag = 0;
    next_op_id = 0;
    results = 0;
    held = 1'b0;
    ready_low_cycle = -1;
    rst_n = 1'b0;
    request_percent = 0;
    quiet_errors();
    hit_percent = 50;
    set_shapes(0, 0, 0);
    force_fail_closed = '0;
    force_flush = '0;
    force_load = FORCE_NONE;
    force_wide = FORCE_NONE;
    force_search = FORCE_NONE;
    force_index = -1;
    force_uncorrectable = 1'b0;
    held_read_q = 1'b0;
    last_accept_cycle = -1;
    range_move_cycle = -1;
    range_move_region = '0;
    range_move_base = '0;
    region.started = 1'b0;
    region.device_latency = LATENCY_W'(DEVICE_LATENCY_MAX);
    region.scrub_enable = 1'b0;
    region.degraded = '0;
    override.busy_valid = '0;
    override.busy_slot = '0;
    override.busy_pair = '0;
    init.arb_done = 1'b0;
    init.arb_error = 1'b0;
    init.shadow_done = 1'b0;
    init.trie_done = 1'b0;
    init.free_done = 1'b0;
    bank_read_q = 1'b0;
    region.table_map = TABLE_MAP_IDENTITY;
    foreach (last_narrow_region[t]) last_narrow_region[t] = REGION_W'(t);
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

      // Start the first phase with the identity map and the others with a shuffled one
      region.table_map = (phase == 0) ? TABLE_MAP_IDENTITY : random_map();
      $display("cycle %0d: phase %0d, latency %0d", cycle, phase, latency);
      request_percent = 100;
      set_shapes(1, 0, 0);
      run_cycles(5);
      region.started = 1'b1;
      run_cycles(10);
      init.arb_done  = 1'b1;
      init.trie_done = 1'b1;
      init.free_done = 1'b1;
      run_cycles(10);
      @(negedge clk);
      init.shadow_done = 1'b1;

      // Clean full-rate narrow traffic
      request_percent  = 100;
      run_cycles(500);

      // Every error source at once, slow fault sink
      bad_parity_percent = 10;
      override_percent = 15;
      missing_percent = 8;
      device_parity_percent = 8;
      ecc_percent = 15;
      outside_percent = 10;
      map_change_percent = 1;
      ready_percent = 50;
      request_percent = 80;
      run_cycles(3000);
      drain_and_check($sformatf("phase %0d narrow", phase));

      // Clean full-rate wide and narrow traffic
      quiet_errors();
      request_percent = 100;
      set_shapes(3, 8, 0);
      run_cycles(1000);

      // Wide, narrow and malformed traffic with every error source and gaps
      bad_parity_percent = 8;
      override_percent = 15;
      missing_percent = 6;
      device_parity_percent = 6;
      ecc_percent = 15;
      outside_percent = 10;
      gap_percent = 20;
      enable_flip_percent = 2;
      map_change_percent = 2;
      ready_percent = 50;
      request_percent = 85;
      set_shapes(3, 8, 1);
      run_cycles(5000);
      drain_and_check($sformatf("phase %0d wide", phase));

      run_directed($sformatf("phase %0d", phase));
      drain_and_check($sformatf("phase %0d directed", phase));
      run_map_directed($sformatf("phase %0d", phase));
      drain_and_check($sformatf("phase %0d directed map", phase));
      run_held_directed($sformatf("phase %0d", phase));
      drain_and_check($sformatf("phase %0d directed kept-slot", phase));
      reset_between_beats(table_of(6));
      reset_between_beats(table_of(7));
      drain_and_check($sformatf("phase %0d reset between beats", phase));

      // Traffic the next reset cuts
      bad_parity_percent = 5;
      override_percent = 10;
      missing_percent = 5;
      request_percent = 90;
      set_shapes(4, 6, 1);
      run_cycles(100 + $urandom_range(50));
    end

    drain_and_check("last phase");
    $display(
        "statuses: ok %0d, key parity %0d, device error %0d, no table %0d, ecc %0d, fail closed %0d, framing %0d",
        status_count[ST_OK], status_count[ST_KEY_PARITY], status_count[ST_DEVICE_ERROR],
        status_count[ST_NO_TABLE], status_count[ST_ECC], status_count[ST_FAIL_CLOSED],
        status_count[ST_FRAMING]);
    foreach (status_count[i]) begin
      check(status_count[i] > 20, $sformatf("status %0d seen only %0d times", i, status_count[i]));
    end
    for (int i = 0; i < CASE_COUNT; i++) begin
      case_e seen;
      seen = case_e'(i);
      $display("case %s: %0d", seen.name(), case_count[i]);
      check(case_count[i] >= 3, $sformatf("case %s seen only %0d times", seen.name(), case_count[i]
            ));
    end
    if (failures != 0) begin
      $fatal(1, "FAIL: %0d of %0d checks failed", failures, checks);
    end
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
