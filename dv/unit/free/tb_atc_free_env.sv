// Free map test environment

module tb_atc_free_env
  import atc_pkg::*;
#(
    parameter int           SLOT_COUNT    = atc_pkg::SLOT_COUNT,
    parameter int           RELEASE_DELAY = atc_pkg::QUARANTINE_CYCLES,
    parameter int           QUEUE_DEPTH   = atc_pkg::QUARANTINE_DEPTH,
    parameter int           OP_COUNT      = 2000,
    parameter int           ACL_SIZE      = 256,
    parameter int           WIDE_SIZE     = 0,
    parameter logic  [31:0] SEED          = 32'h1234_5678,
    parameter string        NAME          = "free"
) (
    output logic finished,
    output int   checks,
    output int   errors
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int ROUTE_REGION = 0;
  localparam int ACL_REGION = 1;
  localparam int SPARE_REGION = 2;
  localparam int ROUTE_SIZE = SLOT_COUNT / 2 - WIDE_SIZE;
  localparam int ACL_BASE = SLOT_COUNT / 2;
  localparam int SPARE_BASE = ACL_BASE + ACL_SIZE;
  localparam int WIDE_REGION = 3;
  localparam int WIDE_BASE = ROUTE_SIZE;
  localparam int WIDE_END = WIDE_BASE + WIDE_SIZE;
  localparam int RSP_LATENCY = 4;
  localparam int QUEUE_MAX = 1024;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int BAND_DATA_W = 3 * SLOT_W + 1;
  localparam int BAND_CODE_W = BAND_DATA_W + atc_secded_check_w(BAND_DATA_W) + 1;
  localparam int NO_BAND = -1;
  localparam int NO_PORT = -1;
  localparam int PLAN = 0;
  localparam int SHUF = 1;

  typedef struct {
    atc_free_op_e op;
    int           lo;
    int           hi;
    bit           first;
    bit           used;
    int           slot;
    int           region;
    int           prio;
    bit           pair;
  } tb_op_t;

  typedef struct {
    atc_free_op_e op;
    bit           found;
    int           slot;
    bit           lo_valid;
    int           lo;
    bit           hi_valid;
    int           hi;
    bit           unc;
    int           prio;
    int           due;
  } tb_exp_t;

  logic clk;
  logic rst_n;

  atc_free_if #(.SLOT_COUNT(SLOT_COUNT)) plan_free ();
  atc_free_if #(.SLOT_COUNT(SLOT_COUNT)) shuf_free ();
  atc_usage_if #(.SLOT_COUNT(SLOT_COUNT)) usage ();
  atc_region_if region ();
  atc_init_if init ();
  atc_fault_if fault ();

  atc_walk_if walk_free ();
  atc_held_if #(.SLOT_COUNT(SLOT_COUNT)) held ();
  atc_sweep_hold_if #(.SLOT_COUNT(SLOT_COUNT)) sweep_hold ();

  atc_free #(
      .SLOT_COUNT   (SLOT_COUNT),
      .RELEASE_DELAY(RELEASE_DELAY),
      .QUEUE_DEPTH  (QUEUE_DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .plan_port (plan_free),
      .shuf_port (shuf_free),
      .usage     (usage),
      .region    (region),
      .init      (init),
      .held      (held),
      .sweep_hold(sweep_hold),
      .walk      (walk_free),
      .fault     (fault)
  );

  // Reference state
  bit                        model_used                [    SLOT_COUNT];
  int                        model_band                [    SLOT_COUNT];
  int                        model_count               [  REGION_COUNT];
  int                        visible_count             [  REGION_COUNT];
  int                        band_count                [PRIORITY_COUNT];
  int                        wide_count                [PRIORITY_COUNT];
  int                        quarantine_slot           [     QUEUE_MAX];
  int                        quarantine_time           [     QUEUE_MAX];
  int                        quarantine_head;
  int                        quarantine_tail;
  tb_exp_t                   expect_queue              [             2] [QUEUE_MAX];
  int                        expect_head               [             2];
  int                        expect_tail               [             2];
  tb_op_t                    program_queue             [     QUEUE_MAX];
  int                        program_head;
  int                        program_tail;
  logic    [           31:0] random_state;
  logic    [           31:0] side_state;
  logic    [           31:0] mark_state;
  int                        cycle;
  int                        ops_done;
  int                        records_taken;
  int                        drops_seen;
  int                        degrades_seen;
  int                        corrected_seen;
  int                        uncorrectable_seen;
  int                        responses_seen;
  bit                        rec_ready_hold;
  int                        finds_found;
  int                        finds_missed;
  int                        edge_removes;
  int                        full_windows;
  int                        release_stalls;
  int                        nexts_found;
  int                        nexts_missed;
  int                        flush_slots_used;
  int                        flush_slots_free;
  int                        quarantined_allocs;
  int                        pair_finds_found;
  int                        pair_finds_missed;
  int                        pair_allocs;
  int                        wide_inserts;
  int                        wide_edge_removes;
  int                        pair_queries_busy;
  int                        wide_moves;
  int                        wide_moves_inside;

  // Stray slots in the order listed, in the model and as the outputs show them this cycle
  int                        model_stray               [$];
  int                        visible_stray             [$];
  int                        stray_queries;
  int                        merges_seen;

  // Kept slots and the lost stray flag, in the model and as the outputs show them this cycle
  logic    [ SLOT_COUNT-1:0] model_held;
  logic    [ SLOT_COUNT-1:0] visible_held;
  bit                        model_lost;
  bit                        visible_lost;

  // Slots that the last port HOLD marked kept, and the cycle in which that HOLD is staged
  int                        staged_kept               [$];
  int                        staged_hold_cycle;

  // Kept-slot reads: the slot read in the last cycle and the answer due in this one
  bit                        held_read_due;
  bit                        held_read_expect;
  int                        held_read_slot;
  int                        held_read_slot_cycle;
  int                        held_reads_high;
  int                        held_reads_low;
  int                        mark_reads_high;
  int                        mark_reads_low;
  bit                        held_read_marked;

  // Start-up sweep holds waiting to be offered, and the one on the port
  int                        sweep_queue               [$];
  bit                        sweep_offered;
  int                        sweep_slot;
  int                        sweep_stalls;
  int                        sweep_holds_taken;
  int                        sweep_random_holds;
  int                        sweep_banded_holds;
  bit                        sweep_random;

  // ECC walk driver
  bit                        walk_enable;
  bit                        walk_pending;
  bit                        walk_answered;
  bit                        walk_accepting;
  bit                        walk_force;
  int                        walk_force_row;
  bit                        walk_expect_corrected;
  bit                        walk_expect_uncorrectable;
  int                        walks_done;
  int                        walk_wait_cycles;
  int                        insert_slot;

  // Stored band row, decoded for the write-back checks
  logic    [BAND_CODE_W-1:0] probe_code;
  logic    [BAND_DATA_W-1:0] probe_data;
  logic                      probe_corrected;
  logic                      probe_uncorrectable;

  atc_secded_dec #(
      .DATA_W(BAND_DATA_W)
  ) u_probe_dec (
      .code         (probe_code),
      .data         (probe_data),
      .corrected    (probe_corrected),
      .uncorrectable(probe_uncorrectable)
  );

  // Stimulus ownership
  int     drive_port;
  tb_op_t drive_op;

  // Free-running clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "%s: watchdog expired at cycle %0d", NAME, cycle);
    end
  end

  // Tie off the configuration the free map does not read
  assign region.global_fail_action = '0;
  assign region.device_latency = '0;
  assign region.started = 1'b0;
  assign region.scrub_enable = 1'b0;
  assign region.degraded = '0;
  assign region.fail_closed = '0;
  assign init.arb_done = 1'b1;
  assign init.arb_error = 1'b0;
  assign init.shadow_done = 1'b1;
  assign init.trie_done = 1'b1;

  // Draw a pseudo-random number
  function automatic int unsigned draw(int unsigned range);
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return (range == 0) ? 0 : random_state % range;
  endfunction

  // Draw from a second sequence for the sweep holds and kept-slot reads, so they leave the
  // traffic's own draws as they were
  function automatic int unsigned side_draw(int unsigned range);
    side_state = side_state ^ (side_state << 13);
    side_state = side_state ^ (side_state >> 17);
    side_state = side_state ^ (side_state << 5);
    return (range == 0) ? 0 : side_state % range;
  endfunction

  // Draw the update engine's mark from a third sequence, so that the other draws stay as they were
  function automatic int unsigned mark_draw(int unsigned range);
    mark_state = mark_state ^ (mark_state << 13);
    mark_state = mark_state ^ (mark_state >> 17);
    mark_state = mark_state ^ (mark_state << 5);
    return (range == 0) ? 0 : mark_state % range;
  endfunction

  function automatic int region_of(int slot);
    if (slot < WIDE_BASE) return ROUTE_REGION;
    if (slot < ACL_BASE) return WIDE_REGION;
    if (slot < SPARE_BASE) return ACL_REGION;
    return SPARE_REGION;
  endfunction

  function automatic int route_slot();
    if ((SPARE_BASE < SLOT_COUNT) && draw(2) == 1) begin
      return SPARE_BASE + draw(SLOT_COUNT - SPARE_BASE);
    end
    return draw(ROUTE_SIZE);
  endfunction

  // Enabled region whose range holds a slot, from the configuration driven here, or -1
  function automatic int owner_of(int slot);
    for (int region_id = 0; region_id < REGION_COUNT; region_id++) begin
      if (region.cfg[region_id].enable && (slot >= int'(region.cfg[region_id].base)) &&
          (slot < int'(region.cfg[region_id].base) + int'(region.cfg[region_id].size))) begin
        return region_id;
      end
    end
    return -1;
  endfunction

  function automatic bit listed_in(int list[$], int slot);
    foreach (list[member]) begin
      if (list[member] == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Hold one slot: count it in its region if it was free there, or keep it as a stray slot. A
  // new stray slot that finds the list full is counted nowhere and raises the lost flag. A sweep
  // hold marks its slot kept, and so does a port hold outside every enabled region, while a port
  // hold inside one leaves the mark as it is.
  function automatic void model_hold(int slot, bit sweep);
    int owner;
    owner = owner_of(slot);
    if (owner >= 0) begin
      if (!model_used[slot]) model_count[owner]++;
    end else if (!listed_in(model_stray, slot)) begin
      if (model_stray.size() < STRAY_MAX) model_stray.push_back(slot);
      else model_lost = 1'b1;
    end
    if (!sweep && (owner < 0) && !model_held[slot]) staged_kept.push_back(slot);
    if (sweep || (owner < 0)) model_held[slot] = 1'b1;
    model_used[slot] = 1'b1;
  endfunction

  // Reference search over the model map; a search for used slots takes rule slots only, and a
  // pair search takes heads whose two slots match
  function automatic bit slot_is(int position, bit used);
    return used ? (model_used[position] && !model_held[position]) : !model_used[position];
  endfunction

  function automatic bit slot_matches(int position, bit used, bit pair);
    if (!pair) return slot_is(position, used);
    return ((position % 2) == 0) && slot_is(position, used) && slot_is(position + 1, used);
  endfunction

  function automatic void model_find(input int lo, input int hi, input bit first, input bit used,
                                     input bit pair, output bit found, output int slot);
    found = 1'b0;
    slot  = 0;
    if (first) begin
      for (int position = lo; position <= hi; position++) begin
        if (slot_matches(position, used, pair)) begin
          found = 1'b1;
          slot  = position;
          break;
        end
      end
    end else begin
      for (int position = hi; position >= lo; position--) begin
        if (slot_matches(position, used, pair)) begin
          found = 1'b1;
          slot  = position;
          break;
        end
      end
    end
  endfunction

  // Slot range and band counts of a banded region: the narrow ACL region or the wide one
  function automatic int range_first(int region_id);
    return (region_id == WIDE_REGION) ? WIDE_BASE : ACL_BASE;
  endfunction

  function automatic int range_last(int region_id);
    return (region_id == WIDE_REGION) ? WIDE_END - 1 : SPARE_BASE - 1;
  endfunction

  function automatic int count_of(int region_id, int prio);
    return (region_id == WIDE_REGION) ? wide_count[prio] : band_count[prio];
  endfunction

  // First or last member of a band; a wide band's members are head slots
  function automatic int edge_of(int region_id, int prio, bit first);
    if (first) begin
      for (int position = range_first(region_id); position <= range_last(region_id); position++) begin
        if (model_band[position] == prio) return position;
      end
    end else begin
      for (int position = range_last(region_id); position >= range_first(region_id); position--) begin
        if (model_band[position] == prio) return position;
      end
    end
    return -1;
  endfunction

  function automatic int band_first(int prio);
    return edge_of(ACL_REGION, prio, 1'b1);
  endfunction

  function automatic int band_last(int prio);
    return edge_of(ACL_REGION, prio, 1'b0);
  endfunction

  // Reference band window
  function automatic void region_window(input int region_id, input int prio, output bit lo_valid,
                                        output int lo, output bit hi_valid, output int hi);
    lo_valid = 1'b0;
    lo = 0;
    hi_valid = 1'b0;
    hi = 0;
    for (int other = prio - 1; other >= 0; other--) begin
      if (count_of(region_id, other) != 0) begin
        lo_valid = 1'b1;
        lo = edge_of(region_id, other, 1'b0);
        break;
      end
    end
    for (int other = prio + 1; other < PRIORITY_COUNT; other++) begin
      if (count_of(region_id, other) != 0) begin
        hi_valid = 1'b1;
        hi = edge_of(region_id, other, 1'b1);
        break;
      end
    end
  endfunction

  function automatic void model_window(input int prio, output bit lo_valid, output int lo,
                                       output bit hi_valid, output int hi);
    region_window(ACL_REGION, prio, lo_valid, lo, hi_valid, hi);
  endfunction

  // Reference search for the nearest non-empty band beyond a priority
  function automatic void region_next(input int region_id, input int prio, input bit toward_lower,
                                      output bit found, output int next_prio);
    found = 1'b0;
    next_prio = 0;
    if (toward_lower) begin
      for (int other = prio + 1; other < PRIORITY_COUNT; other++) begin
        if (count_of(region_id, other) != 0) begin
          found = 1'b1;
          next_prio = other;
          return;
        end
      end
    end else begin
      for (int other = prio - 1; other >= 0; other--) begin
        if (count_of(region_id, other) != 0) begin
          found = 1'b1;
          next_prio = other;
          return;
        end
      end
    end
  endfunction

  function automatic void model_next(input int prio, input bit toward_lower, output bit found,
                                     output int next_prio);
    region_next(ACL_REGION, prio, toward_lower, found, next_prio);
  endfunction

  // Quarantine as seen in the current cycle; a pair query covers both slots of the pair
  function automatic bit model_busy(int slot, bit pair = 1'b0);
    for (
        int entry = quarantine_head; entry != quarantine_tail; entry = (entry + 1) % QUEUE_MAX
    ) begin
      if (((quarantine_slot[entry] == slot) || (pair && (quarantine_slot[entry] == (slot ^ 1)))) &&
          (cycle <= quarantine_time[entry] + RELEASE_DELAY - 1)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int model_queue_count();
    int held;
    held = 0;
    for (
        int entry = quarantine_head; entry != quarantine_tail; entry = (entry + 1) % QUEUE_MAX
    ) begin
      if (cycle <= quarantine_time[entry] + RELEASE_DELAY - 1) begin
        held++;
      end
    end
    return held;
  endfunction

  function automatic void retire_quarantine();
    while ((quarantine_head != quarantine_tail) &&
           (cycle > quarantine_time[quarantine_head] + RELEASE_DELAY - 1)) begin
      quarantine_head = (quarantine_head + 1) % QUEUE_MAX;
    end
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s: cycle %0d: %s", NAME, cycle, what);
    end
  endfunction

  function automatic void push_program(tb_op_t op);
    program_queue[program_tail] = op;
    program_tail = (program_tail + 1) % QUEUE_MAX;
  endfunction

  function automatic tb_op_t make_op(atc_free_op_e op, int slot, int region_id, int prio);
    tb_op_t made;
    made.op = op;
    made.lo = 0;
    made.hi = 0;
    made.first = 1'b0;
    made.used = 1'b0;
    made.slot = slot;
    made.region = region_id;
    made.prio = prio;
    made.pair = 1'b0;
    return made;
  endfunction

  // Pick a search range, often at group edges
  function automatic tb_op_t make_find();
    tb_op_t made;
    int inner;
    inner = 1 << (SLOT_W / 2);
    made = make_op(FREE_FIND, 0, 0, 0);
    made.first = draw(2) == 1;
    made.used = draw(3) == 0;
    made.lo = draw(SLOT_COUNT);
    made.hi = made.lo + draw(SLOT_COUNT - made.lo);
    case (draw(
        6
    ))
      0: made.lo = (made.lo / inner) * inner;
      1: made.hi = (made.hi / inner) * inner + inner - 1;
      2: made.hi = made.lo;
      3: begin
        made.lo = 0;
        made.hi = SLOT_COUNT - 1;
      end
      4: begin
        if (made.lo > 0) begin
          made.hi = made.lo - 1 - draw(made.lo);
        end
      end
      default: ;
    endcase
    if (made.hi >= SLOT_COUNT) made.hi = SLOT_COUNT - 1;
    return made;
  endfunction

  // Queue a random ACL insert inside its legal window
  function automatic void plan_acl_insert();
    void'(plan_acl_insert_at(draw(8) == 0 ? draw(PRIORITY_COUNT) : 100 + draw(12), 1'b1));
  endfunction

  // Queue an ACL insert of one priority, optionally without its band update
  function automatic bit plan_acl_insert_at(int prio, bit with_band);
    bit lo_valid;
    int lo;
    bit hi_valid;
    int hi;
    int first;
    int last;
    int candidates;
    int chosen;
    model_window(prio, lo_valid, lo, hi_valid, hi);
    first = lo_valid ? lo + 1 : ACL_BASE;
    last = hi_valid ? hi - 1 : SPARE_BASE - 1;
    candidates = 0;
    for (int position = first; position <= last; position++) begin
      if (!model_used[position] && !model_busy(position)) candidates++;
    end
    if (candidates == 0) return 1'b0;
    chosen = draw(candidates);
    for (int position = first; position <= last; position++) begin
      if (!model_used[position] && !model_busy(position)) begin
        if (chosen == 0) begin
          push_program(make_op(FREE_ALLOC, position, ACL_REGION, 0));
          if (with_band) push_program(make_op(FREE_BAND_ADD, position, ACL_REGION, prio));
          insert_slot = position;
          return 1'b1;
        end
        chosen--;
      end
    end
    return 1'b0;
  endfunction

  // Band edge: the first or last slot of a band with more than one slot
  function automatic bit band_edge(int position);
    int prio;
    int first;
    int last;
    prio = model_band[position];
    if ((prio == NO_BAND) || (band_count[prio] < 2)) return 1'b0;
    first = band_first(prio);
    last  = band_last(prio);
    return (position == first) || (position == last);
  endfunction

  // Slot that an ACL delete may take
  function automatic bit delete_candidate(int position, bit edge_only);
    if (model_band[position] == NO_BAND) return 1'b0;
    return !edge_only || band_edge(position);
  endfunction

  // Queue a random ACL delete, in either order
  function automatic void plan_acl_delete();
    int candidates;
    int chosen;
    bit edge_only;
    // Take a band edge half the time when there is one
    edge_only = 1'b0;
    if (draw(2) == 0) begin
      for (int position = ACL_BASE; position < SPARE_BASE; position++) begin
        if (band_edge(position)) edge_only = 1'b1;
      end
    end
    candidates = 0;
    for (int position = ACL_BASE; position < SPARE_BASE; position++) begin
      if (delete_candidate(position, edge_only)) candidates++;
    end
    if (candidates == 0) return;
    chosen = draw(candidates);
    for (int position = ACL_BASE; position < SPARE_BASE; position++) begin
      if (delete_candidate(position, edge_only)) begin
        if (chosen == 0) begin
          if (draw(2) == 0) begin
            push_program(make_op(FREE_RELEASE, position, ACL_REGION, 0));
            push_program(make_op(FREE_BAND_REMOVE, position, ACL_REGION, model_band[position]));
          end else begin
            push_program(make_op(FREE_BAND_REMOVE, position, ACL_REGION, model_band[position]));
            push_program(make_op(FREE_RELEASE, position, ACL_REGION, 0));
          end
          return;
        end
        chosen--;
      end
    end
  endfunction

  // Queue a burst of route releases to fill the quarantine
  function automatic void plan_release_burst();
    int queued;
    queued = 0;
    for (int position = 0; (position < SLOT_COUNT) && (queued < QUEUE_DEPTH + 2); position++) begin
      if (model_used[position] && (region_of(position) != ACL_REGION) &&
          (region_of(position) != WIDE_REGION)) begin
        push_program(make_op(FREE_RELEASE, position, region_of(position), 0));
        queued++;
      end
    end
  endfunction

  // Queue a region flush of the ACL region: every slot from the top down, then its bands
  function automatic void plan_acl_flush();
    for (int position = SPARE_BASE - 1; position >= ACL_BASE; position--) begin
      push_program(make_op(FREE_FLUSH_SLOT, position, ACL_REGION, 0));
    end
    push_program(make_op(FREE_FLUSH_BANDS, 0, ACL_REGION, 0));
  endfunction

  // Queue a band search in either direction
  function automatic void plan_band_next();
    tb_op_t made;
    made = make_op(FREE_BAND_NEXT, 0, ACL_REGION, draw(PRIORITY_COUNT));
    if (draw(4) == 0) made.prio = 100 + draw(12);
    if (draw(8) == 0) made.region = SPARE_REGION;
    made.first = draw(2) == 1;
    push_program(made);
  endfunction

  // Priority of a window request, half the time one between two bands when there is one
  function automatic int window_priority();
    int between[$];
    bit below;
    if (draw(2) == 0) begin
      below = 1'b0;
      for (int prio = 0; prio < PRIORITY_COUNT; prio++) begin
        if (below) begin
          for (int other = prio + 1; other < PRIORITY_COUNT; other++) begin
            if (band_count[other] != 0) begin
              between.push_back(prio);
              break;
            end
          end
        end
        if (band_count[prio] != 0) below = 1'b1;
      end
    end
    if (between.size() == 0) return draw(PRIORITY_COUNT);
    return between[draw(between.size())];
  endfunction

  // Queue a wide insert into a free pair of its window, optionally without its band update
  function automatic bit plan_wide_insert_at(int prio, bit with_band);
    bit lo_valid;
    int lo;
    bit hi_valid;
    int hi;
    int first;
    int last;
    int candidates;
    int chosen;
    region_window(WIDE_REGION, prio, lo_valid, lo, hi_valid, hi);
    first = lo_valid ? lo + 2 : WIDE_BASE;
    last = hi_valid ? hi - 2 : WIDE_END - 2;
    candidates = 0;
    for (int head = first; head <= last; head += 2) begin
      if (slot_matches(head, 1'b0, 1'b1) && !model_busy(head, 1'b1)) candidates++;
    end
    if (candidates == 0) return 1'b0;
    chosen = draw(candidates);
    for (int head = first; head <= last; head += 2) begin
      if (slot_matches(head, 1'b0, 1'b1) && !model_busy(head, 1'b1)) begin
        if (chosen == 0) begin
          tb_op_t made;
          made = make_op(FREE_ALLOC, head, WIDE_REGION, 0);
          made.pair = 1'b1;
          push_program(made);
          if (with_band) push_program(make_op(FREE_BAND_ADD, head, WIDE_REGION, prio));
          insert_slot = head;
          wide_inserts++;
          return 1'b1;
        end
        chosen--;
      end
    end
    return 1'b0;
  endfunction

  // Queue a wide delete: both slots released one at a time, the band update before, between or
  // after them
  function automatic void plan_wide_delete();
    int candidates;
    int chosen;
    bit edge_only;
    edge_only = 1'b0;
    if (draw(2) == 0) begin
      for (int head = WIDE_BASE; head < WIDE_END; head += 2) begin
        if ((model_band[head] != NO_BAND) && (wide_count[model_band[head]] > 1) &&
            ((edge_of(WIDE_REGION, model_band[head], 1'b1) == head) ||
             (edge_of(WIDE_REGION, model_band[head], 1'b0) == head))) begin
          edge_only = 1'b1;
        end
      end
    end
    candidates = 0;
    for (int head = WIDE_BASE; head < WIDE_END; head += 2) begin
      if ((model_band[head] != NO_BAND) && (!edge_only ||
          ((wide_count[model_band[head]] > 1) &&
           ((edge_of(WIDE_REGION, model_band[head], 1'b1) == head) ||
            (edge_of(WIDE_REGION, model_band[head], 1'b0) == head))))) begin
        candidates++;
      end
    end
    if (candidates == 0) return;
    chosen = draw(candidates);
    for (int head = WIDE_BASE; head < WIDE_END; head += 2) begin
      if ((model_band[head] != NO_BAND) && (!edge_only ||
          ((wide_count[model_band[head]] > 1) &&
           ((edge_of(WIDE_REGION, model_band[head], 1'b1) == head) ||
            (edge_of(WIDE_REGION, model_band[head], 1'b0) == head))))) begin
        if (chosen == 0) begin
          int order;
          order = draw(3);
          if (order == 0) push_program(make_op(FREE_BAND_REMOVE, head, WIDE_REGION, model_band[head]));
          push_program(make_op(FREE_RELEASE, head, WIDE_REGION, 0));
          if (order == 1) push_program(make_op(FREE_BAND_REMOVE, head, WIDE_REGION, model_band[head]));
          push_program(make_op(FREE_RELEASE, head + 1, WIDE_REGION, 0));
          if (order == 2) push_program(make_op(FREE_BAND_REMOVE, head, WIDE_REGION, model_band[head]));
          return;
        end
        chosen--;
      end
    end
  endfunction

  // Queue a pair allocation of a free pair outside the banded regions
  function automatic void plan_pair_alloc();
    int slot;
    tb_op_t made;
    slot = route_slot() & ~1;
    if (!slot_matches(slot, 1'b0, 1'b1)) return;
    made = make_op(FREE_ALLOC, slot, region_of(slot), 0);
    made.pair = 1'b1;
    push_program(made);
  endfunction

  // Queue a wide move in the update engine's order: the target pair allocated, the source's two
  // slots released, the source taken out of its band and the target put in
  function automatic void plan_wide_move();
    int heads[$];
    int source;
    int prio;
    bit lo_valid;
    int lo;
    bit hi_valid;
    int hi;
    int targets[$];
    int in_span[$];
    tb_op_t made;
    for (int head = WIDE_BASE; head < WIDE_END; head += 2) begin
      if (model_band[head] != NO_BAND) heads.push_back(head);
    end
    if (heads.size() == 0) return;
    source = heads[draw(heads.size())];
    prio = model_band[source];
    region_window(WIDE_REGION, prio, lo_valid, lo, hi_valid, hi);
    for (int head = lo_valid ? lo + 2 : WIDE_BASE; head <= (hi_valid ? hi - 2 : WIDE_END - 2);
         head += 2) begin
      if (slot_matches(head, 1'b0, 1'b1) && !model_busy(head, 1'b1)) begin
        targets.push_back(head);
        if ((head > edge_of(WIDE_REGION, prio, 1'b1)) && (head < edge_of(WIDE_REGION, prio, 1'b0))) begin
          in_span.push_back(head);
        end
      end
    end
    if (targets.size() == 0) return;
    made = make_op(FREE_ALLOC, targets[draw(targets.size())], WIDE_REGION, 0);
    if ((in_span.size() != 0) && (draw(2) == 0)) made.slot = in_span[draw(in_span.size())];
    made.pair = 1'b1;
    push_program(made);
    push_program(make_op(FREE_RELEASE, source, WIDE_REGION, 0));
    push_program(make_op(FREE_RELEASE, source + 1, WIDE_REGION, 0));
    push_program(make_op(FREE_BAND_REMOVE, source, WIDE_REGION, prio));
    push_program(make_op(FREE_BAND_ADD, made.slot, WIDE_REGION, prio));
    if ((made.slot > edge_of(WIDE_REGION, prio, 1'b1)) &&
        (made.slot < edge_of(WIDE_REGION, prio, 1'b0))) begin
      wide_moves_inside++;
    end
    wide_moves++;
  endfunction

  // Generate the next random action of the wide and pair traffic
  function automatic void plan_wide_action();
    int choice;
    tb_op_t made;
    choice = draw(100);
    if (choice < 6) begin
      plan_wide_move();
    end else if (choice < 25) begin
      made = make_find();
      made.pair = 1'b1;
      if (draw(2) == 0) begin
        made.lo = WIDE_BASE + draw(WIDE_SIZE);
        made.hi = made.lo + draw(SLOT_COUNT - made.lo);
      end
      push_program(made);
    end else if (choice < 45) begin
      void'(plan_wide_insert_at(draw(8) == 0 ? draw(PRIORITY_COUNT) : 100 + draw(12), 1'b1));
    end else if (choice < 58) begin
      plan_wide_delete();
    end else if (choice < 70) begin
      plan_pair_alloc();
    end else if (choice < 82) begin
      made = make_op(FREE_BAND_WINDOW, 0, WIDE_REGION, draw(2) == 0 ? 100 + draw(12) :
                     draw(PRIORITY_COUNT));
      push_program(made);
    end else if (choice < 94) begin
      made = make_op(FREE_BAND_NEXT, 0, WIDE_REGION, draw(2) == 0 ? 100 + draw(12) :
                     draw(PRIORITY_COUNT));
      made.first = draw(2) == 1;
      push_program(made);
    end else if (choice < 96) begin
      for (int position = WIDE_END - 1; position >= WIDE_BASE; position--) begin
        push_program(make_op(FREE_FLUSH_SLOT, position, WIDE_REGION, 0));
      end
      push_program(make_op(FREE_FLUSH_BANDS, 0, WIDE_REGION, 0));
    end else begin
      made = make_find();
      made.pair = 1'b1;
      made.used = 1'b1;
      push_program(made);
    end
  endfunction

  // Generate the next random action
  function automatic void plan_action();
    int slot;
    int choice;
    if ((WIDE_SIZE > 0) && (draw(3) == 0)) begin
      plan_wide_action();
      return;
    end
    choice = draw(120);
    if (choice >= 100) begin
      if (choice < 110) begin
        plan_band_next();
      end else if (choice < 116) begin
        slot = route_slot();
        push_program(make_op(FREE_FLUSH_SLOT, slot, region_of(slot), 0));
      end else if (choice < 118) begin
        push_program(make_op(FREE_FLUSH_BANDS, 0, draw(2) == 0 ? SPARE_REGION : ROUTE_REGION, 0));
      end else if (draw(8) == 0) begin
        plan_acl_flush();
      end
    end else if (choice < 35) begin
      push_program(make_find());
    end else if (choice < 62) begin
      slot = route_slot();
      if ((quarantine_head != quarantine_tail) && (draw(3) == 0)) begin
        slot = quarantine_slot[(quarantine_tail+QUEUE_MAX-1)%QUEUE_MAX];
        if ((region_of(slot) == ACL_REGION) || (region_of(slot) == WIDE_REGION)) begin
          slot = route_slot();
        end
      end
      if (!model_used[slot] && (!model_busy(slot) || draw(2) == 0)) begin
        if (model_busy(slot)) quarantined_allocs++;
        push_program(make_op(FREE_ALLOC, slot, region_of(slot), 0));
      end
    end else if (choice < 75) begin
      slot = route_slot();
      if (model_used[slot]) begin
        push_program(make_op(FREE_RELEASE, slot, region_of(slot), 0));
      end
    end else if (choice < 86) begin
      plan_acl_insert();
    end else if (choice < 93) begin
      plan_acl_delete();
    end else if (choice < 98) begin
      push_program(make_op(FREE_BAND_WINDOW, 0, ACL_REGION, window_priority()));
    end else begin
      plan_release_burst();
    end
  endfunction

  // Apply an accepted operation to the model and expect its response
  function automatic void accept_op(int port, tb_op_t op, int accept_cycle);
    tb_exp_t expected;
    expected.op = op.op;
    expected.found = 1'b0;
    expected.slot = 0;
    expected.lo_valid = 1'b0;
    expected.lo = 0;
    expected.hi_valid = 1'b0;
    expected.hi = 0;
    expected.unc = 1'b0;
    expected.prio = 0;
    expected.due = accept_cycle + RSP_LATENCY;
    case (op.op)
      FREE_FIND: begin
        if (op.lo <= op.hi) begin
          model_find(op.lo, op.hi, op.first, op.used, op.pair, expected.found, expected.slot);
        end
        if (expected.found) finds_found++;
        else finds_missed++;
        if (op.pair && expected.found) pair_finds_found++;
        if (op.pair && !expected.found) pair_finds_missed++;
      end
      FREE_ALLOC: begin
        expected.slot = op.slot;
        if (op.pair) begin
          model_used[op.slot] = 1'b1;
          model_used[op.slot+1] = 1'b1;
          model_count[op.region] += 2;
          pair_allocs++;
        end else begin
          model_used[op.slot] = 1'b1;
          model_count[op.region]++;
        end
      end
      FREE_RELEASE: begin
        expected.slot = op.slot;
        model_used[op.slot] = 1'b0;
        model_held[op.slot] = 1'b0;
        model_count[op.region]--;
        quarantine_slot[quarantine_tail] = op.slot;
        quarantine_time[quarantine_tail] = accept_cycle;
        quarantine_tail = (quarantine_tail + 1) % QUEUE_MAX;
      end
      FREE_HOLD: begin
        expected.slot = op.slot;
        staged_kept.delete();
        staged_hold_cycle = accept_cycle;
        if (op.pair) begin
          model_hold(op.slot, 1'b0);
          model_hold(op.slot + 1, 1'b0);
        end else begin
          model_hold(op.slot, 1'b0);
        end
      end
      FREE_FLUSH_SLOT: begin
        expected.slot = op.slot;
        model_held[op.slot] = 1'b0;
        if (model_used[op.slot]) begin
          model_used[op.slot] = 1'b0;
          if (owner_of(op.slot) >= 0) model_count[owner_of(op.slot)]--;
          flush_slots_used++;
        end else begin
          flush_slots_free++;
        end
        foreach (model_stray[member]) begin
          if ((model_stray[member] == op.slot) && (owner_of(op.slot) < 0)) begin
            model_stray.delete(member);
            break;
          end
        end
        quarantine_slot[quarantine_tail] = op.slot;
        quarantine_time[quarantine_tail] = accept_cycle;
        quarantine_tail = (quarantine_tail + 1) % QUEUE_MAX;
      end
      FREE_BAND_NEXT: begin
        if ((op.region == ACL_REGION) || (op.region == WIDE_REGION)) begin
          region_next(op.region, op.prio, op.first, expected.found, expected.prio);
        end
        if (expected.found) begin
          expected.lo = edge_of(op.region, expected.prio, 1'b1);
          expected.hi = edge_of(op.region, expected.prio, 1'b0);
          nexts_found++;
        end else begin
          nexts_missed++;
        end
        expected.due = -1;
      end
      FREE_FLUSH_BANDS: begin
        if (op.region == ACL_REGION) begin
          for (int position = ACL_BASE; position < SPARE_BASE; position++) begin
            model_band[position] = NO_BAND;
          end
          for (int prio = 0; prio < PRIORITY_COUNT; prio++) band_count[prio] = 0;
        end
        if (op.region == WIDE_REGION) begin
          for (int position = WIDE_BASE; position < WIDE_END; position++) begin
            model_band[position] = NO_BAND;
          end
          for (int prio = 0; prio < PRIORITY_COUNT; prio++) wide_count[prio] = 0;
        end
        expected.due = -1;
      end
      FREE_BAND_WINDOW: begin
        region_window(op.region, op.prio, expected.lo_valid, expected.lo, expected.hi_valid,
                      expected.hi);
        if (expected.lo_valid && expected.hi_valid) full_windows++;
        expected.due = -1;
      end
      FREE_BAND_ADD: begin
        model_band[op.slot] = op.prio;
        if (op.region == WIDE_REGION) wide_count[op.prio]++;
        else band_count[op.prio]++;
        expected.due = -1;
      end
      FREE_BAND_REMOVE: begin
        if ((count_of(op.region, op.prio) > 1) && ((edge_of(
                op.region, op.prio, 1'b1
            ) == op.slot) || (edge_of(
                op.region, op.prio, 1'b0
            ) == op.slot))) begin
          edge_removes++;
          if (op.region == WIDE_REGION) wide_edge_removes++;
        end
        model_band[op.slot] = NO_BAND;
        if (op.region == WIDE_REGION) wide_count[op.prio]--;
        else band_count[op.prio]--;
        expected.due = -1;
      end
      default: ;
    endcase
    expect_queue[port][expect_tail[port]] = expected;
    expect_tail[port] = (expect_tail[port] + 1) % QUEUE_MAX;
  endfunction

  // Drive one port's request lines
  function automatic void drive_request(int port, bit valid, tb_op_t op);
    if (port == PLAN) begin
      plan_free.req_valid = valid;
      plan_free.req_op = op.op;
      plan_free.req_lo = SLOT_W'(op.lo);
      plan_free.req_hi = SLOT_W'(op.hi);
      plan_free.req_first = op.first;
      plan_free.req_used = op.used;
      plan_free.req_slot = SLOT_W'(op.slot);
      plan_free.req_region = REGION_W'(op.region);
      plan_free.req_priority = PRIORITY_W'(op.prio);
      plan_free.req_pair = op.pair;
    end else begin
      shuf_free.req_valid = valid;
      shuf_free.req_op = op.op;
      shuf_free.req_lo = SLOT_W'(op.lo);
      shuf_free.req_hi = SLOT_W'(op.hi);
      shuf_free.req_first = op.first;
      shuf_free.req_used = op.used;
      shuf_free.req_slot = SLOT_W'(op.slot);
      shuf_free.req_region = REGION_W'(op.region);
      shuf_free.req_priority = PRIORITY_W'(op.prio);
      shuf_free.req_pair = op.pair;
    end
  endfunction

  // Compare one port's response with the oldest expected one
  function automatic void check_response(int port);
    tb_exp_t expected;
    logic    found;
    logic [SLOT_W-1:0] slot;
    logic    lo_valid;
    logic [SLOT_W-1:0] lo;
    logic    hi_valid;
    logic [SLOT_W-1:0] hi;
    logic    unc;
    logic [PRIORITY_W-1:0] prio;
    if (port == PLAN) begin
      found = plan_free.rsp_found;
      slot = plan_free.rsp_slot;
      lo_valid = plan_free.rsp_lo_valid;
      lo = plan_free.rsp_lo;
      hi_valid = plan_free.rsp_hi_valid;
      hi = plan_free.rsp_hi;
      unc = plan_free.rsp_uncorrectable;
      prio = plan_free.rsp_priority;
    end else begin
      found = shuf_free.rsp_found;
      slot = shuf_free.rsp_slot;
      lo_valid = shuf_free.rsp_lo_valid;
      lo = shuf_free.rsp_lo;
      hi_valid = shuf_free.rsp_hi_valid;
      hi = shuf_free.rsp_hi;
      unc = shuf_free.rsp_uncorrectable;
      prio = shuf_free.rsp_priority;
    end
    responses_seen++;
    check(expect_head[port] != expect_tail[port], "response with nothing expected");
    if (expect_head[port] == expect_tail[port]) return;
    expected = expect_queue[port][expect_head[port]];
    expect_head[port] = (expect_head[port] + 1) % QUEUE_MAX;
    if (expected.due >= 0) begin
      check(cycle == expected.due, $sformatf(
            "%s response latency, due %0d", expected.op.name(), expected.due));
    end
    case (expected.op)
      FREE_FIND: begin
        check(found == expected.found, $sformatf(
              "FIND found %0d, expected %0d", found, expected.found));
        if (expected.found) begin
          check(int'(slot) == expected.slot, $sformatf(
                "FIND slot %0d, expected %0d", slot, expected.slot));
        end
      end
      FREE_BAND_WINDOW: begin
        check(unc == expected.unc, "BAND_WINDOW uncorrectable flag");
        check(lo_valid == expected.lo_valid, $sformatf(
              "BAND_WINDOW lo_valid %0d, expected %0d", lo_valid, expected.lo_valid));
        check(hi_valid == expected.hi_valid, $sformatf(
              "BAND_WINDOW hi_valid %0d, expected %0d", hi_valid, expected.hi_valid));
        if (expected.lo_valid) begin
          check(int'(lo) == expected.lo, $sformatf(
                "BAND_WINDOW lo %0d, expected %0d", lo, expected.lo));
        end
        if (expected.hi_valid) begin
          check(int'(hi) == expected.hi, $sformatf(
                "BAND_WINDOW hi %0d, expected %0d", hi, expected.hi));
        end
      end
      FREE_BAND_ADD, FREE_BAND_REMOVE, FREE_FLUSH_BANDS: begin
        check(unc == expected.unc, $sformatf("%s uncorrectable flag", expected.op.name()));
      end
      FREE_RELEASE, FREE_FLUSH_SLOT, FREE_ALLOC, FREE_HOLD: begin
        check(int'(slot) == expected.slot, $sformatf(
              "%s slot %0d, expected %0d", expected.op.name(), slot, expected.slot));
      end
      FREE_BAND_NEXT: begin
        check(unc == expected.unc, "BAND_NEXT uncorrectable flag");
        check(found == expected.found, $sformatf(
              "BAND_NEXT found %0d, expected %0d", found, expected.found));
        check(lo_valid == expected.found && hi_valid == expected.found, "BAND_NEXT bound flags");
        if (expected.found) begin
          check(int'(prio) == expected.prio, $sformatf(
                "BAND_NEXT priority %0d, expected %0d", prio, expected.prio));
          check(int'(lo) == expected.lo && int'(hi) == expected.hi, $sformatf(
                "BAND_NEXT first %0d last %0d, expected %0d %0d", lo, hi, expected.lo, expected.hi
                ));
        end
      end
      default: ;
    endcase
  endfunction

  // Check the per-cycle outputs after the inputs have settled
  task automatic check_cycle_outputs();
    int plan_query;
    int shuf_query;
    bit plan_pair;
    bit shuf_pair;
    plan_query = (quarantine_head != quarantine_tail && draw(2) == 0) ?
        quarantine_slot[(quarantine_tail+QUEUE_MAX-1-draw(2))%QUEUE_MAX] : draw(SLOT_COUNT);
    shuf_query = (quarantine_head != quarantine_tail && draw(2) == 0) ?
        quarantine_slot[quarantine_head] : draw(SLOT_COUNT);
    if ((visible_stray.size() != 0) && (draw(2) == 0)) begin
      shuf_query = visible_stray[draw(visible_stray.size())];
    end
    plan_pair = 1'b0;
    shuf_pair = 1'b0;
    if (WIDE_SIZE > 0) begin
      plan_pair = draw(2) == 1;
      shuf_pair = draw(2) == 1;
      if (draw(2) == 0) plan_query = plan_query ^ 1;
    end
    plan_free.q_slot = SLOT_W'(plan_query);
    shuf_free.q_slot = SLOT_W'(shuf_query);
    plan_free.q_pair = plan_pair;
    shuf_free.q_pair = shuf_pair;
    #1;
    check(plan_free.q_busy == model_busy(plan_query, plan_pair), $sformatf(
          "plan q_busy for slot %0d (pair %0d) is %0d", plan_query, plan_pair, plan_free.q_busy));
    check(shuf_free.q_busy == model_busy(shuf_query, shuf_pair), $sformatf(
          "shuf q_busy for slot %0d (pair %0d) is %0d", shuf_query, shuf_pair, shuf_free.q_busy));
    if (plan_pair && plan_free.q_busy && !model_busy(plan_query, 1'b0)) pair_queries_busy++;
    check(plan_free.q_full == (model_queue_count() == QUEUE_DEPTH), "q_full");
    check(shuf_free.q_full == plan_free.q_full, "q_full on both ports");
    check(plan_free.q_stray == listed_in(visible_stray, plan_query), $sformatf(
          "plan q_stray for slot %0d is %0d", plan_query, plan_free.q_stray));
    check(shuf_free.q_stray == listed_in(visible_stray, shuf_query), $sformatf(
          "shuf q_stray for slot %0d is %0d", shuf_query, shuf_free.q_stray));
    if (shuf_free.q_stray) stray_queries++;
    check(plan_free.stray_full == (visible_stray.size() == STRAY_MAX) &&
              shuf_free.stray_full == plan_free.stray_full, "stray_full on both ports");
    check(usage.stray_lost == visible_lost, $sformatf(
          "stray_lost is %0d, expected %0d", usage.stray_lost, visible_lost));
    for (int region_id = 0; region_id < REGION_COUNT; region_id++) begin
      check(int'(usage.used_count[region_id]) == visible_count[region_id], $sformatf(
            "used_count[%0d] is %0d, expected %0d",
            region_id,
            usage.used_count[region_id],
            visible_count[region_id]
            ));
    end
  endtask

  // Watch responses, faults and degrade pulses once per cycle
  task automatic observe();
    logic [EVENT_COUNT-1:0] other_events;
    if (plan_free.rsp_valid) check_response(PLAN);
    if (shuf_free.rsp_valid) check_response(SHUF);
    check(!(plan_free.rsp_valid && shuf_free.rsp_valid), "responses on both ports");
    if (walk_free.rsp_valid) begin
      check(walk_pending, "walk response with none outstanding");
      check(walk_free.rsp_corrected == walk_expect_corrected, $sformatf(
            "walk corrected %0d, expected %0d", walk_free.rsp_corrected, walk_expect_corrected));
      check(walk_free.rsp_uncorrectable == walk_expect_uncorrectable, $sformatf(
            "walk uncorrectable %0d, expected %0d",
            walk_free.rsp_uncorrectable,
            walk_expect_uncorrectable
            ));
      check(!walk_free.rsp_dropped, "walk write-back dropped by a locked engine");
      walk_pending  = 1'b0;
      walk_answered = 1'b1;
      walks_done++;
    end
    if (fault.rec_drop) drops_seen++;
    if (fault.degrade != '0) begin
      check(fault.degrade == REGION_COUNT'(1 << ACL_REGION), "degrade names the ACL region");
      degrades_seen++;
    end
    if (fault.event_strobe[EV_ECC_CORRECTED]) corrected_seen++;
    if (fault.event_strobe[EV_ECC_UNCORRECTABLE]) uncorrectable_seen++;
    other_events = fault.event_strobe;
    other_events[EV_ECC_CORRECTED] = 1'b0;
    other_events[EV_ECC_UNCORRECTABLE] = 1'b0;
    check(other_events == '0 && fault.fail_close == '0 && fault.recover == '0,
          "no other fault outputs");
  endtask

  // Offer random walk requests alongside the port traffic
  task automatic drive_walk();
    if (walk_free.req_valid && walk_accepting) begin
      walk_free.req_valid = 1'b0;
      walk_pending = 1'b1;
    end else if (walk_free.req_valid) begin
      walk_wait_cycles++;
      check(walk_wait_cycles < 2000, "walk request starved");
    end else if (walk_force) begin
      walk_free.req_valid = 1'b1;
      walk_free.req_ram = WALK_BAND;
      walk_free.req_row = WALK_ROW_W'(walk_force_row);
      walk_force = 1'b0;
      walk_wait_cycles = 0;
    end else if (walk_enable && !walk_pending && (draw(6) == 0)) begin
      walk_free.req_valid = 1'b1;
      walk_free.req_ram = WALK_BAND;
      walk_free.req_row = WALK_ROW_W'(draw(REGION_COUNT * PRIORITY_COUNT));
      walk_expect_corrected = 1'b0;
      walk_expect_uncorrectable = 1'b0;
      walk_wait_cycles = 0;
    end
    #1;
    walk_accepting = walk_free.req_valid && walk_free.req_ready;
  endtask

  // Pick a slot that a hold may take now: a free slot inside a banded region that no band
  // counts as a member, or any slot of the route and spare regions
  function automatic int sweep_pick();
    int slot;
    if (side_draw(2) == 0) begin
      slot = ACL_BASE + side_draw(ACL_SIZE);
      if ((WIDE_SIZE > 0) && (side_draw(2) == 0)) slot = WIDE_BASE + side_draw(WIDE_SIZE);
      if (model_used[slot] || (model_band[slot] != NO_BAND) ||
          ((region_of(slot) == WIDE_REGION) && (model_band[slot&~1] != NO_BAND))) begin
        return -1;
      end
      return slot;
    end
    if ((SPARE_BASE < SLOT_COUNT) && (side_draw(2) == 1)) begin
      return SPARE_BASE + side_draw(SLOT_COUNT - SPARE_BASE);
    end
    return side_draw(ROUTE_SIZE);
  endfunction

  // Offer the next sweep hold, keeping it on the port with its slot until it is taken. A random
  // one is drawn only while no operation is planned, and no new one is planned until it is
  // taken, so the traffic never picks its slot.
  task automatic drive_sweep();
    int slot;
    if (sweep_random && !sweep_offered && (sweep_queue.size() == 0) &&
        (program_head == program_tail) && (drive_port == NO_PORT) && (side_draw(20) == 0)) begin
      slot = sweep_pick();
      if (slot >= 0) begin
        sweep_queue.push_back(slot);
        sweep_random_holds++;
        if ((region_of(slot) == ACL_REGION) || (region_of(slot) == WIDE_REGION)) begin
          sweep_banded_holds++;
        end
      end
    end
    if (!sweep_offered && (sweep_queue.size() != 0)) begin
      sweep_slot = sweep_queue.pop_front();
      sweep_offered = 1'b1;
    end
    sweep_hold.valid = sweep_offered;
    sweep_hold.slot  = SLOT_W'(sweep_slot);
  endtask

  // Read the kept bit of a slot, often a kept one, and check the answer of the last cycle's read.
  // A marked slot reads kept as well, and the mark names the read slot in half the cycles it is
  // set.
  task automatic drive_held_read();
    int kept[$];
    if (held_read_due && (cycle == held_read_slot_cycle + 1)) begin
      check(held.rd_held == held_read_expect, $sformatf(
            "rd_held of slot %0d is %0d, expected %0d (mark %0d at slot %0d)", held_read_slot,
            held.rd_held, held_read_expect, held_read_marked, held.mark_slot));
      if (held_read_expect) held_reads_high++;
      else held_reads_low++;
      if (held_read_marked && !visible_held[held_read_slot]) mark_reads_high++;
      if (held.mark_valid && !held_read_marked && !held_read_expect) mark_reads_low++;
    end
    held_read_due = side_draw(2) == 0;
    held_read_slot = side_draw(SLOT_COUNT);
    if (held_read_due && (visible_held != '0) && (side_draw(2) == 0)) begin
      for (int position = 0; position < SLOT_COUNT; position++) begin
        if (visible_held[position]) kept.push_back(position);
      end
      held_read_slot = kept[side_draw(kept.size())];
    end
    held.mark_valid = mark_draw(4) == 0;
    held.mark_slot = (mark_draw(2) == 0) ? SLOT_W'(held_read_slot) : SLOT_W'(mark_draw(SLOT_COUNT));
    held_read_marked = held.mark_valid && (int'(held.mark_slot) == held_read_slot);
    held_read_expect = visible_held[held_read_slot] || held_read_marked;
    held_read_slot_cycle = cycle;
    held.rd_valid = held_read_due;
    held.rd_slot = SLOT_W'(held_read_slot);
  endtask

  // Run one cycle: observe, drive, and note an acceptance at the coming edge
  task automatic step();
    bit ready;
    @(negedge clk);
    retire_quarantine();
    observe();
    if (drive_port == NO_PORT && program_head != program_tail) begin
      drive_op = program_queue[program_head];
      program_head = (program_head + 1) % QUEUE_MAX;
      drive_port = draw(2);
    end
    drive_request(PLAN, drive_port == PLAN, drive_op);
    drive_request(SHUF, drive_port == SHUF, drive_op);
    drive_sweep();
    drive_held_read();
    fault.rec_ready = rec_ready_hold ? 1'b0 : (draw(4) != 0);
    check_cycle_outputs();
    drive_walk();
    if (fault.rec_valid && fault.rec_ready) begin
      check(fault.rec.code == FLT_ECC_BAND, "fault code");
      check(fault.rec.region == REGION_W'(ACL_REGION) && fault.rec.region_valid, "fault region");
      records_taken++;
    end
    for (int region_id = 0; region_id < REGION_COUNT; region_id++) begin
      visible_count[region_id] = model_count[region_id];
    end
    visible_stray = model_stray;
    visible_held = model_held;
    visible_lost = model_lost;

    // Take a sweep hold at the coming edge, and drop its valid after that edge
    if (sweep_offered && sweep_hold.ready) begin
      model_hold(sweep_slot, 1'b1);
      sweep_offered = 1'b0;
      sweep_holds_taken++;
      fork
        begin
          @(posedge clk);
          #1;
          if (!sweep_offered) sweep_hold.valid = 1'b0;
        end
      join_none
    end else if (sweep_offered) begin
      sweep_stalls++;
    end
    ready = (drive_port == PLAN) ? plan_free.req_ready : shuf_free.req_ready;
    if (drive_port != NO_PORT && !ready && drive_op.op == FREE_RELEASE) begin
      check(plan_free.q_full || dut.band_busy,
            "release refused only when the quarantine is full or a band operation runs");
      if (plan_free.q_full) release_stalls++;
    end
    if (drive_port != NO_PORT && ready) begin
      accept_op(drive_port, drive_op, cycle + 1);
      drive_port = NO_PORT;
      ops_done++;
    end
  endtask

  // Wait until every issued operation has answered
  task automatic drain();
    int waited;
    waited = 0;
    while ((program_head != program_tail) || (drive_port != NO_PORT) || walk_pending ||
           walk_free.req_valid || walk_force || sweep_offered || (sweep_queue.size() != 0) ||
           (expect_head[PLAN] != expect_tail[PLAN]) || (expect_head[SHUF] != expect_tail[SHUF])) begin
      step();
      waited++;
      if (waited > 10000) $fatal(1, "%s: responses never arrived", NAME);
    end
    repeat (RELEASE_DELAY + 2) step();
  endtask

  function automatic void clear_model();
    for (int position = 0; position < SLOT_COUNT; position++) begin
      model_used[position] = 1'b0;
      model_band[position] = NO_BAND;
    end
    for (int region_id = 0; region_id < REGION_COUNT; region_id++) begin
      model_count[region_id]   = 0;
      visible_count[region_id] = 0;
    end
    for (int prio = 0; prio < PRIORITY_COUNT; prio++) band_count[prio] = 0;
    for (int prio = 0; prio < PRIORITY_COUNT; prio++) wide_count[prio] = 0;
    model_stray.delete();
    visible_stray.delete();
    model_held = '0;
    visible_held = '0;
    model_lost = 1'b0;
    visible_lost = 1'b0;
    staged_kept.delete();
    staged_hold_cycle = -1;
    sweep_queue.delete();
    sweep_offered = 1'b0;
    sweep_hold.valid = 1'b0;
    held_read_due = 1'b0;
    quarantine_head = 0;
    quarantine_tail = 0;
    expect_head[PLAN] = 0;
    expect_tail[PLAN] = 0;
    expect_head[SHUF] = 0;
    expect_tail[SHUF] = 0;
    program_head = 0;
    program_tail = 0;
    drive_port = NO_PORT;
  endfunction

  // Offer a band operation until the sweep ends, checking that it waits for the sweep
  task automatic wait_sweep(int spent = 0);
    tb_op_t probe;
    int waited;
    bit taken;
    waited = 0;
    taken = 1'b0;
    drive_port = NO_PORT;
    probe = make_op(FREE_BAND_WINDOW, 0, ACL_REGION, 0);
    while (!taken) begin
      @(negedge clk);
      retire_quarantine();
      observe();
      drive_request(SHUF, 1'b1, probe);
      #1;
      if (shuf_free.req_ready) begin
        check(init.free_done, "band operation taken before the sweep ended");
        accept_op(SHUF, probe, cycle + 1);
        taken = 1'b1;
      end else begin
        check(!init.free_done, "band operation refused after the sweep ended");
      end
      waited++;
      if (waited > 3000) $fatal(1, "%s: band sweep never finished", NAME);
    end
    @(negedge clk);
    drive_request(SHUF, 1'b0, probe);
    check(waited + spent >= REGION_COUNT * PRIORITY_COUNT - 16, $sformatf(
          "sweep took %0d cycles", waited + spent));
  endtask

  // Reset in mid-traffic, then use the first cycle after it
  task automatic reset_under_traffic();
    tb_op_t probe;
    @(negedge clk);
    rst_n = 1'b0;
    walk_free.req_valid = 1'b0;
    walk_pending = 1'b0;
    walk_accepting = 1'b0;
    drive_request(PLAN, 1'b1, make_find());
    drive_request(SHUF, 1'b0, make_find());
    sweep_random = 1'b0;
    sweep_hold.valid = 1'b1;
    sweep_hold.slot = SLOT_W'(side_draw(SLOT_COUNT));
    held.rd_valid = 1'b1;
    held.rd_slot = sweep_hold.slot;
    held.mark_valid = 1'b1;
    held.mark_slot = sweep_hold.slot;
    repeat (3) begin
      #1;
      check(!plan_free.req_ready && !shuf_free.req_ready, "ready during reset");
      check(!sweep_hold.ready, "sweep hold ready during reset");
      @(negedge clk);
    end
    check(!held.rd_held, "kept-slot read answers 0 in reset");
    check(!usage.stray_lost, "stray_lost cleared by reset");
    check(!init.free_done, "free_done cleared by reset");
    clear_model();
    probe = make_op(FREE_FIND, 0, 0, 0);
    probe.hi = SLOT_COUNT - 1;
    probe.first = 1'b0;
    rst_n = 1'b1;
    drive_request(PLAN, 1'b1, probe);
    #1;
    check(plan_free.req_ready, "search taken in the first cycle after reset");
    accept_op(PLAN, probe, cycle + 1);
    @(negedge clk);
    drive_request(PLAN, 1'b0, probe);

    // Offer a sweep hold as soon as the port is quiet, and expect it taken at once
    sweep_hold.valid = 1'b1;
    sweep_hold.slot  = SLOT_W'(1);
    #1;
    check(sweep_hold.ready, "sweep hold taken in the second cycle after reset");
    model_hold(1, 1'b1);
    for (int region_id = 0; region_id < REGION_COUNT; region_id++) begin
      visible_count[region_id] = model_count[region_id];
    end
    visible_stray = model_stray;
    visible_held  = model_held;
    for (int wait_cycle = 0; wait_cycle < RSP_LATENCY + 1; wait_cycle++) begin
      observe();
      @(negedge clk);
      sweep_hold.valid = 1'b0;
    end
    check(expect_head[PLAN] == expect_tail[PLAN], "search after reset answered");
    check(int'(usage.used_count[owner_of(1)]) == model_count[owner_of(1)],
          "sweep hold after reset counts its slot");
    wait_sweep();
  endtask

  // Corrupt a band word and check correction, detection and fault reporting
  task automatic ecc_test();
    int prio;
    int address;
    logic [BAND_CODE_W-1:0] saved;
    int records_before;
    int degrades_before;
    int drops_before;
    int corrected_before;
    int uncorrectable_before;
    prio = -1;
    for (int other = 0; other < PRIORITY_COUNT - 1; other++) begin
      if (band_count[other] != 0) begin
        prio = other;
        break;
      end
    end
    if (prio < 0) begin
      plan_acl_insert();
      drain();
      for (int other = 0; other < PRIORITY_COUNT - 1; other++) begin
        if (band_count[other] != 0) begin
          prio = other;
          break;
        end
      end
    end
    check(prio >= 0, "a band exists for the ECC test");
    if (prio < 0) return;
    address = ACL_REGION * PRIORITY_COUNT + prio;
    saved   = dut.u_band.u_ram.backdoor.peek(address);
    $display("%s: ECC test on band %0d", NAME, prio);

    // Correct a single flipped bit, counted once for the one read of the row
    corrected_before = corrected_seen;
    uncorrectable_before = uncorrectable_seen;
    dut.u_band.u_ram.backdoor.poke(address, saved ^ BAND_CODE_W'(1 << 3));
    push_program(make_op(FREE_BAND_WINDOW, 0, ACL_REGION, prio + 1));
    drain();
    check(corrected_seen == corrected_before + 1 && uncorrectable_seen == uncorrectable_before,
          "window read of a corrected word counts one corrected event");

    // Detect a double flip on a window query
    records_before  = records_taken;
    degrades_before = degrades_seen;
    dut.u_band.u_ram.backdoor.poke(address, saved ^ BAND_CODE_W'(3 << 4));
    expect_uncorrectable(make_op(FREE_BAND_WINDOW, 0, ACL_REGION, prio + 1));
    check(records_taken == records_before + 1, "one fault record per uncorrectable word");
    check(degrades_seen == degrades_before + 1, "one degrade pulse per uncorrectable word");

    // Drop the second record while the first is pending
    rec_ready_hold = 1'b1;
    drops_before   = drops_seen;
    expect_uncorrectable(make_op(FREE_BAND_ADD, band_first(prio), ACL_REGION, prio));
    expect_uncorrectable(make_op(FREE_BAND_REMOVE, band_first(prio), ACL_REGION, prio));
    check(drops_seen == drops_before + 1, "second record dropped while one is pending");
    rec_ready_hold = 1'b0;
    repeat (8) step();
    check(records_taken == records_before + 2, "pending record taken once ready returns");
    check(corrected_seen == corrected_before + 1 && uncorrectable_seen == uncorrectable_before + 3,
          "window, add and remove each count the unreadable word");

    // Restore the word; the failed add and remove must have left it alone
    check(dut.u_band.u_ram.backdoor.peek(address) == (saved ^ BAND_CODE_W'(3 << 4)),
          "uncorrectable word not rewritten");
    dut.u_band.u_ram.backdoor.poke(address, saved);
    push_program(make_op(FREE_BAND_WINDOW, 0, ACL_REGION, prio + 1));
    push_program(make_op(FREE_BAND_WINDOW, 0, ACL_REGION, prio == 0 ? 0 : prio - 1));
    drain();
  endtask

  // Issue one band operation that must report an uncorrectable word
  task automatic expect_uncorrectable(tb_op_t op);
    tb_exp_t expected;
    drive_port = SHUF;
    drive_op   = op;
    while (drive_port != NO_PORT) begin
      @(negedge clk);
      retire_quarantine();
      observe();
      drive_request(SHUF, 1'b1, op);
      fault.rec_ready = rec_ready_hold ? 1'b0 : 1'b1;
      check_cycle_outputs();
      if (fault.rec_valid && fault.rec_ready) records_taken++;
      if (shuf_free.req_ready) begin
        expected.op = op.op;
        expected.found = 1'b0;
        expected.slot = 0;
        expected.lo_valid = 1'b0;
        expected.lo = 0;
        expected.hi_valid = 1'b0;
        expected.hi = 0;
        expected.unc = 1'b1;
        expected.due = -1;
        expect_queue[SHUF][expect_tail[SHUF]] = expected;
        expect_tail[SHUF] = (expect_tail[SHUF] + 1) % QUEUE_MAX;
        drive_port = NO_PORT;
      end
    end
    drain();
  endtask

  // Release a run of slots back to back so the quarantine fills when the delay allows
  task automatic quarantine_fill();
    for (int position = 0; position < QUEUE_DEPTH + 2; position++) begin
      push_program(make_op(FREE_ALLOC, position, region_of(position), 0));
    end
    drain();
    for (int position = 0; position < QUEUE_DEPTH + 2; position++) begin
      push_program(make_op(FREE_RELEASE, position, region_of(position), 0));
    end
    drain();
  endtask

  // Check a stored band row against the model, clean
  task automatic check_row_in(int region_id, int prio, string what);
    probe_code = dut.u_band.u_ram.backdoor.peek(region_id * PRIORITY_COUNT + prio);
    #1;
    check(!probe_corrected && !probe_uncorrectable, {what, ": row holds a clean codeword"});
    check(int'(probe_data[2*SLOT_W+:SLOT_W+1]) == count_of(region_id, prio), $sformatf(
          "%s: row count %0d, expected %0d",
          what,
          probe_data[2*SLOT_W+:SLOT_W+1],
          count_of(region_id, prio)
          ));
    if (count_of(region_id, prio) != 0) begin
      check(int'(probe_data[SLOT_W+:SLOT_W]) == edge_of(region_id, prio, 1'b1) &&
              int'(probe_data[0+:SLOT_W]) == edge_of(region_id, prio, 1'b0), $sformatf(
            "%s: row first %0d and last %0d, expected %0d and %0d",
            what,
            probe_data[SLOT_W+:SLOT_W],
            probe_data[0+:SLOT_W],
            edge_of(region_id, prio, 1'b1),
            edge_of(region_id, prio, 1'b0)
            ));
    end
  endtask

  task automatic check_row(int prio, string what);
    check_row_in(ACL_REGION, prio, what);
  endtask

  // Queue a search of the whole map
  function automatic void push_find_all(bit first, bit used, bit pair);
    tb_op_t made;
    made = make_op(FREE_FIND, 0, 0, 0);
    made.hi = SLOT_COUNT - 1;
    made.first = first;
    made.used = used;
    made.pair = pair;
    push_program(made);
  endfunction

  // Flush the wide region: every slot from the top down, then its bands
  function automatic void plan_wide_flush();
    for (int position = WIDE_END - 1; position >= WIDE_BASE; position--) begin
      push_program(make_op(FREE_FLUSH_SLOT, position, WIDE_REGION, 0));
    end
    push_program(make_op(FREE_FLUSH_BANDS, 0, WIDE_REGION, 0));
  endfunction

  // Run queued operations until the last is taken, then ask the quarantine about a pair in the
  // next cycle, with and without the pair flag
  task automatic pair_query_check(int slot, bit pair_busy, bit slot_busy);
    while ((program_head != program_tail) || (drive_port != NO_PORT)) step();
    @(negedge clk);
    retire_quarantine();
    observe();
    drive_request(PLAN, 1'b0, drive_op);
    drive_request(SHUF, 1'b0, drive_op);
    plan_free.q_slot = SLOT_W'(slot);
    plan_free.q_pair = 1'b1;
    shuf_free.q_slot = SLOT_W'(slot);
    shuf_free.q_pair = 1'b0;
    #1;
    check(model_busy(slot, 1'b1) == pair_busy && model_busy(slot, 1'b0) == slot_busy,
          "directed quarantine case agrees with the model");
    check(plan_free.q_busy == pair_busy, $sformatf(
          "pair query of slot %0d busy %0d, expected %0d", slot, plan_free.q_busy, pair_busy));
    check(shuf_free.q_busy == slot_busy, $sformatf(
          "slot query of slot %0d busy %0d, expected %0d", slot, shuf_free.q_busy, slot_busy));
    if (pair_busy && !slot_busy) pair_queries_busy++;
    for (int region_id = 0; region_id < REGION_COUNT; region_id++) begin
      visible_count[region_id] = model_count[region_id];
    end
    visible_stray = model_stray;
    drain();
  endtask

  // Directed pair cases in the wide region: full, near full, a half-used pair, pair quarantine,
  // a search with a pair allocation behind it, and band edges
  task automatic wide_test();
    tb_op_t made;
    int pairs;
    int head;
    int prio;
    walk_enable = 1'b0;
    drain();
    plan_wide_flush();
    drain();

    $display("%s: wide region filled pair by pair", NAME);
    pairs = WIDE_SIZE / 2;
    for (int index = 0; index < pairs; index++) begin
      made = make_op(FREE_ALLOC, WIDE_BASE + 2 * index, WIDE_REGION, 0);
      made.pair = 1'b1;
      push_program(made);
      prio = (index / 2) * 2;
      if (prio > PRIORITY_COUNT - 1) prio = PRIORITY_COUNT - 1;
      push_program(make_op(FREE_BAND_ADD, WIDE_BASE + 2 * index, WIDE_REGION, prio));
    end
    drain();
    check(model_count[WIDE_REGION] == WIDE_SIZE, "full wide region counts two slots a rule");
    check(wide_count[0] == ((pairs > 1) ? 2 : 1), "first wide band counts one a rule");
    check_row_in(WIDE_REGION, 0, "full wide region");
    made = make_op(FREE_FIND, 0, 0, 0);
    made.lo = WIDE_BASE;
    made.hi = WIDE_END - 1;
    made.pair = 1'b1;
    made.first = 1'b1;
    push_program(made);
    made.used = 1'b1;
    push_program(made);
    made.first = 1'b0;
    push_program(made);
    drain();

    $display("%s: near-full wide region with a half-used pair", NAME);
    head = WIDE_BASE + 2 * (pairs / 2);
    prio = model_band[head];
    push_program(make_op(FREE_RELEASE, head + 1, WIDE_REGION, 0));
    pair_query_check(head, 1'b1, 1'b0);
    made = make_op(FREE_FIND, 0, 0, 0);
    made.lo = WIDE_BASE;
    made.hi = WIDE_END - 1;
    made.pair = 1'b1;
    made.first = 1'b1;
    push_program(made);
    made.used = 1'b1;
    push_program(made);
    made.pair = 1'b0;
    made.used = 1'b0;
    push_program(made);
    push_program(make_op(FREE_RELEASE, head, WIDE_REGION, 0));
    pair_query_check(head + 1, 1'b1, 1'b0);
    push_program(make_op(FREE_BAND_REMOVE, head, WIDE_REGION, prio));
    drain();
    check_row_in(WIDE_REGION, prio, "wide band after a removal");

    $display("%s: pair search with a pair allocation behind it", NAME);
    made = make_op(FREE_FIND, 0, 0, 0);
    made.lo = WIDE_BASE;
    made.hi = WIDE_END - 1;
    made.pair = 1'b1;
    made.first = 1'b0;
    push_program(made);
    made = make_op(FREE_ALLOC, head, WIDE_REGION, 0);
    made.pair = 1'b1;
    push_program(made);
    push_find_all(1'b1, 1'b0, 1'b1);
    push_program(make_op(FREE_BAND_ADD, head, WIDE_REGION, prio));
    drain();
    check(model_count[WIDE_REGION] == WIDE_SIZE, "wide region full again");

    $display("%s: wide band edges removed", NAME);
    for (int index = 0; index + 1 < pairs; index += 2) begin
      head = WIDE_BASE + 2 * index + ((index % 4 == 0) ? 0 : 2);
      prio = model_band[head];
      if (count_of(WIDE_REGION, prio) > 1) begin
        push_program(make_op(FREE_BAND_REMOVE, head, WIDE_REGION, prio));
        push_program(make_op(FREE_RELEASE, head, WIDE_REGION, 0));
        push_program(make_op(FREE_RELEASE, head + 1, WIDE_REGION, 0));
        drain();
        check_row_in(WIDE_REGION, prio, "wide band edge removed");
      end
    end
    plan_wide_flush();
    drain();

    // Move a band's first pair into a gap inside the band, in the update engine's order, so the
    // band search meets the target before it joins the band
    if (WIDE_SIZE >= 8) begin
      $display("%s: wide move into a gap inside its band", NAME);
      for (int index = 0; index < 3; index += 2) begin
        made = make_op(FREE_ALLOC, WIDE_BASE + 2 * index, WIDE_REGION, 0);
        made.pair = 1'b1;
        push_program(made);
        push_program(make_op(FREE_BAND_ADD, WIDE_BASE + 2 * index, WIDE_REGION, 50));
      end
      made = make_op(FREE_ALLOC, WIDE_BASE + 2, WIDE_REGION, 0);
      made.pair = 1'b1;
      push_program(made);
      push_program(make_op(FREE_RELEASE, WIDE_BASE, WIDE_REGION, 0));
      push_program(make_op(FREE_RELEASE, WIDE_BASE + 1, WIDE_REGION, 0));
      push_program(make_op(FREE_BAND_REMOVE, WIDE_BASE, WIDE_REGION, 50));
      push_program(make_op(FREE_BAND_ADD, WIDE_BASE + 2, WIDE_REGION, 50));
      drain();
      check_row_in(WIDE_REGION, 50, "wide band after a move into its gap");
      check(edge_of(WIDE_REGION, 50, 1'b1) == WIDE_BASE + 2, "moved pair is the band's first");
      wide_moves_inside++;
      plan_wide_flush();
      drain();
    end
    check(model_count[WIDE_REGION] == 0, "wide region empty after its flush");
  endtask

  // Present one walk request and wait for its answer
  task automatic walk_one(int row, bit corrected, bit uncorrectable);
    walk_expect_corrected = corrected;
    walk_expect_uncorrectable = uncorrectable;
    walk_answered = 1'b0;
    walk_force = 1'b1;
    walk_force_row = row;
    while (!walk_answered) step();
  endtask

  // Walk a band row with one and two flipped bits, and against a newer band update
  task automatic walk_ecc_test();
    int prio;
    int address;
    int records_before;
    int degrades_before;
    int corrected_before;
    int uncorrectable_before;
    logic [BAND_CODE_W-1:0] saved;
    walk_enable = 1'b0;
    drain();
    plan_acl_flush();
    drain();
    prio = 105;
    if (band_count[prio] == 0) begin
      void'(plan_acl_insert_at(prio, 1'b1));
      drain();
    end
    check(band_count[prio] != 0, "walk test band exists");
    address = ACL_REGION * PRIORITY_COUNT + prio;
    saved   = dut.u_band.u_ram.backdoor.peek(address);

    $display("%s: walk corrects and writes back a single-bit error", NAME);
    corrected_before = corrected_seen;
    uncorrectable_before = uncorrectable_seen;
    dut.u_band.u_ram.backdoor.poke(address, saved ^ BAND_CODE_W'(1 << 5));
    walk_one(address, 1'b1, 1'b0);
    check(dut.u_band.u_ram.backdoor.peek(address) == saved, "corrected row written back");
    walk_one(address, 1'b0, 1'b0);
    dut.u_band.u_ram.backdoor.poke(7 * PRIORITY_COUNT + 3, dut.u_band.u_ram.backdoor.peek(
                                   7 * PRIORITY_COUNT + 3) ^ BAND_CODE_W'(1 << 2));
    walk_one(7 * PRIORITY_COUNT + 3, 1'b1, 1'b0);
    check(dut.u_band.u_ram.backdoor.peek(7 * PRIORITY_COUNT + 3) == '0,
          "empty row written back as zero");
    check(corrected_seen == corrected_before + 2 && uncorrectable_seen == uncorrectable_before,
          "two walk corrections count two corrected events");

    $display("%s: walk reports a double-bit error", NAME);
    records_before  = records_taken;
    degrades_before = degrades_seen;
    dut.u_band.u_ram.backdoor.poke(address, saved ^ BAND_CODE_W'(3 << 6));
    walk_one(address, 1'b0, 1'b1);
    repeat (4) step();
    check(uncorrectable_seen == uncorrectable_before + 1, "walk counts one uncorrectable event");
    check(records_taken == records_before + 1, "walk queues one record for an uncorrectable row");
    check(degrades_seen == degrades_before + 1, "walk degrades the row's region");
    check(dut.u_band.u_ram.backdoor.peek(address) == (saved ^ BAND_CODE_W'(3 << 6)),
          "uncorrectable row left alone by the walk");
    dut.u_band.u_ram.backdoor.poke(address, saved);

    $display("%s: walk taken first, band add of the same row waits and survives", NAME);
    dut.u_band.u_ram.backdoor.poke(address, saved ^ BAND_CODE_W'(1 << 9));
    walk_expect_corrected = 1'b1;
    walk_expect_uncorrectable = 1'b0;
    walk_answered = 1'b0;
    walk_force = 1'b1;
    walk_force_row = address;
    check(plan_acl_insert_at(prio, 1'b1), "slot for the band add");
    while (!walk_pending && !walk_answered) step();
    drain();
    check(walk_answered, "walk answered");
    check_row(prio, "add after walk");
    walk_one(address, 1'b0, 1'b0);

    $display("%s: band add taken first, walk of the same row waits", NAME);
    saved = dut.u_band.u_ram.backdoor.peek(address);
    dut.u_band.u_ram.backdoor.poke(address, saved ^ BAND_CODE_W'(1 << 11));
    check(plan_acl_insert_at(prio, 1'b0), "slot for the second band add");
    drain();
    push_program(make_op(FREE_BAND_ADD, insert_slot, ACL_REGION, prio));
    walk_expect_corrected = 1'b0;
    walk_expect_uncorrectable = 1'b0;
    walk_answered = 1'b0;
    walk_force = 1'b1;
    walk_force_row = address;
    drain();
    check(walk_answered, "walk answered after the add");
    check_row(prio, "walk after add");
  endtask

  // Ask one port for a band window and expect the given bounds
  task automatic window_query(int port, int prio, bit lo_valid, int lo, bit hi_valid, int hi);
    tb_op_t  op;
    tb_exp_t expected;
    bit      model_lo_valid;
    int      model_lo;
    bit      model_hi_valid;
    int      model_hi;

    // Compare the random traffic's model with the expectation first
    model_window(prio, model_lo_valid, model_lo, model_hi_valid, model_hi);
    check(
        model_lo_valid == lo_valid && model_hi_valid == hi_valid &&
          (!lo_valid || model_lo == lo) && (!hi_valid || model_hi == hi),
        $sformatf("model window of priority %0d agrees with the directed bands", prio));

    op = make_op(FREE_BAND_WINDOW, 0, ACL_REGION, prio);
    drive_port = port;
    drive_op = op;
    while (drive_port != NO_PORT) begin
      @(negedge clk);
      retire_quarantine();
      observe();
      drive_request(port, 1'b1, op);
      drive_request(port == PLAN ? SHUF : PLAN, 1'b0, op);
      fault.rec_ready = 1'b1;
      check_cycle_outputs();
      if ((port == PLAN) ? plan_free.req_ready : shuf_free.req_ready) begin
        expected.op = FREE_BAND_WINDOW;
        expected.found = 1'b0;
        expected.slot = 0;
        expected.lo_valid = lo_valid;
        expected.lo = lo;
        expected.hi_valid = hi_valid;
        expected.hi = hi;
        expected.unc = 1'b0;
        expected.prio = 0;
        expected.due = -1;
        expect_queue[port][expect_tail[port]] = expected;
        expect_tail[port] = (expect_tail[port] + 1) % QUEUE_MAX;
        drive_port = NO_PORT;
      end
    end
    @(negedge clk);
    drive_request(port, 1'b0, op);
    drain();
  endtask

  // Lowest or highest of a list of slots
  function automatic int slot_end(int slots[$], bit highest);
    int chosen;
    chosen = slots[0];
    foreach (slots[member]) begin
      if (highest ? (slots[member] > chosen) : (slots[member] < chosen)) chosen = slots[member];
    end
    return chosen;
  endfunction

  // Band windows next to bands of several slots, whose first and last differ
  task automatic window_neighbour_test();
    int lower_slots [$];
    int upper_slots [$];
    int lower_first;
    int lower_last;
    int upper_first;
    int upper_last;
    int removed;
    walk_enable = 1'b0;
    drain();
    plan_acl_flush();
    drain();

    // Place band 103 at offsets 2, 0 and 3 and band 106 at offsets 7 and 5
    lower_slots = '{ACL_BASE + 2, ACL_BASE + 0, ACL_BASE + 3};
    upper_slots = '{ACL_BASE + 7, ACL_BASE + 5};
    foreach (lower_slots[member]) begin
      push_program(make_op(FREE_ALLOC, lower_slots[member], ACL_REGION, 0));
      push_program(make_op(FREE_BAND_ADD, lower_slots[member], ACL_REGION, 103));
    end
    foreach (upper_slots[member]) begin
      push_program(make_op(FREE_ALLOC, upper_slots[member], ACL_REGION, 0));
      push_program(make_op(FREE_BAND_ADD, upper_slots[member], ACL_REGION, 106));
    end
    drain();

    // Work out each band's ends from the slots placed
    lower_first = slot_end(lower_slots, 1'b0);
    lower_last  = slot_end(lower_slots, 1'b1);
    upper_first = slot_end(upper_slots, 1'b0);
    upper_last  = slot_end(upper_slots, 1'b1);
    check(lower_first != lower_last && upper_first != upper_last,
          "both neighbour bands have distinct first and last slots");

    $display("%s: band windows beside bands of several slots", NAME);
    window_query(PLAN, 104, 1'b1, lower_last, 1'b1, upper_first);
    window_query(SHUF, 105, 1'b1, lower_last, 1'b1, upper_first);
    window_query(SHUF, 106, 1'b1, lower_last, 1'b0, 0);
    window_query(PLAN, 110, 1'b1, upper_last, 1'b0, 0);
    window_query(SHUF, 103, 1'b0, 0, 1'b1, upper_first);
    window_query(PLAN, 100, 1'b0, 0, 1'b1, lower_first);

    // Take out the lower band's last slot and ask again
    push_program(make_op(FREE_BAND_REMOVE, lower_last, ACL_REGION, 103));
    push_program(make_op(FREE_RELEASE, lower_last, ACL_REGION, 0));
    drain();
    foreach (lower_slots[member]) begin
      if (lower_slots[member] == lower_last) removed = member;
    end
    lower_slots.delete(removed);
    lower_last = slot_end(lower_slots, 1'b1);
    check(lower_first != lower_last, "lower band still has distinct first and last slots");
    window_query(SHUF, 104, 1'b1, lower_last, 1'b1, upper_first);
    window_query(PLAN, 106, 1'b1, lower_last, 1'b0, 0);
  endtask

  // Set a disabled region's range and type, as register writes do while it is disabled
  function automatic void place_region(int region_id, int base, int size, bit acl, bit wide);
    check(!region.cfg[region_id].enable, $sformatf("region %0d placed while disabled", region_id));
    region.cfg[region_id].base = 12'(base);
    region.cfg[region_id].size = 13'(size);
    region.cfg[region_id].acl  = acl;
    region.cfg[region_id].wide = wide;
  endfunction

  // Enable or disable a region at once. An enable counts the listed stray slots inside the
  // region in its used count from the next edge, both in the model and in what the outputs show.
  function automatic void enable_region(int region_id, bit enable);
    int base;
    int size;
    if (enable && !region.cfg[region_id].enable) begin
      base = int'(region.cfg[region_id].base);
      size = int'(region.cfg[region_id].size);
      for (int member = model_stray.size() - 1; member >= 0; member--) begin
        if ((model_stray[member] >= base) && (model_stray[member] < base + size)) begin
          model_stray.delete(member);
          model_count[region_id]++;
        end
      end
      for (int member = visible_stray.size() - 1; member >= 0; member--) begin
        if ((visible_stray[member] >= base) && (visible_stray[member] < base + size)) begin
          visible_stray.delete(member);
          visible_count[region_id]++;
          merges_seen++;
        end
      end

      // Unmark the slots of a port HOLD staged now, since the map sees them inside the region
      if (cycle == staged_hold_cycle) begin
        foreach (staged_kept[member]) begin
          if ((staged_kept[member] >= base) && (staged_kept[member] < base + size)) begin
            model_held[staged_kept[member]]   = 1'b0;
            visible_held[staged_kept[member]] = 1'b0;
          end
        end
      end
    end
    if (!enable) begin
      check(model_count[region_id] == 0, $sformatf(
            "region %0d disabled with %0d used slots", region_id, model_count[region_id]));
    end
    region.cfg[region_id].enable = enable;
  endfunction

  // Lay the regions over the map as region_of() reads it and enable them
  function automatic void configure_regions();
    region.cfg = '0;
    place_region(ROUTE_REGION, 0, ROUTE_SIZE, 1'b0, 1'b0);
    place_region(ACL_REGION, ACL_BASE, ACL_SIZE, 1'b1, 1'b0);
    place_region(SPARE_REGION, SPARE_BASE, SLOT_COUNT - SPARE_BASE, 1'b0, 1'b0);
    place_region(WIDE_REGION, WIDE_BASE, WIDE_SIZE, 1'b1, 1'b1);
    region.cfg[ROUTE_REGION].enable = ROUTE_SIZE > 0;
    region.cfg[ACL_REGION].enable = 1'b1;
    region.cfg[SPARE_REGION].enable = SPARE_BASE < SLOT_COUNT;
    region.cfg[WIDE_REGION].enable = WIDE_SIZE > 0;
  endfunction

  // Run queued operations until the last is taken, then stage it and enable a region in the
  // cycle that applies it
  task automatic enable_with_staged(int region_id);
    while ((program_head != program_tail) || (drive_port != NO_PORT)) step();
    step();
    enable_region(region_id, 1'b1);
    drain();
  endtask

  // Ask both ports whether a slot is a stray slot once every operation has taken effect
  task automatic stray_query_check(int slot, bit stray);
    drain();
    @(negedge clk);
    retire_quarantine();
    observe();
    plan_free.q_slot = SLOT_W'(slot);
    plan_free.q_pair = 1'b0;
    shuf_free.q_slot = SLOT_W'(slot);
    shuf_free.q_pair = 1'b0;
    #1;
    check(listed_in(model_stray, slot) == stray, $sformatf(
          "directed stray case for slot %0d agrees with the model", slot));
    check(plan_free.q_stray == stray && shuf_free.q_stray == stray, $sformatf(
          "q_stray of slot %0d is %0d and %0d, expected %0d",
          slot,
          plan_free.q_stray,
          shuf_free.q_stray,
          stray
          ));
    check(plan_free.stray_full == (model_stray.size() == STRAY_MAX), "stray_full");
  endtask

  // Read the kept bit of a slot on its port once every operation has taken effect
  task automatic held_read_check(int slot, bit kept);
    drain();
    @(negedge clk);
    retire_quarantine();
    observe();
    held_read_due = 1'b0;
    held.mark_valid = 1'b0;
    held.rd_valid = 1'b1;
    held.rd_slot  = SLOT_W'(slot);
    @(negedge clk);
    retire_quarantine();
    observe();
    held.rd_valid = 1'b0;
    check(model_held[slot] == kept, $sformatf(
          "directed kept case for slot %0d agrees with the model", slot));
    check(held.rd_held == kept, $sformatf(
          "rd_held of slot %0d is %0d, expected %0d", slot, held.rd_held, kept));
  endtask

  // Queue a search of one slot for a used slot
  function automatic void push_used_probe(int slot);
    tb_op_t made;
    made = make_op(FREE_FIND, 0, 0, 0);
    made.lo = slot;
    made.hi = slot;
    made.used = 1'b1;
    push_program(made);
  endfunction

  function automatic tb_op_t make_pair_hold(int head);
    tb_op_t made;
    made = make_op(FREE_HOLD, head, 0, 0);
    made.pair = 1'b1;
    return made;
  endfunction

  // Directed HOLD, FLUSH_SLOT and stray-slot cases. The ACL region is emptied and disabled, so
  // its slots lie outside every enabled region, and two spare regions are laid over its halves.
  // The request region of HOLD and FLUSH_SLOT is left wrong on purpose, since the map takes
  // their region from the registers.
  task automatic stray_test();
    localparam int LOWER_REGION = 4;
    localparam int UPPER_REGION = 5;
    int half;
    int route_before;
    walk_enable = 1'b0;
    half = ACL_SIZE / 2;
    drain();
    plan_acl_flush();
    for (int position = 0; position < 4; position++) begin
      push_program(make_op(FREE_FLUSH_SLOT, position, SPARE_REGION, 0));
    end
    drain();
    check(model_count[ACL_REGION] == 0, "ACL region empty after its flush");
    enable_region(ACL_REGION, 1'b0);
    place_region(LOWER_REGION, ACL_BASE, half, 1'b0, 1'b0);
    place_region(UPPER_REGION, ACL_BASE + half, half, 1'b0, 1'b0);

    $display("%s: HOLD of free and used slots inside a region", NAME);
    route_before = model_count[ROUTE_REGION];
    push_program(make_op(FREE_HOLD, 0, ACL_REGION, 0));
    push_program(make_op(FREE_HOLD, 0, ACL_REGION, 0));
    push_used_probe(0);
    push_program(make_op(FREE_HOLD, 3, ACL_REGION, 0));
    push_program(make_pair_hold(2));
    drain();
    check(model_count[ROUTE_REGION] == route_before + 3,
          "three held slots count in the route region");
    check(model_used[0] && model_used[2] && model_used[3], "held slots are used");
    stray_query_check(0, 1'b0);

    $display("%s: FLUSH_SLOT of a held slot inside a region", NAME);
    push_program(make_op(FREE_FLUSH_SLOT, 0, ACL_REGION, 0));
    drain();
    check(model_count[ROUTE_REGION] == route_before + 2,
          "flushed slot leaves the route region count");
    check(!model_used[0], "flushed slot is free");

    $display("%s: HOLD outside every region", NAME);
    push_program(make_op(FREE_HOLD, ACL_BASE + 1, ROUTE_REGION, 0));
    push_program(make_op(FREE_HOLD, ACL_BASE + 1, ROUTE_REGION, 0));
    push_used_probe(ACL_BASE + 1);
    stray_query_check(ACL_BASE + 1, 1'b1);
    check(model_stray.size() == 1, "a repeated HOLD lists its slot once");
    check(model_count[ROUTE_REGION] == route_before + 2, "stray slot counts in no region");

    $display("%s: FLUSH_SLOT of a stray slot", NAME);
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + 1, ACL_REGION, 0));
    push_used_probe(ACL_BASE + 1);
    stray_query_check(ACL_BASE + 1, 1'b0);
    check(!model_used[ACL_BASE+1] && model_stray.size() == 0, "flushed stray slot is free");

    $display("%s: pair HOLD outside every region, and a merge with an ALLOC staged", NAME);
    push_program(make_pair_hold(ACL_BASE + 2));
    push_program(make_op(FREE_HOLD, ACL_BASE + half, ROUTE_REGION, 0));
    stray_query_check(ACL_BASE + 3, 1'b1);
    check(model_stray.size() == 3, "pair HOLD lists both slots");
    push_program(make_op(FREE_ALLOC, ACL_BASE, LOWER_REGION, 0));
    enable_with_staged(LOWER_REGION);
    check(model_count[LOWER_REGION] == 3, "merge of two stray slots and an ALLOC in one cycle");
    stray_query_check(ACL_BASE + 2, 1'b0);
    stray_query_check(ACL_BASE + half, 1'b1);

    $display("%s: merge with a FLUSH_SLOT of a merged slot staged", NAME);
    for (int position = ACL_BASE; position < ACL_BASE + 4; position++) begin
      push_program(make_op(FREE_FLUSH_SLOT, position, ROUTE_REGION, 0));
    end
    drain();
    check(model_count[LOWER_REGION] == 0, "lower region empty after its flush");
    enable_region(LOWER_REGION, 1'b0);
    push_program(make_op(FREE_HOLD, ACL_BASE + half + 1, ROUTE_REGION, 0));
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + half, ROUTE_REGION, 0));
    enable_with_staged(UPPER_REGION);
    check(model_count[UPPER_REGION] == 1 && model_stray.size() == 0,
          "merge of two stray slots and a FLUSH_SLOT of one in one cycle");
    check(!model_used[ACL_BASE+half], "flushed merged slot is free");

    $display("%s: merge with a HOLD staged", NAME);
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + half + 1, ROUTE_REGION, 0));
    drain();
    enable_region(UPPER_REGION, 1'b0);
    push_program(make_op(FREE_HOLD, ACL_BASE + half + 2, ROUTE_REGION, 0));
    enable_with_staged(UPPER_REGION);
    check(model_count[UPPER_REGION] == 1 && model_stray.size() == 0,
          "HOLD staged in the cycle of the enable counts in the region");
    held_read_check(ACL_BASE + half + 2, 1'b0);
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + half + 2, ROUTE_REGION, 0));
    drain();
    enable_region(UPPER_REGION, 1'b0);

    $display("%s: full stray list", NAME);
    push_program(make_pair_hold(ACL_BASE));
    push_program(make_pair_hold(ACL_BASE + 2));
    for (int position = ACL_BASE + 4; position < ACL_BASE + STRAY_MAX; position++) begin
      push_program(make_op(FREE_HOLD, position, ROUTE_REGION, 0));
    end
    stray_query_check(ACL_BASE + STRAY_MAX - 1, 1'b1);
    check(plan_free.stray_full && model_stray.size() == STRAY_MAX, "list full");
    push_program(make_op(FREE_HOLD, ACL_BASE + 5, ROUTE_REGION, 0));
    push_program(make_op(FREE_HOLD, 1, ACL_REGION, 0));
    stray_query_check(ACL_BASE + 5, 1'b1);
    check(model_stray.size() == STRAY_MAX, "HOLD of a listed slot while full changes nothing");
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + 2, ROUTE_REGION, 0));
    stray_query_check(ACL_BASE + 2, 1'b0);
    check(!plan_free.stray_full, "list not full after a stray slot is flushed");
    push_program(make_op(FREE_HOLD, ACL_BASE + 2, ROUTE_REGION, 0));
    stray_query_check(ACL_BASE + 2, 1'b1);
    check(plan_free.stray_full, "list full again");

    $display("%s: ACL region enabled over a full stray list", NAME);
    enable_region(ACL_REGION, 1'b1);
    stray_query_check(ACL_BASE, 1'b0);
    check(model_count[ACL_REGION] == STRAY_MAX && model_stray.size() == 0,
          "every stray slot counts in the ACL region");
    for (int position = ACL_BASE; position < ACL_BASE + STRAY_MAX; position++) begin
      push_program(make_op(FREE_FLUSH_SLOT, position, ROUTE_REGION, 0));
    end
    push_program(make_op(FREE_FLUSH_SLOT, 1, ACL_REGION, 0));
    drain();
    check(model_count[ACL_REGION] == 0, "ACL region empty again");
  endtask

  // Whether any slot of a range is kept, in the model
  function automatic bit held_in(int lo, int hi);
    for (int position = lo; position <= hi; position++) begin
      if (model_held[position]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Queue a search of a slot range for rule slots, or for rule pairs
  function automatic void push_rule_find(int lo, int hi, bit first, bit pair);
    tb_op_t made;
    made = make_op(FREE_FIND, 0, 0, 0);
    made.lo = lo;
    made.hi = hi;
    made.first = first;
    made.used = 1'b1;
    made.pair = pair;
    push_program(made);
  endfunction

  // Queue an ACL insert at a given slot, or a wide one at a given head
  function automatic void push_insert(int region_id, int slot, int prio);
    tb_op_t made;
    made = make_op(FREE_ALLOC, slot, region_id, 0);
    made.pair = region_id == WIDE_REGION;
    push_program(made);
    push_program(make_op(FREE_BAND_ADD, slot, region_id, prio));
  endfunction

  // Queue a move in the update engine's order: the target allocated, the source released, the
  // source taken out of its band and the target put in
  function automatic void push_move(int region_id, int source, int target, int prio);
    tb_op_t made;
    made = make_op(FREE_ALLOC, target, region_id, 0);
    made.pair = region_id == WIDE_REGION;
    push_program(made);
    push_program(make_op(FREE_RELEASE, source, region_id, 0));
    if (region_id == WIDE_REGION) push_program(make_op(FREE_RELEASE, source + 1, region_id, 0));
    push_program(make_op(FREE_BAND_REMOVE, source, region_id, prio));
    push_program(make_op(FREE_BAND_ADD, target, region_id, prio));
  endfunction

  // Queue a delete: the rule taken out of its band, then its slots released
  function automatic void push_delete(int region_id, int slot, int prio);
    push_program(make_op(FREE_BAND_REMOVE, slot, region_id, prio));
    push_program(make_op(FREE_RELEASE, slot, region_id, 0));
    if (region_id == WIDE_REGION) push_program(make_op(FREE_RELEASE, slot + 1, region_id, 0));
  endfunction

  // Queue a window and a next-band search on each side of a band
  function automatic void push_band_queries(int region_id, int prio);
    tb_op_t made;
    push_program(make_op(FREE_BAND_WINDOW, 0, region_id, prio - 1));
    push_program(make_op(FREE_BAND_WINDOW, 0, region_id, prio + 1));
    made = make_op(FREE_BAND_NEXT, 0, region_id, prio - 1);
    made.first = 1'b1;
    push_program(made);
    made = make_op(FREE_BAND_NEXT, 0, region_id, prio + 1);
    made.first = 1'b0;
    push_program(made);
  endfunction

  // Kept slots inside the span of a narrow ACL band: held by a sweep hold of a free slot, and a
  // stray slot merged when the region is enabled. The band engine must pass over them when it
  // looks for a band's new first or last rule, and so must a search for rule slots. A port HOLD
  // inside the enabled region would mark no slot kept, since the update engine closes the region
  // on the same failure and runs no band operation there until it is flushed.
  task automatic held_band_test();
    walk_enable = 1'b0;
    drain();
    plan_acl_flush();
    drain();

    $display("%s: first rule of a band moved past a kept slot in its span", NAME);
    push_insert(ACL_REGION, ACL_BASE + 0, 40);
    push_insert(ACL_REGION, ACL_BASE + 2, 40);
    drain();
    sweep_queue.push_back(ACL_BASE + 1);
    drain();
    push_rule_find(ACL_BASE + 1, ACL_BASE + 2, 1'b1, 1'b0);
    push_rule_find(ACL_BASE + 0, ACL_BASE + 1, 1'b0, 1'b0);
    drain();
    check(model_held[ACL_BASE+1] && model_count[ACL_REGION] == 3,
          "kept slot inside the band counts in the ACL region");
    push_move(ACL_REGION, ACL_BASE + 0, ACL_BASE + 3, 40);
    drain();
    check(band_first(40) == ACL_BASE + 2 && band_last(40) == ACL_BASE + 3,
          "moved band's reference bounds");
    check_row(40, "band moved past a kept slot");
    push_band_queries(ACL_REGION, 40);
    drain();

    $display("%s: band end search that meets a kept slot", NAME);
    push_insert(ACL_REGION, ACL_BASE + 5, 40);
    drain();
    sweep_queue.push_back(ACL_BASE + 4);
    drain();
    push_rule_find(ACL_BASE + 2, ACL_BASE + 5, 1'b0, 1'b0);
    push_rule_find(ACL_BASE + 2, ACL_BASE + 4, 1'b0, 1'b0);
    push_delete(ACL_REGION, ACL_BASE + 5, 40);
    drain();
    check(band_last(40) == ACL_BASE + 3, "band's reference last after the delete");
    check_row(40, "band end search past a kept slot");
    push_band_queries(ACL_REGION, 40);
    push_rule_find(ACL_BASE, SPARE_BASE - 1, 1'b1, 1'b0);
    push_rule_find(ACL_BASE, SPARE_BASE - 1, 1'b0, 1'b0);
    drain();
    plan_acl_flush();
    drain();
    check(!held_in(ACL_BASE, SPARE_BASE - 1) && model_count[ACL_REGION] == 0,
          "flush releases the kept slots");

    $display("%s: stray slot merged into a band's span at the region's enable", NAME);
    enable_region(ACL_REGION, 1'b0);
    sweep_queue.push_back(ACL_BASE + 2);
    stray_query_check(ACL_BASE + 2, 1'b1);
    enable_region(ACL_REGION, 1'b1);
    stray_query_check(ACL_BASE + 2, 1'b0);
    check(model_count[ACL_REGION] == 1, "merged stray slot counts in the ACL region");
    push_insert(ACL_REGION, ACL_BASE + 1, 60);
    push_insert(ACL_REGION, ACL_BASE + 3, 60);
    push_insert(ACL_REGION, ACL_BASE + 4, 60);
    push_move(ACL_REGION, ACL_BASE + 1, ACL_BASE + 5, 60);
    drain();
    check(band_first(60) == ACL_BASE + 3 && band_last(60) == ACL_BASE + 5,
          "band's reference bounds after the move");
    check_row(60, "band moved past a merged stray slot");
    push_band_queries(ACL_REGION, 60);
    push_rule_find(ACL_BASE, ACL_BASE + 4, 1'b1, 1'b0);
    drain();
    plan_acl_flush();
    drain();
    check(!held_in(ACL_BASE, SPARE_BASE - 1) && model_count[ACL_REGION] == 0,
          "ACL region empty again");

    // Searches answer the map as it stood when they were taken, also when the next operation
    // holds or releases a slot of the group being searched
    $display("%s: rule searches with a hold or release of their slot right behind", NAME);
    push_program(make_op(FREE_ALLOC, ACL_BASE + 0, ACL_REGION, 0));
    push_program(make_op(FREE_ALLOC, ACL_BASE + 1, ACL_REGION, 0));
    push_rule_find(ACL_BASE + 1, ACL_BASE + 1, 1'b1, 1'b0);
    push_program(make_op(FREE_HOLD, ACL_BASE + 1, ACL_REGION, 0));
    push_rule_find(ACL_BASE + 0, ACL_BASE + 1, 1'b0, 1'b0);
    push_program(make_op(FREE_RELEASE, ACL_BASE + 1, ACL_REGION, 0));
    push_program(make_op(FREE_HOLD, ACL_BASE + 2, ACL_REGION, 0));
    push_rule_find(ACL_BASE + 0, ACL_BASE + 2, 1'b0, 1'b0);
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + 2, ACL_REGION, 0));
    push_rule_find(ACL_BASE + 0, ACL_BASE + 2, 1'b0, 1'b0);
    push_program(make_op(FREE_HOLD, ACL_BASE + 0, ACL_REGION, 0));
    push_rule_find(ACL_BASE + 0, ACL_BASE + 2, 1'b0, 1'b0);
    drain();
    plan_acl_flush();
    drain();
  endtask

  // Kept pairs inside the span of a wide ACL band: sweep holds of both slots of a free pair, and
  // two stray slots of one pair merged when the region is enabled
  task automatic held_wide_test();
    walk_enable = 1'b0;
    drain();
    plan_wide_flush();
    drain();

    $display("%s: first pair of a wide band moved past a kept pair in its span", NAME);
    push_insert(WIDE_REGION, WIDE_BASE + 0, 70);
    push_insert(WIDE_REGION, WIDE_BASE + 4, 70);
    drain();
    sweep_queue.push_back(WIDE_BASE + 2);
    sweep_queue.push_back(WIDE_BASE + 3);
    drain();
    push_rule_find(WIDE_BASE + 1, WIDE_BASE + 5, 1'b1, 1'b1);
    drain();
    push_move(WIDE_REGION, WIDE_BASE + 0, WIDE_BASE + 6, 70);
    drain();
    check(edge_of(WIDE_REGION, 70, 1'b1) == WIDE_BASE + 4, "wide band's reference first");
    check_row_in(WIDE_REGION, 70, "wide band moved past a kept pair");

    $display("%s: wide band end search that meets a kept pair", NAME);
    push_insert(WIDE_REGION, WIDE_BASE + 10, 70);
    drain();
    sweep_queue.push_back(WIDE_BASE + 8);
    sweep_queue.push_back(WIDE_BASE + 9);
    drain();
    push_rule_find(WIDE_BASE + 4, WIDE_BASE + 9, 1'b0, 1'b1);
    push_delete(WIDE_REGION, WIDE_BASE + 10, 70);
    drain();
    check(edge_of(WIDE_REGION, 70, 1'b0) == WIDE_BASE + 6, "wide band's reference last");
    check_row_in(WIDE_REGION, 70, "wide band end search past a kept pair");
    push_band_queries(WIDE_REGION, 70);
    drain();
    plan_wide_flush();
    drain();

    $display("%s: stray pair merged into a wide band's span at the region's enable", NAME);
    enable_region(WIDE_REGION, 1'b0);
    sweep_queue.push_back(WIDE_BASE + 2);
    sweep_queue.push_back(WIDE_BASE + 3);
    stray_query_check(WIDE_BASE + 3, 1'b1);
    enable_region(WIDE_REGION, 1'b1);
    check(model_count[WIDE_REGION] == 2, "merged stray pair counts in the wide region");
    push_insert(WIDE_REGION, WIDE_BASE + 0, 80);
    push_insert(WIDE_REGION, WIDE_BASE + 4, 80);
    push_rule_find(WIDE_BASE, WIDE_BASE + 3, 1'b0, 1'b1);
    push_delete(WIDE_REGION, WIDE_BASE + 4, 80);
    drain();
    check(edge_of(WIDE_REGION, 80, 1'b0) == WIDE_BASE + 0, "wide band's reference last");
    check_row_in(WIDE_REGION, 80, "wide band end search past a merged stray pair");
    push_band_queries(WIDE_REGION, 80);
    drain();
    plan_wide_flush();
    drain();
    check(!held_in(WIDE_BASE, WIDE_END - 1) && model_count[WIDE_REGION] == 0,
          "wide region empty again");
  endtask

  // Port HOLDs inside an enabled region mark no slot kept, since the update engine closes that
  // region on the same failure. A stray slot stays kept after a region is enabled over it and
  // after a HOLD inside that region. A stray HOLD right behind a rule search, and a rule search
  // right behind a stray HOLD, each see the map of their own turn.
  task automatic owned_hold_test();
    walk_enable = 1'b0;
    drain();
    plan_acl_flush();
    drain();

    $display("%s: HOLD inside an enabled region leaves its slot unkept", NAME);
    push_program(make_op(FREE_HOLD, ACL_BASE + 1, ROUTE_REGION, 0));
    push_used_probe(ACL_BASE + 1);
    push_rule_find(ACL_BASE, SPARE_BASE - 1, 1'b1, 1'b0);
    held_read_check(ACL_BASE + 1, 1'b0);
    check(model_used[ACL_BASE+1] && model_count[ACL_REGION] == 1,
          "HOLD inside the ACL region counts its slot there");
    if (WIDE_SIZE >= 2) begin
      plan_wide_flush();
      push_program(make_pair_hold(WIDE_BASE));
      push_rule_find(WIDE_BASE, WIDE_BASE + 1, 1'b1, 1'b1);
      held_read_check(WIDE_BASE, 1'b0);
      held_read_check(WIDE_BASE + 1, 1'b0);
      check(model_count[WIDE_REGION] == 2, "pair HOLD inside the wide region counts both slots");
      push_program(make_op(FREE_FLUSH_SLOT, WIDE_BASE, WIDE_REGION, 0));
      push_program(make_op(FREE_FLUSH_SLOT, WIDE_BASE + 1, WIDE_REGION, 0));
    end
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + 1, ACL_REGION, 0));
    held_read_check(ACL_BASE + 1, 1'b0);
    check(model_count[ACL_REGION] == 0, "ACL region empty after the flush");

    $display("%s: stray slot merged into a region, then held inside it", NAME);
    enable_region(ACL_REGION, 1'b0);
    push_program(make_op(FREE_HOLD, ACL_BASE + 1, ROUTE_REGION, 0));
    held_read_check(ACL_BASE + 1, 1'b1);
    enable_region(ACL_REGION, 1'b1);
    stray_query_check(ACL_BASE + 1, 1'b0);
    held_read_check(ACL_BASE + 1, 1'b1);
    push_program(make_op(FREE_HOLD, ACL_BASE + 1, ACL_REGION, 0));
    push_rule_find(ACL_BASE, SPARE_BASE - 1, 1'b1, 1'b0);
    held_read_check(ACL_BASE + 1, 1'b1);
    check(model_count[ACL_REGION] == 1, "merged slot held again counts once");
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + 1, ACL_REGION, 0));
    held_read_check(ACL_BASE + 1, 1'b0);

    $display("%s: stray HOLDs with rule searches right before and behind", NAME);
    enable_region(ACL_REGION, 1'b0);
    push_rule_find(ACL_BASE + 2, ACL_BASE + 5, 1'b1, 1'b0);
    push_program(make_op(FREE_HOLD, ACL_BASE + 3, ROUTE_REGION, 0));
    push_rule_find(ACL_BASE + 2, ACL_BASE + 5, 1'b1, 1'b0);
    push_program(make_pair_hold(ACL_BASE + 4));
    push_rule_find(ACL_BASE + 2, ACL_BASE + 5, 1'b0, 1'b0);
    push_rule_find(ACL_BASE + 4, ACL_BASE + 5, 1'b1, 1'b1);
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + 4, ROUTE_REGION, 0));
    push_rule_find(ACL_BASE + 2, ACL_BASE + 5, 1'b0, 1'b0);
    drain();
    check(model_held[ACL_BASE+3] && model_held[ACL_BASE+5] && !model_held[ACL_BASE+4],
          "stray slots kept until flushed");
    held_read_check(ACL_BASE + 5, 1'b1);
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + 3, ROUTE_REGION, 0));
    push_program(make_op(FREE_FLUSH_SLOT, ACL_BASE + 5, ROUTE_REGION, 0));
    drain();
    check(model_stray.size() == 0, "stray list empty again");
    enable_region(ACL_REGION, 1'b1);
    drain();
  endtask

  // Start-up sweep holds offered while band operations and port requests keep ready low, so
  // each waits on the port with its slot
  task automatic sweep_hold_test();
    int stalls_before;
    int taken_before;
    int held_count;
    walk_enable = 1'b0;
    drain();
    $display("%s: sweep holds while band operations run", NAME);
    stalls_before = sweep_stalls;
    taken_before  = sweep_holds_taken;
    held_count    = 0;
    for (int round = 0; round < 6; round++) begin
      push_program(make_op(FREE_BAND_WINDOW, 0, ACL_REGION, draw(PRIORITY_COUNT)));
      push_program(make_find());
      push_program(make_op(FREE_BAND_NEXT, 0, ACL_REGION, draw(PRIORITY_COUNT)));
    end
    for (int position = 0; position < SLOT_COUNT; position++) begin
      if (!model_used[position] && (region_of(position) == ROUTE_REGION) && (held_count < 4)) begin
        sweep_queue.push_back(position);
        held_count++;
      end
    end
    sweep_queue.push_back(draw(ROUTE_SIZE));
    drain();
    check(sweep_holds_taken == taken_before + held_count + 1, "every sweep hold taken once");
    check(sweep_stalls > stalls_before, "sweep hold waited with ready low");
    push_rule_find(0, ROUTE_SIZE - 1, 1'b1, 1'b0);
    push_find_all(1'b0, 1'b0, 1'b0);
    drain();
    for (int position = 0; position < ROUTE_SIZE; position++) begin
      if (model_held[position]) push_program(make_op(FREE_FLUSH_SLOT, position, ROUTE_REGION, 0));
    end
    drain();
  endtask

  // Sweep holds offered at start-up, while the band table is swept
  task automatic startup_sweep_holds(output int spent);
    spent = 0;
    for (int position = 0; position < 3; position++) sweep_queue.push_back(position);
    while (sweep_offered || (sweep_queue.size() != 0)) begin
      step();
      spent++;
    end
    check(!init.free_done, "sweep holds taken while the band table is swept");
    repeat (2) begin
      step();
      spent++;
    end
  endtask

  // A stray slot that finds the list full is kept but counted nowhere, and the lost flag stays
  // up until reset, as it does after the sweep's own lost signal. The ACL and route regions are
  // emptied and disabled, so both lie outside every enabled region.
  task automatic stray_lost_test();
    int spare_before;
    walk_enable = 1'b0;
    drain();
    plan_acl_flush();
    drain();
    for (int position = 0; position < ROUTE_SIZE; position++) begin
      push_program(make_op(FREE_FLUSH_SLOT, position, ROUTE_REGION, 0));
      if ((position % 256) == 255) drain();
    end
    drain();
    enable_region(ACL_REGION, 1'b0);
    enable_region(ROUTE_REGION, 1'b0);

    $display("%s: sweep hold that finds the stray list full", NAME);
    for (int position = ACL_BASE; position < ACL_BASE + STRAY_MAX; position++) begin
      sweep_queue.push_back(position);
    end
    stray_query_check(ACL_BASE + STRAY_MAX - 1, 1'b1);
    check(plan_free.stray_full && !usage.stray_lost, "list full, nothing lost yet");
    spare_before = model_count[SPARE_REGION];
    sweep_queue.push_back(ACL_BASE + 2);
    stray_query_check(ACL_BASE + 2, 1'b1);
    check(!usage.stray_lost, "sweep hold of a listed slot loses nothing");
    sweep_queue.push_back(0);
    stray_query_check(0, 1'b0);
    check(model_lost && usage.stray_lost, "stray_lost set by a ninth stray slot");
    check(model_used[0] && model_held[0], "lost slot kept as used");
    push_used_probe(0);
    push_find_all(1'b1, 1'b0, 1'b0);
    drain();
    check(model_count[SPARE_REGION] == spare_before && model_count[ROUTE_REGION] == 0 &&
              model_count[ACL_REGION] == 0, "lost slot counted in no region");

    $display("%s: lost flag stays up after the stray slots are flushed", NAME);
    for (int position = ACL_BASE; position < ACL_BASE + STRAY_MAX; position++) begin
      push_program(make_op(FREE_FLUSH_SLOT, position, ACL_REGION, 0));
    end
    push_program(make_op(FREE_FLUSH_SLOT, 0, ROUTE_REGION, 0));
    drain();
    check(usage.stray_lost && model_stray.size() == 0 && !model_used[0],
          "stray_lost stays set with the list empty");
    enable_region(ACL_REGION, 1'b1);
    enable_region(ROUTE_REGION, 1'b1);

    $display("%s: reset clears the lost flag", NAME);
    reset_under_traffic();
    check(!usage.stray_lost, "stray_lost cleared by reset");

    $display("%s: sweep's lost signal", NAME);
    @(negedge clk);
    sweep_hold.lost = 1'b1;
    @(negedge clk);
    sweep_hold.lost = 1'b0;
    model_lost = 1'b1;
    visible_lost = 1'b1;
    check(usage.stray_lost, "stray_lost set by the sweep's lost signal");
    repeat (4) step();
    check(usage.stray_lost, "stray_lost stays set after the sweep's lost signal falls");
    reset_under_traffic();
    check(!usage.stray_lost, "stray_lost cleared by reset");
  endtask

  // Main sequence
  initial begin
    int startup_cycles;
    finished = 1'b0;
    checks = 0;
    errors = 0;
    cycle = 0;
    ops_done = 0;
    records_taken = 0;
    drops_seen = 0;
    degrades_seen = 0;
    corrected_seen = 0;
    uncorrectable_seen = 0;
    responses_seen = 0;
    rec_ready_hold = 1'b0;
    finds_found = 0;
    finds_missed = 0;
    edge_removes = 0;
    full_windows = 0;
    release_stalls = 0;
    nexts_found = 0;
    nexts_missed = 0;
    flush_slots_used = 0;
    flush_slots_free = 0;
    quarantined_allocs = 0;
    pair_finds_found = 0;
    pair_finds_missed = 0;
    pair_allocs = 0;
    wide_inserts = 0;
    wide_edge_removes = 0;
    pair_queries_busy = 0;
    wide_moves = 0;
    wide_moves_inside = 0;
    walk_enable = 1'b0;
    walk_pending = 1'b0;
    walk_answered = 1'b0;
    walk_accepting = 1'b0;
    walk_force = 1'b0;
    walk_force_row = 0;
    walks_done = 0;
    walk_wait_cycles = 0;
    insert_slot = 0;
    probe_code = '0;
    walk_free.req_valid = 1'b0;
    walk_free.req_ram = WALK_BAND;
    walk_free.req_row = '0;
    random_state = SEED;
    side_state = SEED ^ 32'h9E37_79B9;
    stray_queries = 0;
    merges_seen = 0;
    held_reads_high = 0;
    held_reads_low = 0;
    mark_reads_high = 0;
    mark_reads_low = 0;
    held_read_marked = 1'b0;
    mark_state = SEED ^ 32'h85EB_CA6B;
    held_read_slot = 0;
    held_read_slot_cycle = 0;
    held_read_expect = 1'b0;
    sweep_slot = 0;
    sweep_stalls = 0;
    sweep_holds_taken = 0;
    sweep_random_holds = 0;
    sweep_banded_holds = 0;
    sweep_random = 1'b0;
    held.rd_valid = 1'b0;
    held.rd_slot = '0;
    held.mark_valid = 1'b0;
    held.mark_slot = '0;
    sweep_hold.slot = '0;
    configure_regions();
    drive_op = make_op(FREE_FIND, 0, 0, 0);
    clear_model();
    rst_n = 1'b0;
    drive_request(PLAN, 1'b0, drive_op);
    drive_request(SHUF, 1'b0, drive_op);
    plan_free.q_slot = '0;
    shuf_free.q_slot = '0;
    plan_free.q_pair = 1'b0;
    shuf_free.q_pair = 1'b0;
    fault.rec_ready  = 1'b1;
    sweep_hold.valid = 1'b0;
    sweep_hold.lost = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    $display("%s: sweep holds during the band table sweep", NAME);
    startup_sweep_holds(startup_cycles);
    $display("%s: waiting for the band table sweep", NAME);
    wait_sweep(startup_cycles);
    for (int position = 0; position < 3; position++) begin
      push_program(make_op(FREE_FLUSH_SLOT, position, region_of(position), 0));
    end
    drain();

    $display("%s: back-to-back releases", NAME);
    quarantine_fill();

    $display("%s: random traffic with band walks and sweep holds, %0d actions", NAME, OP_COUNT);
    walk_enable = 1'b1;
    sweep_random = 1'b1;
    for (int action = 0; action < OP_COUNT; action++) begin
      if (action == OP_COUNT / 2) begin
        drain();
        $display("%s: reset under traffic at cycle %0d", NAME, cycle);
        plan_action();
        plan_action();
        repeat (2) step();
        reset_under_traffic();
        walk_enable = 1'b1;
        sweep_random = 1'b1;
      end
      if ((program_head == program_tail) && (drive_port == NO_PORT) && !sweep_offered &&
          (sweep_queue.size() == 0)) begin
        plan_action();
      end
      step();
      if (draw(4) == 0) step();
      if ((action % 500) == 0) begin
        $display("%s: %0d actions, %0d ops, %0d checks", NAME, action, ops_done, checks);
      end
    end
    walk_enable = 1'b0;
    sweep_random = 1'b0;
    drain();

    check(corrected_seen == 0 && uncorrectable_seen == 0, "clean band words count no ECC event");
    $display("%s: band table ECC", NAME);
    ecc_test();
    drain();
    walk_ecc_test();
    drain();
    window_neighbour_test();
    drain();
    if (WIDE_SIZE > 0) begin
      wide_test();
      drain();
    end
    stray_test();
    drain();
    held_band_test();
    drain();
    if (WIDE_SIZE >= 8) begin
      held_wide_test();
      drain();
    end
    owned_hold_test();
    drain();
    sweep_hold_test();
    drain();
    stray_lost_test();
    drain();
    $display(
        "%s: %0d searches found, %0d missed, %0d band edge removes, %0d two-sided windows, %0d release stalls",
        NAME, finds_found, finds_missed, edge_removes, full_windows, release_stalls);
    $display(
        "%s: %0d band searches found, %0d missed, %0d used and %0d free slots flushed, %0d quarantined allocations, %0d walks",
        NAME, nexts_found, nexts_missed, flush_slots_used, flush_slots_free, quarantined_allocs,
        walks_done);
    check(finds_found > 0 && finds_missed > 0, "searches both hit and missed");
    check(nexts_found > 0 && nexts_missed > 0, "band searches both found and missed");
    check(flush_slots_used > 0 && flush_slots_free > 0, "used and free slots flushed");
    check(quarantined_allocs > 0, "quarantined slot allocated");
    check(walks_done > 100, "walks ran alongside the traffic");
    check(edge_removes > 0, "band first or last removed");
    check(full_windows > 0, "window with bands on both sides");
    check((RELEASE_DELAY <= QUEUE_DEPTH) || (release_stalls > 0),
          "release waited on a full quarantine");
    if (WIDE_SIZE > 0) begin
      $display(
          "%s: %0d pair searches found, %0d missed, %0d pair allocations, %0d wide inserts, %0d wide band edge removes, %0d pair-only quarantine hits",
          NAME, pair_finds_found, pair_finds_missed, pair_allocs, wide_inserts, wide_edge_removes,
          pair_queries_busy);
      check(pair_finds_found > 0 && pair_finds_missed > 0, "pair searches both hit and missed");
      check(pair_allocs > 0 && wide_inserts > 0 && wide_edge_removes > 0,
            "wide inserts and band edge removes ran");
      check(pair_queries_busy > 0, "pair quarantine query busy on the other slot only");
      $display("%s: %0d wide moves, %0d of them into a band's span", NAME, wide_moves,
               wide_moves_inside);
      check(wide_moves > 0 && (WIDE_SIZE < 16 || wide_moves_inside > 0),
            "wide moves into and beside a band ran");
    end
    $display("%s: %0d stray queries answered high, %0d stray slots merged", NAME, stray_queries,
             merges_seen);
    check(stray_queries > 0, "random queries met listed stray slots");
    $display(
        "%s: %0d sweep holds taken, %0d of them random and %0d in a banded region, %0d cycles offered with ready low",
        NAME, sweep_holds_taken, sweep_random_holds, sweep_banded_holds, sweep_stalls);
    $display("%s: %0d kept-slot reads high, %0d low", NAME, held_reads_high, held_reads_low);
    check(sweep_holds_taken > 0 && sweep_stalls > 0, "sweep holds taken, some after waiting");
    check(sweep_banded_holds > 0, "random sweep holds in banded regions");
    check(held_reads_high > 0 && held_reads_low > 0, "kept-slot reads answered both ways");
    $display("%s: %0d reads kept by the mark alone, %0d free beside a mark elsewhere", NAME,
             mark_reads_high, mark_reads_low);
    check(mark_reads_high > 0 && mark_reads_low > 0, "marked and unmarked reads of free slots");
    $display("%s: done, %0d ops, %0d responses, %0d checks", NAME, ops_done, responses_seen,
             checks);
    finished = 1'b1;
  end

endmodule
