// Placement and move planning unit testbench

module tb_atc_plan;
  import atc_pkg::*;

  localparam int TB_SLOT_COUNT = 4096;
  localparam int TB_KEY_WIDTH = 140;
  localparam int TB_SLOT_W = $clog2(TB_SLOT_COUNT);
  localparam int PREFIX_W = (TB_KEY_WIDTH < ROUTE_KEY_MAX) ? TB_KEY_WIDTH : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);
  localparam int MOVE_INDEX_W = $clog2(MOVE_MAX);
  localparam int WATCHDOG_CYCLES = 20_000_000;
  localparam int OUTPUT_TIMEOUT = 200_000;
  localparam int LATENCY_MAX = 4;
  localparam int NO_SLOT = -1;
  localparam int NO_BAND = -1;
  localparam int RANDOM_ROUTE_COMMANDS = 1500;
  localparam int RANDOM_ACL_COMMANDS = 1500;
  localparam int RANDOM_WIDE_COMMANDS = 1500;
  localparam logic [31:0] MAIN_SEED = 32'h5EED_0001;
  localparam logic [31:0] SINK_SEED = 32'h5EED_0002;
  localparam logic [31:0] TRIE_SEED = 32'h5EED_0003;
  localparam logic [31:0] FREE_SEED = 32'h5EED_0004;

  // Region map
  localparam int R_IPV4 = 0;
  localparam int R_IPV6 = 1;
  localparam int R_ACL = 2;
  localparam int R_ACL_BANDS = 3;
  localparam int R_CHAIN = 4;
  localparam int R_ROUTE_SMALL = 5;
  localparam int R_ACL_SMALL = 6;
  localparam int R_EMPTY = 7;
  localparam int R_WIDE = 7;
  localparam int BASE_INIT[REGION_COUNT] = '{0, 1024, 1536, 2048, 2304, 2368, 2408, 2456};
  localparam int SIZE_INIT[REGION_COUNT] = '{1024, 512, 512, 256, 64, 40, 48, 0};
  localparam int WIDTH_INIT[REGION_COUNT] = '{32, 128, 104, 104, 32, 32, 40, 32};
  localparam bit ACL_INIT[REGION_COUNT] = '{0, 0, 1, 1, 0, 0, 1, 0};
  localparam int WIDE_BASE = 2560;
  localparam int WIDE_BAND_SIZE = 512;
  localparam int WIDE_SMALL_SIZE = 64;
  localparam int WIDE_MID_SIZE = 1024;

  typedef logic [PREFIX_W-1:0] prefix_t;

  // Changes of the reference tables, replayed into the real free map and trie
  typedef enum {
    SYNC_ALLOC,
    SYNC_ALLOC_PAIR,
    SYNC_RELEASE,
    SYNC_BAND_ADD,
    SYNC_BAND_REMOVE,
    SYNC_TRIE_INSERT,
    SYNC_TRIE_DELETE,
    SYNC_TRIE_MOVE
  } sync_kind_e;

  typedef struct {
    sync_kind_e kind;
    int         region;
    int         slot;
    int         from_slot;
    int         rule_priority;
    prefix_t    prefix;
    int         prefix_len;
  } sync_t;

`ifdef PLAN_REAL_UNITS
  localparam bit REAL_UNITS = 1'b1;
`else
  localparam bit REAL_UNITS = 1'b0;
`endif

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
    bit                      wide;
    bit                      extended;
    logic [CMD_INDEX_W-1:0]  ext_index;
    logic [TB_KEY_WIDTH-1:0] tail_key;
    logic [TB_KEY_WIDTH-1:0] tail_mask;
    prefix_t                 prefix;
    int                      prefix_len;
    logic [TB_SLOT_W-1:0]    slot;
  } command_t;

  // Expected plan, worked out from the reference tables
  typedef struct {
    atc_reason_e reason;
    int          target;
    int          first_dst;
    int          move_count;
    int          source[MOVE_MAX];
    int          up_cost;
    int          down_cost;
    bit          up;
    bit          down;
    bit          desc_expected;
    int          desc_slot;
    int          desc_count;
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
    logic                    wide;
    logic                    extended;
    logic [CMD_INDEX_W-1:0]  ext_index;
    logic [TB_KEY_WIDTH-1:0] tail_key;
    logic [TB_KEY_WIDTH-1:0] tail_mask;
    prefix_t                 prefix;
    logic [PREFIX_LEN_W-1:0] prefix_len;
    logic [TB_SLOT_W-1:0]    slot;
    logic [TB_SLOT_W-1:0]    target;
    int                      move_count;
    logic [TB_SLOT_W-1:0]    first_dst;
    int                      source[MOVE_MAX];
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
  atc_free_if #(.SLOT_COUNT(TB_SLOT_COUNT)) free ();
  atc_region_if region ();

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
      .free  (free)
  );

  // Region layout, with the empty region made wide for the pair cases
  int              region_base        [ REGION_COUNT] = BASE_INIT;
  int              region_size        [ REGION_COUNT] = SIZE_INIT;
  int              region_width       [ REGION_COUNT] = WIDTH_INIT;
  bit              region_acl         [ REGION_COUNT] = ACL_INIT;
  bit              region_wide        [ REGION_COUNT] = '{default: 1'b0};

  // Reference tables: slot use, quarantine, route prefixes and ACL bands
  sync_t           sync_queue         [            $];
  int              route_node         [TB_SLOT_COUNT];
  bit              used               [TB_SLOT_COUNT];
  bit              quarantined        [TB_SLOT_COUNT];
  bit              route_valid        [TB_SLOT_COUNT];
  prefix_t         route_prefix       [TB_SLOT_COUNT];
  int              route_len          [TB_SLOT_COUNT];
  int              band               [TB_SLOT_COUNT];
  int              band_count         [ REGION_COUNT]                    [PRIORITY_COUNT];
  int              band_first         [ REGION_COUNT]                    [PRIORITY_COUNT];
  int              band_last          [ REGION_COUNT]                    [PRIORITY_COUNT];
  bit              loose_bounds;

  logic     [31:0] main_random;
  logic     [31:0] sink_random;
  logic     [31:0] trie_random;
  logic     [31:0] free_random;
  int              cycle;
  int              checks;
  int              errors;
  int              next_index;

  // Current command and what came out
  command_t        current;
  bit              sink_hold;
  output_t         got;
  int              got_count;
  int              read_position;
  int              read_source        [     MOVE_MAX];

  // Requests seen by the responders
  int              walk_requests;
  int              desc_requests;
  int              free_requests;
  int              desc_slot_seen;
  int              desc_count_seen;

  // Error injection, one response each
  bit              break_walk;
  bit              break_desc;
  bit              break_band_next;
  bit              break_find;
  int              find_skip;
  bit              break_rule;
  bit              break_band_window;
  bit              pending_beyond;

  // Trie responder state
  bit              trie_busy;
  int              trie_wait;
  int              trie_beat;
  int              trie_beats;
  int              trie_slot          [     MOVE_MAX];
  bit              trie_duplicate;
  bit              trie_uncorrectable;
  bit              trie_lo_valid;
  int              trie_lo;
  bit              trie_hi_valid;
  int              trie_hi;
  bit              trie_capped;

  // Free responder state
  bit              free_busy;
  int              free_wait;
  bit              free_found;
  int              free_slot;
  bit              free_lo_valid;
  int              free_lo;
  bit              free_hi_valid;
  int              free_hi;
  int              free_priority;
  bit              free_uncorrectable;

  // Statistics
  int              placed_count;
  int              full_count;
  int              up_plans;
  int              down_plans;
  int              tie_plans;
  int              capped_plans;
  int              moves_total;
  int              moves_max;
  int              plan_cycles;
  int              quarantine_targets;
  int              finds_at_target;
  int              finds_shifted;
  int              finds_again;
  int              narrow_mixed;
  int              wide_placed;
  int              wide_up_plans;
  int              wide_down_plans;
  int              wide_full;
  int              wide_tie_plans;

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

  // Count how the free slot searches sent from the target during the walk were used: as they
  // were, from a split beside the target, or sent again from the split
  always @(posedge clk) begin
    if (rst_n && u_plan.u_window.find_start && u_plan.find_done) finds_again <= finds_again + 1;
    if (rst_n && plan.valid && plan.ready && (plan.opcode == OPC_INSERT) &&
        (plan.reason == RSN_OK) && !plan.acl) begin
      if (u_plan.u_window.find_base != u_plan.u_window.split_q) begin
        finds_shifted <= finds_shifted + 1;
      end else begin
        finds_at_target <= finds_at_target + 1;
      end
    end
  end

  // Count the requests the unit makes
  always @(posedge clk) begin
    if (rst_n && trie.req_valid && trie.req_ready) begin
      if (trie.req_op == TRIE_MAX_DESC) begin
        desc_requests   <= desc_requests + 1;
        desc_slot_seen  <= int'(trie.req_slot);
        desc_count_seen <= int'(trie.req_count);
      end else begin
        walk_requests <= walk_requests + 1;
      end
    end
    if (rst_n && free.req_valid && free.req_ready) begin
      free_requests <= free_requests + 1;
    end
  end

  // Tie off the configuration that placement does not read
  assign region.global_fail_action = '0;
  assign region.device_latency = LATENCY_W'(DEVICE_LATENCY_MAX);
  assign region.started = 1'b1;
  assign region.scrub_enable = 1'b0;
  assign region.degraded = '0;
  assign region.fail_closed = '0;
`ifndef PLAN_REAL_UNITS
  assign free.q_busy = 1'b0;
  assign free.q_full = 1'b0;
`endif

  // Configure every region
  always_comb begin
    for (int index = 0; index < REGION_COUNT; index++) begin
      region.cfg[index].enable = 1'b1;
      region.cfg[index].acl = region_acl[index];
      region.cfg[index].wide = region_wide[index];
      region.cfg[index].key_width = KEY_WIDTH_W'(region_width[index]);
      region.cfg[index].base = 12'(region_base[index]);
      region.cfg[index].size = 13'(region_size[index]);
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

  function automatic int region_first(int region_id);
    return region_base[region_id];
  endfunction

  function automatic int region_last(int region_id);
    return region_base[region_id] + region_size[region_id] - 1;
  endfunction

  function automatic int free_in_region(int region_id);
    int count;
    count = 0;
    for (int slot = region_first(region_id); slot <= region_last(region_id); slot++) begin
      count += slot_free(region_id, slot);
    end
    return count;
  endfunction

  // Rules of a wide ACL region take aligned pairs, named by the head slot
  function automatic bit pair_region(int region_id);
    return region_wide[region_id] && region_acl[region_id];
  endfunction

  // A free place for one rule: a free slot, or in a wide region the head of a free pair
  function automatic bit slot_free(int region_id, int slot);
    if (!pair_region(region_id)) return !used[slot];
    return ((slot % 2) == 0) && (slot + 1 <= region_last(
        region_id
    )) && !used[slot] && !used[slot+1];
  endfunction

  // Prefix bits are kept at the top of the field, the rest zero
  function automatic prefix_t cut(prefix_t value, int length);
    prefix_t keep;
    keep = (length == 0) ? '0 : ~(prefix_t'('1) >> length);
    return value & keep;
  endfunction

  // Whether prefix a (length a_len) holds prefix b (length b_len), or equals it
  function automatic bit covers(prefix_t a, int a_len, prefix_t b, int b_len);
    return (a_len <= b_len) && (cut(b, a_len) == a);
  endfunction

  // Reference target of a route prefix: weight (width-len) over width rounded up to a power of two
  function automatic int route_target(int region_id, int prefix_len);
    int width;
    int depth;
    int scale;
    width = region_width[region_id];
    depth = (prefix_len > width) ? 0 : width - prefix_len;
    scale = 1;
    while (scale < width) scale = scale * 2;
    return region_base[region_id] + ((region_size[region_id] - 1) * depth) / scale;
  endfunction

  // Reference target of an ACL rule
  function automatic int acl_target(int region_id, int rule_priority);
    return region_base[region_id] + (((region_size[region_id] - 1) * rule_priority) >> PRIORITY_W);
  endfunction

  // Free slot in the window: nearest at or above the target, else nearest below
  function automatic int place(int region_id, bit lo_valid, int lo, bit hi_valid, int hi,
                               int target);
    int first;
    int last;
    if (region_size[region_id] == 0) return NO_SLOT;
    first = region_first(region_id);
    last  = region_last(region_id);
    if (lo_valid && (lo + 1 > first)) first = lo + 1;
    if (hi_valid && (hi - 1 < last)) last = hi - 1;
    for (int slot = (target > first) ? target : first; slot <= last; slot++) begin
      if (slot_free(region_id, slot) && (!pair_region(region_id) || (slot + 1 <= last))) begin
        return slot;
      end
    end
    for (int slot = (target - 1 < last) ? target - 1 : last; slot >= first; slot--) begin
      if (slot_free(region_id, slot) && (!pair_region(region_id) || (slot + 1 <= last))) begin
        return slot;
      end
    end
    return NO_SLOT;
  endfunction

  // Trie walk of a prefix: ancestors root first, the window and whether it is held
  function automatic void walk(int region_id, prefix_t prefix, int prefix_len, output bit duplicate,
                               output int chain_count, output int chain_slot[MOVE_MAX],
                               output bit lo_valid, output int lo, output bit hi_valid,
                               output int hi);
    int ancestor_slot[PREFIX_W+1];
    duplicate = 1'b0;
    lo_valid = 1'b0;
    hi_valid = 1'b0;
    lo = 0;
    hi = 0;
    chain_count = 0;
    for (int length = 0; length <= PREFIX_W; length++) ancestor_slot[length] = NO_SLOT;
    for (int slot = region_first(region_id); slot <= region_last(region_id); slot++) begin
      if (route_valid[slot]) begin
        if ((route_len[slot] == prefix_len) && (route_prefix[slot] == prefix)) begin
          duplicate = 1'b1;
        end else if (covers(route_prefix[slot], route_len[slot], prefix, prefix_len)) begin
          ancestor_slot[route_len[slot]] = slot;
        end else if (covers(prefix, prefix_len, route_prefix[slot], route_len[slot])) begin
          if (!lo_valid || (slot > lo)) lo = slot;
          lo_valid = 1'b1;
        end
      end
    end
    for (int length = 0; length < prefix_len; length++) begin
      if (ancestor_slot[length] != NO_SLOT) begin
        chain_slot[chain_count] = ancestor_slot[length];
        chain_count++;
        hi_valid = 1'b1;
        hi = ancestor_slot[length];
      end
    end
  endfunction

  // Max-descendant chain under a prefix, highest slot first, every entry of it
  function automatic void descend(int region_id, prefix_t prefix, int prefix_len, output int count,
                                  output int chain_slot[MOVE_MAX]);
    prefix_t top;
    int      top_len;
    int      best;
    top = prefix;
    top_len = prefix_len;
    count = 0;
    do begin
      best = NO_SLOT;
      for (int slot = region_last(region_id); slot >= region_first(region_id); slot--) begin
        if (route_valid[slot] && (route_len[slot] > top_len) && covers(
                top, top_len, route_prefix[slot], route_len[slot]
            )) begin
          best = slot;
          break;
        end
      end
      if (best != NO_SLOT) begin
        chain_slot[count] = best;
        count++;
        top = route_prefix[best];
        top_len = route_len[best];
      end
    end while ((best != NO_SLOT) && (count < MOVE_MAX));
  endfunction

  // Band window from the band bounds
  function automatic void band_window(int region_id, int rule_priority, output bit lo_valid,
                                      output int lo, output bit hi_valid, output int hi);
    lo_valid = 1'b0;
    hi_valid = 1'b0;
    lo = 0;
    hi = 0;
    for (int other = rule_priority - 1; other >= 0; other--) begin
      if (band_count[region_id][other] > 0) begin
        lo_valid = 1'b1;
        lo = band_last[region_id][other];
        break;
      end
    end
    for (int other = rule_priority + 1; other < PRIORITY_COUNT; other++) begin
      if (band_count[region_id][other] > 0) begin
        hi_valid = 1'b1;
        hi = band_first[region_id][other];
        break;
      end
    end
  endfunction

  // Actual first or last rule of a band, from the slots
  function automatic int band_edge(int region_id, int rule_priority, bit first);
    int edge_slot;
    edge_slot = NO_SLOT;
    for (int slot = region_first(region_id); slot <= region_last(region_id); slot++) begin
      if (used[slot] && (band[slot] == rule_priority)) begin
        if (first && (edge_slot == NO_SLOT)) edge_slot = slot;
        if (!first) edge_slot = slot;
      end
    end
    return edge_slot;
  endfunction

  // Forget every table, as a reset of the units behind them does
  function automatic void model_clear();
    for (int slot = 0; slot < TB_SLOT_COUNT; slot++) begin
      used[slot] = 1'b0;
      quarantined[slot] = 1'b0;
      route_valid[slot] = 1'b0;
      route_prefix[slot] = '0;
      route_len[slot] = 0;
      band[slot] = NO_BAND;
    end
    for (int region_id = 0; region_id < REGION_COUNT; region_id++) begin
      for (int rule_priority = 0; rule_priority < PRIORITY_COUNT; rule_priority++) begin
        band_count[region_id][rule_priority] = 0;
        band_first[region_id][rule_priority] = 0;
        band_last[region_id][rule_priority]  = 0;
      end
    end
  endfunction

  // Keep band bounds around their own rules only: tighten any bound that now holds a foreign rule
  function automatic void band_tighten(int region_id, int rule_priority);
    if (band_count[region_id][rule_priority] > 0) begin
      band_first[region_id][rule_priority] = band_edge(region_id, rule_priority, 1'b1);
      band_last[region_id][rule_priority]  = band_edge(region_id, rule_priority, 1'b0);
    end
  endfunction

  function automatic void band_add(int region_id, int rule_priority, int slot);
    if ((band_count[region_id][rule_priority] == 0) ||
        (slot < band_first[region_id][rule_priority])) begin
      band_first[region_id][rule_priority] = slot;
    end
    if ((band_count[region_id][rule_priority] == 0) ||
        (slot > band_last[region_id][rule_priority])) begin
      band_last[region_id][rule_priority] = slot;
    end
    band_count[region_id][rule_priority]++;
    for (int other = 0; other < PRIORITY_COUNT; other++) begin
      if ((other != rule_priority) && (band_count[region_id][other] > 0) &&
          (slot >= band_first[region_id][other]) && (slot <= band_last[region_id][other])) begin
        band_tighten(region_id, other);
      end
    end
  endfunction

  // A remove keeps the old bounds when loose bounds are on, as the band table may
  function automatic void band_remove(int region_id, int rule_priority);
    band_count[region_id][rule_priority]--;
    if (!loose_bounds || (draw(2) == 0)) begin
      band_tighten(region_id, rule_priority);
    end
  endfunction

  // Take and give back slots in the reference tables
  function automatic void push(sync_kind_e kind, int region_id, int slot, int from_slot,
                               int rule_priority, prefix_t prefix, int prefix_len);
    sync_t change;
    change.kind = kind;
    change.region = region_id;
    change.slot = slot;
    change.from_slot = from_slot;
    change.rule_priority = rule_priority;
    change.prefix = prefix;
    change.prefix_len = prefix_len;
    if (REAL_UNITS) sync_queue.push_back(change);
  endfunction

  function automatic int region_of(int slot);
    for (int region_id = 0; region_id < REGION_COUNT; region_id++) begin
      if ((slot >= region_first(region_id)) && (slot <= region_last(region_id))) return region_id;
    end
    return 0;
  endfunction

  function automatic void put_route(int slot, prefix_t prefix, int prefix_len);
    push(SYNC_ALLOC, region_of(slot), slot, 0, 0, '0, 0);
    push(SYNC_TRIE_INSERT, region_of(slot), slot, 0, 0, cut(prefix, prefix_len), prefix_len);
    place_route(slot, prefix, prefix_len);
  endfunction

  function automatic void place_route(int slot, prefix_t prefix, int prefix_len);
    check(!used[slot], $sformatf("route rule put on used slot %0d", slot));
    used[slot] = 1'b1;
    quarantined[slot] = 1'b0;
    route_valid[slot] = 1'b1;
    route_prefix[slot] = cut(prefix, prefix_len);
    route_len[slot] = prefix_len;
  endfunction

  function automatic void put_acl(int region_id, int slot, int rule_priority);
    push(SYNC_ALLOC, region_id, slot, 0, 0, '0, 0);
    push(SYNC_BAND_ADD, region_id, slot, 0, rule_priority, '0, 0);
    check(!used[slot], $sformatf("ACL rule put on used slot %0d", slot));
    used[slot] = 1'b1;
    quarantined[slot] = 1'b0;
    band[slot] = rule_priority;
    band_add(region_id, rule_priority, slot);
  endfunction

  function automatic void take_away(int region_id, int slot, bit quarantine);
    push(SYNC_RELEASE, region_id, slot, 0, 0, '0, 0);
    if (route_valid[slot]) push(SYNC_TRIE_DELETE, region_id, slot, 0, 0, '0, 0);
    if (band[slot] != NO_BAND) push(SYNC_BAND_REMOVE, region_id, slot, 0, band[slot], '0, 0);
    clear_slot(region_id, slot, quarantine);
  endfunction

  function automatic void clear_slot(int region_id, int slot, bit quarantine);
    used[slot] = 1'b0;
    quarantined[slot] = quarantine;
    route_valid[slot] = 1'b0;
    if (band[slot] != NO_BAND) begin
      band_remove(region_id, band[slot]);
      band[slot] = NO_BAND;
    end
  endfunction

  function automatic void put_pair(int region_id, int slot, int rule_priority);
    push(SYNC_ALLOC_PAIR, region_id, slot, 0, 0, '0, 0);
    push(SYNC_BAND_ADD, region_id, slot, 0, rule_priority, '0, 0);
    check(((slot % 2) == 0) && !used[slot] && !used[slot+1], $sformatf(
          "wide rule put on tail or used slot %0d", slot));
    used[slot] = 1'b1;
    used[slot+1] = 1'b1;
    quarantined[slot] = 1'b0;
    quarantined[slot+1] = 1'b0;
    band[slot] = rule_priority;
    band_add(region_id, rule_priority, slot);
  endfunction

  // Take a wide rule away slot by slot, as each slot is released on its own
  function automatic void take_pair(int region_id, int slot, bit quarantine);
    push(SYNC_RELEASE, region_id, slot, 0, 0, '0, 0);
    push(SYNC_RELEASE, region_id, slot + 1, 0, 0, '0, 0);
    if (band[slot] != NO_BAND) push(SYNC_BAND_REMOVE, region_id, slot, 0, band[slot], '0, 0);
    clear_slot(region_id, slot, quarantine);
    used[slot+1] = 1'b0;
    quarantined[slot+1] = quarantine;
  endfunction

  // Put or take one rule of either kind
  function automatic void put_rule(int region_id, int slot, int rule_priority);
    if (pair_region(region_id)) put_pair(region_id, slot, rule_priority);
    else put_acl(region_id, slot, rule_priority);
  endfunction

  function automatic void take_rule(int region_id, int slot, bit quarantine);
    if (pair_region(region_id) && ((slot % 2) == 0) && (band[slot] != NO_BAND)) begin
      take_pair(region_id, slot, quarantine);
    end else begin
      take_away(region_id, slot, quarantine);
    end
  endfunction

  // Mark one slot used with no rule, as a slot stuck after a failed release would be
  function automatic void stick(int region_id, int slot);
    push(SYNC_ALLOC, region_id, slot, 0, 0, '0, 0);
    check(!used[slot], $sformatf("stuck slot %0d already used", slot));
    used[slot] = 1'b1;
    quarantined[slot] = 1'b0;
  endfunction

  // Work out the plan from the reference tables
  function automatic expect_t predict(command_t command);
    expect_t result;
    bit      duplicate;
    int      chain_count;
    int      chain_slot  [MOVE_MAX];
    int      desc_count;
    int      desc_slot   [MOVE_MAX];
    bit      lo_valid;
    int      lo;
    bit      hi_valid;
    int      hi;
    int      up_free;
    int      down_free;
    int      up_list     [MOVE_MAX];
    int      down_list   [MOVE_MAX];
    int      edge_slot;
    int      region_id;
    region_id = command.region;
    result.reason = command.reason;
    result.target = NO_SLOT;
    result.first_dst = NO_SLOT;
    result.move_count = 0;
    result.up_cost = 0;
    result.down_cost = 0;
    result.up = 1'b0;
    result.down = 1'b0;
    result.desc_expected = 1'b0;
    result.desc_slot = 0;
    result.desc_count = 0;
    if ((command.opcode != OPC_INSERT) || (command.reason != RSN_OK)) return result;

    // Window, then a free slot inside it
    if (command.acl) begin
      band_window(region_id, int'(command.rule_priority), lo_valid, lo, hi_valid, hi);
      result.target = place(region_id, lo_valid, lo, hi_valid, hi,
                            acl_target(region_id, int'(command.rule_priority)));
    end else begin
      walk(region_id, command.prefix, command.prefix_len, duplicate, chain_count, chain_slot,
           lo_valid, lo, hi_valid, hi);
      if (duplicate) begin
        result.reason = RSN_DUPLICATE_PREFIX;
        return result;
      end
      result.target =
          place(region_id, lo_valid, lo, hi_valid, hi, route_target(region_id, command.prefix_len));
    end
    if (result.target != NO_SLOT) begin
      result.first_dst = result.target;
      return result;
    end

    // Nearest free slots above and below the window
    up_free   = NO_SLOT;
    down_free = NO_SLOT;
    for (
        int slot = hi_valid ? hi : region_last(region_id) + 1;
        slot <= region_last(region_id);
        slot++
    ) begin
      if (slot_free(region_id, slot)) begin
        up_free = slot;
        break;
      end
    end
    for (
        int slot = lo_valid ? lo : region_first(region_id) - 1;
        slot >= region_first(region_id);
        slot--
    ) begin
      if (slot_free(region_id, slot)) begin
        down_free = slot;
        break;
      end
    end
    result.up   = (up_free != NO_SLOT);
    result.down = (down_free != NO_SLOT);
    if (!result.up && !result.down) begin
      result.reason = RSN_REGION_FULL;
      return result;
    end

    // Sources of each direction, in move order
    if (command.acl) begin
      if (result.up) begin
        for (int other = int'(command.rule_priority) + 1; other < PRIORITY_COUNT; other++) begin
          edge_slot = band_edge(region_id, other, 1'b1);
          if (edge_slot != NO_SLOT) begin
            if (edge_slot > up_free) break;
            up_list[result.up_cost] = edge_slot;
            result.up_cost++;
          end
        end
        for (int index = 0; index < result.up_cost / 2; index++) begin
          edge_slot = up_list[index];
          up_list[index] = up_list[result.up_cost-1-index];
          up_list[result.up_cost-1-index] = edge_slot;
        end
      end
      if (result.down) begin
        for (int other = int'(command.rule_priority) - 1; other >= 0; other--) begin
          edge_slot = band_edge(region_id, other, 1'b0);
          if (edge_slot != NO_SLOT) begin
            if (edge_slot < down_free) break;
            down_list[result.down_cost] = edge_slot;
            result.down_cost++;
          end
        end
        for (int index = 0; index < result.down_cost / 2; index++) begin
          edge_slot = down_list[index];
          down_list[index] = down_list[result.down_cost-1-index];
          down_list[result.down_cost-1-index] = edge_slot;
        end
      end
    end else begin
      if (result.up) begin
        for (int index = 0; index < chain_count; index++) begin
          if (chain_slot[index] < up_free) begin
            up_list[result.up_cost] = chain_slot[index];
            result.up_cost++;
          end
        end
      end
      if (result.down) begin
        descend(region_id, command.prefix, command.prefix_len, desc_count, desc_slot);
        for (int index = 0; index < desc_count; index++) begin
          if (desc_slot[index] > down_free) begin
            result.down_cost++;
          end
        end
        for (int index = 0; index < result.down_cost; index++) begin
          down_list[index] = desc_slot[result.down_cost-1-index];
        end
        result.desc_expected = 1'b1;
        result.desc_slot = down_free;
        result.desc_count = result.up ? result.up_cost : MOVE_MAX - chain_count;
      end
    end

    // Take the cheaper direction, up on a tie
    if (result.up && (!result.down || (result.up_cost <= result.down_cost))) begin
      result.first_dst  = up_free;
      result.move_count = result.up_cost;
      for (int index = 0; index < result.up_cost; index++) result.source[index] = up_list[index];
    end else begin
      result.first_dst  = down_free;
      result.move_count = result.down_cost;
      for (int index = 0; index < result.down_cost; index++) begin
        result.source[index] = down_list[index];
      end
    end
    result.target = (result.move_count == 0) ? result.first_dst :
        result.source[result.move_count-1];
    return result;
  endfunction

`ifndef PLAN_REAL_UNITS
  // Trie responder: walk and max-descendant chain from the reference prefixes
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
      end else if (trie_beat < trie_beats) begin
        if ((step(trie_random) % 4) != 0) begin
          trie.chain_valid = 1'b1;
          trie.chain_slot  = TB_SLOT_W'(trie_slot[trie_beat]);
          trie.chain_node  = NODE_W'(trie_beat + 1);
          trie_beat++;
        end
      end else begin
        trie.rsp_valid = 1'b1;
        trie.rsp_duplicate = trie_duplicate;
        trie.rsp_uncorrectable = trie_uncorrectable;
        trie.rsp_lo_valid = trie_lo_valid;
        trie.rsp_lo = TB_SLOT_W'(trie_lo);
        trie.rsp_hi_valid = trie_hi_valid;
        trie.rsp_hi = TB_SLOT_W'(trie_hi);
        trie.rsp_node = NODE_W'(step(trie_random) % NODE_COUNT);
        trie.rsp_full = 1'b0;
        trie.rsp_capped = trie_capped;
        trie_busy = 1'b0;
      end
    end else begin
      trie.req_ready = (step(trie_random) % 4) != 0;
      if (trie.req_valid && trie.req_ready) begin
        check(!current.acl && (current.opcode == OPC_INSERT),
              "trie request without a route insert");
        check(trie.req_region == REGION_W'(current.region), "trie request region differs");
        check(trie.req_len == PREFIX_LEN_W'(current.prefix_len), "trie request length differs");
        check(trie.req_prefix == current.prefix, "trie request prefix differs");
        trie_busy = 1'b1;
        trie_wait = step(trie_random) % (LATENCY_MAX + 1);
        trie_beat = 0;
        trie_capped = 1'b0;
        trie_duplicate = 1'b0;
        trie_lo_valid = 1'b0;
        trie_hi_valid = 1'b0;
        trie_lo = 0;
        trie_hi = 0;
        if (trie.req_op == TRIE_WALK) begin
          walk(current.region, current.prefix, current.prefix_len, trie_duplicate, trie_beats,
               trie_slot, trie_lo_valid, trie_lo, trie_hi_valid, trie_hi);
          trie_uncorrectable = break_walk;
          break_walk = 1'b0;
        end else begin
          int count;
          int chain_slot[MOVE_MAX];
          check(trie.req_op == TRIE_MAX_DESC, "trie request is neither walk nor max-descendant");
          descend(current.region, current.prefix, current.prefix_len, count, chain_slot);
          trie_beats = 0;
          for (int index = 0; index < count; index++) begin
            if (chain_slot[index] <= int'(trie.req_slot)) break;
            if (trie_beats == int'(trie.req_count)) begin
              trie_capped = 1'b1;
              break;
            end
            trie_slot[trie_beats] = chain_slot[index];
            trie_beats++;
          end
          trie_uncorrectable = break_desc;
          break_desc = 1'b0;
        end
      end
    end
  end

  // Free map responder: searches, band window and next band from the reference tables
  always begin
    @(negedge clk);
    #1;
    free.rsp_valid = 1'b0;
    if (!rst_n) begin
      free.req_ready = 1'b0;
      free_busy = 1'b0;
    end else if (free_busy) begin
      free.req_ready = 1'b0;
      if (free_wait > 0) begin
        free_wait--;
      end else begin
        free.rsp_valid = 1'b1;
        free.rsp_found = free_found;
        free.rsp_slot = TB_SLOT_W'(free_slot);
        free.rsp_lo_valid = free_lo_valid;
        free.rsp_lo = TB_SLOT_W'(free_lo);
        free.rsp_hi_valid = free_hi_valid;
        free.rsp_hi = TB_SLOT_W'(free_hi);
        free.rsp_priority = PRIORITY_W'(free_priority);
        free.rsp_uncorrectable = free_uncorrectable;
        free_busy = 1'b0;
      end
    end else begin
      free.req_ready = (step(free_random) % 3) != 0;
      if (free.req_valid && free.req_ready) begin
        int region_id;
        int lo;
        int hi;
        region_id = int'(free.req_region);
        lo = int'(free.req_lo);
        hi = int'(free.req_hi);
        free_busy = 1'b1;
        free_wait = step(free_random) % (LATENCY_MAX + 1);
        free_found = 1'b0;
        free_slot = 0;
        free_lo_valid = 1'b0;
        free_lo = 0;
        free_hi_valid = 1'b0;
        free_hi = 0;
        free_priority = 0;
        free_uncorrectable = 1'b0;
        check(free.req_region == REGION_W'(current.region), "free map request region differs");
        case (free.req_op)
          FREE_FIND: begin
            check(lo <= hi, $sformatf("search range %0d..%0d is empty", lo, hi));
            check((lo >= region_first(region_id)) && (hi <= region_last(region_id)), $sformatf(
                  "search range %0d..%0d leaves the region", lo, hi));
            // Slots in quarantine are not used, so they are found as free. A pair search
            // takes head slots whose two slots match.
            check(free.req_pair == (current.acl && current.wide), $sformatf(
                  "search pair flag %0d for a %s insert",
                  free.req_pair,
                  current.wide ? "wide" : "narrow"
                  ));
            for (int offset = 0; offset <= hi - lo; offset++) begin
              int slot;
              slot = free.req_first ? lo + offset : hi - offset;
              if (!free.req_pair && (used[slot] == free.req_used)) begin
                free_found = 1'b1;
                free_slot  = slot;
                break;
              end
              if (free.req_pair && ((slot % 2) == 0) && (used[slot] == free.req_used) &&
                  (used[slot+1] == free.req_used)) begin
                free_found = 1'b1;
                free_slot  = slot;
                break;
              end
            end
            if (free.req_used && break_rule) begin
              free_uncorrectable = 1'b1;
              break_rule = 1'b0;
            end else if (!free.req_used && break_find && (find_skip > 0)) begin
              find_skip--;
            end else if (!free.req_used && break_find) begin
              free_uncorrectable = 1'b1;
              break_find = 1'b0;
            end
          end
          FREE_BAND_WINDOW: begin
            check(current.acl, "band window for a route insert");
            check(free.req_priority == current.rule_priority, "band window priority differs");
            band_window(region_id, int'(free.req_priority), free_lo_valid, free_lo, free_hi_valid,
                        free_hi);
            free_uncorrectable = break_band_window;
            break_band_window  = 1'b0;
          end
          FREE_BAND_NEXT: begin
            int from;
            check(current.acl, "next band for a route insert");
            from = int'(free.req_priority);
            if (free.req_first) begin
              for (int other = from + 1; other < PRIORITY_COUNT; other++) begin
                if (band_count[region_id][other] > 0) begin
                  free_found = 1'b1;
                  free_priority = other;
                  break;
                end
              end
            end else begin
              for (int other = from - 1; other >= 0; other--) begin
                if (band_count[region_id][other] > 0) begin
                  free_found = 1'b1;
                  free_priority = other;
                  break;
                end
              end
            end
            if (free_found) begin
              free_lo = band_first[region_id][free_priority];
              free_hi = band_last[region_id][free_priority];
            end
            free_uncorrectable = break_band_next;
            break_band_next = 1'b0;
          end
          default: begin
            check(1'b0, $sformatf("unexpected free map op %s", free.req_op.name()));
          end
        endcase
      end
    end
  end

`endif

`ifdef PLAN_REAL_UNITS
  // Real free map and trie; the update engine's ports replay the reference tables into them
  logic units_rst_n;

  initial units_rst_n = 1'b0;
  atc_free_if #(.SLOT_COUNT(TB_SLOT_COUNT)) shuf_free ();
  atc_trie_if #(
      .SLOT_COUNT(TB_SLOT_COUNT),
      .KEY_WIDTH (TB_KEY_WIDTH)
  ) shuf_trie ();
  atc_usage_if #(.SLOT_COUNT(TB_SLOT_COUNT)) usage ();
  atc_init_if init ();
  atc_held_if #(.SLOT_COUNT(TB_SLOT_COUNT)) held ();
  atc_sweep_hold_if #(.SLOT_COUNT(TB_SLOT_COUNT)) sweep_hold ();
  atc_fault_if free_fault ();
  atc_fault_if trie_fault ();
  atc_walk_if walk_free ();
  atc_walk_if walk_trie ();

  assign init.arb_done = 1'b1;
  assign init.arb_error = 1'b0;
  assign init.shadow_done = 1'b1;
  assign free_fault.rec_ready = 1'b1;
  assign trie_fault.rec_ready = 1'b1;
  assign shuf_free.q_slot = '0;
  assign shuf_free.q_pair = 1'b0;
  assign walk_free.req_valid = 1'b0;
  assign walk_free.req_ram = WALK_BAND;
  assign walk_free.req_row = '0;
  assign walk_trie.req_valid = 1'b0;
  assign held.rd_valid = 1'b0;
  assign held.rd_slot = '0;
  assign sweep_hold.valid = 1'b0;
  assign sweep_hold.slot = '0;
  assign sweep_hold.lost = 1'b0;
  assign walk_trie.req_ram = WALK_TRIE;
  assign walk_trie.req_row = '0;

  atc_free #(
      .SLOT_COUNT(TB_SLOT_COUNT)
  ) u_free (
      .clk       (clk),
      .rst_n     (units_rst_n),
      .plan_port (free),
      .shuf_port (shuf_free),
      .usage     (usage),
      .region    (region),
      .init      (init),
      .held      (held),
      .sweep_hold(sweep_hold),
      .walk      (walk_free),
      .fault     (free_fault)
  );

  atc_trie #(
      .SLOT_COUNT(TB_SLOT_COUNT),
      .KEY_WIDTH (TB_KEY_WIDTH)
  ) u_trie (
      .clk      (clk),
      .rst_n    (units_rst_n),
      .plan_port(trie),
      .shuf_port(shuf_trie),
      .usage    (usage),
      .region   (region),
      .init     (init),
      .walk     (walk_trie),
      .fault    (trie_fault)
  );

  // Reset the real units once and wait for their start-up sweeps
  task automatic units_start();
    int waited;
    shuf_free.req_valid = 1'b0;
    shuf_free.req_op = FREE_FIND;
    shuf_trie.req_valid = 1'b0;
    shuf_trie.req_op = TRIE_WALK;
    repeat (3) @(negedge clk);
    units_rst_n = 1'b1;
    waited = 0;
    while (!(init.free_done && init.trie_done)) begin
      @(negedge clk);
      waited++;
      if (waited > OUTPUT_TIMEOUT) $fatal(1, "plan: free map and trie never finished start-up");
    end
    $display("plan: real free map and trie started after %0d cycles", waited);
  endtask

  // Run one request on the free map's update port
  task automatic free_request(atc_free_op_e op, int region_id, int slot, int rule_priority,
                              bit pair = 1'b0);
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
    shuf_free.req_pair = pair;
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
      if (waited > OUTPUT_TIMEOUT) $fatal(1, "plan: free map did not answer %s", op.name());
    end
    check(!shuf_free.rsp_uncorrectable, $sformatf("free map %s uncorrectable", op.name()));
  endtask

  // Run one request on the trie's update port and return the node it names
  task automatic trie_request(atc_trie_op_e op, int region_id, prefix_t prefix, int prefix_len,
                              int slot, int node, output int rsp_node);
    int waited;
    @(negedge clk);
    shuf_trie.req_valid = 1'b1;
    shuf_trie.req_op = op;
    shuf_trie.req_region = REGION_W'(region_id);
    shuf_trie.req_prefix = prefix;
    shuf_trie.req_len = PREFIX_LEN_W'(prefix_len);
    shuf_trie.req_slot = TB_SLOT_W'(slot);
    shuf_trie.req_node = NODE_W'(node);
    shuf_trie.req_count = '0;
    #1;
    while (!shuf_trie.req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    shuf_trie.req_valid = 1'b0;
    waited = 0;
    while (!shuf_trie.rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > OUTPUT_TIMEOUT) $fatal(1, "plan: trie did not answer %s", op.name());
    end
    rsp_node = int'(shuf_trie.rsp_node);
    check(!shuf_trie.rsp_uncorrectable && !shuf_trie.rsp_full && !shuf_trie.rsp_duplicate,
          $sformatf("trie %s refused", op.name()));
  endtask

  // Replay the queued table changes into the real units
  task automatic sync_units();
    sync_t change;
    int    node;
    while (sync_queue.size() > 0) begin
      change = sync_queue.pop_front();
      case (change.kind)
        SYNC_ALLOC: free_request(FREE_ALLOC, change.region, change.slot, 0);
        SYNC_ALLOC_PAIR: free_request(FREE_ALLOC, change.region, change.slot, 0, 1'b1);
        SYNC_RELEASE: free_request(FREE_RELEASE, change.region, change.slot, 0);
        SYNC_BAND_ADD:
        free_request(FREE_BAND_ADD, change.region, change.slot, change.rule_priority);
        SYNC_BAND_REMOVE:
        free_request(FREE_BAND_REMOVE, change.region, change.slot, change.rule_priority);
        SYNC_TRIE_INSERT: begin
          trie_request(TRIE_INSERT, change.region, change.prefix, change.prefix_len, change.slot, 0,
                       node);
          route_node[change.slot] = node;
        end
        SYNC_TRIE_DELETE: begin
          trie_request(TRIE_DELETE, change.region, '0, 0, 0, route_node[change.slot], node);
        end
        SYNC_TRIE_MOVE: begin
          trie_request(TRIE_SET_SLOT, change.region, '0, 0, change.slot,
                       route_node[change.from_slot], node);
          route_node[change.slot] = route_node[change.from_slot];
        end
        default: check(1'b0, "unknown table change");
      endcase
    end
  endtask
`else
  task automatic units_start();
  endtask

  task automatic sync_units();
    sync_queue.delete();
  endtask
`endif

  // Plan sink: read every move source while the plan waits, then take it under backpressure
  always begin
    @(negedge clk);
    #1;
    if (!rst_n) begin
      plan.ready = 1'b0;
      plan.move_index = '0;
      read_position = 0;
    end else if (plan.valid && (read_position < int'(plan.move_count)) &&
                 (read_position < MOVE_MAX)) begin
      plan.ready = 1'b0;
      plan.move_index = MOVE_INDEX_W'(read_position);
      #1;
      read_source[read_position] = int'(plan.move_src);
      read_position++;
    end else begin
      plan.ready = !sink_hold && ((step(sink_random) % 3) != 0);
      plan.move_index = MOVE_INDEX_W'(step(sink_random));
      #1;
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
        got.wide = plan.wide;
        got.extended = plan.extended;
        got.ext_index = plan.ext_index;
        got.tail_key = plan.tail_key;
        got.tail_mask = plan.tail_mask;
        got.prefix = plan.prefix;
        got.prefix_len = plan.prefix_len;
        got.slot = plan.slot;
        got.target = plan.target;
        got.move_count = int'(plan.move_count);
        got.first_dst = plan.first_dst;
        for (int index = 0; index < read_position; index++) begin
          got.source[index] = read_source[index];
        end
        read_position = 0;
        got_count++;
      end
    end
    if (!rst_n) begin
      check(!plan.valid, "plan offered during reset");
      check(!cmd.ready, "command ready during reset");
    end
  end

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
    cmd.wide = command.wide;
    cmd.extended = command.extended;
    cmd.ext_index = command.ext_index;
    cmd.tail_key = command.tail_key;
    cmd.tail_mask = command.tail_mask;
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

  // Build a command with random fields
  function automatic command_t new_command(int region_id, atc_opcode_e opcode);
    command_t command;
    command.index = CMD_INDEX_W'(next_index);
    next_index++;
    command.opcode = opcode;
    command.reason = RSN_OK;
    command.region = region_id;
    command.acl = region_acl[region_id];
    command.handle_field = 16'(draw(65536));
    command.handle = HANDLE_W'(draw(HANDLE_COUNT));
    command.rule_priority = PRIORITY_W'(draw(PRIORITY_COUNT));
    command.action = step(main_random);
    command.key = draw_wide();
    command.mask = draw_wide();
    command.wide = region_wide[region_id];
    command.extended = region_wide[region_id] && (opcode inside {OPC_INSERT, OPC_READ});
    command.ext_index = CMD_INDEX_W'(draw(65536));
    command.tail_key = draw_wide();
    command.tail_mask = draw_wide();
    command.prefix_len = draw(region_width[region_id] + 1);
    command.prefix = cut(prefix_t'(draw_wide()), command.prefix_len);
    command.slot = TB_SLOT_W'(draw(TB_SLOT_COUNT));
    return command;
  endfunction

  function automatic command_t route_insert(int region_id, prefix_t prefix, int prefix_len);
    command_t command;
    command = new_command(region_id, OPC_INSERT);
    command.prefix = cut(prefix, prefix_len);
    command.prefix_len = prefix_len;
    return command;
  endfunction

  function automatic command_t acl_insert(int region_id, int rule_priority);
    command_t command;
    command = new_command(region_id, OPC_INSERT);
    command.rule_priority = PRIORITY_W'(rule_priority);
    return command;
  endfunction

  // Compare the plan with the command and the expected outcome
  function automatic void compare(command_t command, expect_t expected, int desc_before);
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
    check(got.wide == command.wide, {tag, ": wide flag differs"});
    check(got.extended == command.extended, {tag, ": extended flag differs"});
    check(got.ext_index == command.ext_index, {tag, ": EXTENSION index differs"});
    check(got.tail_key == command.tail_key, {tag, ": tail key differs"});
    check(got.tail_mask == command.tail_mask, {tag, ": tail mask differs"});
    check(got.prefix == command.prefix, {tag, ": prefix differs"});
    check(got.prefix_len == PREFIX_LEN_W'(command.prefix_len), {tag, ": prefix length differs"});
    check(got.slot == command.slot, {tag, ": slot differs"});
    if (expected.reason != RSN_OK) begin
      check(got.move_count == 0, {tag, ": moves planned for a refused insert"});
      return;
    end
    if (command.opcode != OPC_INSERT) return;
    check(got.target == TB_SLOT_W'(expected.target), $sformatf(
          "%s: target %0d, expected %0d", tag, got.target, expected.target));
    check(got.first_dst == TB_SLOT_W'(expected.first_dst), $sformatf(
          "%s: first destination %0d, expected %0d", tag, got.first_dst, expected.first_dst));
    check(got.move_count == expected.move_count, $sformatf(
          "%s: %0d moves, expected %0d (up %0d, down %0d)",
          tag,
          got.move_count,
          expected.move_count,
          expected.up_cost,
          expected.down_cost
          ));
    if (got.move_count == expected.move_count) begin
      for (int index = 0; index < expected.move_count; index++) begin
        check(got.source[index] == expected.source[index], $sformatf(
              "%s: move %0d from %0d, expected %0d",
              tag,
              index,
              got.source[index],
              expected.source[index]
              ));
      end
    end
    if (expected.desc_expected) begin
      check(desc_requests == desc_before + 1, {tag, ": no max-descendant request"});
      check(desc_slot_seen == expected.desc_slot, $sformatf(
            "%s: max-descendant above %0d, expected %0d", tag, desc_slot_seen, expected.desc_slot));
      check(desc_count_seen == expected.desc_count, $sformatf(
            "%s: max-descendant count %0d, expected %0d", tag, desc_count_seen, expected.desc_count
            ));
    end else begin
      check(desc_requests == desc_before, {tag, ": unexpected max-descendant request"});
    end
  endfunction

  // Route order: every prefix below each of its ancestors
  function automatic void check_route_order(int region_id, int slot);
    for (int other = region_first(region_id); other <= region_last(region_id); other++) begin
      if (route_valid[other] && (other != slot)) begin
        if (covers(
                route_prefix[other], route_len[other], route_prefix[slot], route_len[slot]
            )) begin
          check(other > slot, $sformatf(
                "ancestor at %0d lies below its descendant at %0d", other, slot));
        end
        if (covers(
                route_prefix[slot], route_len[slot], route_prefix[other], route_len[other]
            )) begin
          check(other < slot, $sformatf(
                "descendant at %0d lies above its ancestor at %0d", other, slot));
        end
      end
    end
  endfunction

  // ACL order: priorities never fall with the slot
  function automatic void check_acl_order(int region_id);
    int highest;
    highest = 0;
    for (int slot = region_first(region_id); slot <= region_last(region_id); slot++) begin
      if (pair_region(region_id) && (band[slot] != NO_BAND)) begin
        check(((slot % 2) == 0) && used[slot] && used[slot+1], $sformatf(
              "wide rule at %0d is not a whole aligned pair", slot));
      end
      if (used[slot] && (!pair_region(region_id) || (band[slot] != NO_BAND))) begin
        check(band[slot] >= highest, $sformatf(
              "priority %0d at %0d after priority %0d", band[slot], slot, highest));
        if (band[slot] > highest) highest = band[slot];
      end
    end
  endfunction

  // Carry out the plan on the reference tables as the update engine would, then check the order
  function automatic void apply(command_t command);
    int region_id;
    int destination;
    region_id = command.region;
    if (quarantined[got.first_dst]) quarantine_targets++;
    destination = int'(got.first_dst);
    for (int index = 0; index < got.move_count; index++) begin
      int source;
      source = got.source[index];
      check(slot_free(region_id, destination), $sformatf(
            "move %0d into used slot %0d", index, destination));
      check(used[source] && (band[source] != NO_BAND || !command.acl), $sformatf(
            "move %0d from free slot %0d", index, source));
      if (command.acl) begin
        int rule_priority;
        rule_priority = band[source];
        take_rule(region_id, source, 1'b1);
        put_rule(region_id, destination, rule_priority);
      end else begin
        prefix_t prefix;
        int      prefix_len;
        prefix = route_prefix[source];
        prefix_len = route_len[source];
        push(SYNC_ALLOC, region_id, destination, 0, 0, '0, 0);
        push(SYNC_TRIE_MOVE, region_id, destination, source, 0, '0, 0);
        push(SYNC_RELEASE, region_id, source, 0, 0, '0, 0);
        clear_slot(region_id, source, 1'b1);
        place_route(destination, prefix, prefix_len);
        check_route_order(region_id, destination);
      end
      destination = source;
    end
    check(int'(got.target) == destination, "target is not the slot the last move left");
    if (command.acl) begin
      put_rule(region_id, int'(got.target), int'(command.rule_priority));
      check_acl_order(region_id);
    end else begin
      put_route(int'(got.target), command.prefix, command.prefix_len);
      check_route_order(region_id, int'(got.target));
    end
  endfunction

  // Run one command through the unit, check its plan and carry it out
  task automatic run(command_t command, output expect_t expected);
    int count_before;
    int desc_before;
    int waited;
    int free_before;
    sync_units();
    current = command;
    expected = predict(command);
    count_before = got_count;
    desc_before = desc_requests;
    free_before = free_requests;
    offer(command, 1'b0, waited);
    waited = 0;
    while (got_count == count_before) begin
      @(negedge clk);
      waited++;
      if (waited > OUTPUT_TIMEOUT) $fatal(1, "plan: no plan for command %0d", command.index);
    end
    plan_cycles = waited;
    compare(command, expected, desc_before);
    if ((command.opcode != OPC_INSERT) || (command.reason != RSN_OK)) begin
      check(free_requests == free_before, "free map asked for a passed-through command");
    end
    if ((command.opcode == OPC_INSERT) && (command.reason == RSN_OK)) begin
      if (expected.reason == RSN_REGION_FULL) begin
        check(free_in_region(command.region) == 0, "REGION_FULL with a free slot in the region");
        full_count++;
        if (command.wide) wide_full++;
      end
      if ((expected.reason == RSN_OK) && (got.reason == RSN_OK)) begin
        placed_count++;
        moves_total += got.move_count;
        if (got.move_count > moves_max) moves_max = got.move_count;
        if (expected.up && expected.down && (expected.up_cost == expected.down_cost)) tie_plans++;
        if (got.move_count > 0) begin
          if (got.first_dst > got.target) up_plans++;
          else down_plans++;
        end
        if (command.wide) begin
          wide_placed++;
          if (got.move_count > 0 && got.first_dst > got.target) wide_up_plans++;
          if (got.move_count > 0 && got.first_dst < got.target) wide_down_plans++;
          if (expected.up && expected.down && (expected.up_cost == expected.down_cost)) begin
            wide_tie_plans++;
          end
        end
        if (expected.desc_expected && expected.up && (expected.down_cost > expected.up_cost)) begin
          capped_plans++;
        end
        apply(command);
      end
    end
  endtask

  // Prefix sharing a random number of top bits with a root, random below
  function automatic prefix_t branch(prefix_t root, int width);
    int shared;
    shared = draw(width + 1);
    return (root & ~(prefix_t'('1) >> shared)) |
        (prefix_t'(draw_wide()) & (prefix_t'('1) >> shared) & ~(prefix_t'('1) >> width));
  endfunction

  // Fill a route region with a legal layout: longer prefixes first, free slots scattered
  task automatic fill_route(int region_id, int percent, int roots);
    prefix_t prefix    [TB_SLOT_COUNT];
    int      prefix_len[TB_SLOT_COUNT];
    int      count;
    int      width;
    prefix_t root      [            8];
    int      slot;
    int      placed;
    width = region_width[region_id];
    for (int index = 0; index < roots; index++) root[index] = prefix_t'(draw_wide());
    count = 0;
    while (count < (region_size[region_id] * percent) / 100) begin
      prefix_t candidate;
      int      candidate_len;
      bit      seen;
      candidate_len = draw(width + 1);
      candidate = cut(branch(root[draw(roots)], width), candidate_len);
      seen = 1'b0;
      for (int index = 0; index < count; index++) begin
        if ((prefix_len[index] == candidate_len) && (prefix[index] == candidate)) seen = 1'b1;
      end
      if (!seen) begin
        prefix[count] = candidate;
        prefix_len[count] = candidate_len;
        count++;
      end
    end
    slot   = region_first(region_id);
    placed = 0;
    for (int length = PREFIX_W; length >= 0; length--) begin
      for (int index = 0; index < count; index++) begin
        if (prefix_len[index] == length) begin
          while ((draw(
              100
          ) >= percent) && (region_last(
              region_id
          ) - slot + 1 > count - placed)) begin
            slot++;
          end
          put_route(slot, prefix[index], length);
          slot++;
          placed++;
        end
      end
    end
  endtask

  // Fill an ACL region in priority order with free slots scattered
  task automatic fill_acl(int region_id, int percent);
    int rule_priority;
    rule_priority = 0;
    for (
        int slot = region_first(region_id);
        slot <= region_last(region_id);
        slot += pair_region(region_id) ? 2 : 1
    ) begin
      if (draw(100) < percent) begin
        if (draw(3) == 0) rule_priority += draw(6);
        if (rule_priority > PRIORITY_COUNT - 1) rule_priority = PRIORITY_COUNT - 1;
        put_rule(region_id, slot, rule_priority);
      end
    end
  endtask

  // Empty one region of the reference tables
  function automatic void clear_region(int region_id);
    for (int slot = region_first(region_id); slot <= region_last(region_id); slot++) begin
      if (used[slot]) take_rule(region_id, slot, 1'b0);
      quarantined[slot] = 1'b0;
    end
    for (int rule_priority = 0; rule_priority < PRIORITY_COUNT; rule_priority++) begin
      band_count[region_id][rule_priority] = 0;
    end
  endfunction

  // Pick a used slot of a region, if any
  function automatic int pick_used(int region_id);
    int start;
    int size;
    size  = region_size[region_id];
    start = draw(size);
    for (int offset = 0; offset < size; offset++) begin
      int slot;
      slot = region_first(region_id) + ((start + offset) % size);
      if (used[slot] && (!pair_region(region_id) || (band[slot] != NO_BAND))) return slot;
    end
    return NO_SLOT;
  endfunction

  // Chain /first_len to /last_len along one prefix, placed at consecutive slots from a start
  function automatic prefix_t chain_prefix(int width);
    return prefix_t'(128'hA5C3_0F96_1234_5678_9ABC_DEF0_0F1E_2D3C) & ~(prefix_t'('1) >> width);
  endfunction

  // Route chain shifted its whole length, up and down
  task automatic chain_cases();
    command_t command;
    expect_t  expected;
    prefix_t  along;
    prefix_t  other;
    int       first;
    int       last;
    $display("plan: route chain shifted whole, up and down");
    along = chain_prefix(32);
    other = ~along & ~(prefix_t'('1) >> 32);
    first = region_first(R_CHAIN);
    last  = region_last(R_CHAIN);

    // Up: /0 to /31 at the top under the only free slot, others below, then insert /32
    clear_region(R_CHAIN);
    for (int length = 0; length < 32; length++) put_route(last - 1 - length, along, length);
    for (int slot = first; slot < last - 32; slot++) begin
      put_route(slot, cut(other ^ (prefix_t'(slot) << 96), 32), 32);
    end
    command = route_insert(R_CHAIN, along, 32);
    run(command, expected);
    check(got.reason == RSN_OK && got.move_count == 32, $sformatf(
          "up chain: %0d moves, expected 32", got.move_count));
    $display("plan: up chain planned %0d moves in %0d cycles", got.move_count, plan_cycles);
    check(got.first_dst == TB_SLOT_W'(last), "up chain does not open the top slot");

    // Down: /1 to /32 at the top, others below, the only free slot at the bottom, then insert /0
    clear_region(R_CHAIN);
    for (int length = 1; length <= 32; length++) put_route(last - (length - 1), along, length);
    for (int slot = first + 1; slot <= last - 32; slot++) begin
      put_route(slot, cut(other ^ (prefix_t'(slot) << 96), 32), 32);
    end
    command = route_insert(R_CHAIN, along, 0);
    run(command, expected);
    check(got.reason == RSN_OK && got.move_count == 32, $sformatf(
          "down chain: %0d moves, expected 32", got.move_count));
    $display("plan: down chain planned %0d moves in %0d cycles", got.move_count, plan_cycles);
    check(got.first_dst == TB_SLOT_W'(first), "down chain does not open the bottom slot");
    check(got.target == TB_SLOT_W'(last), "down chain target is not the top slot");

    // Full region: nothing places, then one slot freed anywhere places with moves
    command = route_insert(R_CHAIN, other, 8);
    run(command, expected);
    check(got.reason == RSN_REGION_FULL, "full region did not report REGION_FULL");
    take_away(R_CHAIN, first + 20, 1'b1);
    command = route_insert(R_CHAIN, other, 8);
    run(command, expected);
    check(got.reason == RSN_OK, "region with one quarantined free slot refused an insert");

    // IPv6: /0 to /127 above the only free slot below them, then insert /128
    $display("plan: IPv6 chain of 128 ancestors");
    clear_region(R_IPV6);
    along = chain_prefix(128);
    for (int length = 0; length < 128; length++) begin
      put_route(region_last(R_IPV6) - 1 - length, along, length);
    end
    for (int slot = region_first(R_IPV6); slot < region_last(R_IPV6) - 128; slot++) begin
      put_route(slot, cut(~along ^ (prefix_t'(slot) << 64), 128), 128);
    end
    command = route_insert(R_IPV6, along, 128);
    run(command, expected);
    check(got.reason == RSN_OK && got.move_count == 128, $sformatf(
          "IPv6 chain: %0d moves, expected 128", got.move_count));
    $display("plan: IPv6 chain planned %0d moves in %0d cycles", got.move_count, plan_cycles);
    clear_region(R_IPV6);
  endtask

  // Unrelated host route that fills a slot of the chain region
  function automatic void filler(int slot);
    put_route(slot, cut(~chain_prefix(32) ^ (prefix_t'(slot) << 96), 32), 32);
  endfunction

  // Chain region around an insert of /20: descendants and a free slot below, ancestors and one above
  function automatic void direction_setup(int up_cost, int down_cost);
    prefix_t along;
    int      middle;
    along  = chain_prefix(32);
    middle = region_first(R_CHAIN) + 32;
    clear_region(R_CHAIN);
    for (int index = 0; index < down_cost; index++)
    put_route(middle - 1 - index, along, 21 + index);
    for (int slot = region_first(R_CHAIN); slot < middle - 1 - down_cost; slot++) filler(slot);
    for (int index = 0; index < up_cost; index++) put_route(middle + index, along, 19 - index);
    for (int slot = middle + up_cost + 1; slot <= region_last(R_CHAIN); slot++) filler(slot);
  endfunction

  // Cheaper direction, ties and the capped down walk
  task automatic direction_cases();
    command_t command;
    expect_t  expected;
    $display("plan: cheaper direction and ties");
    for (int up_cost = 1; up_cost <= 6; up_cost++) begin
      for (int down_cost = 1; down_cost <= 6; down_cost++) begin
        direction_setup(up_cost, down_cost);
        command = route_insert(R_CHAIN, chain_prefix(32), 20);
        run(command, expected);
        check(got.reason == RSN_OK, "direction case refused");
        check(got.move_count == ((up_cost <= down_cost) ? up_cost : down_cost), $sformatf(
              "up %0d down %0d: %0d moves", up_cost, down_cost, got.move_count));
        check((got.first_dst > got.target) == (up_cost <= down_cost), $sformatf(
              "up %0d down %0d: wrong direction", up_cost, down_cost));
      end
    end
  endtask

  // ACL moves: one per band through every band, up and down
  task automatic band_cases();
    command_t command;
    expect_t  expected;
    int       first;
    int       last;
    $display("plan: ACL moves through 255 bands");
    first = region_first(R_ACL_BANDS);
    last  = region_last(R_ACL_BANDS);

    // Up: bands 1..255 in the low 255 slots, the top slot free, insert priority 0
    clear_region(R_ACL_BANDS);
    for (int rule_priority = 1; rule_priority < PRIORITY_COUNT; rule_priority++) begin
      put_acl(R_ACL_BANDS, first + rule_priority - 1, rule_priority);
    end
    command = acl_insert(R_ACL_BANDS, 0);
    run(command, expected);
    check(got.reason == RSN_OK && got.move_count == 255, $sformatf(
          "ACL up through every band: %0d moves, expected 255", got.move_count));
    $display("plan: ACL up through every band planned %0d moves in %0d cycles", got.move_count,
             plan_cycles);

    // Down: bands 0..254 in the high 255 slots, the bottom slot free, insert priority 255
    clear_region(R_ACL_BANDS);
    for (int rule_priority = 0; rule_priority < PRIORITY_COUNT - 1; rule_priority++) begin
      put_acl(R_ACL_BANDS, first + 1 + rule_priority, rule_priority);
    end
    command = acl_insert(R_ACL_BANDS, 255);
    run(command, expected);
    check(got.reason == RSN_OK && got.move_count == 255, $sformatf(
          "ACL down through every band: %0d moves, expected 255", got.move_count));
    $display("plan: ACL down through every band planned %0d moves in %0d cycles", got.move_count,
             plan_cycles);

    // Full: nothing places
    command = acl_insert(R_ACL_BANDS, 100);
    run(command, expected);
    check(got.reason == RSN_REGION_FULL, "full ACL region did not report REGION_FULL");

    // Bands of several rules, free slot a few bands up and many down
    clear_region(R_ACL_BANDS);
    for (int slot = first; slot <= last; slot++) put_acl(R_ACL_BANDS, slot, (slot - first) / 4);
    take_away(R_ACL_BANDS, first + 2, 1'b1);
    take_away(R_ACL_BANDS, first + 200, 1'b1);
    for (int rule_priority = 1; rule_priority < 64; rule_priority += 7) begin
      command = acl_insert(R_ACL_BANDS, rule_priority);
      run(command, expected);
      check(got.reason == RSN_OK, $sformatf("ACL priority %0d refused", rule_priority));
      if (free_in_region(R_ACL_BANDS) == 0) break;
    end
    clear_region(R_ACL_BANDS);
  endtask

  // Uncorrectable answers end the plan with ECC_ERROR and no moves
  task automatic error_cases();
    command_t command;
    expect_t  expected;
    $display("plan: uncorrectable answers");
    direction_setup(2, 2);
    command = route_insert(R_CHAIN, chain_prefix(32), 20);
    break_walk = 1'b1;
    run_refused(command, RSN_ECC_ERROR);
    command = route_insert(R_CHAIN, chain_prefix(32), 20);
    break_desc = 1'b1;
    run_refused(command, RSN_ECC_ERROR);
    command = route_insert(R_CHAIN, chain_prefix(32), 20);
    break_find = 1'b1;
    run_refused(command, RSN_ECC_ERROR);
    command = route_insert(R_CHAIN, chain_prefix(32), 20);
    break_find = 1'b1;
    find_skip = 1;
    run_refused(command, RSN_ECC_ERROR);
    command = acl_insert(R_ACL, 40);
    break_band_window = 1'b1;
    run_refused(command, RSN_ECC_ERROR);
    clear_region(R_ACL_SMALL);
    fill_acl(R_ACL_SMALL, 100);
    take_away(R_ACL_SMALL, region_first(R_ACL_SMALL), 1'b0);
    command = acl_insert(R_ACL_SMALL, band[region_last(R_ACL_SMALL)]);
    break_band_next = 1'b1;
    run_refused(command, RSN_ECC_ERROR);
    break_rule = 1'b1;
    run_refused(command, RSN_ECC_ERROR);
    clear_region(R_ACL_SMALL);
  endtask

  task automatic run_refused(command_t command, atc_reason_e reason);
    int count_before;
    int waited;
    sync_units();
    current = command;
    count_before = got_count;
    offer(command, 1'b0, waited);
    waited = 0;
    while (got_count == count_before) begin
      @(negedge clk);
      waited++;
      if (waited > OUTPUT_TIMEOUT) $fatal(1, "plan: no plan for command %0d", command.index);
    end
    check(got.reason == reason, $sformatf(
          "command %0d: reason %s, expected %s", command.index, got.reason.name(), reason.name()));
    check(got.move_count == 0, "moves planned with an uncorrectable answer");
    check(
        !break_walk && !break_desc && !break_find && !break_band_next && !break_rule &&
          !break_band_window,
        "injected error was never asked for");
    break_walk = 1'b0;
    break_desc = 1'b0;
    break_find = 1'b0;
    break_band_next = 1'b0;
    break_rule = 1'b0;
    break_band_window = 1'b0;
  endtask

  // Put the unit into reset for a few cycles
  task automatic reset_begin();
    @(negedge clk);
    rst_n = 1'b0;
    cmd.valid = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Offer a command in the first cycle after reset ends and check it is taken there
  task automatic reset_end_with(command_t command);
    expect_t expected;
    int      count_before;
    int      desc_before;
    int      waited;
    sync_units();
    current = command;
    expected = predict(command);
    count_before = got_count;
    desc_before = desc_requests;
    rst_n = 1'b1;
    offer(command, 1'b1, waited);
    check(waited == 0, "command not taken in the first cycle after reset");
    waited = 0;
    while (got_count == count_before) begin
      @(negedge clk);
      waited++;
      if (waited > OUTPUT_TIMEOUT) $fatal(1, "plan: no plan after reset");
    end
    compare(command, expected, desc_before);
    if ((expected.reason == RSN_OK) && (got.reason == RSN_OK) && (command.opcode == OPC_INSERT)) begin
      apply(command);
    end
  endtask

  // Reset in each phase of a plan, then a command in the first cycle after it
  task automatic reset_cases();
    command_t command;
    int       count_before;
    int       desc_before;
    int       waited;
    $display("plan: reset cases");

    // During the walk
    direction_setup(2, 3);
    command = route_insert(R_CHAIN, chain_prefix(32), 20);
    current = command;
    count_before = got_count;
    offer(command, 1'b0, waited);
    while (!trie_busy) @(negedge clk);
    reset_begin();
    reset_end_with(route_insert(R_CHAIN, chain_prefix(32), 20));
    check(got_count == count_before + 1, "command cut by reset in the walk produced a plan");

    // During the max-descendant stream
    direction_setup(5, 5);
    command = route_insert(R_CHAIN, chain_prefix(32), 20);
    current = command;
    count_before = got_count;
    desc_before = desc_requests;
    offer(command, 1'b0, waited);
    waited = 0;
    while ((desc_requests == desc_before) && (waited < OUTPUT_TIMEOUT)) begin
      @(negedge clk);
      waited++;
    end
    check(trie_busy, "max-descendant stream never started");
    reset_begin();
    reset_end_with(acl_insert(R_ACL, 7));
    check(got_count == count_before + 1, "command cut in the descendant stream produced a plan");

    // During the band walk
    clear_region(R_ACL_BANDS);
    for (int rule_priority = 1; rule_priority < PRIORITY_COUNT; rule_priority++) begin
      put_acl(R_ACL_BANDS, region_first(R_ACL_BANDS) + rule_priority - 1, rule_priority);
    end
    command = acl_insert(R_ACL_BANDS, 0);
    current = command;
    count_before = got_count;
    offer(command, 1'b0, waited);
    repeat (200) @(negedge clk);
    reset_begin();
    reset_end_with(acl_insert(R_ACL_BANDS, 0));
    check(got_count == count_before + 1, "command cut in the band walk produced a plan");
    clear_region(R_ACL_BANDS);

    // While the plan waits at the output, then a pass-through command
    command = route_insert(R_IPV4, chain_prefix(32), 24);
    current = command;
    count_before = got_count;
    sink_hold = 1'b1;
    offer(command, 1'b0, waited);
    waited = 0;
    while (!plan.valid && (waited < OUTPUT_TIMEOUT)) begin
      @(negedge clk);
      waited++;
    end
    repeat (5) @(negedge clk);
    check(plan.valid, "plan not offered while held");
    reset_begin();
    sink_hold = 1'b0;
    reset_end_with(new_command(R_IPV4, OPC_FENCE));
    check(got_count == count_before + 1, "held plan survived reset");
  endtask

  // Random inserts and deletes near full
  task automatic random_route(int region_id, int commands);
    command_t command;
    expect_t  expected;
    prefix_t  root     [4];
    int       slot;
    $display("plan: random route traffic in region %0d", region_id);
    clear_region(region_id);
    fill_route(region_id, 90, 4);
    for (int index = 0; index < 4; index++) begin
      slot = pick_used(region_id);
      root[index] = route_prefix[slot];
    end
    for (int count = 0; count < commands; count++) begin
      if ((draw(3) == 0) || (free_in_region(region_id) == 0 && draw(2) == 0)) begin
        slot = pick_used(region_id);
        if (slot != NO_SLOT) take_away(region_id, slot, draw(2) == 0);
      end else begin
        int length;
        length  = draw(region_width[region_id] + 1);
        command = route_insert(region_id, branch(root[draw(4)], region_width[region_id]), length);
        run(command, expected);
      end
      if ((count % 500) == 499) begin
        $display(
            "plan: %0d commands, %0d placed, %0d up, %0d down, %0d ties, %0d moves, %0d checks",
            count + 1, placed_count, up_plans, down_plans, tie_plans, moves_total, checks);
      end
    end
  endtask

  // Between wide commands, now and then run a narrow ACL insert or delete in a region beside it
  task automatic mix_narrow(int region_id);
    command_t command;
    expect_t  expected;
    int       slot;
    if (!pair_region(region_id) || (draw(2) == 0)) return;
    if ((draw(3) == 0) || (free_in_region(R_ACL_SMALL) == 0)) begin
      slot = pick_used(R_ACL_SMALL);
      if (slot != NO_SLOT) take_rule(R_ACL_SMALL, slot, draw(2) == 0);
    end else begin
      command = acl_insert(R_ACL_SMALL, draw(64) * 4);
      run(command, expected);
      narrow_mixed++;
    end
  endtask

  task automatic random_acl(int region_id, int commands);
    command_t command;
    expect_t  expected;
    int       slot;
    $display("plan: random ACL traffic in region %0d", region_id);
    clear_region(region_id);
    fill_acl(region_id, 90);
    for (int count = 0; count < commands; count++) begin
      if ((draw(3) == 0) || (free_in_region(region_id) == 0 && draw(2) == 0)) begin
        slot = pick_used(region_id);
        if (slot != NO_SLOT) take_rule(region_id, slot, draw(2) == 0);
      end else begin
        command = acl_insert(region_id, draw(64) * 4);
        run(command, expected);
        mix_narrow(region_id);
      end
      if ((count % 500) == 499) begin
        $display(
            "plan: %0d commands, %0d placed, %0d up, %0d down, %0d ties, %0d moves, %0d checks",
            count + 1, placed_count, up_plans, down_plans, tie_plans, moves_total, checks);
      end
    end
  endtask

  // Pass-through of every other opcode and of refused inserts
  task automatic pass_through_cases();
    command_t command;
    expect_t  expected;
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
    command = acl_insert(R_ACL, 3);
    command.reason = RSN_DUPLICATE_HANDLE;
    run(command, expected);
    command = route_insert(R_IPV4, chain_prefix(32), 12);
    command.reason = RSN_MASK_NONCONTIG;
    run(command, expected);

    // Open windows place at the target, a duplicate is refused, an empty region is full
    for (int length = 0; length <= 32; length += 8) begin
      command = route_insert(R_IPV4, chain_prefix(32), length);
      run(command, expected);
      check(got.reason == RSN_OK, "open window must place");
    end
    command = route_insert(R_IPV4, chain_prefix(32), 16);
    run(command, expected);
    check(got.reason == RSN_DUPLICATE_PREFIX, "duplicate prefix not reported");
    command = route_insert(R_EMPTY, chain_prefix(32), 16);
    run(command, expected);
    check(got.reason == RSN_REGION_FULL, "region without slots placed a rule");
    command = acl_insert(R_ACL, 77);
    run(command, expected);
    check(got.reason == RSN_OK, "ACL insert into an empty region refused");
  endtask

  // Make the last region a wide ACL region of the given size, emptied first
  task automatic configure_wide(int size);
    clear_region(R_WIDE);
    region_base[R_WIDE]  = WIDE_BASE;
    region_size[R_WIDE]  = size;
    region_width[R_WIDE] = WIDE_KEY_WIDTH;
    region_acl[R_WIDE]   = 1'b1;
    region_wide[R_WIDE]  = 1'b1;
    @(negedge clk);
  endtask

  // Head slot of pair number index of the wide region
  function automatic int pair_head(int index);
    return region_first(R_WIDE) + 2 * index;
  endfunction

  // Wide region around an insert of priority 128: bands below it and a free pair under them,
  // bands above it and a free pair over them, everything else full
  function automatic void wide_direction_setup(int up_cost, int down_cost);
    int middle;
    int pairs;
    middle = 100;
    pairs  = region_size[R_WIDE] / 2;
    clear_region(R_WIDE);
    for (int index = 0; index < middle - down_cost - 1; index++)
    put_pair(R_WIDE, pair_head(index), 0);
    for (int index = 0; index < down_cost; index++) begin
      put_pair(R_WIDE, pair_head(middle - down_cost + index), 128 - down_cost + index);
    end
    for (int index = 0; index < up_cost; index++) begin
      put_pair(R_WIDE, pair_head(middle + index), 129 + index);
    end
    for (int index = middle + up_cost + 1; index < pairs; index++) begin
      put_pair(R_WIDE, pair_head(index), 255);
    end
  endfunction

  // Wide ACL moves: one pair per band through every band, both directions, ties and full
  task automatic wide_band_cases();
    command_t command;
    expect_t  expected;
    int       first;
    int       last;
    $display("plan: wide ACL moves through 255 bands");
    configure_wide(WIDE_BAND_SIZE);
    first = region_first(R_WIDE);
    last  = region_last(R_WIDE);

    // Up: bands 1..255 in the low 255 pairs, the top pair free, insert priority 0
    for (int rule_priority = 1; rule_priority < PRIORITY_COUNT; rule_priority++) begin
      put_pair(R_WIDE, pair_head(rule_priority - 1), rule_priority);
    end
    command = acl_insert(R_WIDE, 0);
    run(command, expected);
    check(got.reason == RSN_OK && got.move_count == 255, $sformatf(
          "wide up through every band: %0d moves, expected 255", got.move_count));
    check(got.first_dst == TB_SLOT_W'(last - 1), "wide up does not open the top pair");
    check(got.target == TB_SLOT_W'(first), "wide up target is not the bottom pair");
    $display("plan: wide up through every band planned %0d moves in %0d cycles", got.move_count,
             plan_cycles);

    // Down: bands 0..254 in the high 255 pairs, the bottom pair free, insert priority 255
    clear_region(R_WIDE);
    for (int rule_priority = 0; rule_priority < PRIORITY_COUNT - 1; rule_priority++) begin
      put_pair(R_WIDE, pair_head(rule_priority + 1), rule_priority);
    end
    command = acl_insert(R_WIDE, 255);
    run(command, expected);
    check(got.reason == RSN_OK && got.move_count == 255, $sformatf(
          "wide down through every band: %0d moves, expected 255", got.move_count));
    check(got.first_dst == TB_SLOT_W'(first), "wide down does not open the bottom pair");
    $display("plan: wide down through every band planned %0d moves in %0d cycles", got.move_count,
             plan_cycles);

    // Full: nothing places
    command = acl_insert(R_WIDE, 100);
    run(command, expected);
    check(got.reason == RSN_REGION_FULL, "full wide region did not report REGION_FULL");

    // Two free slots in different pairs, each beside a stuck slot: no free pair
    take_pair(R_WIDE, pair_head(50), 1'b1);
    stick(R_WIDE, pair_head(50) + 1);
    take_pair(R_WIDE, pair_head(150), 1'b0);
    stick(R_WIDE, pair_head(150));
    command = acl_insert(R_WIDE, 100);
    run(command, expected);
    check(got.reason == RSN_REGION_FULL,
          "wide region with no free pair did not report REGION_FULL");

    // One free pair far from the window: placed with moves into the pair
    take_pair(R_WIDE, pair_head(200), 1'b1);
    command = acl_insert(R_WIDE, 40);
    run(command, expected);
    check(got.reason == RSN_OK && got.move_count > 0, "wide insert beside the free pair refused");
    check(got.first_dst == TB_SLOT_W'(pair_head(200)), "wide insert did not open the free pair");

    // Cheaper direction and ties
    $display("plan: wide cheaper direction and ties");
    for (int up_cost = 1; up_cost <= 4; up_cost++) begin
      for (int down_cost = 1; down_cost <= 4; down_cost++) begin
        wide_direction_setup(up_cost, down_cost);
        command = acl_insert(R_WIDE, 128);
        run(command, expected);
        check(got.reason == RSN_OK, "wide direction case refused");
        check(got.move_count == ((up_cost <= down_cost) ? up_cost : down_cost), $sformatf(
              "wide up %0d down %0d: %0d moves", up_cost, down_cost, got.move_count));
        check((got.first_dst > got.target) == (up_cost <= down_cost), $sformatf(
              "wide up %0d down %0d: wrong direction", up_cost, down_cost));
      end
    end

    // Bands of several pairs, a free pair a few bands up and another many bands down
    clear_region(R_WIDE);
    for (int index = 0; index < region_size[R_WIDE] / 2; index++) begin
      put_pair(R_WIDE, pair_head(index), index / 4);
    end
    take_pair(R_WIDE, pair_head(2), 1'b1);
    take_pair(R_WIDE, pair_head(200), 1'b1);
    for (int rule_priority = 1; rule_priority < 64; rule_priority += 7) begin
      command = acl_insert(R_WIDE, rule_priority);
      run(command, expected);
      check(got.reason == RSN_OK, $sformatf("wide priority %0d refused", rule_priority));
      if (free_in_region(R_WIDE) == 0) break;
    end

    // An open window places in a free pair with no move, and a tail slot left free is not one
    clear_region(R_WIDE);
    put_pair(R_WIDE, pair_head(10), 20);
    put_pair(R_WIDE, pair_head(12), 30);
    stick(R_WIDE, pair_head(11));
    command = acl_insert(R_WIDE, 25);
    run(command, expected);
    check(got.reason == RSN_OK && got.move_count == 1, $sformatf(
          "wide insert between bands with a half-used pair: %0d moves, expected 1", got.move_count
          ));
    clear_region(R_WIDE);
    command = acl_insert(R_WIDE, 77);
    run(command, expected);
    check(got.reason == RSN_OK && got.move_count == 0, "wide insert into an empty region moved");
    clear_region(R_WIDE);
  endtask

  // Reset during a wide band walk, then a wide insert in the first cycle after it
  task automatic wide_reset_case();
    command_t command;
    int       count_before;
    int       waited;
    $display("plan: reset in a wide band walk");
    configure_wide(WIDE_BAND_SIZE);
    for (int rule_priority = 1; rule_priority < PRIORITY_COUNT; rule_priority++) begin
      put_pair(R_WIDE, pair_head(rule_priority - 1), rule_priority);
    end
    command = acl_insert(R_WIDE, 0);
    current = command;
    count_before = got_count;
    offer(command, 1'b0, waited);
    repeat (300) @(negedge clk);
    reset_begin();
    reset_end_with(acl_insert(R_WIDE, 0));
    check(got_count == count_before + 1, "command cut in the wide band walk produced a plan");
    check(got.move_count == 255, "wide insert after reset did not plan 255 moves");
    clear_region(R_WIDE);
  endtask

  // Pass-through of wide commands and of commands with the wide fields set
  task automatic wide_pass_through_cases();
    command_t command;
    expect_t  expected;
    $display("plan: wide pass-through");
    for (int opcode = int'(OPC_NONE); opcode <= int'(OPC_EXTENSION); opcode++) begin
      command = new_command(R_WIDE, atc_opcode_e'(opcode));
      if (opcode == int'(OPC_INSERT)) command.reason = RSN_REGION_FULL;
      run(command, expected);
      command = new_command(R_WIDE, atc_opcode_e'(opcode));
      command.reason = (opcode == int'(OPC_EXTENSION)) ? RSN_ORPHAN_EXTENSION :
          RSN_MISSING_EXTENSION;
      run(command, expected);
      command = new_command(R_ACL, atc_opcode_e'(opcode));
      command.reason = RSN_EXTENSION_MISMATCH;
      command.wide = 1'b1;
      command.extended = draw(2) == 1;
      run(command, expected);
    end
  endtask

  // Main sequence
  initial begin
    main_random = MAIN_SEED;
    sink_random = SINK_SEED;
    trie_random = TRIE_SEED;
    free_random = FREE_SEED;
    cycle = 0;
    checks = 0;
    errors = 0;
    next_index = 1;
    got_count = 0;
    read_position = 0;
    walk_requests = 0;
    desc_requests = 0;
    free_requests = 0;
    placed_count = 0;
    full_count = 0;
    up_plans = 0;
    down_plans = 0;
    tie_plans = 0;
    capped_plans = 0;
    moves_total = 0;
    moves_max = 0;
    quarantine_targets = 0;
    finds_at_target = 0;
    finds_shifted = 0;
    finds_again = 0;
    narrow_mixed = 0;
    wide_placed = 0;
    wide_up_plans = 0;
    wide_down_plans = 0;
    wide_full = 0;
    wide_tie_plans = 0;
    trie_busy = 1'b0;
    free_busy = 1'b0;
    sink_hold = 1'b0;
    loose_bounds = 1'b0;
    break_walk = 1'b0;
    break_desc = 1'b0;
    break_find = 1'b0;
    find_skip = 0;
    break_rule = 1'b0;
    break_band_window = 1'b0;
    break_band_next = 1'b0;
    current = new_command(R_IPV4, OPC_NONE);
    rst_n = 1'b0;
    cmd.valid = 1'b0;
    plan.ready = 1'b0;
    plan.move_index = '0;
    cmd.wide = 1'b0;
    cmd.extended = 1'b0;
    cmd.ext_index = '0;
    cmd.tail_key = '0;
    cmd.tail_mask = '0;
`ifndef PLAN_REAL_UNITS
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
    trie.rsp_capped = 1'b0;
    free.req_ready = 1'b0;
    free.rsp_valid = 1'b0;
    free.rsp_found = 1'b0;
    free.rsp_slot = '0;
    free.rsp_lo_valid = 1'b0;
    free.rsp_lo = '0;
    free.rsp_hi_valid = 1'b0;
    free.rsp_hi = '0;
    free.rsp_priority = '0;
    free.rsp_uncorrectable = 1'b0;
`endif
    model_clear();
    $display("plan: reset");
    repeat (4) @(negedge clk);
    units_start();

    // A route insert in the first cycle after the first reset
    reset_end_with(route_insert(R_IPV4, chain_prefix(32), 12));

    pass_through_cases();
    chain_cases();
    direction_cases();
    band_cases();

    // Error injection and a reset of this unit alone need the behavioural responders
    if (!REAL_UNITS) begin
      error_cases();
      reset_cases();
    end

    random_route(R_ROUTE_SMALL, RANDOM_ROUTE_COMMANDS);
    random_route(R_IPV4, RANDOM_ROUTE_COMMANDS / 3);
    random_acl(R_ACL_SMALL, RANDOM_ACL_COMMANDS);
    if (!REAL_UNITS) begin
      loose_bounds = 1'b1;
      random_acl(R_ACL_SMALL, RANDOM_ACL_COMMANDS);
      loose_bounds = 1'b0;
    end

    // Wide ACL region, with narrow ACL commands mixed in
    wide_band_cases();
    wide_pass_through_cases();
    if (!REAL_UNITS) wide_reset_case();
    configure_wide(WIDE_SMALL_SIZE);
    random_acl(R_WIDE, RANDOM_WIDE_COMMANDS);
    configure_wide(WIDE_MID_SIZE);
    random_acl(R_WIDE, RANDOM_WIDE_COMMANDS / 2);
    if (!REAL_UNITS) begin
      loose_bounds = 1'b1;
      configure_wide(WIDE_SMALL_SIZE);
      random_acl(R_WIDE, RANDOM_WIDE_COMMANDS);
      loose_bounds = 1'b0;
    end
    $display(
        "plan: wide %0d placed, %0d full, %0d up, %0d down, %0d ties, %0d narrow inserts mixed in",
        wide_placed, wide_full, wide_up_plans, wide_down_plans, wide_tie_plans, narrow_mixed);
    check(
        wide_placed > 0 && wide_full > 0 && wide_up_plans > 0 && wide_down_plans > 0 &&
          wide_tie_plans > 0 && narrow_mixed > 0,
        "some wide outcome never seen");

    repeat (10) @(negedge clk);
    $display(
        "plan: %0d placed, %0d full, %0d up, %0d down, %0d ties, %0d capped, %0d moves (max %0d), %0d into quarantine",
        placed_count, full_count, up_plans, down_plans, tie_plans, capped_plans, moves_total,
        moves_max, quarantine_targets);
    $display("plan: free slot searches used at the target %0d, beside it %0d, sent again %0d",
             finds_at_target, finds_shifted, finds_again);
    check(
        up_plans > 0 && down_plans > 0 && tie_plans > 0 && capped_plans > 0 && full_count > 0 &&
          quarantine_targets > 0 && finds_at_target > 0 && finds_shifted > 0 && finds_again > 0,
        "some outcome never seen");
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d of %0d checks failed", errors, checks);
    end
  end

endmodule
