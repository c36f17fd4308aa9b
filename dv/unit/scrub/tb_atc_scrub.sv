// Scrub unit testbench

module tb_atc_scrub;
  import atc_pkg::*;

  localparam int SLOTS = 64;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int WORD_BITS = KEY_WIDTH + TABLE_W + 1;
  localparam int HANDLE_ROWS = 12;
  localparam int NODE_ROWS = 20;
  localparam int BAND_ROWS = 9;
  localparam int DEPTH = 4;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int WALKS = 3;
  localparam int NO_SLOT = -1;

  typedef logic [WORD_BITS-1:0] word_t;

  typedef struct {
    int    due;
    word_t data;
    bit    entry_valid;
    bit    error;
  } dev_rsp_t;

  typedef struct {
    int                   due;
    bit                   valid;
    bit                   bad;
    bit                   tail;
    logic [REGION_W-1:0]  region;
    logic [KEY_WIDTH-1:0] key;
    logic [KEY_WIDTH-1:0] mask;
  } shadow_rsp_t;

  // Planned update on a slot, or on an aligned pair, while the scrub reads it
  typedef struct {
    int slot;
    bit pair;
    int busy_slot;
    int index;
    int start_delay;
    int length;
    int shadow_hold;
  } update_t;

  logic clk;
  logic rst_n;

  atc_dev_if #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KEY_WIDTH)
  ) dev ();
  atc_shadow_if #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KEY_WIDTH)
  ) shadow ();
  atc_walk_if shadow_walk ();
  atc_walk_if trie_walk ();
  atc_walk_if free_walk ();
  atc_repair_if #(.SLOT_COUNT(SLOTS)) repair ();
  atc_fault_if fault ();
  atc_region_if region ();
  atc_override_if override ();
  atc_init_if init ();

  atc_scrub #(
      .SLOT_COUNT   (SLOTS),
      .KEY_WIDTH    (KEY_WIDTH),
      .HANDLE_ROWS  (HANDLE_ROWS),
      .NODE_ROWS    (NODE_ROWS),
      .BAND_ROWS    (BAND_ROWS),
      .COMPARE_DEPTH(DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .scrub_dev   (dev),
      .scrub_shadow(shadow),
      .shadow_walk (shadow_walk),
      .trie_walk   (trie_walk),
      .free_walk   (free_walk),
      .repair      (repair),
      .fault_scrub (fault),
      .region      (region),
      .override    (override),
      .init        (init)
  );

  int cycle;
  int checks;
  int failures;

  // Device and shadow models
  word_t dev_data[SLOTS];
  word_t dev_mask[SLOTS];
  bit dev_valid[SLOTS];
  bit parity_bad[SLOTS];
  bit sh_valid[SLOTS];
  bit sh_bad[SLOTS];
  bit sh_tail[SLOTS];
  logic [REGION_W-1:0] sh_region[SLOTS];
  logic [KEY_WIDTH-1:0] sh_key[SLOTS];
  logic [KEY_WIDTH-1:0] sh_mask[SLOTS];

  // Responder settings
  int dev_latency;
  int dev_ready_percent;
  int shadow_ready_percent;
  int walk_ready_percent;
  int record_ready_percent;
  int repair_delay_max;
  bit repair_fail_next;
  bit repair_agree_next;
  int shadow_stall_until;

  // Responder state
  dev_rsp_t dev_queue[$];
  shadow_rsp_t shadow_queue[$];
  int data_pending_slot;
  int shadow_taken_slot;
  int shadow_taken_cycle;
  int repair_state;
  int repair_slot;
  int repair_timer;
  logic [SCRUB_CAUSE_W-1:0] repair_cause;
  update_t updates[$];
  update_t update_now;
  bit update_active;
  int update_timer;

  // Walk responders
  int walk_timer[WALKS];
  bit walk_open[WALKS];
  int walk_expect_ram[WALKS];
  int walk_expect_row[WALKS];
  int walk_rounds[WALKS];
  int walk_parallel_cycles;
  logic [WALKS-1:0] walk_req_valid;
  atc_walk_ram_e walk_req_ram[WALKS];
  logic [WALK_ROW_W-1:0] walk_req_row[WALKS];
  logic [WALKS-1:0] walk_ready;
  logic [WALKS-1:0] walk_rsp_valid;
  logic [WALKS-1:0] walk_rsp_corrected;
  logic [WALKS-1:0] walk_rsp_uncorrectable;
  logic [WALKS-1:0] walk_rsp_dropped;

  // Walk owners as arrays
  assign walk_req_valid = {free_walk.req_valid, trie_walk.req_valid, shadow_walk.req_valid};
  assign walk_req_ram[0] = shadow_walk.req_ram;
  assign walk_req_ram[1] = trie_walk.req_ram;
  assign walk_req_ram[2] = free_walk.req_ram;
  assign walk_req_row[0] = shadow_walk.req_row;
  assign walk_req_row[1] = trie_walk.req_row;
  assign walk_req_row[2] = free_walk.req_row;
  assign shadow_walk.req_ready = walk_ready[0];
  assign trie_walk.req_ready = walk_ready[1];
  assign free_walk.req_ready = walk_ready[2];
  assign shadow_walk.rsp_valid = walk_rsp_valid[0];
  assign trie_walk.rsp_valid = walk_rsp_valid[1];
  assign free_walk.rsp_valid = walk_rsp_valid[2];
  assign shadow_walk.rsp_corrected = walk_rsp_corrected[0];
  assign trie_walk.rsp_corrected = walk_rsp_corrected[1];
  assign free_walk.rsp_corrected = walk_rsp_corrected[2];
  assign shadow_walk.rsp_uncorrectable = walk_rsp_uncorrectable[0];
  assign trie_walk.rsp_uncorrectable = walk_rsp_uncorrectable[1];
  assign free_walk.rsp_uncorrectable = walk_rsp_uncorrectable[2];
  assign shadow_walk.rsp_dropped = walk_rsp_dropped[0];
  assign trie_walk.rsp_dropped = walk_rsp_dropped[1];
  assign free_walk.rsp_dropped = walk_rsp_dropped[2];

  // Observed traffic
  int reads_seen;
  int data_reads_of[SLOTS];
  int last_data_slot;
  bit order_check;
  int order_breaks;
  int reads_during_repair;
  int passes_expected;
  int events_seen[EVENT_COUNT];
  atc_fault_t records[$];
  int mismatch_records;
  int repair_records;
  int repairs_counted;
  int requests_seen;
  int requests_by_slot[SLOTS];
  int mismatches_by_slot[SLOTS];
  int unreadable_records;
  int unreadable_by_slot[SLOTS];
  logic [SCRUB_CAUSE_W-1:0] request_cause_of[SLOTS];
  int update_end_cycle[SLOTS];
  bit redo_seen[SLOTS];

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

  // Region that owns a slot in the testbench layout, -1 for none
  function automatic int owner_of(int slot);
    for (int r = 0; r < REGION_COUNT; r++) begin
      if (region.cfg[r].enable && slot >= int'(region.cfg[r].base) &&
          slot < int'(region.cfg[r].base) + int'(region.cfg[r].size)) begin
        return r;
      end
    end
    return -1;
  endfunction

  function automatic int region_of(int slot);
    if (sh_valid[slot]) begin
      return int'(sh_region[slot]);
    end
    return owner_of(slot);
  endfunction

  // Device words of a shadow entry: the reserved bit is set in a wide rule's tail
  function automatic word_t shadow_data_word(int slot);
    return {sh_tail[slot], TABLE_W'(sh_region[slot]), sh_key[slot]};
  endfunction

  function automatic word_t shadow_mask_word(int slot);
    return {4'b1111, sh_mask[slot]};
  endfunction

  // Slot of a region holding double-slot rules
  function automatic bit in_wide_region(int slot);
    int owner;
    owner = owner_of(slot);
    return owner >= 0 && region.cfg[owner].wide;
  endfunction

  // Cause bits the scrub must report for a slot, from the models
  function automatic logic [SCRUB_CAUSE_W-1:0] expected_cause(int slot);
    logic [SCRUB_CAUSE_W-1:0] cause;
    word_t data_word;
    word_t mask_word;
    cause = '0;
    data_word = shadow_data_word(slot);
    mask_word = shadow_mask_word(slot);
    cause[CAUSE_VALID] = (dev_valid[slot] != sh_valid[slot]);
    cause[CAUSE_DATA] = sh_valid[slot] && (dev_data[slot] != data_word);
    cause[CAUSE_MASK] = sh_valid[slot] && (dev_mask[slot] != mask_word);
    cause[CAUSE_PARITY] = parity_bad[slot];
    return cause;
  endfunction

  // Write a rule, or one half of a double-slot rule, into both models
  task automatic write_rule(int slot, int region_id, bit tail = 1'b0);
    sh_valid[slot] = 1'b1;
    sh_region[slot] = REGION_W'(region_id);
    sh_key[slot] = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    sh_mask[slot] = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    sh_bad[slot] = 1'b0;
    sh_tail[slot] = tail;
    dev_data[slot] = shadow_data_word(slot);
    dev_mask[slot] = shadow_mask_word(slot);
    dev_valid[slot] = 1'b1;
    parity_bad[slot] = 1'b0;
  endtask

  task automatic clear_slot(int slot);
    sh_valid[slot] = 1'b0;
    sh_region[slot] = REGION_W'($urandom());
    sh_key[slot] = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    sh_mask[slot] = '0;
    sh_bad[slot] = 1'b0;
    sh_tail[slot] = 1'($urandom());
    dev_data[slot] = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    dev_mask[slot] = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    dev_valid[slot] = 1'b0;
    parity_bad[slot] = 1'b0;
  endtask

  // Regions 0 to 3 over slots 0 to 55, slots 56 to 63 in no region. The ACL regions 1 and 3
  // hold double-slot rules, in the pairs 0, 2, 3, 5 and 6 of each.
  task automatic build_table();
    atc_region_cfg_t [REGION_COUNT-1:0] cfg;
    cfg = '0;
    for (int r = 0; r < 4; r++) begin
      cfg[r].enable = 1'b1;
      cfg[r].acl = r[0];
      cfg[r].wide = r[0];
      cfg[r].key_width = r[0] ? 9'd280 : 9'd32;
      cfg[r].base = 12'(r * 14);
      cfg[r].size = 13'(14);
    end
    region.cfg = cfg;
    for (int s = 0; s < SLOTS; s++) begin
      if (in_wide_region(s)) begin
        if (((s - int'(region.cfg[owner_of(s)].base)) / 2) % 3 != 1) begin
          write_rule(s, owner_of(s), 1'(s % 2));
        end else begin
          clear_slot(s);
        end
      end else if (owner_of(s) >= 0 && chance(60)) begin
        write_rule(s, owner_of(s));
      end else begin
        clear_slot(s);
      end
    end
  endtask

  // Reset the responders with the block
  task automatic reset_responders();
    dev_queue.delete();
    shadow_queue.delete();
    updates.delete();
    update_active = 1'b0;
    data_pending_slot = NO_SLOT;
    repair_state = 0;
    last_data_slot = NO_SLOT;
    for (int w = 0; w < WALKS; w++) begin
      walk_open[w] = 1'b0;
      walk_timer[w] = 0;
      walk_expect_row[w] = 0;
    end
    walk_expect_ram[0] = WALK_SHADOW;
    walk_expect_ram[1] = WALK_TRIE;
    walk_expect_ram[2] = WALK_BAND;
  endtask

  function automatic int walk_last(int ram);
    case (ram)
      WALK_SHADOW, WALK_ACTION: return SLOTS - 1;
      WALK_HANDLE: return HANDLE_ROWS - 1;
      WALK_TRIE: return NODE_ROWS - 1;
      default: return BAND_ROWS - 1;
    endcase
  endfunction

  // Walk port of owner w
  task automatic serve_walk(int w);
    walk_rsp_valid[w] <= 1'b0;
    if (walk_open[w]) begin
      if (walk_timer[w] == 0) begin
        walk_rsp_valid[w] <= 1'b1;
        walk_rsp_corrected[w] <= chance(20);
        walk_rsp_uncorrectable[w] <= chance(5);
        walk_rsp_dropped[w] <= chance(5);
        walk_open[w] = 1'b0;
        if (walk_expect_row[w] == walk_last(walk_expect_ram[w])) begin
          walk_expect_row[w] = 0;
          if (w == 0 && walk_expect_ram[w] != WALK_HANDLE) begin
            walk_expect_ram[w]++;
          end else begin
            walk_expect_ram[w] = (w == 0) ? WALK_SHADOW : walk_expect_ram[w];
            walk_rounds[w]++;
          end
        end else begin
          walk_expect_row[w]++;
        end
      end else begin
        walk_timer[w]--;
      end
    end else if (walk_req_valid[w] && walk_ready[w]) begin
      check(
          int'(walk_req_ram[w]) == walk_expect_ram[w] &&
            int'(walk_req_row[w]) == walk_expect_row[w],
          $sformatf(
          "walk %0d: row %0d of RAM %0d, expected row %0d of RAM %0d",
          w,
          walk_req_row[w],
          walk_req_ram[w],
          walk_expect_row[w],
          walk_expect_ram[w]
          ));
      walk_open[w]  = 1'b1;
      walk_timer[w] = $urandom_range(4);
    end
    walk_ready[w] <= chance(walk_ready_percent);
  endtask

  // Responders and monitors, sampled at each rising edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    if (!rst_n) begin
      check(
          !dev.req_valid && !shadow.entry_req_valid && !repair.req_valid &&
            !shadow_walk.req_valid && !trie_walk.req_valid && !free_walk.req_valid &&
            !fault.rec_valid && fault.event_strobe == '0,
          "request or record in reset");
      reset_responders();
      dev.req_ready <= 1'b0;
      dev.rsp_valid <= 1'b0;
      shadow.entry_req_ready <= 1'b0;
      shadow.entry_rsp_valid <= 1'b0;
      repair.req_ready <= 1'b0;
      repair.done_valid <= 1'b0;
      fault.rec_ready <= 1'b0;
      override.busy_valid <= '0;
      override.busy_pair <= '0;
      walk_ready <= '0;
      walk_rsp_valid <= '0;
    end else begin
      // Device reads: sample the model when the read is taken
      if (dev.req_valid && dev.req_ready) begin
        dev_rsp_t rsp;
        int slot;
        slot = int'(dev.req_index);
        reads_seen++;
        if (repair_state != 0) begin
          reads_during_repair++;
        end
        rsp.due = cycle + dev_latency;
        rsp.entry_valid = dev_valid[slot];
        rsp.error = parity_bad[slot];
        if (dev.req_word_sel == WORD_SEL_DATA) begin
          rsp.data = dev_data[slot];
          data_pending_slot = slot;
          data_reads_of[slot]++;
          if (update_end_cycle[slot] != 0 && cycle - update_end_cycle[slot] <= 60) begin
            redo_seen[slot] = 1'b1;
          end
          if (order_check && last_data_slot != NO_SLOT) begin
            if (slot != (last_data_slot + 1) % SLOTS) begin
              order_breaks++;
            end
          end
          last_data_slot = slot;
          foreach (updates[k]) begin
            if (updates[k].slot == slot && !update_active) begin
              update_now = updates[k];
              update_active = 1'b1;
              update_timer = 0;
              updates.delete(k);
              break;
            end
          end
        end else begin
          rsp.data = dev_mask[slot];
          data_pending_slot = NO_SLOT;
          if (slot == SLOTS - 1) begin
            passes_expected++;
          end
        end
        dev_queue.push_back(rsp);
      end
      dev.rsp_valid <= 1'b0;
      if (dev_queue.size() != 0 && dev_queue[0].due <= cycle) begin
        dev_rsp_t rsp;
        rsp = dev_queue.pop_front();
        dev.rsp_valid <= 1'b1;
        dev.rsp_data <= rsp.data;
        dev.rsp_entry_valid <= rsp.entry_valid;
        dev.rsp_error <= rsp.error;
        dev.rsp_missing <= 1'b0;
        dev.rsp_hit <= 1'b0;
        dev.rsp_index <= '0;
      end
      dev.req_ready <= chance(dev_ready_percent);

      // Shadow reads: two cycles, in order
      if (shadow.entry_req_valid && shadow.entry_req_ready) begin
        shadow_rsp_t rsp;
        int slot;
        slot = int'(shadow.entry_req_slot);
        shadow_taken_slot = slot;
        shadow_taken_cycle = cycle;
        rsp.due = cycle + 2;
        rsp.valid = sh_valid[slot];
        rsp.bad = sh_bad[slot];
        rsp.tail = sh_tail[slot];
        rsp.region = sh_region[slot];
        rsp.key = sh_key[slot];
        rsp.mask = sh_mask[slot];
        shadow_queue.push_back(rsp);
      end
      shadow.entry_rsp_valid <= 1'b0;
      if (shadow_queue.size() != 0 && shadow_queue[0].due <= cycle) begin
        shadow_rsp_t rsp;
        rsp = shadow_queue.pop_front();
        shadow.entry_rsp_valid <= 1'b1;
        shadow.entry_rsp_entry_valid <= rsp.valid;
        shadow.entry_rsp_uncorrectable <= rsp.bad;
        shadow.entry_rsp_tail <= rsp.tail;
        shadow.entry_rsp_region <= rsp.region;
        shadow.entry_rsp_key <= rsp.key;
        shadow.entry_rsp_mask <= rsp.mask;
      end
      shadow.entry_req_ready <= chance(shadow_ready_percent) && cycle >= shadow_stall_until;

      // Updates that overlap a scrub read, under the busy flag, on one slot or on both slots of
      // a pair
      if (update_active) begin
        update_timer++;
        if (update_timer == update_now.start_delay) begin
          override.busy_valid[update_now.index] <= 1'b1;
          override.busy_slot[update_now.index]  <= 12'(update_now.busy_slot);
          override.busy_pair[update_now.index]  <= update_now.pair;
          if (update_now.shadow_hold > 0) begin
            shadow_stall_until = cycle + update_now.shadow_hold;
          end
        end
        if (update_timer == update_now.start_delay + 1) begin
          for (int half = 0; half <= int'(update_now.pair); half++) begin
            update_device(update_now.slot + half, update_now.pair && half == 1);
          end
        end
        if (update_timer == update_now.start_delay + update_now.length) begin
          for (int half = 0; half <= int'(update_now.pair); half++) begin
            update_shadow(update_now.slot + half, update_now.pair && half == 1);
          end
        end
        if (update_timer == update_now.start_delay + update_now.length + 1) begin
          override.busy_valid[update_now.index] <= 1'b0;
          override.busy_pair[update_now.index] <= 1'b0;
          for (int half = 0; half <= int'(update_now.pair); half++) begin
            update_end_cycle[update_now.slot+half] = cycle;
          end
          update_active = 1'b0;
        end
      end

      // Repairs: take the request, hold the slot busy, then fix it and answer
      repair.done_valid <= 1'b0;
      repair.req_ready  <= 1'b0;
      case (repair_state)
        0: begin
          if (repair.req_valid) begin
            repair_state = 1;
            repair_timer = $urandom_range(6);
          end
        end
        1: begin
          if (repair_timer == 0) begin
            repair.req_ready <= 1'b1;
            repair_state = 2;
          end else begin
            repair_timer--;
          end
        end
        2: begin
          repair_slot  = int'(repair.req_slot);
          repair_cause = repair.req_cause;
          requests_seen++;
          requests_by_slot[repair_slot]++;
          request_cause_of[repair_slot] = repair_cause;
          check(repair.req_valid, "repair request dropped before it was taken");
          check(repair_cause == (sh_bad[repair_slot] ? '0 : expected_cause(repair_slot)), $sformatf(
                "repair of slot %0d: cause %b, expected %b",
                repair_slot,
                repair_cause,
                expected_cause(
                    repair_slot
                )
                ));
          check(sh_bad[repair_slot] || region_of(repair_slot) < 0 || !region.degraded[region_of(
                repair_slot)], $sformatf(
                "repair asked for slot %0d of a degraded region", repair_slot));
          repair_timer = 4 + $urandom_range(repair_delay_max);
          override.busy_valid[0] <= 1'b1;
          override.busy_slot[0]  <= 12'(repair_slot);
          override.busy_pair[0]  <= in_wide_region(repair_slot) && sh_valid[repair_slot];
          repair_state = 3;
        end
        3: begin
          if (repair_timer == 0) begin
            atc_repair_e result;
            if (repair_agree_next) begin
              write_back(repair_slot);
              repair_agree_next = 1'b0;
            end
            if (sh_bad[repair_slot]) begin
              result = REPAIR_SKIPPED;
            end else if (expected_cause(repair_slot) == '0) begin
              result = REPAIR_AGREED;
            end else if (repair_fail_next) begin
              result = REPAIR_FAILED;
              repair_fail_next = 1'b0;
            end else if (!sh_valid[repair_slot]) begin
              result = REPAIR_INVALIDATED;
              dev_valid[repair_slot] = 1'b0;
              parity_bad[repair_slot] = 1'b0;
            end else begin
              // A double-slot rule is rewritten whole
              result = REPAIR_REWRITTEN;
              write_back(repair_slot);
              if (in_wide_region(repair_slot)) begin
                write_back(repair_slot ^ 1);
              end
            end
            if (result == REPAIR_REWRITTEN || result == REPAIR_INVALIDATED) begin
              repairs_counted++;
            end
            repair.done_valid <= 1'b1;
            repair.done_result <= result;
            override.busy_valid[0] <= 1'b0;
            override.busy_pair[0] <= 1'b0;
            repair_state = 0;
          end else begin
            repair_timer--;
          end
        end
        default: repair_state = 0;
      endcase

      // Walks
      for (int w = 0; w < WALKS; w++) begin
        serve_walk(w);
      end
      if (int'(walk_open[0]) + int'(walk_open[1]) + int'(walk_open[2]) >= 2) begin
        walk_parallel_cycles++;
      end

      // Fault records and events
      for (int e = 0; e < EVENT_COUNT; e++) begin
        if (fault.event_strobe[e]) begin
          events_seen[e]++;
        end
      end
      if (fault.rec_valid && fault.rec_ready) begin
        atc_fault_t rec;
        rec = fault.rec;
        records.push_back(rec);
        if (rec.code == FLT_SCRUB_MISMATCH) begin
          int slot;
          slot = int'(rec.slot);
          mismatch_records++;
          mismatches_by_slot[slot]++;
          // A slot repaired before its record was taken keeps the cause of its request
          check(
              rec.detail == FAULT_DETAIL_W'(expected_cause(slot)) || (expected_cause(slot
              ) == '0 && rec.detail == FAULT_DETAIL_W'(request_cause_of[slot])), $sformatf(
              "mismatch of slot %0d: cause %b, expected %b", slot, rec.detail, expected_cause(slot)
              ));
          check(rec.region_valid == (region_of(slot) >= 0) && (region_of(slot
                ) < 0 || int'(rec.region) == region_of(slot)), $sformatf(
                "mismatch of slot %0d: region %0d valid %0d, expected %0d",
                slot,
                rec.region,
                rec.region_valid,
                region_of(
                    slot
                )
                ));
        end else if (rec.code == FLT_SCRUB_UNREADABLE) begin
          int slot;
          slot = int'(rec.slot);
          unreadable_records++;
          unreadable_by_slot[slot]++;
          check(sh_bad[slot] && rec.detail == '0, $sformatf(
                "unreadable record of slot %0d: entry bad %0d, detail %0d",
                slot,
                sh_bad[slot],
                rec.detail
                ));
          check(rec.region_valid == (owner_of(slot) >= 0) && (owner_of(slot
                ) < 0 || int'(rec.region) == owner_of(slot)), $sformatf(
                "unreadable record of slot %0d: region %0d valid %0d, expected %0d",
                slot,
                rec.region,
                rec.region_valid,
                owner_of(
                    slot
                )
                ));
        end else if (rec.code == FLT_SCRUB_REPAIR) begin
          repair_records++;
        end else begin
          check(1'b0, $sformatf("unexpected fault code %0d", rec.code));
        end
      end
      fault.rec_ready <= fault.rec_valid && !fault.rec_ready && chance(record_ready_percent);
    end
  end

  // Make the device match the shadow again
  task automatic write_back(int slot);
    if (sh_valid[slot]) begin
      dev_data[slot]  = shadow_data_word(slot);
      dev_mask[slot]  = shadow_mask_word(slot);
      dev_valid[slot] = 1'b1;
    end else begin
      dev_valid[slot] = 1'b0;
    end
    parity_bad[slot] = 1'b0;
  endtask

  // An update's device op: a live slot goes invalid, a free one takes a new rule
  task automatic update_device(int slot, bit tail);
    if (sh_valid[slot]) begin
      dev_valid[slot] = 1'b0;
    end else begin
      dev_data[slot]  = {tail, TABLE_W'(owner_of(slot)), sh_key[slot] ^ KEY_WIDTH'(7)};
      dev_mask[slot]  = {4'b1111, sh_mask[slot]};
      dev_valid[slot] = 1'b1;
    end
  endtask

  // The update's commit, which makes the shadow agree with the device
  task automatic update_shadow(int slot, bit tail);
    if (sh_valid[slot]) begin
      sh_valid[slot] = 1'b0;
    end else begin
      sh_valid[slot] = 1'b1;
      sh_region[slot] = REGION_W'(owner_of(slot));
      sh_key[slot] = sh_key[slot] ^ KEY_WIDTH'(7);
      sh_tail[slot] = tail;
    end
    check(expected_cause(slot) == '0, $sformatf("update left the models apart at slot %0d", slot));
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Inject a fault at a slot whose two reads are not split around it
  task automatic inject(int slot, int kind);
    int word_bit;
    int key_bit;
    word_bit = $urandom_range(WORD_BITS - 1);
    key_bit  = $urandom_range(KEY_WIDTH - 1);
    @(negedge clk);
    while (data_pending_slot == slot) begin
      @(negedge clk);
    end
    case (kind)
      0: dev_data[slot][word_bit] ^= 1'b1;
      1: dev_mask[slot][word_bit] ^= 1'b1;
      2: dev_valid[slot] = !dev_valid[slot];
      3: parity_bad[slot] = 1'b1;
      4: dev_data[slot][WORD_BITS-1] ^= 1'b1;
      default: begin
        dev_data[slot][key_bit] ^= 1'b1;
        dev_mask[slot][key_bit] ^= 1'b1;
      end
    endcase
  endtask

  // Slots still apart from the shadow
  function automatic int open_faults();
    int count;
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (expected_cause(s) != '0 && !sh_bad[s]) begin
        count++;
      end
    end
    return count;
  endfunction

  // Wait until no fault is left, within the given number of passes
  task automatic wait_repaired(string label, int pass_limit);
    int start_passes;
    start_passes = passes_expected;
    while (open_faults() != 0 && passes_expected - start_passes <= pass_limit) begin
      @(posedge clk);
    end
    check(open_faults() == 0, $sformatf(
          "%s: %0d slots unrepaired after %0d passes", label, open_faults(), pass_limit));
    run_cycles(10);
  endtask

  // Wait for the scrub, repairs and records to go quiet after a disable
  task automatic drain(string label);
    @(negedge clk);
    region.scrub_enable = 1'b0;
    run_cycles(600);
    check(!dev.req_valid && dev_queue.size() == 0 && shadow_queue.size() == 0, $sformatf(
          "%s: reads still running after disable", label));
    check(!shadow_walk.req_valid && !trie_walk.req_valid && !free_walk.req_valid, $sformatf(
          "%s: walks still running after disable", label));
    check(!fault.rec_valid && repair_state == 0 && !repair.req_valid, $sformatf(
          "%s: records or repairs left", label));
    check(events_seen[EV_SCRUB_READS] == reads_seen, $sformatf(
          "%s: SCRUB_READS %0d, reads seen %0d", label, events_seen[EV_SCRUB_READS], reads_seen));
    check(events_seen[EV_SCRUB_MISMATCHES] == mismatch_records, $sformatf(
          "%s: SCRUB_MISMATCHES %0d, records %0d",
          label,
          events_seen[EV_SCRUB_MISMATCHES],
          mismatch_records
          ));
    check(
        events_seen[EV_SCRUB_REPAIRS] == repairs_counted, $sformatf(
        "%s: SCRUB_REPAIRS %0d, expected %0d", label, events_seen[EV_SCRUB_REPAIRS], repairs_counted
        ));
    check(repair_records == requests_seen, $sformatf(
          "%s: %0d repair records for %0d repairs", label, repair_records, requests_seen));
    $display("cycle %0d: %s drained, reads %0d, passes %0d, mismatches %0d, repairs %0d", cycle,
             label, reads_seen, events_seen[EV_SCRUB_PASSES], mismatch_records, requests_seen);
  endtask

  // Start-up: reset, enable, then start-up done
  task automatic start_up(int latency);
    rst_n = 1'b0;
    dev_latency = latency;
    run_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic clear_counts();
    reads_seen = 0;
    passes_expected = 0;
    mismatch_records = 0;
    repair_records = 0;
    repairs_counted = 0;
    requests_seen = 0;
    unreadable_records = 0;
    foreach (unreadable_by_slot[s]) unreadable_by_slot[s] = 0;
    records.delete();
    foreach (events_seen[e]) events_seen[e] = 0;
    foreach (data_reads_of[s]) data_reads_of[s] = 0;
    foreach (requests_by_slot[s]) requests_by_slot[s] = 0;
    foreach (mismatches_by_slot[s]) mismatches_by_slot[s] = 0;
  endtask

  // Each kind of fault, several in one pass
  task automatic test_fault_kinds();
    int live  [$];
    int free  [$];
    int picked[$];
    $display("cycle %0d: faults of each kind", cycle);
    for (int s = 0; s < 56; s++) begin
      if (sh_valid[s]) live.push_back(s);
      else free.push_back(s);
    end
    live.shuffle();
    free.shuffle();

    // Keep one slot of each live double-slot rule, since a repair of either half rewrites both
    for (int k = live.size() - 1; k >= 0; k--) begin
      int partner[$];
      partner = live.find_first_index(x) with (in_wide_region(x) && x == (live[k] ^ 1));
      if (partner.size() != 0 && partner[0] < k) live.delete(k);
    end
    inject(live[0], 0);
    inject(live[1], 1);
    inject(live[2], 2);
    inject(live[3], 3);
    inject(live[4], 4);
    inject(live[5], 5);
    inject(free[0], 2);
    inject(free[1], 3);
    inject(60, 3);
    picked = '{live[0], live[1], live[2], live[3], live[4], live[5], free[0], free[1], 60};
    wait_repaired("fault kinds", 3);
    foreach (picked[k]) begin
      check(mismatches_by_slot[picked[k]] >= 1 && requests_by_slot[picked[k]] >= 1, $sformatf(
            "slot %0d: %0d mismatch records, %0d repairs",
            picked[k],
            mismatches_by_slot[picked[k]],
            requests_by_slot[picked[k]]
            ));
    end
    check(reads_during_repair > 0, "no reads while a repair was outstanding");
  endtask

  // Parity alone on a slot whose words agree
  task automatic test_parity_only();
    int slot;
    int requests_before;
    slot = 5;
    $display("cycle %0d: parity flag alone", cycle);
    requests_before = requests_by_slot[slot];
    inject(slot, 3);
    check(expected_cause(slot) == (SCRUB_CAUSE_W'(1) << CAUSE_PARITY), "parity case not alone");
    wait_repaired("parity only", 2);
    check(requests_by_slot[slot] == requests_before + 1, "parity-only mismatch not repaired once");
  endtask

  // A failed repair is found again on the next pass, an agreed one counts nothing
  task automatic test_repair_outcomes();
    int counted;
    int slot;
    $display("cycle %0d: failed and agreed repairs", cycle);
    slot = 15;
    while (!sh_valid[slot]) begin
      slot++;
    end
    repair_fail_next = 1'b1;
    inject(slot, 0);
    wait_repaired("failed repair", 4);
    check(requests_by_slot[slot] >= 2, "failed repair not asked again");
    counted = repairs_counted;
    repair_agree_next = 1'b1;
    inject(21, 2);
    wait_repaired("agreed repair", 3);
    check(repairs_counted == counted, "agreed repair counted");
  endtask

  // A mismatch record shown while the fault queue waits stays as shown through its slot's repair,
  // and the repair record comes after it
  task automatic test_record_held_over_repair();
    int slot;
    int waited;
    int changed;
    int records_before;
    int requests_before;
    atc_fault_t expected;
    atc_fault_t shown;
    atc_fault_t taken;
    $display("cycle %0d: mismatch record held by the fault queue through its repair", cycle);
    slot = live_in(2);
    check(open_faults() == 0, "held record: table clean before the fault");

    // Flip a key bit and build the record it must give
    @(negedge clk);
    record_ready_percent = 0;
    repair_delay_max = 10;
    records_before = records.size();
    requests_before = requests_by_slot[slot];
    inject(slot, 0);
    expected = '0;
    expected.code = FLT_SCRUB_MISMATCH;
    expected.region = REGION_W'(region_of(slot));
    expected.region_valid = 1'b1;
    expected.slot = 12'(slot);
    expected.detail = FAULT_DETAIL_W'(expected_cause(slot));

    // Wait for the record to be shown
    waited = 0;
    while (!fault.rec_valid && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    shown = fault.rec;
    check(fault.rec_valid && shown == expected, $sformatf(
          "held record: shown %p, expected %p", shown, expected));

    // Let the slot's repair end with the queue still held
    changed = 0;
    waited  = 0;
    while (!(repair.done_valid && repair_slot == slot) && waited < 4000) begin
      @(negedge clk);
      if (!fault.rec_valid || fault.rec != shown) changed++;
      waited++;
    end
    check(repair.done_valid && repair_slot == slot, "held record: repair of the slot not ended");
    repeat (20) begin
      @(negedge clk);
      if (!fault.rec_valid || fault.rec != shown) changed++;
    end
    $display("cycle %0d: repair of slot %0d ended with the record held", cycle, slot);
    check(changed == 0, $sformatf(
          "held record: shown record changed in %0d cycles while the queue waited", changed));
    check(expected_cause(slot) == '0 && requests_by_slot[slot] == requests_before + 1,
          "held record: slot not repaired once");
    check(records.size() == records_before, "held record: record taken while ready was low");

    // Release the queue and take both records
    record_ready_percent = 100;
    waited = 0;
    while (records.size() < records_before + 2 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(
        records.size() == records_before + 2, $sformatf(
        "held record: %0d records taken after release, expected 2", records.size() - records_before
        ));
    if (records.size() >= records_before + 2) begin
      taken = records[records_before];
      check(taken == expected, $sformatf(
            "held record: first record taken %p, expected %p", taken, expected));
      expected.code = FLT_SCRUB_REPAIR;
      expected.detail = FAULT_DETAIL_W'(REPAIR_REWRITTEN);
      taken = records[records_before+1];
      check(taken == expected, $sformatf(
            "held record: second record taken %p, expected %p", taken, expected));
    end
    @(negedge clk);
    record_ready_percent = 50;
    repair_delay_max = 40;
  endtask

  // Updates that overlap a slot's reads are dropped and read again
  task automatic test_busy_window();
    int slots[$];
    int mismatches_before;
    $display("cycle %0d: updates in the compare window", cycle);
    mismatches_before = mismatch_records;
    foreach (redo_seen[s]) redo_seen[s] = 1'b0;
    for (int k = 0; k < 12; k++) begin
      update_t update;
      update.slot = 2 + k * 4;
      update.pair = 1'b0;
      update.busy_slot = update.slot;
      update.index = k % 2;
      update.start_delay = (k % 3 == 0) ? 1 : 1 + $urandom_range(3);
      update.length = 3 + $urandom_range(10);
      update.shadow_hold = (k % 3 == 2) ? 24 : 0;
      updates.push_back(update);
      slots.push_back(update.slot);
    end
    while (updates.size() != 0 || update_active) begin
      @(posedge clk);
    end
    run_cycles(2000);
    check(mismatch_records == mismatches_before, $sformatf(
          "%0d mismatches reported for updated slots", mismatch_records - mismatches_before));
    foreach (slots[k]) begin
      check(redo_seen[slots[k]], $sformatf("slot %0d not read again after its update", slots[k]));
    end
    check(open_faults() == 0, "updates left faults");
  endtask

  // Wait for a number of finished passes
  task automatic wait_passes(int count);
    int passes_before;
    passes_before = passes_expected;
    while (passes_expected - passes_before < count) begin
      @(posedge clk);
    end
    run_cycles(300);
  endtask

  // Head and tail slots of a wide region's pairs, live or free
  function automatic void wide_heads(output int live[$], output int free[$]);
    live.delete();
    free.delete();
    for (int s = 0; s < SLOTS; s += 2) begin
      if (in_wide_region(s)) begin
        if (sh_valid[s] && sh_valid[s+1]) live.push_back(s);
        else if (!sh_valid[s] && !sh_valid[s+1]) free.push_back(s);
      end
    end
  endfunction

  // Each half of live and free pairs corrupted, one slot per pair: only that slot is reported and
  // repaired, with the tail's reserved bit expected set
  task automatic test_wide_pairs();
    int live[$];
    int free[$];
    int picked[$];
    int partner[$];
    int before_mismatch[SLOTS];
    int before_request[SLOTS];
    $display("cycle %0d: each half of live and free pairs", cycle);
    wide_heads(live, free);
    check(live.size() >= 7 && free.size() >= 3, $sformatf(
          "wide pairs: %0d live and %0d free pairs in the table", live.size(), free.size()));
    check(open_faults() == 0, "wide pairs: table clean before the faults");
    foreach (mismatches_by_slot[s]) before_mismatch[s] = mismatches_by_slot[s];
    foreach (requests_by_slot[s]) before_request[s] = requests_by_slot[s];

    // Key bit of a head and of a tail, the reserved bit of each, a tail's mask, a head's valid
    inject(live[0], 5);
    inject(live[1] + 1, 5);
    inject(live[2], 4);
    inject(live[3] + 1, 4);
    inject(live[4] + 1, 1);
    inject(live[5], 2);
    inject(live[6] + 1, 3);
    picked = '{live[0], live[1] + 1, live[2], live[3] + 1, live[4] + 1, live[5], live[6] + 1};

    // A valid head or tail in a free pair, and a parity flag on a free tail
    inject(free[0], 2);
    inject(free[1] + 1, 2);
    inject(free[2] + 1, 3);
    picked.push_back(free[0]);
    picked.push_back(free[1] + 1);
    picked.push_back(free[2] + 1);
    foreach (picked[k]) begin
      partner.push_back(picked[k] ^ 1);
      check(expected_cause(picked[k]) != '0, $sformatf("slot %0d not corrupted", picked[k]));
    end
    check(expected_cause(live[2]) == (SCRUB_CAUSE_W'(1) << CAUSE_DATA) &&
          expected_cause(live[3] + 1) == (SCRUB_CAUSE_W'(1) << CAUSE_DATA),
          "a flipped reserved bit is a data mismatch alone");
    wait_repaired("wide pairs", 3);
    foreach (picked[k]) begin
      check(mismatches_by_slot[picked[k]] - before_mismatch[picked[k]] == 1 &&
            requests_by_slot[picked[k]] - before_request[picked[k]] == 1, $sformatf(
            "wide pairs: slot %0d gave %0d mismatch records and %0d repairs, expected one each",
            picked[k],
            mismatches_by_slot[picked[k]] - before_mismatch[picked[k]],
            requests_by_slot[picked[k]] - before_request[picked[k]]
            ));
      check(mismatches_by_slot[partner[k]] == before_mismatch[partner[k]] &&
            requests_by_slot[partner[k]] == before_request[partner[k]], $sformatf(
            "wide pairs: partner slot %0d of slot %0d reported or repaired",
            partner[k],
            picked[k]
            ));
    end
  endtask

  // Updates of whole pairs, named by their head or their tail: neither slot is compared while
  // the pair is busy, and both are read again after it
  task automatic test_busy_pairs();
    int live[$];
    int free[$];
    int heads[$];
    int mismatches_before;
    $display("cycle %0d: busy pairs in the compare window", cycle);
    wide_heads(live, free);
    heads = {live[0:2], free[0:1]};
    mismatches_before = mismatch_records;
    foreach (redo_seen[s]) redo_seen[s] = 1'b0;
    foreach (heads[k]) begin
      update_t update;
      update.slot = heads[k];
      update.pair = 1'b1;
      update.busy_slot = heads[k] + (k % 2);
      update.index = k % 2;
      update.start_delay = 1 + $urandom_range(2);
      update.length = 20 + $urandom_range(20);
      update.shadow_hold = 0;
      updates.push_back(update);
    end
    while (updates.size() != 0 || update_active) begin
      @(posedge clk);
    end
    run_cycles(2000);
    check(mismatch_records == mismatches_before, $sformatf(
          "%0d mismatches reported for slots of busy pairs", mismatch_records - mismatches_before));
    foreach (heads[k]) begin
      check(redo_seen[heads[k]] && redo_seen[heads[k]+1], $sformatf(
            "pair at slot %0d not read again after its update", heads[k]));
      check(sh_valid[heads[k]] == sh_valid[heads[k]+1] && (!sh_valid[heads[k]+1] ||
            sh_tail[heads[k]+1]), $sformatf("pair at slot %0d left half updated", heads[k]));
    end
    check(open_faults() == 0, "busy pairs left faults");
  endtask

  // A busy head alone does not hide its tail: the tail's fault is reported while the head is busy.
  // The pair is free, so the tail's repair is an INVALIDATE of the tail alone.
  task automatic test_busy_head_alone();
    int live[$];
    int free[$];
    int head;
    int reports_before;
    int reports_in_window;
    update_t update;
    $display("cycle %0d: a busy head without its pair", cycle);
    wide_heads(live, free);
    head = free[0];
    reports_before = mismatches_by_slot[head+1];
    inject(head + 1, 2);
    update.slot = head;
    update.pair = 1'b0;
    update.busy_slot = head;
    update.index = 1;
    update.start_delay = 1;
    update.length = 300;
    update.shadow_hold = 0;
    updates.push_back(update);
    while (updates.size() != 0) begin
      @(posedge clk);
    end
    while (update_active) begin
      @(posedge clk);
    end
    reports_in_window = mismatches_by_slot[head+1] - reports_before;
    check(reports_in_window == 1, $sformatf(
          "tail %0d of a busy head reported %0d times while the head was busy",
          head + 1,
          reports_in_window
          ));
    wait_repaired("busy head alone", 2);
  endtask

  // Unreadable head and tail entries, live and free, over several passes: one SCRUB_UNREADABLE
  // record and one repair each while they stay unreadable, and nothing for their partners
  task automatic test_unreadable_pairs();
    int live[$];
    int free[$];
    int bad[$];
    $display("cycle %0d: unreadable head and tail entries", cycle);
    wide_heads(live, free);
    bad = '{live[0], live[1] + 1, free[0] + 1};
    @(negedge clk);
    foreach (bad[k]) begin
      sh_bad[bad[k]] = 1'b1;
      unreadable_by_slot[bad[k]] = 0;
      mismatches_by_slot[bad[k]] = 0;
      requests_by_slot[bad[k]] = 0;
      unreadable_by_slot[bad[k]^1] = 0;
      mismatches_by_slot[bad[k]^1] = 0;
      requests_by_slot[bad[k]^1] = 0;
    end
    inject(live[1] + 1, 0);
    wait_passes(4);
    foreach (bad[k]) begin
      check(unreadable_by_slot[bad[k]] == 1 && mismatches_by_slot[bad[k]] == 0 &&
            requests_by_slot[bad[k]] == 1, $sformatf(
            "unreadable slot %0d over four passes: %0d unreadable and %0d mismatch records, %0d repairs",
            bad[k],
            unreadable_by_slot[bad[k]],
            mismatches_by_slot[bad[k]],
            requests_by_slot[bad[k]]
            ));
      check(unreadable_by_slot[bad[k]^1] == 0 && mismatches_by_slot[bad[k]^1] == 0 &&
            requests_by_slot[bad[k]^1] == 0, $sformatf(
            "partner slot %0d of unreadable slot %0d reported", bad[k] ^ 1, bad[k]));
    end

    // Readable again: the corrupted tail is now compared and repaired
    @(negedge clk);
    foreach (bad[k]) sh_bad[bad[k]] = 1'b0;
    wait_repaired("unreadable pairs readable again", 2);
    check(mismatches_by_slot[live[1]+1] == 1 && requests_by_slot[live[1]+1] == 2, $sformatf(
          "tail %0d readable again: %0d mismatch records and %0d repairs",
          live[1] + 1,
          mismatches_by_slot[live[1]+1],
          requests_by_slot[live[1]+1]
          ));
  endtask

  // First live and free slot of a region
  function automatic int live_in(int region_id);
    for (
        int s = int'(region.cfg[region_id].base);
        s < int'(region.cfg[region_id].base) + int'(region.cfg[region_id].size);
        s++
    ) begin
      if (sh_valid[s]) return s;
    end
    return NO_SLOT;
  endfunction

  function automatic int free_in(int region_id);
    for (
        int s = int'(region.cfg[region_id].base);
        s < int'(region.cfg[region_id].base) + int'(region.cfg[region_id].size);
        s++
    ) begin
      if (!sh_valid[s]) return s;
    end
    return NO_SLOT;
  endfunction

  // Degraded regions: each slot reported once per degraded spell and never repaired, every
  // mismatch counted, and a recovered region's slots reported afresh
  task automatic test_degraded();
    int live_slot;
    int free_slot;
    int other_slot;
    int requests_before;
    int events_before;
    $display("cycle %0d: degraded region", cycle);
    live_slot  = live_in(1);
    free_slot  = free_in(1);
    other_slot = live_in(3);
    @(negedge clk);
    region.degraded[1] = 1'b1;
    region.degraded[3] = 1'b1;
    requests_before = requests_seen;
    events_before = events_seen[EV_SCRUB_MISMATCHES];
    inject(live_slot, 0);
    inject(free_slot, 2);
    inject(other_slot, 1);
    mismatches_by_slot[live_slot]  = 0;
    mismatches_by_slot[free_slot]  = 0;
    mismatches_by_slot[other_slot] = 0;
    wait_passes(3);
    check(requests_seen == requests_before, "repair asked in a degraded region");
    check(
        mismatches_by_slot[live_slot] == 1 && mismatches_by_slot[free_slot] == 1 &&
          mismatches_by_slot[other_slot] == 1,
        $sformatf(
        "degraded regions over three passes: %0d, %0d and %0d reports, expected one each",
        mismatches_by_slot[live_slot],
        mismatches_by_slot[free_slot],
        mismatches_by_slot[other_slot]
        ));
    // Three finished passes read each slot at least twice after its fault
    check(events_seen[EV_SCRUB_MISMATCHES] - events_before >= 6, $sformatf(
          "degraded regions: SCRUB_MISMATCHES went up %0d in three passes over three slots",
          events_seen[EV_SCRUB_MISMATCHES] - events_before
          ));

    // Region 1 recovers and is repaired, region 3 stays degraded and quiet
    @(negedge clk);
    region.degraded[1] = 1'b0;
    wait_passes(2);
    check(expected_cause(live_slot) == '0 && expected_cause(free_slot) == '0,
          "recovered region not repaired");
    check(mismatches_by_slot[other_slot] == 1, $sformatf(
          "slot %0d of the region still degraded reported %0d times after another region recovered",
          other_slot,
          mismatches_by_slot[other_slot]
          ));

    // Degraded again: the same slot is reported once more
    @(negedge clk);
    region.degraded[1] = 1'b1;
    inject(live_slot, 1);
    mismatches_by_slot[live_slot] = 0;
    wait_passes(2);
    check(mismatches_by_slot[live_slot] == 1, $sformatf(
          "slot %0d reported %0d times in its region's second degraded spell",
          live_slot,
          mismatches_by_slot[live_slot]
          ));
    @(negedge clk);
    region.degraded[1] = 1'b0;
    region.degraded[3] = 1'b0;
    wait_repaired("degraded regions recovered", 2);
  endtask

  // An unreadable shadow entry is reported on its own once and handed to a repair, which skips it
  task automatic test_shadow_unreadable();
    int slot;
    int requests_before;
    slot = 9;
    $display("cycle %0d: unreadable shadow entry", cycle);
    @(negedge clk);
    sh_bad[slot] = 1'b1;
    inject(slot, 2);
    mismatches_by_slot[slot] = 0;
    unreadable_by_slot[slot] = 0;
    requests_by_slot[slot] = 0;
    requests_before = requests_seen;
    wait_passes(3);
    check(
        mismatches_by_slot[slot] == 0 && unreadable_by_slot[slot] == 1 &&
          requests_by_slot[slot] == 1,
        $sformatf(
        "unreadable shadow entry of slot %0d: %0d mismatch and %0d unreadable records, %0d repairs",
        slot,
        mismatches_by_slot[slot],
        unreadable_by_slot[slot],
        requests_by_slot[slot]
        ));
    check(open_faults() == 0, "other slots left apart");
    @(negedge clk);
    sh_bad[slot] = 1'b0;
    wait_repaired("shadow readable again", 2);
    check(mismatches_by_slot[slot] == 1 && unreadable_by_slot[slot] == 1, $sformatf(
          "slot %0d readable again: %0d mismatch and %0d unreadable records",
          slot,
          mismatches_by_slot[slot],
          unreadable_by_slot[slot]
          ));
  endtask

  // A region flush invalidates its slots one by one and clears the shadow at the end
  task automatic test_flush();
    int flush_region;
    int other_slot;
    int reports_before;
    int region_reads;
    int first;
    int last;
    $display("cycle %0d: region flush", cycle);
    flush_region = 2;
    first = int'(region.cfg[flush_region].base);
    last = first + int'(region.cfg[flush_region].size) - 1;
    reports_before = 0;
    for (int s = first; s <= last; s++) begin
      reports_before += mismatches_by_slot[s];
    end
    other_slot = 3;
    inject(other_slot, 2);
    @(negedge clk);
    override.flush[flush_region] = 1'b1;

    // Let the slots loaded before the override drain, then count reads of the region
    run_cycles(20);
    @(negedge clk);
    region_reads = 0;
    for (int s = first; s <= last; s++) begin
      region_reads -= data_reads_of[s];
    end
    for (int s = last; s >= first; s--) begin
      override.busy_valid[1] = 1'b1;
      override.busy_slot[1]  = 12'(s);
      run_cycles(3);
      @(negedge clk);
      dev_valid[s]  = 1'b0;
      parity_bad[s] = 1'b0;
      run_cycles(3);
      @(negedge clk);
      override.busy_valid[1] = 1'b0;
      run_cycles(40);
      @(negedge clk);
    end
    // Check that the walk passed over the region without reading it
    for (int s = first; s <= last; s++) begin
      region_reads += data_reads_of[s];
    end
    check(region_reads == 0, $sformatf("%0d reads of a region under flush", region_reads));

    // Clear the shadow and drop the override together
    for (int s = first; s <= last; s++) begin
      sh_valid[s] = 1'b0;
    end
    override.flush[flush_region] = 1'b0;
    for (int s = first; s <= last; s++) begin
      reports_before -= mismatches_by_slot[s];
    end
    check(reports_before == 0, $sformatf(
          "%0d mismatches reported in a region under flush", -reports_before));
    check(requests_by_slot[other_slot] >= 1, "no repair outside the flushed region");
    wait_repaired("after flush", 2);
  endtask

  // Disable mid-pass, change nothing, then carry on from where it stopped
  task automatic test_disable();
    int last_before;
    int reads_before;
    $display("cycle %0d: disable and enable mid-pass", cycle);
    while (!(dev.req_valid && dev.req_ready && dev.req_word_sel == WORD_SEL_DATA &&
             int'(dev.req_index) == 30)) begin
      @(posedge clk);
    end
    @(negedge clk);
    region.scrub_enable = 1'b0;
    run_cycles(40);
    last_before  = last_data_slot;
    reads_before = reads_seen;
    inject(40, 0);
    run_cycles(400);
    check(reads_seen == reads_before, "reads after disable");
    check(!dev.req_valid && !shadow.entry_req_valid, "read requests held while disabled");
    @(negedge clk);
    region.scrub_enable = 1'b1;
    while (reads_seen == reads_before) begin
      @(posedge clk);
    end
    check(last_data_slot == (last_before + 1) % SLOTS, $sformatf(
          "resumed at slot %0d after slot %0d", last_data_slot, last_before));
    wait_repaired("after re-enable", 2);
  endtask

  // Reset while a repair is outstanding, with traffic on every port
  task automatic test_reset_mid_repair();
    $display("cycle %0d: reset in mid-repair", cycle);
    repair_delay_max = 400;
    inject(33, 2);
    while (repair_state != 3) begin
      @(posedge clk);
    end
    run_cycles(5);
    @(negedge clk);
    rst_n = 1'b0;
    run_cycles(2);
    @(negedge clk);
    clear_counts();
    rst_n = 1'b1;
    @(posedge clk);
    while (!(dev.req_valid && dev.req_ready)) begin
      @(posedge clk);
    end
    check(int'(dev.req_index) == 0 && dev.req_word_sel == WORD_SEL_DATA, $sformatf(
          "first read after reset at slot %0d", dev.req_index));
    repair_delay_max = 40;
    wait_repaired("after reset", 2);
  endtask

  // An unreadable entry right behind a degraded region's mismatch waits while the mismatch record
  // is not taken, so neither record is lost. The degraded region keeps a repair out of the wait.
  task automatic test_unreadable_behind_record();
    int live_slot;
    int bad_slot;
    int records_before;
    $display("cycle %0d: unreadable entry behind a held mismatch record", cycle);
    live_slot = live_in(0);
    bad_slot = live_slot + 1;
    records_before = records.size();
    @(negedge clk);
    record_ready_percent = 0;
    region.degraded[0] = 1'b1;
    inject(live_slot, 0);
    sh_bad[bad_slot] = 1'b1;
    mismatches_by_slot[live_slot] = 0;
    unreadable_by_slot[bad_slot] = 0;
    requests_by_slot[live_slot] = 0;
    requests_by_slot[bad_slot] = 0;
    region.scrub_enable = 1'b1;

    // Hold the fault queue for more than a pass, then let it drain
    run_cycles(1500);
    check(records.size() == records_before && fault.rec_valid,
          "no record waiting while the fault queue is held");
    @(negedge clk);
    record_ready_percent = 50;
    wait_passes(2);
    check(
        mismatches_by_slot[live_slot] == 1 && unreadable_by_slot[bad_slot] == 1 &&
          requests_by_slot[live_slot] == 0 && requests_by_slot[bad_slot] == 1,
        $sformatf(
        "slots %0d and %0d: %0d mismatch and %0d unreadable records, %0d and %0d repairs",
        live_slot,
        bad_slot,
        mismatches_by_slot[live_slot],
        unreadable_by_slot[bad_slot],
        requests_by_slot[live_slot],
        requests_by_slot[bad_slot]
        ));

    // Recover the region and the entry, then repair the mismatch
    @(negedge clk);
    region.degraded[0] = 1'b0;
    sh_bad[bad_slot] = 1'b0;
    wait_repaired("unreadable entry behind a held record", 2);

    // Stop with nothing left, leaving out the counts, which a degraded spell makes differ
    @(negedge clk);
    region.scrub_enable = 1'b0;
    run_cycles(600);
    check(!dev.req_valid && !fault.rec_valid && repair_state == 0 && !repair.req_valid,
          "reads, records or repairs left after the held fault queue");
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    failures = 0;
    rst_n = 1'b0;
    dev_latency = 6;
    dev_ready_percent = 40;
    shadow_ready_percent = 70;
    walk_ready_percent = 60;
    record_ready_percent = 50;
    repair_delay_max = 40;
    repair_fail_next = 1'b0;
    repair_agree_next = 1'b0;
    shadow_stall_until = 0;
    order_check = 1'b1;
    reads_during_repair = 0;
    walk_parallel_cycles = 0;
    foreach (walk_rounds[w]) walk_rounds[w] = 0;
    region.cfg = '0;
    region.global_fail_action = '0;
    region.device_latency = '0;
    region.started = 1'b1;
    region.scrub_enable = 1'b0;
    region.degraded = '0;
    region.fail_closed = '0;
    override.flush = '0;
    override.repair = '0;
    override.busy_valid = '0;
    override.busy_slot = '0;
    override.busy_pair = '0;
    init.arb_done = 1'b0;
    init.arb_error = 1'b0;
    init.shadow_done = 1'b0;
    init.trie_done = 1'b0;
    init.free_done = 1'b0;
    clear_counts();
    build_table();

    // Enabled before start-up is done: nothing moves
    start_up(6);
    @(negedge clk);
    region.scrub_enable = 1'b1;
    run_cycles(200);
    check(reads_seen == 0 && !dev.req_valid && !shadow_walk.req_valid, "scrub ran before start-up");
    @(negedge clk);
    init.arb_done = 1'b1;
    init.shadow_done = 1'b1;
    init.trie_done = 1'b1;
    init.free_done = 1'b1;

    // Clean passes, in slot order, two reads a slot
    while (passes_expected < 3) begin
      @(posedge clk);
    end
    run_cycles(50);
    check(mismatch_records == 0 && requests_seen == 0, "mismatch on a clean table");
    check(order_breaks == 0, $sformatf("%0d reads out of slot order", order_breaks));
    order_check = 1'b0;
    check(events_seen[EV_SCRUB_PASSES] == passes_expected, $sformatf(
          "SCRUB_PASSES %0d, expected %0d", events_seen[EV_SCRUB_PASSES], passes_expected));
    for (int s = 0; s < SLOTS; s++) begin
      check(data_reads_of[s] >= 3, $sformatf(
            "slot %0d read %0d times in three passes", s, data_reads_of[s]));
    end

    test_fault_kinds();
    test_parity_only();
    test_repair_outcomes();
    test_record_held_over_repair();
    test_wide_pairs();
    drain("faults");

    // Full bus share, longest latency
    @(negedge clk);
    dev_ready_percent = 100;
    dev_latency = DEVICE_LATENCY_MAX;
    region.scrub_enable = 1'b1;
    test_busy_window();
    test_busy_pairs();
    test_busy_head_alone();
    drain("busy windows");

    @(negedge clk);
    dev_ready_percent = 30;
    dev_latency = 3;
    region.scrub_enable = 1'b1;
    test_degraded();
    test_shadow_unreadable();
    test_unreadable_pairs();
    test_flush();
    test_disable();
    test_reset_mid_repair();
    drain("reset");
    test_unreadable_behind_record();

    // The three walks ran in parallel and went round
    check(walk_parallel_cycles > 100, "walks never ran in parallel");
    foreach (walk_rounds[w]) begin
      check(walk_rounds[w] >= 2, $sformatf("walk %0d went round %0d times", w, walk_rounds[w]));
    end

    if (failures != 0) begin
      $fatal(1, "FAIL: %0d of %0d checks failed", failures, checks);
    end
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
