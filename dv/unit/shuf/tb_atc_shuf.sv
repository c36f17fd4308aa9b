// Update engine unit testbench

module tb_atc_shuf #(
    parameter int SEED = 32'h5eed_0001
);
  import atc_pkg::*;

  localparam int SC = 128;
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
    LG_FREE,
    LG_SHADOW_FLUSH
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
    logic tail;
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
    logic wide;
    logic extended;
    logic [KW-1:0] tail_key;
    logic [KW-1:0] tail_mask;
    logic outside_table;
    atc_table_map_t table_map;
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

  // Hold the execute stage busy from a plan's offer to its done, as the check stage does
  logic exec_in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_in_flight <= 1'b0;
    end else if (exec.done) begin
      exec_in_flight <= 1'b0;
    end else if (plan.valid) begin
      exec_in_flight <= 1'b1;
    end
  end

  assign exec.busy = plan.valid || exec_in_flight;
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
  atc_held_if #(.SLOT_COUNT(SC)) held ();
  atc_override_if override ();
  atc_swap_if swap ();
  atc_fault_if fault ();

  atc_repair_if #(.SLOT_COUNT(SC)) repair ();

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
      .held    (held),
      .override(override),
      .swap    (swap),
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

  // Region registers, with degraded and fail-closed kept as the CSR block keeps them
  atc_region_cfg_t [REGION_COUNT-1:0] cfg;
  logic [REGION_COUNT-1:0] degraded_q;
  logic [REGION_COUNT-1:0] fail_closed_q;
  int recover_count[REGION_COUNT];

  assign region.cfg = cfg;
  assign region.global_fail_action = '0;
  assign region.device_latency = LATENCY_W'(DL);
  assign region.started = 1'b1;
  assign region.scrub_enable = 1'b0;
  assign region.degraded = degraded_q;
  assign region.fail_closed = fail_closed_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      degraded_q <= '0;
      fail_closed_q <= '0;
    end else begin
      degraded_q <= (degraded_q | fault.degrade) & ~fault.recover;
      fail_closed_q <= (fail_closed_q | fault.fail_close) & ~fault.recover;
      for (int r = 0; r < REGION_COUNT; r++) begin
        if (fault.recover[r]) recover_count[r]++;
      end
    end
  end

  function automatic atc_region_cfg_t region_cfg(logic acl, int base, int size);
    atc_region_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.acl = acl;
    c.key_width = KEY_WIDTH_W'(KW);
    c.base = 12'(base);
    c.size = 13'(size);
    return c;
  endfunction

  // Scrub repair requests
  logic repair_valid;
  logic [SW-1:0] repair_slot;
  atc_repair_e repair_results[$];

  assign repair.req_valid = repair_valid;
  assign repair.req_slot  = repair_slot;
  assign repair.req_cause = 4'(1 << CAUSE_MASK);

  always @(posedge clk) begin
    if (rst_n && repair.done_valid) repair_results.push_back(repair.done_result);
    if (rst_n && repair.req_valid && repair.req_ready) repair_valid <= 1'b0;
  end

  // The repair flag to the register file is high from the cycle after a repair is taken up to
  // its outcome
  logic repair_open_ref;
  int   repair_flag_mismatches;

  always @(posedge clk) begin
    if (!rst_n) begin
      repair_open_ref <= 1'b0;
    end else begin
      if (exec.repair !== repair_open_ref) begin
        repair_flag_mismatches++;
        $error("execute stage repair flag %b, expected %b", exec.repair, repair_open_ref);
      end
      if (repair.req_valid && repair.req_ready) begin
        repair_open_ref <= 1'b1;
      end else if (repair.done_valid) begin
        repair_open_ref <= 1'b0;
      end
    end
  end

  // Plan move list, read by index
  logic [SW-1:0] move_list[MOVE_MAX];
  int move_reads;
  assign plan.move_src = move_list[plan.move_index];

  always @(posedge clk) begin
    if (rst_n && (plan.move_index != '0)) move_reads++;
  end

  log_t log_q[$];
  int plan_moves;
  int plan_first_dst;
  atc_cpl_t ext_result;
  localparam int EXT_INDEX_STEP = 1;

  function automatic log_t mk(log_kind_e kind, int op, int slot, logic [WW-1:0] value);
    log_t l;
    l.kind = kind;
    l.op = 8'(op);
    l.slot = 16'(slot);
    l.value = value;
    return l;
  endfunction

  // Regions whose override every device op of a flush or repair write must see, -1 for none
  int watch_flush;
  int flush_overlaps;
  int ready_period;
  int dev_extra_delay;
  int watch_repair;

  // ------------------------------------------------------------------
  // TCAM device model with error injection
  // ------------------------------------------------------------------
  // Quarantine left per slot, and a slot held busy by the test
  int q_left[SC];
  int force_busy_slot;
  int force_busy_left;

  logic dv_valid[SC];
  logic [WW-1:0] dv_data[SC];
  logic [WW-1:0] dv_mask[SC];
  int fail_count[8];
  int fail_skip[8];
  logic fail_taken[8];
  logic fail_missing;
  int fail_slot;
  logic readback_corrupt;
  int dev_errors_injected;

  // Responses owed, in issue order, each with the cycle it is due
  typedef struct {
    longint unsigned due;
    logic error;
    logic missing;
    logic [WW-1:0] data;
    logic entry_valid;
  } dev_rsp_t;
  dev_rsp_t dev_rsp_q[$];
  longint unsigned dev_last_due;
  longint unsigned data_due_cycle;
  longint unsigned mask_cycle;
  longint unsigned invalidate_due[SC];
  int dev_pending_max;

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
      dev_rsp_q.delete();
    end else begin
      rng_dev = xorshift(rng_dev);
      if (ready_period > 0) begin
        dev.req_ready <= ((cycle + 1) % ready_period == 0);
      end else begin
        dev.req_ready <= (int'(rng_dev % 100) < ready_pct);
      end
      dev.rsp_valid <= 1'b0;
      dev.rsp_error <= 1'b0;
      dev.rsp_missing <= 1'b0;
      dev.rsp_data <= '0;
      dev.rsp_entry_valid <= 1'b0;
      if (dev_rsp_q.size() > 0 && dev_rsp_q[0].due <= cycle) begin
        dev.rsp_valid <= 1'b1;
        dev.rsp_error <= dev_rsp_q[0].error;
        dev.rsp_missing <= dev_rsp_q[0].missing;
        dev.rsp_data <= dev_rsp_q[0].data;
        dev.rsp_entry_valid <= dev_rsp_q[0].entry_valid;
        void'(dev_rsp_q.pop_front());
      end
      if (dev.req_valid && dev.req_ready) begin
        automatic int op = int'(dev.req_op);
        automatic int idx = int'(dev.req_index);
        automatic
        logic
        err = (fail_skip[op] == 0) && (fail_count[op] > 0)
            && ((fail_slot < 0) || (idx == fail_slot));
        automatic logic apply = !err || fail_taken[op];
        automatic dev_rsp_t rsp;
        log_q.push_back(mk(LG_DEV, op, idx, dev.req_data));
        // Only the INVALIDATEs of a flush may overlap, two at most
        if ((dev_rsp_q.size() > 1) || ((dev_rsp_q.size() == 1) && ((watch_flush < 0)
            || (dev.req_op != TCAM_INVALIDATE)))) begin
          $error("device op issued while %0d are pending", dev_rsp_q.size());
          errors++;
        end
        if (dev_rsp_q.size() + 1 > dev_pending_max) dev_pending_max = dev_rsp_q.size() + 1;
        if (fail_skip[op] > 0) begin
          fail_skip[op] = fail_skip[op] - 1;
        end else if (err) begin
          fail_count[op] = fail_count[op] - 1;
          dev_errors_injected++;
        end
        if ((watch_flush >= 0) && !override.flush[watch_flush]) begin
          $error("device op of a flush without the region's flush override");
          errors++;
        end
        if ((watch_repair >= 0) && (dev.req_op != TCAM_READ) && (dev.req_op != TCAM_INVALIDATE)
            && !override.repair[watch_repair]) begin
          $error("repair write without the region's repair override");
          errors++;
        end
        rsp.due = cycle + 2 + longint'(rng_dev % (DL + 2)) + longint'(dev_extra_delay);
        if ((dev_rsp_q.size() > 0) && (rsp.due <= dev_last_due)) rsp.due = dev_last_due + 1;
        dev_last_due = rsp.due;
        if (dev.req_op == TCAM_WRITE_DATA) data_due_cycle = rsp.due;
        if (dev.req_op == TCAM_WRITE_MASK_VALID) mask_cycle = cycle;
        if (dev.req_op == TCAM_INVALIDATE) invalidate_due[idx] = rsp.due;
        rsp.error = err;
        rsp.missing = err && fail_missing;
        rsp.data = '0;
        rsp.entry_valid = 1'b0;
        if (((dev.req_op == TCAM_WRITE_DATA) || (dev.req_op == TCAM_WRITE_MASK_VALID))
            && ((q_left[idx] > 0) || ((force_busy_left > 0) && (idx == force_busy_slot)))) begin
          $error("device write at quarantined slot %0d", idx);
          errors++;
        end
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
            rsp.entry_valid = dv_valid[idx];
            if (dev.req_word_sel == WORD_SEL_MASK) begin
              rsp.data = dv_mask[idx] ^ WW'(readback_corrupt);
            end else begin
              rsp.data = dv_data[idx];
            end
          end
          default: begin
            $error("unexpected device op %0d", op);
            errors++;
          end
        endcase
        dev_rsp_q.push_back(rsp);
      end
    end
  end

  // ------------------------------------------------------------------
  // Mark of an INSERT's head slot, from the device ops alone
  // ------------------------------------------------------------------
  // After its head WRITE_MASK_VALID fails, an INSERT's head slot must read marked until the
  // read-back finds the expected mask, a clean INVALIDATE of the slot, a later write of the slot
  // or its pair, or another WRITE_MASK_VALID. A slot whose WRITE_MASK_VALID or read-back came back
  // clean holds a rule and must not read marked until the next WRITE_MASK_VALID is taken.
  typedef enum int {
    MK_NONE,
    MK_WRITE_OUT,
    MK_COVER
  } mark_ref_e;

  typedef struct {
    atc_tcam_op_e op;
    int slot;
  } mark_op_t;

  mark_ref_e mark_ref;
  int mark_ref_slot;
  logic [WW-1:0] mark_ref_word;
  int mark_clear_slot;
  logic insert_open;
  int insert_target;
  mark_op_t mark_ops_q[$];
  int mark_cover_checks;
  int mark_clear_checks;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_ref = MK_NONE;
      mark_clear_slot = -1;
      insert_open = 1'b0;
      mark_ops_q.delete();
    end else begin
      // Check the cycle that ends at this edge
      if (mark_ref == MK_COVER) begin
        mark_cover_checks++;
        if (!(held.mark_valid && (int'(held.mark_slot) == mark_ref_slot))) begin
          $error("slot %0d not marked after its failed head WRITE_MASK_VALID (mark %0d at %0d)",
                 mark_ref_slot, held.mark_valid, held.mark_slot);
          errors++;
        end
      end
      if (mark_clear_slot >= 0) begin
        mark_clear_checks++;
        if (held.mark_valid && (int'(held.mark_slot) == mark_clear_slot)) begin
          $error("slot %0d marked while it holds a rule", mark_clear_slot);
          errors++;
        end
      end

      // Follow the INSERT under way
      if (plan.valid && plan.ready) begin
        insert_open   = (plan.opcode == OPC_INSERT) && (plan.reason == RSN_OK);
        insert_target = int'(plan.target);
      end
      if (cpl.valid && cpl.ready) insert_open = 1'b0;

      // Answers, oldest op first
      if (dev.rsp_valid && (mark_ops_q.size() > 0)) begin
        automatic mark_op_t answered = mark_ops_q.pop_front();
        if ((answered.op == TCAM_WRITE_MASK_VALID) && !dev.rsp_error) begin
          mark_clear_slot = answered.slot;
        end
        if ((mark_ref == MK_WRITE_OUT) && (answered.op == TCAM_WRITE_MASK_VALID)) begin
          mark_ref = dev.rsp_error ? MK_COVER : MK_NONE;
        end else if ((mark_ref == MK_COVER) && (answered.slot == mark_ref_slot)) begin
          if ((answered.op == TCAM_READ) && insert_open && !dev.rsp_error && dev.rsp_entry_valid
              && (dev.rsp_data == mark_ref_word)) begin
            mark_ref = MK_NONE;
            mark_clear_slot = answered.slot;
          end else if ((answered.op == TCAM_INVALIDATE) && !dev.rsp_error) begin
            mark_ref = MK_NONE;
          end
        end
      end

      // Ops taken now
      if (dev.req_valid && dev.req_ready) begin
        automatic mark_op_t taken;
        taken.op   = dev.req_op;
        taken.slot = int'(dev.req_index);
        mark_ops_q.push_back(taken);
        if (dev.req_op == TCAM_WRITE_MASK_VALID) begin
          mark_clear_slot = -1;
          mark_ref = MK_NONE;
          if (insert_open && (taken.slot == insert_target)) begin
            mark_ref = MK_WRITE_OUT;
            mark_ref_slot = taken.slot;
            mark_ref_word = dev.req_data;
          end
        end else if ((dev.req_op == TCAM_WRITE_DATA) && (mark_ref == MK_COVER)
            && ((taken.slot >> 1) == (mark_ref_slot >> 1))) begin
          mark_ref = MK_NONE;
        end
      end
      if (action.wr_valid && (mark_ref == MK_COVER)
          && ((int'(action.wr_slot) >> 1) == (mark_ref_slot >> 1))) begin
        mark_ref = MK_NONE;
      end
    end
  end

  // ------------------------------------------------------------------
  // Action bank model
  // ------------------------------------------------------------------
  logic [ACTION_W-1:0] act_bank[SC];
  longint unsigned action_cycle[SC];
  longint unsigned last_action_cycle;

  always @(posedge clk) begin
    if (rst_n && action.wr_valid) begin
      log_q.push_back(mk(LG_ACTION, 0, int'(action.wr_slot), WW'(action.wr_action)));
      act_bank[action.wr_slot] = action.wr_action;
      last_action_cycle = cycle;
      action_cycle[action.wr_slot] = cycle;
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
  logic sh_flush_pending;
  int sh_flush_delay;
  int sh_flush_region;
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
      shadow.flush_req_ready <= 1'b0;
      shadow.flush_rsp_valid <= 1'b0;
      shadow.flush_rsp_rebuilt <= 1'b0;
      sh_pending <= 1'b0;
      sh_flush_pending <= 1'b0;
    end else begin
      shadow.flush_req_ready <= (int'((rng_shadow >> 16) % 100) < ready_pct);
      shadow.flush_rsp_valid <= 1'b0;
      if (sh_flush_pending) begin
        if (sh_flush_delay == 0) begin
          automatic atc_region_cfg_t rc = cfg[sh_flush_region];
          for (int i = int'(rc.base); i < int'(rc.base) + int'(rc.size); i++) begin
            sh_entry[i] = '0;
            sh_uncorrectable[i] = 1'b0;
          end
          for (int h = 0; h < HANDLE_COUNT; h++) begin
            if (hm_mapped[h] && int'(hm_slot[h]) >= int'(rc.base)
                && int'(hm_slot[h]) < int'(rc.base) + int'(rc.size)) begin
              hm_mapped[h] = 1'b0;
            end
          end
          shadow.flush_rsp_valid <= 1'b1;
          sh_flush_pending <= 1'b0;
        end else begin
          sh_flush_delay <= sh_flush_delay - 1;
        end
      end
      if (shadow.flush_req_valid && shadow.flush_req_ready) begin
        log_q.push_back(mk(LG_SHADOW_FLUSH, 0, int'(shadow.flush_req_region), '0));
        if (sh_flush_pending) begin
          $error("shadow flush issued while one is pending");
          errors++;
        end
        sh_flush_pending <= 1'b1;
        sh_flush_delay   <= 2 + int'(rng_shadow % 5);
        sh_flush_region  <= int'(shadow.flush_req_region);
      end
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
          shadow.entry_rsp_tail <= e.tail;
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
          e.tail = shadow.entry_wr_tail;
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
  logic trie_uncorrectable_next;
  int trie_extra_delay;
  logic trie_pending;
  int trie_delay;
  logic trie_pending_full;
  logic trie_pending_uncorrectable;
  longint unsigned trie_answer_cycle;
  logic [NODE_W-1:0] trie_pending_node;
  logic [PW-1:0] trie_last_prefix;
  logic [PLW-1:0] trie_last_len;
  logic [PW-1:0] trie_set_prefix[$];
  int trie_set_len[$];
  int trie_flush_region;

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
      trie.rsp_full <= 1'b0;
      trie.rsp_uncorrectable <= 1'b0;
      if (trie_pending) begin
        if (trie_delay == 0) begin
          trie.rsp_valid <= 1'b1;
          trie.rsp_full <= trie_pending_full;
          trie.rsp_uncorrectable <= trie_pending_uncorrectable;
          trie.rsp_node <= trie_pending_node;
          trie_pending <= 1'b0;
          trie_answer_cycle = cycle + 1;
        end else begin
          trie_delay <= trie_delay - 1;
        end
      end
      if (trie.req_valid && trie.req_ready) begin
        log_q.push_back(mk(LG_TRIE, int'(trie.req_op), int'(trie.req_slot), WW'(trie.req_node)));
        trie_pending <= 1'b1;
        trie_delay <= 1 + int'(rng_trie % 4) + trie_extra_delay;
        trie_pending_full <= 1'b0;
        trie_pending_uncorrectable <= 1'b0;
        trie_pending_node <= '0;
        if (trie.req_op == TRIE_SET_SLOT) begin
          trie_set_prefix.push_back(trie.req_prefix);
          trie_set_len.push_back(int'(trie.req_len));
        end
        if (trie.req_op == TRIE_FLUSH) trie_flush_region = int'(trie.req_region);
        if (trie.req_op == TRIE_INSERT) begin
          trie_last_prefix <= trie.req_prefix;
          trie_last_len <= trie.req_len;
          if (trie_full_next) begin
            trie_pending_full <= 1'b1;
            trie_full_next = 1'b0;
          end else if (trie_uncorrectable_next) begin
            trie_pending_uncorrectable <= 1'b1;
            trie_uncorrectable_next = 1'b0;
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

  // Slots held as used while no enabled region held them, and the enables seen last cycle. A
  // HOLD that finds the list full keeps its slot as used in no region and sets stray_lost.
  logic stray[SC];
  int stray_count;
  logic stray_lost;
  logic [REGION_COUNT-1:0] enable_seen;
  int stray_overflows;

  // Enabled region whose range holds the slot, -1 for none
  function automatic int owner_of(int slot);
    for (int r = 0; r < REGION_COUNT; r++) begin
      if (cfg[r].enable && slot >= int'(cfg[r].base)
          && slot < int'(cfg[r].base) + int'(cfg[r].size)) begin
        return r;
      end
    end
    return -1;
  endfunction

  task automatic drop_stray(input int slot);
    if (stray[slot]) stray_count--;
    stray[slot] = 1'b0;
  endtask

  // REGION_STATUS.USED: used slots of the region's range, strays included once it is enabled
  function automatic int used_in(int region_id);
    int n;
    n = 0;
    for (
        int i = int'(cfg[region_id].base);
        i < int'(cfg[region_id].base) + int'(cfg[region_id].size);
        i++
    ) begin
      if (used[i]) n++;
    end
    return n;
  endfunction

  // A HOLD of a slot that no enabled region holds keeps it as a stray slot
  task automatic hold_slot(input int slot);
    used[slot] = 1'b1;
    if (owner_of(slot) < 0 && !stray[slot]) begin
      if (stray_count >= STRAY_MAX) begin
        stray_lost = 1'b1;
        stray_overflows++;
      end else begin
        stray[slot] = 1'b1;
        stray_count++;
      end
    end
  endtask

  // The free map takes a HOLD's region from its registers, so its log value carries none
  function automatic logic [WW-1:0] hold_value(logic pair);
    return WW'({pair, REGION_W'(0), 8'h00});
  endfunction

  always_comb begin
    free.q_stray = stray[free.q_slot];
    free.stray_full = (stray_count >= STRAY_MAX);
  end

  // A pair query is busy while either slot of the aligned pair is
  always_comb begin
    free.q_busy = (q_left[free.q_slot] > 0)
        || ((force_busy_left > 0) && (int'(free.q_slot) == force_busy_slot))
        || (free.q_pair && ((q_left[free.q_slot^1] > 0)
        || ((force_busy_left > 0) && (int'(free.q_slot ^ 1) == force_busy_slot))));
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
      // A region enabled over stray slots counts them from then on
      for (int r = 0; r < REGION_COUNT; r++) begin
        if (cfg[r].enable && !enable_seen[r]) begin
          for (int i = 0; i < SC; i++) begin
            if (stray[i] && owner_of(i) == r) drop_stray(i);
          end
        end
        enable_seen[r] = cfg[r].enable;
      end
      // Count quarantine down with nonblocking updates, the engine samples q_busy at this edge
      for (int i = 0; i < SC; i++) begin
        if (q_left[i] > 0) q_left[i] <= q_left[i] - 1;
      end
      if (force_busy_left > 0) force_busy_left <= force_busy_left - 1;
      if (free.req_valid && free.req_ready) begin
        automatic logic [WW-1:0] logged = WW'({free.req_pair, free.req_region, free.req_priority});
        if (free.req_op == FREE_HOLD) logged = hold_value(free.req_pair);
        log_q.push_back(mk(LG_FREE, int'(free.req_op), int'(free.req_slot), logged));
        unique case (free.req_op)
          FREE_ALLOC: begin
            used[free.req_slot] = 1'b1;
            if (free.req_pair) begin
              if (free.req_slot[0]) begin
                $error("pair ALLOC at odd slot %0d", free.req_slot);
                errors++;
              end
              used[free.req_slot^1] = 1'b1;
            end
          end
          FREE_RELEASE: begin
            used[free.req_slot] = 1'b0;
            q_left[free.req_slot] <= QUARANTINE_CYCLES + 2;
          end
          FREE_FLUSH_SLOT: begin
            used[free.req_slot] = 1'b0;
            drop_stray(int'(free.req_slot));
            q_left[free.req_slot] <= QUARANTINE_CYCLES + 2;
          end
          FREE_HOLD: begin
            hold_slot(int'(free.req_slot));
            if (free.req_pair) begin
              if (free.req_slot[0]) begin
                $error("pair HOLD at odd slot %0d", free.req_slot);
                errors++;
              end
              hold_slot(int'(free.req_slot ^ 1));
            end
          end
          FREE_BAND_ADD, FREE_BAND_REMOVE, FREE_FLUSH_BANDS: begin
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
  // Swap channel: table map and batch-error flags as the register file keeps them
  // ------------------------------------------------------------------
  atc_table_map_t map_q;
  logic [REGION_COUNT-1:0] batch_error_q;
  atc_table_map_t commit_log[$];
  longint unsigned commit_cycle[$];
  logic [REGION_COUNT-1:0] set_log[$];
  longint unsigned set_cycle[$];
  logic [REGION_COUNT-1:0] clear_log[$];
  longint unsigned clear_cycle[$];
  longint unsigned done_cycle[$];
  longint unsigned offer_cycle;
  logic cpl_valid_q;

  assign region.table_map   = map_q;
  assign region.batch_error = batch_error_q;

  // A set and a clear of one region in the same cycle leave the flag set
  always @(posedge clk) begin
    if (!rst_n) begin
      map_q <= TABLE_MAP_IDENTITY;
      batch_error_q <= '0;
      cpl_valid_q <= 1'b0;
    end else begin
      if (swap.commit) begin
        map_q <= swap.table_map;
        commit_log.push_back(swap.table_map);
        commit_cycle.push_back(cycle);
      end
      batch_error_q <= (batch_error_q & ~swap.batch_clear) | swap.batch_set;
      if (swap.batch_set != '0) begin
        set_log.push_back(swap.batch_set);
        set_cycle.push_back(cycle);
      end
      if (swap.batch_clear != '0) begin
        clear_log.push_back(swap.batch_clear);
        clear_cycle.push_back(cycle);
      end
      if (exec.done) done_cycle.push_back(cycle);
      cpl_valid_q <= cpl.valid;
      if (cpl.valid && !cpl_valid_q) offer_cycle = cycle;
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

  // A route insert's TRIE_INSERT is sent at the command's start and runs beside its moves and
  // device ops, so its place in the log is free until the first request that must wait for it
  task automatic check_log(input log_t expected_in[$], input string what);
    log_t expected[$];
    int expected_at;
    int logged_at;
    int latest;
    expected = expected_in;
    expected_at = -1;
    logged_at = -1;
    foreach (expected[i])
      if (expected[i].kind == LG_TRIE && expected[i].op == TRIE_INSERT) expected_at = i;
    foreach (log_q[i]) if (log_q[i].kind == LG_TRIE && log_q[i].op == TRIE_INSERT) logged_at = i;
    if (expected_at >= 0 && logged_at >= 0) begin
      check(log_q[logged_at] == expected[expected_at], $sformatf(
            "%s: TRIE_INSERT slot %0d, expected slot %0d",
            what,
            log_q[logged_at].slot,
            expected[expected_at].slot
            ));
      expected.delete(expected_at);
      latest = expected_at;
      while (latest < expected.size() &&
             (expected[latest].kind == LG_ACTION || expected[latest].kind == LG_DEV ||
              expected[latest].kind == LG_ENTRY_READ)) begin
        latest++;
      end
      check(logged_at >= expected_at && logged_at <= latest, $sformatf(
            "%s: TRIE_INSERT at request %0d, expected from %0d to %0d",
            what,
            logged_at,
            expected_at,
            latest
            ));
      log_q.delete(logged_at);
    end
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

  // Device-side requests (action writes and device ops) of a log, or the state-side rest
  function automatic void log_side(input log_t from[$], input logic device, output log_t to[$]);
    to.delete();
    foreach (from[i]) begin
      if (((from[i].kind == LG_ACTION) || (from[i].kind == LG_DEV)) == device)
        to.push_back(from[i]);
    end
  endfunction

  // The move loop commits one move beside the ops of the next, so its device-side and
  // state-side requests are each checked in order but not against each other
  task automatic check_log_sides(input log_t device_in[$], input log_t state_in[$],
                                 input string what);
    log_t logged_device[$];
    log_t logged_state[$];
    log_t all[$];
    all = log_q;
    log_side(all, 1'b1, logged_device);
    log_side(all, 1'b0, logged_state);
    log_q = logged_device;
    check_log(device_in, {what, ", device side"});
    log_q = logged_state;
    check_log(state_in, {what, ", state side"});
    log_q = all;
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

  // A command counts against its region's batch unless it is a READ, FENCE or SWAP, or its table
  // field lies outside the regions
  function automatic logic batch_named(cmd_t c);
    return !c.outside_table && (c.opcode != OPC_READ) && (c.opcode != OPC_FENCE)
        && (c.opcode != OPC_SWAP);
  endfunction

  function automatic logic [REGION_COUNT-1:0] region_bit(int region_id);
    return REGION_COUNT'(1) << region_id;
  endfunction

  // Check the batch events and commits seen since the given log positions against the command
  // and its completion. The events must come before the command's exec done.
  task automatic check_swap_channel(input cmd_t c, input atc_cpl_t result, input int set_from,
                                    input int clear_from, input int commit_from,
                                    input int done_from);
    logic [REGION_COUNT-1:0] want_set;
    logic [REGION_COUNT-1:0] want_clear;
    want_set   = '0;
    want_clear = '0;
    if (result.reason == RSN_FETCH_ERROR) begin
      want_set = '1;
    end else if ((result.reason != RSN_OK) && batch_named(c)) begin
      want_set = region_bit(c.region);
    end else if ((result.reason == RSN_OK) && (c.opcode == OPC_FLUSH_REGION)) begin
      want_clear = region_bit(c.region);
    end
    check(set_log.size() == set_from + int'(want_set != '0), $sformatf(
          "%0d batch set events for reason %0h, expected %0d",
          set_log.size() - set_from,
          result.reason,
          int'(want_set != '0)
          ));
    check(clear_log.size() == clear_from + int'(want_clear != '0), $sformatf(
          "%0d batch clear events, expected %0d",
          clear_log.size() - clear_from,
          int'(want_clear != '0)
          ));
    check(done_cycle.size() == done_from + 1, "one exec done for the command");
    if ((want_set != '0) && (set_log.size() > set_from) && (done_cycle.size() > done_from)) begin
      check(set_log[set_from] == want_set, $sformatf(
            "batch set %b, expected %b", set_log[set_from], want_set));
      check(set_cycle[set_from] < done_cycle[done_from], "batch set before exec done");
    end
    if ((want_clear != '0) && (clear_log.size() > clear_from) && (done_cycle.size() > done_from))
        begin
      check(clear_log[clear_from] == want_clear, $sformatf(
            "batch clear %b, expected %b", clear_log[clear_from], want_clear));
      check(clear_cycle[clear_from] < done_cycle[done_from], "batch clear before exec done");
    end
    if ((c.opcode != OPC_SWAP) || (c.reason != RSN_OK)) begin
      check(commit_log.size() == commit_from, "no table map commit");
    end
  endtask

  // Drive the plan fields of a command
  task automatic drive_plan(input cmd_t c);
    while (exec.hold === 1'b1) @(negedge clk);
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
    plan.move_count = MOVE_COUNT_W'(plan_moves);
    plan.first_dst = SW'(plan_first_dst);
    plan.wide = c.wide;
    plan.extended = c.extended;
    plan.ext_index = CMD_INDEX_W'(plan_count + 7 + EXT_INDEX_STEP);
    plan.tail_key = c.tail_key;
    plan.tail_mask = c.tail_mask;
    plan.table_map = c.table_map;
    plan.batch_named = batch_named(c);
  endtask

  // Offer one plan and wait for its completion, and for an extended command its EXTENSION's
  task automatic run_cmd(input cmd_t c, output atc_cpl_t result, input bit aligned = 1'b0,
                         input int moves = 0);
    int seen;
    int owed;
    int set_from;
    int clear_from;
    int commit_from;
    int done_from;
    seen = cpl_log.size();
    owed = c.extended ? 2 : 1;
    log_q.delete();
    set_from = set_log.size();
    clear_from = clear_log.size();
    commit_from = commit_log.size();
    done_from = done_cycle.size();
    if (!aligned) @(negedge clk);
    drive_plan(c);
    do @(posedge clk); while (!plan.ready);
    @(negedge clk);
    plan.valid = 1'b0;
    plan.key = '1;
    plan.mask = '1;
    plan.target = '1;
    plan.slot = '1;
    plan.tail_key = '1;
    plan.tail_mask = '1;
    while (cpl_log.size() < seen + owed) @(posedge clk);
    result = cpl_log[seen];
    ext_result = '0;
    if (c.extended) begin
      ext_result = cpl_log[seen+1];
      check(ext_result.index == CMD_INDEX_W'(plan_count + 6 + EXT_INDEX_STEP),
            "EXTENSION completion index");
      check(ext_result.opcode == OPC_EXTENSION, "EXTENSION completion opcode");
      check(
          ext_result.reason == result.reason && ext_result.handle == result.handle
              && ext_result.slot == result.slot && ext_result.moves == result.moves,
          "EXTENSION completion repeats the command's reason, handle, slot and moves");
      check(ext_result.rule_priority == '0 && ext_result.action == '0,
            "EXTENSION completion carries no priority or action");
      check(cpl_cycle[seen+1] > cpl_cycle[seen], "EXTENSION completion after the command's");
    end
    repeat (3) @(posedge clk);
    check(cpl_log.size() == seen + owed, "no completion beyond those owed");

    // Let a record raised at the end of the command reach the sink
    while (fault.rec_valid) @(posedge clk);
    check(result.index == CMD_INDEX_W'(plan_count + 6), "completion index");
    check(result.opcode == c.opcode, "completion opcode");
    check(result.handle == ((c.opcode == OPC_SWAP) ? 16'h0 : 16'(c.handle)),
          "completion handle field");
    check(result.moves == 16'(moves), $sformatf(
          "completion moves %0d, expected %0d", result.moves, moves));
    check_swap_channel(c, result, set_from, clear_from, commit_from, done_from);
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
    e.tail = 1'b0;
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
    return e.valid && !e.tail && (e.region == c.region) && (e.key == c.key) && (e.mask == c.mask)
        && (e.action == c.action) && (e.handle == c.handle)
        && (e.rule_priority == c.rule_priority) && (e.node == NODE_W'(node));
  endfunction

  // Expected request sequences
  task automatic expect_install(inout log_t q[$], input cmd_t c);
    if (!c.acl) q.push_back(mk(LG_TRIE, TRIE_INSERT, c.slot, '0));
    q.push_back(mk(LG_ACTION, 0, c.slot, WW'(c.action)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_DATA, c.slot, data_word(c)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, c.slot, mask_word(c)));
  endtask

  // Install of a route rule whose trie insert failed: the data word is written and taken back
  task automatic expect_data_taken_back(inout log_t q[$], input cmd_t c);
    q.push_back(mk(LG_TRIE, TRIE_INSERT, c.slot, '0));
    q.push_back(mk(LG_ACTION, 0, c.slot, WW'(c.action)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_DATA, c.slot, data_word(c)));
    q.push_back(mk(LG_DEV, TCAM_INVALIDATE, c.slot, '0));
  endtask

  task automatic expect_insert_commit(inout log_t q[$], input cmd_t c, input int node);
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
      fail_skip[i]  = 0;
    end
    fail_missing = 1'b0;
    fail_slot = -1;
    readback_corrupt = 1'b0;
    trie_full_next = 1'b0;
    trie_uncorrectable_next = 1'b0;
    trie_extra_delay = 0;
    force_busy_left = 0;
    for (int i = 0; i < SC; i++) stray[i] = 1'b0;
    stray_count = 0;
    stray_lost  = 1'b0;
  endtask

  // Fault records from index from name the region, or none for -1
  function automatic logic records_name(int from, int region_id);
    logic ok;
    ok = 1'b1;
    for (int i = from; i < rec_log.size(); i++) begin
      automatic atc_fault_t f = rec_log[i];
      if (f.code != FLT_UPDATE_DEVICE_ERROR && f.code != FLT_INVALIDATE_FAILED) continue;
      if (region_id < 0) begin
        ok &= !f.region_valid && (f.code == FLT_UPDATE_DEVICE_ERROR);
      end else begin
        ok &= f.region_valid && (int'(f.region) == region_id);
      end
    end
    return ok;
  endfunction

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
    int failed_before;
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
    failed_before = event_count[EV_COMMANDS_FAILED];
    c.opcode = OPC_READ;
    c.reason = RSN_ECC_ERROR;
    run_cmd(c, r);
    check(r.reason == RSN_ECC_ERROR, "READ of an unreadable handle keeps its reason");
    check_log(exp, "READ of an unreadable handle");
    check(event_count[EV_COMMANDS_FAILED] == failed_before + 1,
          "planned ECC_ERROR counts as failed");
    check(event_count[EV_COMMANDS_REJECTED] == rejected_before + 2,
          "planned ECC_ERROR not rejected");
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
    int node;
    $display("[%0d] test: insert with WRITE_DATA error", cycle);
    rec_before = rec_log.size() + drop_count;
    failed_before = event_count[EV_COMMANDS_FAILED];
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    c = route_rule(20, 70, 6);
    node = next_node;
    fail_count[TCAM_WRITE_DATA] = 1;
    fail_missing = 1'b1;
    run_cmd(c, r);
    fail_missing = 1'b0;
    check(r.reason == RSN_DEVICE_ERROR, "WRITE_DATA error fails the insert");
    check(r.slot == 0, "failed insert reports slot 0");
    exp.push_back(mk(LG_TRIE, TRIE_INSERT, c.slot, '0));
    exp.push_back(mk(LG_ACTION, 0, c.slot, WW'(c.action)));
    exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, c.slot, data_word(c)));
    exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, c.slot, '0));
    exp.push_back(mk(LG_TRIE, TRIE_DELETE, 0, WW'(node)));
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
    int cover_before;
    int clear_before;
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
    cover_before = mark_cover_checks;
    clear_before = mark_clear_checks;
    run_cmd(c, r);
    check(mark_cover_checks > cover_before, "head slot checked marked after the failed write");
    if (mode == 0) begin
      check(mark_clear_checks > clear_before, "head slot checked unmarked after its read-back");
      check(!(held.mark_valid && held.mark_slot == SW'(c.slot)), "committed rule left unmarked");
    end else begin
      check(held.mark_valid && held.mark_slot == SW'(c.slot),
            "rolled-back slot still marked after the completion");
    end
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
      exp.push_back(mk(LG_TRIE, TRIE_DELETE, 0, WW'(node)));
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
    int rec_start;
    $display("[%0d] test: %s delete, %0d INVALIDATE failures", cycle, acl ? "ACL" : "route",
             failures);
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    rec_before = rec_log.size() + drop_count;
    rec_start = rec_log.size();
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
    check(records_name(rec_start, c.region), "delete records name the command's region");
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

  task automatic test_fence();
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    $display("[%0d] test: fence", cycle);
    c = '0;
    c.opcode = OPC_FENCE;
    run_cmd(c, r);
    check(r.reason == RSN_OK && r.slot == 0, "fence OK");
    check(cpl_cycle[cpl_cycle.size()-1] >= accept_cycle + LOOKUP_WAIT,
          "fence waits the lookup latency");
    check_log(exp, "fence");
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
    int rejected_before;
    int failed_before;
    $display("[%0d] test: trie full at commit", cycle);
    rejected_before = event_count[EV_COMMANDS_REJECTED];
    failed_before = event_count[EV_COMMANDS_FAILED];
    c = route_rule(46, 113, 12);
    trie_full_next = 1'b1;
    run_cmd(c, r);
    check(r.reason == RSN_TRIE_FULL && r.slot == 0, "trie full reported");
    check(
        event_count[EV_COMMANDS_REJECTED] == rejected_before + 1
          && event_count[EV_COMMANDS_FAILED] == failed_before,
        "trie full counts as rejected");
    expect_data_taken_back(exp, c);
    check_log(exp, "trie full");
    check(!dv_valid[c.slot] && !sh_entry[c.slot].valid && !hm_mapped[c.handle], "rule taken back");
  endtask

  // A trie that answers after the device ops: the install waits for the node, then commits,
  // takes the node back after a failed write, or takes the rule back when the trie is full
  task automatic test_slow_trie();
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int node;
    $display("[%0d] test: trie slower than the device ops", cycle);
    clear_models();
    trie_extra_delay = 200;
    c = route_rule(30, 150, 7);
    node = next_node;
    run_cmd(c, r);
    check(r.reason == RSN_OK && r.slot == 16'(c.slot), "slow trie: insert OK");
    check(entry_matches(c.slot, c, node) && dv_valid[c.slot], "slow trie: rule committed");
    check(mask_cycle > trie_answer_cycle, "slow trie: WRITE_MASK_VALID after the trie answer");
    expect_install(exp, c);
    expect_insert_commit(exp, c, node);
    check_log(exp, "slow trie: insert");

    c = route_rule(31, 151, 4);
    node = next_node;
    fail_count[TCAM_WRITE_DATA] = 1;
    run_cmd(c, r);
    check(r.reason == RSN_DEVICE_ERROR && r.slot == 0, "slow trie: WRITE_DATA error");
    check(!sh_entry[c.slot].valid && !hm_mapped[c.handle] && !used[c.slot] && !dv_valid[c.slot],
          "slow trie: nothing committed");
    exp.delete();
    exp.push_back(mk(LG_TRIE, TRIE_INSERT, c.slot, '0));
    exp.push_back(mk(LG_ACTION, 0, c.slot, WW'(c.action)));
    exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, c.slot, data_word(c)));
    exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, c.slot, '0));
    exp.push_back(mk(LG_TRIE, TRIE_DELETE, 0, WW'(node)));
    check_log(exp, "slow trie: node taken back");

    c = route_rule(32, 152, 9);
    trie_full_next = 1'b1;
    run_cmd(c, r);
    check(r.reason == RSN_TRIE_FULL && r.slot == 0, "slow trie: trie full");
    check(!dv_valid[c.slot] && !sh_entry[c.slot].valid && !hm_mapped[c.handle],
          "slow trie: rule taken back");
    exp.delete();
    expect_data_taken_back(exp, c);
    check_log(exp, "slow trie: trie full");
    trie_extra_delay = 0;
  endtask

  // A trie that answers full or uncorrectable after the WRITE_DATA response: the rule never
  // becomes valid, the target is invalidated and quarantined, and nothing is committed
  task automatic test_slow_trie_failure(input logic uncorrectable, input int invalidate_failures);
    cmd_t c;
    cmd_t next;
    atc_cpl_t r;
    log_t exp[$];
    int rejected_before;
    int failed_before;
    int ok_before;
    int err_before;
    int rec_before;
    int node;
    $display("[%0d] test: slow trie answers %s after WRITE_DATA, %0d INVALIDATE failures", cycle,
             uncorrectable ? "uncorrectable" : "full", invalidate_failures);
    clear_models();
    rejected_before = event_count[EV_COMMANDS_REJECTED];
    failed_before = event_count[EV_COMMANDS_FAILED];
    ok_before = event_count[EV_COMMANDS_OK];
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    rec_before = rec_log.size() + drop_count;
    trie_extra_delay = 120;
    if (uncorrectable) trie_uncorrectable_next = 1'b1;
    else trie_full_next = 1'b1;
    fail_count[TCAM_INVALIDATE] = invalidate_failures;
    c = route_rule(uncorrectable ? 35 : 36, uncorrectable ? 160 : 161, 10);
    run_cmd(c, r);
    trie_extra_delay = 0;
    check(trie_answer_cycle > data_due_cycle, "slow trie failure: trie answered after WRITE_DATA");
    check(r.slot == 0, "slow trie failure: no slot reported");
    exp.push_back(mk(LG_TRIE, TRIE_INSERT, c.slot, '0));
    exp.push_back(mk(LG_ACTION, 0, c.slot, WW'(c.action)));
    exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, c.slot, data_word(c)));
    for (int i = 0; i < invalidate_failures + 1 && i < INVALIDATE_ATTEMPTS; i++) begin
      exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, c.slot, '0));
    end

    // A target that could not be invalidated stays counted used
    if (invalidate_failures >= INVALIDATE_ATTEMPTS) begin
      exp.push_back(mk(LG_FREE, FREE_HOLD, c.slot, hold_value(1'b0)));
    end
    check_log(exp, "slow trie failure: no WRITE_MASK_VALID, target invalidated");
    check(
        !sh_entry[c.slot].valid && !hm_mapped[c.handle]
          && (used[c.slot] == (invalidate_failures >= INVALIDATE_ATTEMPTS)),
        "slow trie failure: nothing committed, a stuck target counted used");
    check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + invalidate_failures,
          "slow trie failure: update device errors counted");
    check(event_count[EV_COMMANDS_OK] == ok_before, "slow trie failure: not counted OK");
    if (invalidate_failures >= INVALIDATE_ATTEMPTS) begin
      check(r.reason == RSN_DEVICE_ERROR, "slow trie failure: stuck target fails the insert");
      check(
          event_count[EV_COMMANDS_FAILED] == failed_before + 1
              && event_count[EV_COMMANDS_REJECTED] == rejected_before,
          "slow trie failure: stuck target counted failed");
      check(degraded_seen[c.region] && fail_closed_seen[c.region],
            "slow trie failure: region degraded and fail-closed");
      check(rec_log.size() > 0 && rec_log[rec_log.size()-1].code == FLT_INVALIDATE_FAILED,
            "slow trie failure: INVALIDATE_FAILED record delivered");
      degraded_seen = '0;
      fail_closed_seen = '0;
      return;
    end
    check(!dv_valid[c.slot], "slow trie failure: target invalid");
    check(rec_log.size() + drop_count == rec_before + invalidate_failures,
          "slow trie failure: one record per failed INVALIDATE");
    if (uncorrectable) begin
      check(r.reason == RSN_ECC_ERROR, "slow trie failure: ECC_ERROR reported");
      check(
          event_count[EV_COMMANDS_FAILED] == failed_before + 1
              && event_count[EV_COMMANDS_REJECTED] == rejected_before,
          "slow trie failure: ECC_ERROR counted failed");
    end else begin
      check(r.reason == RSN_TRIE_FULL, "slow trie failure: TRIE_FULL reported");
      check(
          event_count[EV_COMMANDS_REJECTED] == rejected_before + 1
              && event_count[EV_COMMANDS_FAILED] == failed_before,
          "slow trie failure: TRIE_FULL counted rejected");
    end

    // Reuse the target at once: its writes must wait out the quarantine
    next = route_rule(c.slot, c.handle + 20, 10);
    node = next_node;
    run_cmd(next, r);
    check(r.reason == RSN_OK && entry_matches(next.slot, next, node) && dv_valid[next.slot],
          "slow trie failure: target reused");
    check(action_cycle[c.slot] >= invalidate_due[c.slot] + QUARANTINE_CYCLES,
          "slow trie failure: target quarantined before reuse");
  endtask

  // Take back an insert whose INVALIDATE never comes back clean
  task automatic test_insert_stuck(input logic after_trie_full);
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int rec_before;
    int node;
    $display("[%0d] test: insert taken back, INVALIDATE stuck%s", cycle,
             after_trie_full ? " after trie full" : "");
    rec_before = rec_log.size() + drop_count;
    degraded_seen = '0;
    fail_closed_seen = '0;
    c = route_rule(after_trie_full ? 54 : 53, after_trie_full ? 131 : 130, 5);
    node = next_node;
    if (after_trie_full) begin
      trie_full_next = 1'b1;
    end else begin
      fail_count[TCAM_WRITE_DATA] = 1;
    end
    fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS;
    run_cmd(c, r);
    check(r.reason == RSN_DEVICE_ERROR && r.slot == 0, "stuck take-back fails the insert");
    exp.push_back(mk(LG_TRIE, TRIE_INSERT, c.slot, '0));
    exp.push_back(mk(LG_ACTION, 0, c.slot, WW'(c.action)));
    exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, c.slot, data_word(c)));
    for (int i = 0; i < INVALIDATE_ATTEMPTS; i++) begin
      exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, c.slot, '0));
    end
    if (!after_trie_full) exp.push_back(mk(LG_TRIE, TRIE_DELETE, 0, WW'(node)));
    exp.push_back(mk(LG_FREE, FREE_HOLD, c.slot, hold_value(1'b0)));
    check_log(exp, "insert taken back, INVALIDATE stuck");
    check(!sh_entry[c.slot].valid && !hm_mapped[c.handle], "nothing committed");
    check(used[c.slot], "stuck target counted used");
    check(degraded_seen == REGION_COUNT'(1 << c.region), "region degraded");
    check(fail_closed_seen == REGION_COUNT'(1 << c.region), "region fail-closed");
    check(
        rec_log.size() + drop_count == rec_before + INVALIDATE_ATTEMPTS + (after_trie_full ? 1 : 2),
        "records for each failure and the stuck slot");
    check(rec_log.size() > 0 && rec_log[rec_log.size()-1].code == FLT_INVALIDATE_FAILED,
          "INVALIDATE_FAILED record delivered");
  endtask

  // Fail a head WRITE_MASK_VALID that was taken, its read-back and every INVALIDATE of the
  // rollback. The slot stays marked after the completion, until the next insert's head write.
  task automatic test_insert_mask_stuck();
    cmd_t c;
    cmd_t n;
    atc_cpl_t r;
    int cover_before;
    $display("[%0d] test: insert with WRITE_MASK_VALID and read-back errors, INVALIDATE stuck",
             cycle);
    degraded_seen = '0;
    fail_closed_seen = '0;
    c = route_rule(55, 132, 5);
    fail_count[TCAM_WRITE_MASK_VALID] = 1;
    fail_taken[TCAM_WRITE_MASK_VALID] = 1'b1;
    fail_missing = 1'b1;
    fail_count[TCAM_READ] = 1;
    fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS;
    cover_before = mark_cover_checks;
    run_cmd(c, r);
    fail_taken[TCAM_WRITE_MASK_VALID] = 1'b0;
    fail_missing = 1'b0;
    check(r.reason == RSN_DEVICE_ERROR, "stuck rollback fails the insert");
    check(dv_valid[c.slot] && !sh_entry[c.slot].valid, "device keeps the rule the table lacks");
    check(degraded_seen[c.region] && fail_closed_seen[c.region], "region degraded and fail-closed");
    check(used[c.slot], "stuck target counted used");
    check(mark_cover_checks > cover_before, "head slot checked marked through the rollback");
    check(held.mark_valid && held.mark_slot == SW'(c.slot), "stuck slot still marked");
    repeat (20) @(posedge clk);
    check(held.mark_valid && held.mark_slot == SW'(c.slot), "mark kept while nothing else runs");

    // A clean insert elsewhere replaces the mark and leaves its own rule unmarked
    n = route_rule(56, 133, 5);
    run_cmd(n, r);
    check(r.reason == RSN_OK, "next insert placed");
    check(!held.mark_valid, "no mark after a clean insert");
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
        while (fail_count[TCAM_INVALIDATE] != 0 || dev_rsp_q.size() != 0) @(posedge clk);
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

  // Reset in the middle of a move, then a command in the first cycle after reset
  task automatic test_reset_move();
    cmd_t c;
    atc_cpl_t r;
    int seen;
    int writes;
    $display("[%0d] test: reset in the middle of a move", cycle);
    clear_models();
    for (int i = 0; i < 3; i++) begin
      c = route_rule(24 - 2 * i, 800 + i, 1 + i);
      place_rule(c, 900 + i);
      move_list[i] = SW'(24 - 2 * i);
    end
    c = route_rule(20, 803, 6);
    plan_moves = 3;
    plan_first_dst = 26;
    // The plan stays offered while its moves run, so reset before it is taken
    @(negedge clk);
    drive_plan(c);
    writes = 0;
    while (writes < 2) begin
      @(posedge clk);
      check(!plan.ready, "plan with moves not taken before its last move");
      if (dev.req_valid && dev.req_ready && dev.req_op == TCAM_WRITE_MASK_VALID) writes++;
    end
    repeat (3) @(posedge clk);
    plan_moves = 0;
    plan_first_dst = 0;
    seen = cpl_log.size();
    reset_dut(3);
    check(override.busy_valid == '0 && override.flush == '0 && override.repair == '0,
          "overrides clear after reset");
    clear_models();
    c.opcode = OPC_FENCE;
    run_cmd(c, r, 1'b1);
    check(cpl_log.size() == seen + 1, "only the command after reset completes");
    check(r.reason == RSN_OK, "fence after reset");
    c = route_rule(30, 804, 8);
    run_cmd(c, r);
    check(r.reason == RSN_OK && r.slot == 30, "insert after reset");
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
    int random_moves;
    int open_slots;
    $display("[%0d] test: %0d random commands", cycle, RANDOM_COMMANDS);
    random_moves = 0;
    clear_models();
    handle_next = 1000;
    for (int n = 0; n < RANDOM_COMMANDS; n++) begin
      choice = main_rand(100);

      // Count the slots a new rule may take. A stuck target stays used with no live rule.
      open_slots = 0;
      for (int s = 0; s < SC; s++) if (!used[s] && !live.exists(s)) open_slots++;
      if (choice < 15 && live.num() > 0 && open_slots > 8) begin
        // Insert behind up to four moves of live rules of one region type, maybe with a failed write
        int pool[$];
        int srcs[$];
        int dsts[$];
        int first;
        int m;
        int fault_kind;
        int fail_at;
        int done_moves;
        int node;
        logic acl_pick;
        acl_pick = main_rand(2);
        foreach (live[s]) if (live[s].acl == acl_pick) pool.push_back(s);
        if (pool.size() == 0) begin
          acl_pick = !acl_pick;
          foreach (live[s]) if (live[s].acl == acl_pick) pool.push_back(s);
        end
        m = 1 + main_rand((pool.size() < 4) ? pool.size() : 4);
        for (int i = 0; i < m; i++) begin
          int pick;
          pick = main_rand(pool.size());
          srcs.push_back(pool[pick]);
          pool.delete(pick);
        end
        first = main_rand(SC);
        // Stop the run when no slot is left, since the search would never end
        for (int tries = 0; used[first] || live.exists(first); tries++) begin
          if (tries == SC) $fatal(1, "random: no free slot is left for the moves");
          first = (first + 1) % SC;
        end
        for (int i = 0; i < m; i++) begin
          dsts.push_back((i == 0) ? first : srcs[i-1]);
          move_list[i] = SW'(srcs[i]);
        end
        c = acl_pick ? acl_rule(srcs[m-1], handle_next, main_rand(256)) :
            route_rule(srcs[m-1], handle_next, main_rand(KW + 1));
        c.region = live[srcs[0]].region;
        handle_next++;
        fault_kind = main_rand(8);
        fail_at = main_rand(m);
        if (fault_kind == 0) begin
          fail_skip[TCAM_WRITE_DATA]  = fail_at;
          fail_count[TCAM_WRITE_DATA] = 1;
        end
        if (fault_kind == 1) begin
          fail_skip[TCAM_WRITE_MASK_VALID]  = fail_at;
          fail_count[TCAM_WRITE_MASK_VALID] = 1;
          fail_taken[TCAM_WRITE_MASK_VALID] = (main_rand(2) == 1);
        end
        done_moves = (fault_kind <= 1) ? fail_at : m;
        node = c.acl ? 0 : next_node;
        plan_moves = m;
        plan_first_dst = first;
        run_cmd(c, r, 1'b0, done_moves);
        plan_moves = 0;
        plan_first_dst = 0;
        fail_taken[TCAM_WRITE_MASK_VALID] = 1'b0;
        fail_skip[TCAM_WRITE_DATA] = 0;
        fail_skip[TCAM_WRITE_MASK_VALID] = 0;
        for (int i = 0; i < done_moves; i++) begin
          cmd_t moved;
          int   moved_node;
          moved = live[srcs[i]];
          moved_node = live_node[srcs[i]];
          live.delete(srcs[i]);
          live_node.delete(srcs[i]);
          moved.slot = SW'(dsts[i]);
          live[dsts[i]] = moved;
          live_node[dsts[i]] = moved_node;
          check(entry_matches(dsts[i], moved, moved_node
                ) && dv_valid[dsts[i]] && dv_mask[dsts[i]] == mask_word(moved
                ) && act_bank[dsts[i]] == moved.action && hm_slot[moved.handle] == SW'(dsts[i]),
                "random move landed");
        end
        if (done_moves == m) begin
          check(r.reason == RSN_OK && r.slot == 16'(c.slot), "random insert with moves OK");
          check(entry_matches(c.slot, c, node) && dv_valid[c.slot], "random insert after moves");
          live[c.slot] = c;
          live_node[c.slot] = node;
          outcomes[0]++;
        end else begin
          check(r.reason == RSN_DEVICE_ERROR, "random move fails on its injected error");
          check(
              dv_valid[srcs[fail_at]] && sh_entry[srcs[fail_at]].valid
                  && !dv_valid[dsts[fail_at]] && !sh_entry[dsts[fail_at]].valid,
              "failed move left the source and took the copy back");
          outcomes[1]++;
        end
        random_moves += done_moves;
      end else if ((choice < 40 || live.num() == 0) && open_slots > 8) begin
        // Insert into a free slot, maybe with an injected error
        int slot;
        int fault_kind;
        int node;
        slot = main_rand(SC);
        for (int tries = 0; used[slot] || live.exists(slot); tries++) begin
          if (tries == SC) $fatal(1, "random: no free slot is left for the insert");
          slot = (slot + 1) % SC;
        end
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
    $display("[%0d]   outcomes: %0d ok, %0d device error, %0d stuck, %0d rejected, %0d moves",
             cycle, outcomes[0], outcomes[1], outcomes[2], outcomes[3], random_moves);
    check(random_moves > 0, "random mix moved rules");
    check(outcomes[1] > 0 && outcomes[2] > 0 && outcomes[3] > 0,
          "random mix reached every outcome");
  endtask

  // ------------------------------------------------------------------
  // Moves
  // ------------------------------------------------------------------
  typedef enum int {
    MV_CLEAN,
    MV_DATA_ERROR,
    MV_MASK_ERROR,
    MV_TARGET_STUCK,
    MV_SOURCE_STUCK,
    MV_SOURCE_RETRY
  } move_fault_e;

  // Device ops of one finished move of rule c from src to dst
  task automatic expect_move_ops(inout log_t q[$], input cmd_t c, input int src, input int dst);
    q.push_back(mk(LG_ACTION, 0, dst, WW'(c.action)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_DATA, dst, data_word(c)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, dst, mask_word(c)));
    q.push_back(mk(LG_DEV, TCAM_INVALIDATE, src, '0));
  endtask

  // Commit of one finished move, the source released first
  task automatic expect_move_commit(inout log_t q[$], input cmd_t c, input int src, input int dst,
                                    input int node);
    q.push_back(mk(LG_FREE, FREE_RELEASE, src, WW'({c.region, 8'h00})));
    q.push_back(mk(LG_ENTRY_WRITE, 1, dst, WW'(c.action)));
    q.push_back(mk(LG_ENTRY_WRITE, 0, src, '0));
    q.push_back(mk(LG_HANDLE_WRITE, 1, dst, WW'(c.handle)));
    if (!c.acl) q.push_back(mk(LG_TRIE, TRIE_SET_SLOT, dst, WW'(node)));
    q.push_back(mk(LG_FREE, FREE_ALLOC, dst, WW'({c.region, 8'h00})));
    if (c.acl) begin
      q.push_back(mk(LG_FREE, FREE_BAND_REMOVE, src, WW'({c.region, c.rule_priority})));
      q.push_back(mk(LG_FREE, FREE_BAND_ADD, dst, WW'({c.region, c.rule_priority})));
    end
  endtask

  // Shift a chain of m rules one position toward first_dst, then insert the new rule where the
  // last one left; fault names what goes wrong on move fail_at
  task automatic test_moves(input logic acl, input int m, input int first_dst, input int step,
                            input move_fault_e fault, input int fail_at, input logic missing,
                            input int hold_first);
    cmd_t rules[$];
    int nodes[$];
    int src[$];
    int dst[$];
    cmd_t n;
    cmd_t at;
    atc_cpl_t r;
    log_t exp[$];
    log_t exp_device[$];
    log_t exp_state[$];
    int done_moves;
    int moves_before;
    int err_before;
    int rec_before;
    int handle_base;
    int set_before;
    longint unsigned freed;
    string name;
    name = $sformatf(
        "%s, %0d moves from slot %0d, fault %0d at move %0d%s",
        acl ? "ACL" : "route",
        m,
        first_dst,
        fault,
        fail_at,
        missing ? " (missing response)" : ""
    );
    $display("[%0d] test: moves, %s", cycle, name);
    clear_models();
    degraded_seen = '0;
    fail_closed_seen = '0;
    moves_before = event_count[EV_MOVES];
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    rec_before = rec_log.size() + drop_count;
    set_before = trie_set_prefix.size();
    handle_base = 200 + 16 * m + fail_at;

    // Build the chain: move i takes src[i] into dst[i], and dst[i] = src[i-1]
    for (int i = 0; i < m; i++) begin
      int slot;
      slot = first_dst - step * (i + 1);
      src.push_back(slot);
      dst.push_back((i == 0) ? first_dst : src[i-1]);
      if (acl) begin
        rules.push_back(acl_rule(slot, handle_base + i, (step > 0) ? 20 - i : 20 + i));
      end else begin
        rules.push_back(route_rule(slot, handle_base + i, (step > 0) ? 1 + i : KW - 1 - i));
      end
      nodes.push_back(300 + i);
      place_rule(rules[i], nodes[i]);
      move_list[i] = SW'(slot);
    end
    n = acl ? acl_rule(src[m-1], handle_base + m, (step > 0) ? 20 - m : 20 + m) :
        route_rule(src[m-1], handle_base + m, (step > 0) ? m + 1 : KW - 1 - m);
    plan_moves = m;
    plan_first_dst = first_dst;
    if (hold_first > 0) begin
      force_busy_slot = first_dst;
      force_busy_left = hold_first;
      freed = cycle + hold_first;
    end

    // Inject the fault into the ops of move fail_at
    fail_missing = missing;
    unique case (fault)
      MV_DATA_ERROR: begin
        fail_skip[TCAM_WRITE_DATA]  = fail_at;
        fail_count[TCAM_WRITE_DATA] = 1;
      end
      MV_MASK_ERROR: begin
        fail_skip[TCAM_WRITE_MASK_VALID]  = fail_at;
        fail_count[TCAM_WRITE_MASK_VALID] = 1;
        fail_taken[TCAM_WRITE_MASK_VALID] = 1'b1;
      end
      MV_TARGET_STUCK: begin
        fail_skip[TCAM_WRITE_DATA]  = fail_at;
        fail_count[TCAM_WRITE_DATA] = 1;
        fail_skip[TCAM_INVALIDATE]  = fail_at;
        fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS;
      end
      MV_SOURCE_STUCK: begin
        fail_skip[TCAM_INVALIDATE]  = fail_at;
        fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS;
      end
      MV_SOURCE_RETRY: begin
        fail_skip[TCAM_INVALIDATE]  = fail_at;
        fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS - 1;
      end
      default: begin
      end
    endcase
    done_moves = (fault == MV_CLEAN || fault == MV_SOURCE_RETRY) ? m : fail_at;
    run_cmd(n, r, 1'b0, done_moves);
    fail_missing = 1'b0;
    plan_moves = 0;
    plan_first_dst = 0;

    // Expected device ops, a retried source INVALIDATE repeated in place
    for (int i = 0; i < done_moves; i++) begin
      int first_of_move;
      first_of_move = exp_device.size();
      expect_move_ops(exp_device, rules[i], src[i], dst[i]);
      if (fault == MV_SOURCE_RETRY && i == fail_at) begin
        for (int k = 0; k < INVALIDATE_ATTEMPTS - 1; k++) begin
          exp_device.insert(first_of_move + 3, mk(LG_DEV, TCAM_INVALIDATE, src[i], '0));
        end
      end
    end

    // Expected state requests: a source is read two moves ahead of its commit, after the
    // commit of the move two back
    exp_state.push_back(mk(LG_ENTRY_READ, 0, src[0], '0));
    if (m > 1) exp_state.push_back(mk(LG_ENTRY_READ, 0, src[1], '0));
    for (int i = 0; i < done_moves; i++) begin
      expect_move_commit(exp_state, rules[i], src[i], dst[i], nodes[i]);
      if (i + 2 < m && (done_moves == m || i + 2 <= fail_at + 1)) begin
        exp_state.push_back(mk(LG_ENTRY_READ, 0, src[i+2], '0));
      end
    end

    if (done_moves == m) begin
      expect_install(exp, n);
      expect_insert_commit(exp, n, next_node - 1);
      foreach (exp[i]) begin
        if (exp[i].kind == LG_ACTION || exp[i].kind == LG_DEV) exp_device.push_back(exp[i]);
        else exp_state.push_back(exp[i]);
      end
    end else begin
      cmd_t c;
      logic read_ahead;
      c = rules[fail_at];

      // The read of the move after the failed one may or may not have gone out
      read_ahead = 1'b0;
      foreach (log_q[i]) begin
        if (fail_at + 1 < m && log_q[i] == mk(LG_ENTRY_READ, 0, src[fail_at+1], '0)) begin
          read_ahead = 1'b1;
        end
      end
      if (!read_ahead && fail_at + 1 < m) begin
        foreach (exp_state[i]) begin
          if (exp_state[i] == mk(LG_ENTRY_READ, 0, src[fail_at+1], '0)) begin
            exp_state.delete(i);
            break;
          end
        end
      end
      exp_device.push_back(mk(LG_ACTION, 0, dst[fail_at], WW'(c.action)));
      exp_device.push_back(mk(LG_DEV, TCAM_WRITE_DATA, dst[fail_at], data_word(c)));
      if (fault == MV_MASK_ERROR || fault == MV_SOURCE_STUCK) begin
        exp_device.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, dst[fail_at], mask_word(c)));
      end
      if (fault == MV_SOURCE_STUCK) begin
        for (int i = 0; i < INVALIDATE_ATTEMPTS; i++) begin
          exp_device.push_back(mk(LG_DEV, TCAM_INVALIDATE, src[fail_at], '0));
        end
        exp_state.push_back(mk(LG_ENTRY_WRITE, 1, dst[fail_at], WW'(c.action)));
        exp_state.push_back(mk(LG_FREE, FREE_ALLOC, dst[fail_at], WW'({c.region, 8'h00})));
      end else begin
        for (int i = 0; i < ((fault == MV_TARGET_STUCK) ? INVALIDATE_ATTEMPTS : 1); i++) begin
          exp_device.push_back(mk(LG_DEV, TCAM_INVALIDATE, dst[fail_at], '0));
        end

        // A target that could not be invalidated stays counted used
        if (fault == MV_TARGET_STUCK) begin
          exp_state.push_back(mk(LG_FREE, FREE_HOLD, dst[fail_at], hold_value(1'b0)));
        end
      end
    end

    // The new route rule's trie insert goes first, and a failed command takes its node back
    if (!acl) begin
      foreach (exp_state[i]) begin
        if (exp_state[i].kind == LG_TRIE && exp_state[i].op == TRIE_INSERT) begin
          exp_state.delete(i);
          break;
        end
      end
      exp_state.push_front(mk(LG_TRIE, TRIE_INSERT, n.slot, '0));
      if (done_moves != m) exp_state.push_back(mk(LG_TRIE, TRIE_DELETE, 0, WW'(next_node - 1)));
    end
    check_log_sides(exp_device, exp_state, {"moves, ", name});

    // Completion and counters
    check(r.reason == ((done_moves == m) ? RSN_OK : RSN_DEVICE_ERROR), "move command reason");
    check(r.slot == ((done_moves == m) ? 16'(n.slot) : 16'(0)), "move command slot");
    check(event_count[EV_MOVES] == moves_before + done_moves, "MOVES counts each move done");
    if (hold_first > 0) begin
      check(action_cycle[first_dst] >= freed, "first move waits for the target's quarantine");
    end

    // Rules moved so far sit at their new slots, with their own node and handle
    for (int i = 0; i < done_moves; i++) begin
      at = rules[i];
      at.slot = SW'(dst[i]);
      check(entry_matches(dst[i], rules[i], nodes[i]), $sformatf("shadow holds move %0d", i));
      check(hm_mapped[at.handle] && hm_slot[at.handle] == SW'(dst[i]), $sformatf(
            "handle of move %0d", i));
      check(dv_valid[dst[i]] && dv_data[dst[i]] == data_word(at) && dv_mask[dst[i]] == mask_word(at
            ), $sformatf("device holds move %0d", i));
      check(act_bank[dst[i]] == at.action && used[dst[i]], $sformatf("action and map of move %0d", i
            ));
      if (!acl && (set_before + i < trie_set_prefix.size())) begin
        check(trie_set_prefix[set_before+i] == prefix_of(at
              ) && trie_set_len[set_before+i] == prefix_len_of(at), $sformatf(
              "trie prefix of move %0d", i));
      end
    end
    if (!acl) begin
      check(trie_set_prefix.size() == set_before + done_moves, "one trie slot update per move");
    end

    if (done_moves == m) begin
      check(
          event_count[EV_UPDATE_DEVICE_ERROR] == err_before
              + ((fault == MV_SOURCE_RETRY) ? INVALIDATE_ATTEMPTS - 1 : 0),
          "retried INVALIDATEs counted");
      check(entry_matches(n.slot, n, acl ? 0 : next_node - 1
            ) && dv_valid[n.slot] && dv_mask[n.slot] == mask_word(n
            ) && act_bank[n.slot] == n.action, "new rule at the slot the last move left");
      check(degraded_seen == '0, "clean moves degrade nothing");
    end else begin
      int s;
      int t;
      s = src[fail_at];
      t = dst[fail_at];
      check(entry_matches(s, rules[fail_at], nodes[fail_at]
            ) && dv_valid[s] && dv_mask[s] == mask_word(rules[fail_at]) && used[s],
            "source keeps its rule");
      check(hm_slot[rules[fail_at].handle] == SW'(s), "handle still names the source");
      check(!sh_entry[n.slot].valid || sh_entry[n.slot].handle != n.handle, "new rule not written");
      check(!hm_mapped[n.handle], "new handle not mapped");
      check(event_count[EV_UPDATE_DEVICE_ERROR] > err_before, "update errors counted");
      if (fault == MV_SOURCE_STUCK) begin
        check(entry_matches(t, rules[fail_at], nodes[fail_at]) && dv_valid[t] && used[t],
              "both copies valid and accounted used");
      end else if (fault == MV_TARGET_STUCK) begin
        check(!sh_entry[t].valid && used[t], "stuck target accounted used, its entry clear");
      end else begin
        check(!dv_valid[t] && !sh_entry[t].valid && !used[t], "target taken back");
      end
      if (fault == MV_SOURCE_STUCK || fault == MV_TARGET_STUCK) begin
        check(degraded_seen == REGION_COUNT'(1 << n.region), "stuck move degrades the region");
        check(fail_closed_seen == REGION_COUNT'(1 << n.region),
              "stuck move fails the region closed");
        check(
            rec_log.size() > 0 && rec_log[rec_log.size()-1].code == FLT_INVALIDATE_FAILED
                && rec_log[rec_log.size()-1].slot == 12'((fault == MV_SOURCE_STUCK) ? s : t),
            "INVALIDATE_FAILED names the stuck slot");
        check(
            rec_log.size() + drop_count == rec_before + INVALIDATE_ATTEMPTS + 1
                + ((fault == MV_TARGET_STUCK) ? 1 : 0),
            "records of a stuck move");
      end else begin
        check(degraded_seen == '0, "rolled-back move degrades nothing");
        check(rec_log.size() + drop_count == rec_before + 1, "one record for the failed write");
        if (rec_log.size() > 0) begin
          atc_fault_t f;
          f = rec_log[rec_log.size()-1];
          check(
              f.code == FLT_UPDATE_DEVICE_ERROR && f.slot == 12'(t) && f.detail[8] == missing
                  && f.detail[2:0] == ((fault == MV_DATA_ERROR) ? TCAM_WRITE_DATA :
                                       TCAM_WRITE_MASK_VALID),
              "record names the move's target and op");
        end
      end
    end
    fail_taken[TCAM_WRITE_MASK_VALID] = 1'b0;
    for (int i = 0; i < 8; i++) begin
      fail_count[i] = 0;
      fail_skip[i]  = 0;
    end
  endtask

  // After a rolled-back move, the table is consistent: the same insert runs again clean
  task automatic test_move_retry();
    atc_cpl_t r;
    $display("[%0d] test: move retried after a rollback", cycle);
    test_moves(1'b0, 3, 20, 2, MV_MASK_ERROR, 1, 1'b0, 0);
    // Moves done before the fault stay, so the plan starts where the chain now is
    plan_moves = 2;
    plan_first_dst = 18;
    move_list[0] = SW'(16);
    move_list[1] = SW'(14);
    begin
      cmd_t n;
      n = route_rule(14, 200 + 16 * 3 + 1 + 3, 4);
      run_cmd(n, r, 1'b0, 2);
      check(r.reason == RSN_OK && r.slot == 14, "insert after the rollback");
      check(entry_matches(18, route_rule(16, 200 + 16 * 3 + 1 + 1, 2), 301) && dv_valid[18],
            "second rule moved on");
      check(entry_matches(20, route_rule(18, 200 + 16 * 3 + 1 + 0, 1), 300), "first move kept");
    end
    plan_moves = 0;
    plan_first_dst = 0;
  endtask

  // ------------------------------------------------------------------
  // Region flush
  // ------------------------------------------------------------------
  task automatic test_flush(input int region_id, input int stuck_invalidates);
    cmd_t c;
    cmd_t outside;
    atc_cpl_t r;
    atc_region_cfg_t rc;
    int base;
    int size;
    int dev_seen;
    int free_seen;
    int err_before;
    int rec_before;
    int recover_before;
    int failed_before;
    int first_seen;
    int held;
    int rec_start;
    int top;
    int tries[SC];
    logic released[SC];
    logic stuck;
    longint unsigned start_cycle;
    logic top_used;
    logic ok;
    $display("[%0d] test: flush of region %0d, %0d failed INVALIDATEs", cycle, region_id,
             stuck_invalidates);
    clear_models();
    degraded_seen = '0;
    fail_closed_seen = '0;
    rc = cfg[region_id];
    base = int'(rc.base);
    size = int'(rc.size);
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    rec_before = rec_log.size() + drop_count;
    rec_start = rec_log.size();
    recover_before = recover_count[region_id];
    failed_before = event_count[EV_COMMANDS_FAILED];

    // Rules inside the region, one outside it, and a stale valid slot the shadow calls free
    for (int i = 0; i < size; i += (rc.wide ? 4 : 3)) begin
      if (rc.wide) begin
        c = wide_rule(base + i, 600 + i, i);
        place_wide(c);
      end else begin
        c = rc.acl ? acl_rule(base + i, 600 + i, i) : route_rule(base + i, 600 + i, 2 + i % 8);
        c.region = REGION_W'(region_id);
        place_rule(c, 400 + i);
      end
    end
    dv_valid[base+size-2] = 1'b1;
    outside = route_rule(2, 690, 5);
    place_rule(outside, 450);
    top_used = used[base+size-1];

    c = '0;
    c.opcode = OPC_FLUSH_REGION;
    c.region = REGION_W'(region_id);
    c.acl = rc.acl;
    // A stuck slot fails every attempt, other failures hit whichever INVALIDATEs go first
    stuck = (stuck_invalidates >= INVALIDATE_ATTEMPTS);
    top = base + size - 1;
    fail_count[TCAM_INVALIDATE] = stuck_invalidates;
    fail_slot = stuck ? top : -1;
    watch_flush = region_id;
    dev_pending_max = 0;
    start_cycle = cycle;
    run_cmd(c, r);
    watch_flush = -1;
    fail_count[TCAM_INVALIDATE] = 0;
    fail_slot = -1;

    // First attempts from the top down, each clean slot quarantined once after its last INVALIDATE
    dev_seen = 0;
    free_seen = 0;
    first_seen = 0;
    held = 0;
    ok = 1'b1;
    for (int i = 0; i < SC; i++) begin
      tries[i] = 0;
      released[i] = 1'b0;
    end
    foreach (log_q[i]) begin
      if (log_q[i].kind == LG_DEV) begin
        automatic int slot = int'(log_q[i].slot);
        ok &= (log_q[i].op == TCAM_INVALIDATE) && (slot >= base) && (slot <= top);
        if (!ok) $display("  INVALIDATE %0d at slot %0d out of order", dev_seen, slot);
        if (tries[slot] == 0) begin
          ok &= (slot == top - first_seen);
          first_seen++;
        end
        ok &= !released[slot];
        tries[slot]++;
        dev_seen++;
      end else if (log_q[i].kind == LG_FREE && log_q[i].op == FREE_FLUSH_SLOT) begin
        automatic int slot = int'(log_q[i].slot);
        ok &= (tries[slot] > 0) && !released[slot] && !dv_valid[slot];
        ok &= !(stuck && slot == top);
        if (!ok) $display("  release %0d at slot %0d out of order", free_seen, slot);
        released[slot] = 1'b1;
        free_seen++;
      end else if (log_q[i].kind == LG_FREE && log_q[i].op == FREE_HOLD) begin
        automatic int slot = int'(log_q[i].slot);
        ok &= stuck && (slot == top) && (tries[slot] == INVALIDATE_ATTEMPTS) && !released[slot];
        ok &= (log_q[i].value == hold_value(1'b0));
        if (!ok) $display("  HOLD at slot %0d unexpected", slot);
        held++;
      end
    end
    check(ok, "flush invalidates from the top down and quarantines each clean slot");
    check(held == (stuck ? 1 : 0), $sformatf(
          "slot that stayed valid held alone after its last attempt (%0d HOLDs)", held));
    check(dev_seen == size + (stuck ? INVALIDATE_ATTEMPTS - 1 : stuck_invalidates), $sformatf(
          "flush INVALIDATE count %0d", dev_seen));
    check(!stuck || tries[top] == INVALIDATE_ATTEMPTS, "stuck slot tried exactly four times");
    check(free_seen == size - (stuck ? 1 : 0), "one quarantine per clean slot");
    check(dev_pending_max <= 2, "at most two INVALIDATEs out at once");
    flush_overlaps += (dev_pending_max == 2) ? 1 : 0;
    $display("[%0d] flush of %0d slots took %0d cycles, %0d INVALIDATEs out at most", cycle, size,
             cycle - start_cycle, dev_pending_max);
    check(
        log_q.size() >= 2 && log_q[log_q.size()-1].kind == LG_SHADOW_FLUSH
            && int'(log_q[log_q.size()-1].slot) == region_id,
        "shadow flush goes last");
    if (rc.acl) begin
      check(
          log_q.size() >= 2 && log_q[log_q.size()-2].kind == LG_FREE
              && log_q[log_q.size()-2].op == FREE_FLUSH_BANDS
              && log_q[log_q.size()-2].value == WW'({REGION_W'(region_id), 8'h00}),
          "band rows flushed");
    end else begin
      check(
          log_q.size() >= 2 && log_q[log_q.size()-2].kind == LG_TRIE
              && log_q[log_q.size()-2].op == TRIE_FLUSH && trie_flush_region == region_id,
          "trie flushed");
    end

    // Tables and device after the flush
    ok = 1'b1;
    for (int i = base; i < base + size; i++) begin
      if (!(stuck && i == top)) begin
        ok &= !dv_valid[i] && !used[i];
      end
      ok &= !sh_entry[i].valid;
    end
    check(ok, "region slots invalid, free and clear");
    check(entry_matches(2, outside, 450) && dv_valid[2] && hm_mapped[outside.handle],
          "rule outside the region untouched");
    check(r.slot == 0 && r.moves == 0, "flush reports no slot");
    repeat (8) @(posedge clk);
    check(override.flush == '0, "flush override dropped");
    if (stuck_invalidates >= INVALIDATE_ATTEMPTS) begin
      check(r.reason == RSN_DEVICE_ERROR, "failed flush completes DEVICE_ERROR");
      check(
          degraded_seen == REGION_COUNT'(1 << region_id)
              && fail_closed_seen == REGION_COUNT'(1 << region_id),
          "failed flush leaves the region degraded and fail-closed");
      check(recover_count[region_id] == recover_before, "no recovery");
      check(fail_closed_q[region_id], "region fail-closed before the override dropped");
      check(
          rec_log.size() > 0 && rec_log[rec_log.size()-1].code == FLT_INVALIDATE_FAILED
              && rec_log[rec_log.size()-1].slot == 12'(base + size - 1),
          "INVALIDATE_FAILED names the stuck slot");
      check(event_count[EV_COMMANDS_FAILED] == failed_before + 1, "failed flush counted");
      check(used[top] && !stray[top] && used_in(region_id) == 1, $sformatf(
            "slot that stayed valid counted used in the region (it was used %0d)", top_used));
    end else begin
      check(r.reason == RSN_OK, "flush OK");
      check(recover_count[region_id] == recover_before + 1, "flush recovers the region");
      check(degraded_q[region_id] == 1'b0 && fail_closed_q[region_id] == 1'b0,
            "region no longer degraded");
      check(degraded_seen == '0, "clean flush degrades nothing");
    end
    check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + stuck_invalidates,
          "update errors of the flush counted");
    check(records_name(rec_start, region_id), "flush records name the region");
    check(
        rec_log.size() + drop_count == rec_before + stuck_invalidates
            + ((stuck_invalidates >= INVALIDATE_ATTEMPTS) ? 1 : 0),
        "records of the flush");
  endtask

  // Flush with the bus granted once a period and answers a period late, as at full search load
  task automatic test_flush_rate();
    cmd_t c;
    atc_cpl_t r;
    int size;
    int invalidates;
    longint unsigned start_cycle;
    longint unsigned span;
    $display("[%0d] test: flush rate with one bus grant per %0d cycles", cycle, SLOT_PERIOD);
    clear_models();
    size = int'(cfg[2].size);
    ready_period = SLOT_PERIOD;
    dev_extra_delay = SLOT_PERIOD - 2;
    c = '0;
    c.opcode = OPC_FLUSH_REGION;
    c.region = 3'd2;
    watch_flush = 2;
    start_cycle = cycle;
    run_cmd(c, r);
    span = cycle - start_cycle;
    watch_flush = -1;
    ready_period = 0;
    dev_extra_delay = 0;
    invalidates = 0;
    foreach (log_q[i]) begin
      if (log_q[i].kind == LG_DEV && log_q[i].op == TCAM_INVALIDATE) invalidates++;
    end
    $display("[%0d] flush of %0d slots took %0d cycles", cycle, size, span);
    check(r.reason == RSN_OK && invalidates == size, "flush at full load completes");
    check(span <= longint'((size + 4) * SLOT_PERIOD), $sformatf(
          "flush takes about one bus grant per slot: %0d cycles for %0d slots", span, size));
  endtask

  // ------------------------------------------------------------------
  // Scrub repairs
  // ------------------------------------------------------------------
  typedef enum int {
    RP_AGREED_LIVE,
    RP_AGREED_FREE,
    RP_SKIPPED,
    RP_INVALIDATED,
    RP_REWRITTEN,
    RP_REWRITTEN_PARITY,
    RP_FAILED_FREE,
    RP_FAILED_LIVE,
    RP_INVALIDATED_PARITY,
    RP_REWRITTEN_MISSING,
    RP_REWRITTEN_RETRY
  } repair_case_e;

  // Rewrite attempts of a repair case that fail on their WRITE_DATA
  function automatic int rewrite_failures(input repair_case_e kind);
    if (kind == RP_FAILED_LIVE) return INVALIDATE_ATTEMPTS;
    if (kind == RP_REWRITTEN_RETRY) return INVALIDATE_ATTEMPTS - 1;
    return 0;
  endfunction

  task automatic test_repair(input repair_case_e kind, input logic during_command);
    cmd_t c;
    cmd_t f;
    atc_cpl_t r;
    log_t exp[$];
    atc_repair_e expected;
    int slot;
    int seen;
    int rec_before;
    int rec_start;
    int err_before;
    longint unsigned cpl_at;
    $display("[%0d] test: repair case %0d%s", cycle, kind, during_command ? " during a fence" : "");
    clear_models();
    degraded_seen = '0;
    fail_closed_seen = '0;
    rec_before = rec_log.size() + drop_count;
    rec_start = rec_log.size();
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    slot = 52 + kind;
    c = acl_rule(slot, 700 + kind, 9);
    if (kind == RP_AGREED_LIVE || kind == RP_SKIPPED || kind == RP_REWRITTEN
        || kind == RP_REWRITTEN_PARITY || kind == RP_FAILED_LIVE || kind == RP_REWRITTEN_MISSING
        || kind == RP_REWRITTEN_RETRY) begin
      place_rule(c, 0);
    end
    unique case (kind)
      RP_AGREED_LIVE, RP_AGREED_FREE: expected = REPAIR_AGREED;
      RP_SKIPPED: begin
        expected = REPAIR_SKIPPED;
        dv_mask[slot] = dv_mask[slot] ^ WW'(1);
        @(negedge clk);
        degraded_q[5] = 1'b1;
      end
      RP_INVALIDATED: begin
        expected = REPAIR_INVALIDATED;
        dv_valid[slot] = 1'b1;
      end
      RP_REWRITTEN: begin
        expected = REPAIR_REWRITTEN;
        dv_mask[slot] = dv_mask[slot] ^ WW'(4);
      end
      // Both READs of a live rule come back with the parity flag, the words agree
      RP_REWRITTEN_PARITY: begin
        expected = REPAIR_REWRITTEN;
        fail_count[TCAM_READ] = 2;
        fail_taken[TCAM_READ] = 1'b1;
      end
      // A free slot that reads invalid, but with the parity flag on its mask READ
      RP_INVALIDATED_PARITY: begin
        expected = REPAIR_INVALIDATED;
        fail_skip[TCAM_READ] = 1;
        fail_count[TCAM_READ] = 1;
        fail_taken[TCAM_READ] = 1'b1;
      end
      // The data READ of a live rule gets no response
      RP_REWRITTEN_MISSING: begin
        expected = REPAIR_REWRITTEN;
        fail_count[TCAM_READ] = 1;
        fail_taken[TCAM_READ] = 1'b1;
        fail_missing = 1'b1;
      end
      RP_FAILED_FREE: begin
        expected = REPAIR_FAILED;
        dv_valid[slot] = 1'b1;
        fail_skip[TCAM_READ] = 0;
        fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS;
      end
      // Every rewrite attempt fails on its WRITE_DATA and is rolled back
      RP_FAILED_LIVE: begin
        expected = REPAIR_FAILED;
        dv_data[slot] = dv_data[slot] ^ WW'(2);
        fail_count[TCAM_WRITE_DATA] = INVALIDATE_ATTEMPTS;
      end
      // All but the last rewrite attempt fail
      default: begin
        expected = REPAIR_REWRITTEN;
        dv_data[slot] = dv_data[slot] ^ WW'(2);
        fail_count[TCAM_WRITE_DATA] = INVALIDATE_ATTEMPTS - 1;
      end
    endcase
    seen = repair_results.size();
    log_q.delete();
    watch_repair = 5;

    // Raise the request inside a command when asked, so it must wait for the completion
    if (during_command) begin
      f = '0;
      f.opcode = OPC_FENCE;
      fork
        run_cmd(f, r);
        begin
          @(posedge clk);
          @(negedge clk);
          repair_slot  = SW'(slot);
          repair_valid = 1'b1;
        end
      join
      cpl_at = cpl_cycle[cpl_cycle.size()-1];
    end else begin
      @(negedge clk);
      repair_slot  = SW'(slot);
      repair_valid = 1'b1;
    end
    while (repair_results.size() == seen) @(posedge clk);
    watch_repair = -1;
    repeat (4) @(posedge clk);
    fail_count[TCAM_READ] = 0;
    fail_skip[TCAM_READ] = 0;
    fail_taken[TCAM_READ] = 1'b0;
    fail_missing = 1'b0;
    fail_count[TCAM_INVALIDATE] = 0;
    fail_count[TCAM_WRITE_DATA] = 0;

    check(repair_results[seen] == expected, $sformatf(
          "repair result %0d, expected %0d", repair_results[seen], expected));
    if (during_command) check(cycle > cpl_at, "repair waits for the command to complete");

    // Expected requests
    exp.push_back(mk(LG_DEV, TCAM_READ, slot, '0));
    exp.push_back(mk(LG_DEV, TCAM_READ, slot, '0));
    exp.push_back(mk(LG_ENTRY_READ, 0, slot, '0));
    if (kind == RP_INVALIDATED || kind == RP_INVALIDATED_PARITY) begin
      exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, slot, '0));
      exp.push_back(mk(LG_FREE, FREE_FLUSH_SLOT, slot, WW'({3'd5, 8'h00})));
    end else if (kind == RP_FAILED_FREE) begin
      for (int i = 0; i < INVALIDATE_ATTEMPTS; i++) begin
        exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, slot, '0));
      end
      exp.push_back(mk(LG_FREE, FREE_HOLD, slot, hold_value(1'b0)));
    end else if (kind == RP_REWRITTEN || kind == RP_REWRITTEN_PARITY || kind == RP_FAILED_LIVE
        || kind == RP_REWRITTEN_MISSING || kind == RP_REWRITTEN_RETRY) begin
      for (int i = 0; i < rewrite_failures(kind); i++) begin
        exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, slot, '0));
        exp.push_back(mk(LG_ACTION, 0, slot, WW'(c.action)));
        exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, slot, data_word(c)));
        exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, slot, '0));
      end
      if (kind != RP_FAILED_LIVE) begin
        exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, slot, '0));
        exp.push_back(mk(LG_ACTION, 0, slot, WW'(c.action)));
        exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, slot, data_word(c)));
        exp.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, slot, mask_word(c)));
      end
    end
    check_log(exp, $sformatf("repair case %0d", kind));

    // Device, overrides and region state after the repair
    check(override.repair == '0, "repair override dropped");
    if (kind == RP_REWRITTEN || kind == RP_REWRITTEN_PARITY || kind == RP_AGREED_LIVE
        || kind == RP_REWRITTEN_MISSING || kind == RP_REWRITTEN_RETRY) begin
      check(dv_valid[slot] && dv_data[slot] == data_word(c) && dv_mask[slot] == mask_word(c
            ) && act_bank[slot] == c.action, "slot holds the shadow's rule");
    end
    if (kind == RP_INVALIDATED || kind == RP_AGREED_FREE || kind == RP_INVALIDATED_PARITY) begin
      check(!dv_valid[slot] && !used[slot], "free slot reads invalid and stays free");
    end
    if (kind == RP_SKIPPED) begin
      check(dv_mask[slot] != mask_word(c), "degraded region's slot left as it is");
      @(negedge clk);
      degraded_q[5] = 1'b0;
    end
    if (kind == RP_FAILED_FREE || kind == RP_FAILED_LIVE) begin
      check(degraded_seen == REGION_COUNT'(1 << 5) && fail_closed_seen == REGION_COUNT'(1 << 5),
            "failed repair degrades and fails its region closed");
      check(
          rec_log.size() > 0 && rec_log[rec_log.size()-1].code ==
              ((kind == RP_FAILED_FREE) ? FLT_INVALIDATE_FAILED : FLT_UPDATE_DEVICE_ERROR)
              && rec_log[rec_log.size()-1].slot == 12'(slot),
          "failed repair's last record");
      check(
          rec_log.size() + drop_count == rec_before + ((kind == RP_FAILED_FREE) ?
              INVALIDATE_ATTEMPTS + 1 : INVALIDATE_ATTEMPTS),
          "records of the failed repair");
      check(records_name(rec_start, 5), "failed repair's records name its region");
      if (kind == RP_FAILED_FREE) begin
        check(used[slot] && !stray[slot] && used_in(5) == 1,
              "slot that stayed valid counted used in its region");
      end
      @(negedge clk);
      degraded_q[5] = 1'b0;
      fail_closed_q[5] = 1'b0;
    end else if (kind == RP_REWRITTEN_MISSING) begin
      check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + 1, "missing READ response counted");
      check(
          rec_log.size() + drop_count == rec_before + 1 && rec_log.size() > 0
              && rec_log[rec_log.size()-1].code == FLT_UPDATE_DEVICE_ERROR
              && rec_log[rec_log.size()-1].detail[8],
          "missing READ response recorded");
      check(degraded_seen == '0, "repair degrades nothing");
    end else if (kind == RP_REWRITTEN_RETRY) begin
      check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + INVALIDATE_ATTEMPTS - 1,
            "every failed rewrite attempt counted");
      check(rec_log.size() + drop_count == rec_before + INVALIDATE_ATTEMPTS - 1,
            "one record per failed rewrite attempt");
      check(degraded_seen == '0 && fail_closed_seen == '0, "retried repair degrades nothing");
    end else begin
      // The parity flag of a READ is the mismatch under repair, not a failed op
      check(degraded_seen == '0, "repair degrades nothing");
      check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before, "no update errors");
      check(rec_log.size() + drop_count == rec_before, "no fault records");
    end
  endtask

  // Raise one repair request and wait for its outcome and its last record
  task automatic run_repair(input int slot, output atc_repair_e result);
    int seen;
    seen = repair_results.size();
    log_q.delete();
    @(negedge clk);
    repair_slot  = SW'(slot);
    repair_valid = 1'b1;
    while (repair_results.size() == seen) @(posedge clk);
    repeat (4) @(posedge clk);
    while (fault.rec_valid) @(posedge clk);
    result = repair_results[seen];
  endtask

  // The re-read and the shadow entry read that open every repair
  task automatic expect_repair_reads(inout log_t q[$], input int slot);
    q.push_back(mk(LG_DEV, TCAM_READ, slot, '0));
    q.push_back(mk(LG_DEV, TCAM_READ, slot, '0));
    q.push_back(mk(LG_ENTRY_READ, 0, slot, '0));
  endtask

  // The free map takes a FLUSH_SLOT's region from its registers, so the logged one is cleared
  task automatic clear_flush_slot_region();
    foreach (log_q[i]) begin
      if (log_q[i].kind == LG_FREE && log_q[i].op == FREE_FLUSH_SLOT) log_q[i].value = '0;
    end
  endtask

  // Repair of a free slot that reads valid and fails every INVALIDATE, outside every region.
  // The HOLD lists the slot as a stray slot, or with the list full keeps it in no region.
  task automatic repair_outside_stuck(input int slot, input string what);
    atc_repair_e result;
    log_t exp[$];
    int rec_start;
    int rec_before;
    int err_before;
    int strays_before;
    logic listed;
    logic lost;
    rec_start = rec_log.size();
    rec_before = rec_log.size() + drop_count;
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    listed = stray[slot] || (stray_count < STRAY_MAX);
    lost = stray_lost || !listed;
    strays_before = stray_count + ((stray[slot] || !listed) ? 0 : 1);
    degraded_seen = '0;
    fail_closed_seen = '0;
    dv_valid[slot] = 1'b1;
    fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS;
    run_repair(slot, result);
    fail_count[TCAM_INVALIDATE] = 0;
    check(result == REPAIR_FAILED, $sformatf("%s: repair result %0d, expected FAILED", what, result
          ));
    expect_repair_reads(exp, slot);
    expect_invalidates(exp, slot, INVALIDATE_ATTEMPTS);
    exp.push_back(mk(LG_FREE, FREE_HOLD, slot, hold_value(1'b0)));
    check_log(exp, what);
    check(used[slot] && stray_count == strays_before, $sformatf(
          "%s: slot held as used (%0d stray slots)", what, stray_count));
    check(stray[slot] == listed, $sformatf(
          "%s: slot listed %0d, expected %0d", what, stray[slot], listed));
    check(stray_lost == lost, $sformatf(
          "%s: stray slot lost %0d, expected %0d", what, stray_lost, lost));
    check(degraded_seen == '0 && fail_closed_seen == '0, {what, ": no region degraded"});
    check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + INVALIDATE_ATTEMPTS, {
          what, ": every failed INVALIDATE counted"});
    check(rec_log.size() + drop_count == rec_before + INVALIDATE_ATTEMPTS, {
          what, ": one record per failed INVALIDATE and no INVALIDATE_FAILED"});
    check(rec_log.size() > rec_start && records_name(rec_start, -1), {
          what, ": records name no region"});
  endtask

  // Repair of a free slot that reads valid and is invalidated cleanly
  task automatic repair_clean(input int slot, input string what);
    atc_repair_e result;
    log_t exp[$];
    int rec_before;
    rec_before = rec_log.size() + drop_count;
    dv_valid[slot] = 1'b1;
    run_repair(slot, result);
    check(result == REPAIR_INVALIDATED, $sformatf(
          "%s: repair result %0d, expected INVALIDATED", what, result));
    expect_repair_reads(exp, slot);
    exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, slot, '0));
    exp.push_back(mk(LG_FREE, FREE_FLUSH_SLOT, slot, '0));
    clear_flush_slot_region();
    check_log(exp, what);
    check(!dv_valid[slot] && !used[slot] && !stray[slot], {what, ": slot invalid and free"});
    check(rec_log.size() + drop_count == rec_before, {what, ": no records"});
  endtask

  // A failed repair outside every region holds its slot as a stray slot and names no region.
  // A region enabled over it counts it, and a clean repair frees it, inside a region or not.
  task automatic test_repair_outside();
    int slot;
    $display("[%0d] test: repair outside every region", cycle);
    clear_models();
    slot = 100;
    check(owner_of(slot) < 0 && cfg[4].enable == 1'b0, "slot 100 outside every enabled region");
    repair_outside_stuck(slot, "failed repair outside every region");

    // Enable a region over the stray slot, and repair it there
    @(negedge clk);
    cfg[4] = region_cfg(1'b1, 96, 16);
    repeat (3) @(posedge clk);
    check(!stray[slot] && used_in(4) == 1, "region enabled over the stray slot counts it");
    repair_clean(slot, "clean repair of the held slot in its new region");
    check(used_in(4) == 0, "region no longer counts the slot");
    @(negedge clk);
    cfg[4] = '0;

    // Hold it again outside every region, then free it with a clean repair
    repair_outside_stuck(slot, "second failed repair outside every region");
    repair_clean(slot, "clean repair of the stray slot");
    check(stray_count == 0, "stray list empty again");
  endtask

  // With eight stray slots kept, a repair outside every region that would need a ninth runs its
  // INVALIDATEs all the same. A clean one frees the slot, and one that sticks holds the slot as
  // used in no region. Only an unreadable shadow entry still skips a repair there.
  task automatic test_repair_stray_full();
    atc_repair_e result;
    log_t exp[$];
    int rec_before;
    int err_before;
    int overflows_before;
    $display("[%0d] test: repairs with the stray list full", cycle);
    clear_models();
    for (int i = 0; i < STRAY_MAX; i++) begin
      stray[104+i] = 1'b1;
      used[104+i]  = 1'b1;
    end
    stray_count = STRAY_MAX;
    overflows_before = stray_overflows;

    // Invalidate an unlisted slot cleanly
    repair_clean(100, "clean repair of an unlisted slot with the list full");
    check(stray_count == STRAY_MAX && !stray_lost, "list unchanged and no stray slot lost");

    // Skip an unlisted slot whose shadow entry cannot be read
    rec_before = rec_log.size() + drop_count;
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    dv_valid[102] = 1'b1;
    sh_uncorrectable[102] = 1'b1;
    run_repair(102, result);
    sh_uncorrectable[102] = 1'b0;
    check(result == REPAIR_SKIPPED, $sformatf(
          "unreadable shadow entry: repair result %0d, expected SKIPPED", result));
    expect_repair_reads(exp, 102);
    check_log(exp, "repair skipped for an unreadable shadow entry with the list full");
    check(dv_valid[102] && !used[102] && !stray[102] && stray_count == STRAY_MAX,
          "skipped slot left as it is");
    check(
        rec_log.size() + drop_count == rec_before && event_count[EV_UPDATE_DEVICE_ERROR]
              == err_before,
        "skipped repair records and counts nothing");

    // Hold an unlisted slot that sticks, as used in no region
    repair_outside_stuck(101, "failed repair of an unlisted slot with the list full");
    check(stray_overflows == overflows_before + 1,
          "the ninth stray slot's HOLD found the list full");

    // A listed slot that sticks again needs no new entry
    repair_outside_stuck(104, "failed repair of a listed slot with the list full");
    check(stray_count == STRAY_MAX, "list still full");

    // A clean repair of a listed slot makes room
    repair_clean(105, "clean repair of a listed slot");
    check(stray_count == STRAY_MAX - 1, "one stray slot freed");

    // A slot inside a region is repaired as before
    stray[105]  = 1'b1;
    used[105]   = 1'b1;
    stray_count = STRAY_MAX;
    repair_clean(58, "repair inside a region with the list full");
    check(stray_count == STRAY_MAX, "list unchanged");
    check(stray_overflows == overflows_before + 1, "no other HOLD found the list full");
  endtask

  // ------------------------------------------------------------------
  // Double-slot rules
  // ------------------------------------------------------------------
  localparam int WIDE_REGION = 6;

  // A wide ACL rule at head slot 2i; its two halves carry keys of their own
  function automatic cmd_t wide_rule(int slot, int handle, int rule_priority);
    cmd_t c;
    c = '0;
    c.opcode = OPC_INSERT;
    c.reason = RSN_OK;
    c.region = REGION_W'(WIDE_REGION);
    c.acl = 1'b1;
    c.wide = 1'b1;
    c.extended = 1'b1;
    c.handle = HANDLE_W'(handle);
    c.rule_priority = PRIORITY_W'(rule_priority);
    c.action = 32'hE000_0000 + 32'(handle);
    c.mask = KW'(32'h0FF0);
    c.key = KW'(handle << 4) & c.mask;
    c.tail_mask = KW'(32'h00FF);
    c.tail_key = KW'(handle * 3 + 1) & c.tail_mask;
    c.slot = SW'(slot);
    return c;
  endfunction

  function automatic logic [WW-1:0] tail_data_word(cmd_t c);
    return {WORD_TAIL, TABLE_W'(c.region), c.tail_key};
  endfunction

  function automatic logic [WW-1:0] tail_mask_word(cmd_t c);
    return {{(WW - KW) {1'b1}}, c.tail_mask};
  endfunction

  // Free map request value: pair flag, region and band priority
  function automatic logic [WW-1:0] free_value(cmd_t c, logic pair, logic band);
    return WW'({pair, c.region, band ? c.rule_priority : 8'h00});
  endfunction

  // Head entry at the head slot and tail entry at the next, both live in every model
  task automatic place_wide(input cmd_t c);
    entry_t e;
    place_rule(c, 0);
    e = sh_entry[c.slot];
    e.key = c.tail_key;
    e.mask = c.tail_mask;
    e.action = '0;
    e.tail = 1'b1;
    sh_entry[c.slot+1] = e;
    sh_uncorrectable[c.slot+1] = 1'b0;
    dv_valid[c.slot+1] = 1'b1;
    dv_data[c.slot+1] = tail_data_word(c);
    dv_mask[c.slot+1] = tail_mask_word(c);
    used[c.slot+1] = 1'b1;
  endtask

  // Both shadow entries of rule c at head slot s, with the handle mapped to the head
  function automatic logic wide_shadow_at(int s, cmd_t c);
    entry_t h;
    entry_t t;
    h = sh_entry[s];
    t = sh_entry[s+1];
    return h.valid && !h.tail && (h.region == c.region) && (h.key == c.key) && (h.mask == c.mask)
        && (h.action == c.action) && (h.handle == c.handle) && (h.rule_priority == c.rule_priority)
        && (h.node == '0) && t.valid && t.tail && (t.region == c.region) && (t.key == c.tail_key)
        && (t.mask == c.tail_mask) && (t.action == '0) && (t.handle == c.handle)
        && (t.rule_priority == c.rule_priority) && (t.node == '0) && used[s] && used[s+1];
  endfunction

  // Rule c whole at head slot s: shadow, handle map, device words and the action at the head
  function automatic logic wide_at(int s, cmd_t c);
    return wide_shadow_at(s, c) && hm_mapped[c.handle] && (hm_slot[c.handle] == SW'(s)) &&
        dv_valid[s] && (dv_data[s] == data_word(c)) && (dv_mask[s] == mask_word(c)) &&
        dv_valid[s+1] && (dv_data[s+1] == tail_data_word(c)) &&
        (dv_mask[s+1] == tail_mask_word(c)) && (act_bank[s] == c.action);
  endfunction

  function automatic logic wide_clear(int s);
    return !sh_entry[s].valid && !sh_entry[s+1].valid && !dv_valid[s] && !dv_valid[s+1];
  endfunction

  // Writes of a pair at head slot d, tail first, the head's mask write last
  task automatic expect_wide_install(inout log_t q[$], input cmd_t c, input int d);
    q.push_back(mk(LG_ACTION, 0, d, WW'(c.action)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_DATA, d + 1, tail_data_word(c)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, d + 1, tail_mask_word(c)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_DATA, d, data_word(c)));
    q.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, d, mask_word(c)));
  endtask

  task automatic expect_wide_insert_commit(inout log_t q[$], input cmd_t c, input int d);
    q.push_back(mk(LG_ENTRY_WRITE, 1, d, WW'(c.action)));
    q.push_back(mk(LG_ENTRY_WRITE, 1, d + 1, '0));
    q.push_back(mk(LG_HANDLE_WRITE, 1, d, WW'(c.handle)));
    q.push_back(mk(LG_FREE, FREE_ALLOC, d, free_value(c, 1'b1, 1'b0)));
    q.push_back(mk(LG_FREE, FREE_BAND_ADD, d, free_value(c, 1'b0, 1'b1)));
  endtask

  task automatic expect_wide_delete_commit(inout log_t q[$], input cmd_t c, input int s);
    q.push_back(mk(LG_FREE, FREE_RELEASE, s, free_value(c, 1'b0, 1'b0)));
    q.push_back(mk(LG_FREE, FREE_RELEASE, s + 1, free_value(c, 1'b0, 1'b0)));
    q.push_back(mk(LG_HANDLE_WRITE, 0, 0, WW'(c.handle)));
    q.push_back(mk(LG_FREE, FREE_BAND_REMOVE, s, free_value(c, 1'b0, 1'b1)));
    q.push_back(mk(LG_ENTRY_WRITE, 0, s, '0));
    q.push_back(mk(LG_ENTRY_WRITE, 0, s + 1, '0));
  endtask

  // Commit of a pair move from head s to head d, both source slots released first
  task automatic expect_wide_move_commit(inout log_t q[$], input cmd_t c, input int s, input int d);
    q.push_back(mk(LG_FREE, FREE_RELEASE, s, free_value(c, 1'b0, 1'b0)));
    q.push_back(mk(LG_FREE, FREE_RELEASE, s + 1, free_value(c, 1'b0, 1'b0)));
    q.push_back(mk(LG_ENTRY_WRITE, 1, d, WW'(c.action)));
    q.push_back(mk(LG_ENTRY_WRITE, 1, d + 1, '0));
    q.push_back(mk(LG_ENTRY_WRITE, 0, s, '0));
    q.push_back(mk(LG_ENTRY_WRITE, 0, s + 1, '0));
    q.push_back(mk(LG_HANDLE_WRITE, 1, d, WW'(c.handle)));
    q.push_back(mk(LG_FREE, FREE_ALLOC, d, free_value(c, 1'b1, 1'b0)));
    q.push_back(mk(LG_FREE, FREE_BAND_REMOVE, s, free_value(c, 1'b0, 1'b1)));
    q.push_back(mk(LG_FREE, FREE_BAND_ADD, d, free_value(c, 1'b0, 1'b1)));
  endtask

  task automatic expect_invalidates(inout log_t q[$], input int slot, input int count);
    for (int i = 0; i < count; i++) q.push_back(mk(LG_DEV, TCAM_INVALIDATE, slot, '0));
  endtask

  // Attempts an INVALIDATE takes when the first `failures` of them fail
  function automatic int attempts_of(int failures);
    return (failures < INVALIDATE_ATTEMPTS) ? failures + 1 : INVALIDATE_ATTEMPTS;
  endfunction

  task automatic clear_faults();
    for (int i = 0; i < 8; i++) begin
      fail_count[i] = 0;
      fail_skip[i]  = 0;
      fail_taken[i] = 1'b0;
    end
    fail_missing = 1'b0;
    fail_slot = -1;
    readback_corrupt = 1'b0;
  endtask

  // Rejected pair commands complete twice and touch nothing; a command that lost its
  // EXTENSION completes once
  task automatic test_wide_rejected();
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    $display("[%0d] test: rejected pair commands", cycle);
    clear_models();
    c = wide_rule(66, 801, 3);
    c.reason = RSN_REGION_FULL;
    run_cmd(c, r);
    check(r.reason == RSN_REGION_FULL && ext_result.reason == RSN_REGION_FULL,
          "rejected pair insert and its EXTENSION keep the reason");
    check(r.slot == 0 && ext_result.slot == 0, "rejected pair insert reports slot 0");
    check(ext_result.key == '0 && ext_result.mask == '0, "rejected EXTENSION carries no key");
    check_log(exp, "rejected pair insert");
    c.opcode = OPC_READ;
    c.reason = RSN_EXTENSION_MISMATCH;
    run_cmd(c, r);
    check(r.reason == RSN_EXTENSION_MISMATCH && ext_result.reason == RSN_EXTENSION_MISMATCH,
          "mismatched READ and its EXTENSION keep the reason");
    check_log(exp, "mismatched pair READ");
    c.opcode   = OPC_INSERT;
    c.reason   = RSN_MISSING_EXTENSION;
    c.extended = 1'b0;
    run_cmd(c, r);
    check(r.reason == RSN_MISSING_EXTENSION, "insert without its EXTENSION completes alone");
    check_log(exp, "pair insert without EXTENSION");
  endtask

  typedef enum int {
    WI_CLEAN,
    WI_TAIL_DATA,
    WI_TAIL_MASK,
    WI_HEAD_DATA,
    WI_HEAD_MASK_TAKEN,
    WI_HEAD_MASK_LOST,
    WI_HEAD_MASK_READ_ERROR,
    WI_HEAD_MASK_WRONG,
    WI_TAIL_STUCK,
    WI_HEAD_STUCK
  } wide_insert_e;

  // Insert of a pair with no move, with a device error on one of its writes
  task automatic test_wide_insert(input wide_insert_e kind, input logic quarantined_tail);
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int d;
    int err_before;
    int rec_before;
    int errors_expected;
    int fail_point;
    logic committed;
    longint unsigned freed;
    $display("[%0d] test: pair insert, case %0d%s", cycle, kind,
             quarantined_tail ? ", tail slot in quarantine" : "");
    clear_models();
    degraded_seen = '0;
    fail_closed_seen = '0;

    // Run a narrow command first, so that nothing of the pair is left from the one before
    c = '0;
    c.opcode = OPC_FENCE;
    run_cmd(c, r);
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    rec_before = rec_log.size() + drop_count;
    d = 70;
    c = wide_rule(d, 820 + kind, 9);
    if (quarantined_tail) begin
      force_busy_slot = d + 1;
      force_busy_left = 30;
      freed = cycle + 30;
    end
    // The write that fails: 0 tail data, 1 tail mask, 2 head data, 3 head mask, 4 none
    unique case (kind)
      WI_CLEAN: fail_point = 4;
      WI_TAIL_DATA, WI_TAIL_STUCK: fail_point = 0;
      WI_TAIL_MASK: fail_point = 1;
      WI_HEAD_DATA, WI_HEAD_STUCK: fail_point = 2;
      default: fail_point = 3;
    endcase
    unique case (fail_point)
      0: fail_count[TCAM_WRITE_DATA] = 1;
      1: begin
        fail_count[TCAM_WRITE_MASK_VALID] = 1;
        fail_taken[TCAM_WRITE_MASK_VALID] = 1'b1;
      end
      2: begin
        fail_skip[TCAM_WRITE_DATA]  = 1;
        fail_count[TCAM_WRITE_DATA] = 1;
      end
      3: begin
        fail_skip[TCAM_WRITE_MASK_VALID] = 1;
        fail_count[TCAM_WRITE_MASK_VALID] = 1;
        fail_taken[TCAM_WRITE_MASK_VALID] = (kind != WI_HEAD_MASK_LOST);
        fail_count[TCAM_READ] = (kind == WI_HEAD_MASK_READ_ERROR) ? 1 : 0;
        readback_corrupt = (kind == WI_HEAD_MASK_WRONG);
      end
      default: begin
      end
    endcase

    // A stuck slot fails its every INVALIDATE; the failed write is its partner's or its own
    if (kind == WI_TAIL_STUCK || kind == WI_HEAD_STUCK) begin
      fail_skip[TCAM_WRITE_DATA] = 0;
      fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS;
      fail_slot = (kind == WI_TAIL_STUCK) ? d + 1 : d;
    end
    run_cmd(c, r);
    clear_faults();

    // Reference: writes in order up to the failed one, the head's read-back, then tail and head
    // taken back
    exp.push_back(mk(LG_ACTION, 0, d, WW'(c.action)));
    exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, d + 1, tail_data_word(c)));
    if (fail_point >= 1) exp.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, d + 1, tail_mask_word(c)));
    if (fail_point >= 2) exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, d, data_word(c)));
    if (fail_point >= 3) exp.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, d, mask_word(c)));
    if (fail_point == 3) exp.push_back(mk(LG_DEV, TCAM_READ, d, '0));
    committed = (kind == WI_CLEAN) || (kind == WI_HEAD_MASK_TAKEN);
    if (!committed) begin
      expect_invalidates(exp, d + 1, (kind == WI_TAIL_STUCK) ? INVALIDATE_ATTEMPTS : 1);
      expect_invalidates(exp, d, (kind == WI_HEAD_STUCK) ? INVALIDATE_ATTEMPTS : 1);

      // A stuck slot keeps its whole pair counted used
      if (kind == WI_TAIL_STUCK || kind == WI_HEAD_STUCK) begin
        exp.push_back(mk(LG_FREE, FREE_HOLD, d, hold_value(1'b1)));
      end
    end else begin
      expect_wide_insert_commit(exp, c, d);
    end
    check_log(exp, $sformatf("pair insert case %0d", kind));

    errors_expected = (kind == WI_CLEAN) ? 0 : (kind == WI_HEAD_MASK_READ_ERROR) ? 2 :
        (kind == WI_TAIL_STUCK || kind == WI_HEAD_STUCK) ? 1 + INVALIDATE_ATTEMPTS : 1;
    check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + errors_expected, $sformatf(
          "pair insert update errors %0d, expected %0d",
          event_count[EV_UPDATE_DEVICE_ERROR] - err_before,
          errors_expected
          ));
    if (quarantined_tail) begin
      check(action_cycle[d] >= freed, "pair write waits for its tail's quarantine");
    end
    if (committed) begin
      check(r.reason == RSN_OK && r.slot == 16'(d), "pair insert OK at its head slot");
      check(wide_at(d, c), "pair insert holds head and tail in every model");
      check(degraded_seen == '0, "pair insert degrades nothing");
    end else begin
      check(r.reason == RSN_DEVICE_ERROR && r.slot == 0, "failed pair insert");
      check(!sh_entry[d].valid && !sh_entry[d+1].valid && !hm_mapped[c.handle],
            "failed pair insert commits nothing");
      if (kind == WI_TAIL_STUCK || kind == WI_HEAD_STUCK) begin
        check(used[d] && used[d+1], "stuck pair take-back keeps the pair counted used");
        check(
            degraded_seen == REGION_COUNT'(1 << WIDE_REGION)
              && fail_closed_seen == REGION_COUNT'(1 << WIDE_REGION),
            "stuck pair take-back degrades and fails the region closed");
        check(
            rec_log.size() > 0 && rec_log[rec_log.size()-1].code == FLT_INVALIDATE_FAILED
              && rec_log[rec_log.size()-1].slot == 12'((kind == WI_TAIL_STUCK) ? d + 1 : d),
            "INVALIDATE_FAILED names the stuck slot");
        check(!dv_valid[(kind==WI_TAIL_STUCK)?d : d+1],
              "the other slot is taken back after a stuck one");
      end else begin
        check(!used[d] && !used[d+1], "failed pair insert allocates nothing");
        check(!dv_valid[d] && !dv_valid[d+1], "pair taken back on both slots");
        check(degraded_seen == '0, "rolled-back pair insert degrades nothing");
        check(rec_log.size() + drop_count == rec_before + errors_expected,
              "one record per failed op");
      end
    end
  endtask

  // Delete of a pair, with failed INVALIDATEs on its head or its tail
  task automatic test_wide_delete(input int head_failures, input int tail_failures,
                                  input logic plan_wide);
    cmd_t c;
    atc_cpl_t r;
    log_t exp[$];
    int s;
    int err_before;
    logic stuck;
    $display("[%0d] test: pair delete, %0d head and %0d tail INVALIDATE failures%s", cycle,
             head_failures, tail_failures, plan_wide ? "" : ", pair from the region");
    clear_models();
    degraded_seen = '0;
    fail_closed_seen = '0;
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    s = 74;
    c = wide_rule(s, 840 + head_failures + 8 * tail_failures, 6);
    place_wide(c);
    c.opcode = OPC_DELETE;
    c.extended = 1'b0;
    c.wide = plan_wide;
    if (head_failures > 0) begin
      fail_count[TCAM_INVALIDATE] = head_failures;
      fail_slot = s;
    end else begin
      fail_count[TCAM_INVALIDATE] = tail_failures;
      fail_slot = s + 1;
    end
    run_cmd(c, r);
    clear_faults();
    exp.push_back(mk(LG_ENTRY_READ, 0, s, '0));
    expect_invalidates(exp, s, attempts_of(head_failures));
    if (head_failures < INVALIDATE_ATTEMPTS) begin
      expect_invalidates(exp, s + 1, attempts_of(tail_failures));
    end
    stuck = (head_failures >= INVALIDATE_ATTEMPTS) || (tail_failures >= INVALIDATE_ATTEMPTS);
    if (!stuck) expect_wide_delete_commit(exp, c, s);
    check_log(exp, "pair delete");
    check(r.slot == 16'(s), "pair delete reports its head slot");
    check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + head_failures + tail_failures,
          "pair delete update errors counted");
    if (!stuck) begin
      check(r.reason == RSN_OK, "pair delete OK");
      check(wide_clear(s) && !hm_mapped[c.handle] && !used[s] && !used[s+1],
            "pair delete clears both slots");
      check(degraded_seen == '0, "pair delete degrades nothing");
    end else begin
      c.opcode = OPC_INSERT;
      check(r.reason == RSN_DEVICE_ERROR, "stuck pair delete fails");
      check(wide_shadow_at(s, c) && hm_mapped[c.handle], "stuck pair delete keeps the shadow");
      check(degraded_seen == REGION_COUNT'(1 << WIDE_REGION), "stuck pair delete degrades");
      check(
          rec_log.size() > 0 && rec_log[rec_log.size()-1].code == FLT_INVALIDATE_FAILED
            && rec_log[rec_log.size()-1].slot == 12'((head_failures > 0) ? s : s + 1),
          "INVALIDATE_FAILED names the stuck slot");
      check(dv_valid[s+1] && (dv_valid[s] == (head_failures > 0)),
            "a stuck head leaves the tail alone");
    end
  endtask

  // MODIFY_ACTION of a pair writes the head's action after the release 1.0 hold
  task automatic test_wide_modify();
    cmd_t c;
    cmd_t m;
    atc_cpl_t r;
    log_t exp[$];
    longint unsigned accepted;
    $display("[%0d] test: pair modify action", cycle);
    clear_models();
    c = wide_rule(76, 860, 12);
    place_wide(c);
    m = c;
    m.opcode = OPC_MODIFY_ACTION;
    m.extended = 1'b0;
    m.wide = 1'b0;
    m.action = 32'h5A5A_0F0F;
    m.key = '0;
    m.mask = '0;
    m.tail_key = '0;
    m.tail_mask = '0;
    m.rule_priority = '0;
    run_cmd(m, r);
    accepted = accept_cycle;
    exp.push_back(mk(LG_ENTRY_READ, 0, 76, '0));
    exp.push_back(mk(LG_ACTION, 0, 76, WW'(m.action)));
    exp.push_back(mk(LG_ENTRY_WRITE, 1, 76, WW'(m.action)));
    check_log(exp, "pair modify");
    check(r.reason == RSN_OK && r.slot == 16'(76), "pair modify OK at its head");
    check(last_action_cycle >= accepted + LOOKUP_WAIT, "pair action written after the hold");
    c.action = m.action;
    check(wide_at(76, c), "pair keeps both halves with the new action at its head");
  endtask

  // READ of a pair reads both entries, and the EXTENSION's completion carries the tail halves
  task automatic test_wide_read(input logic head_bad, input logic tail_bad);
    cmd_t c;
    cmd_t q;
    atc_cpl_t r;
    log_t exp[$];
    $display("[%0d] test: pair read%s%s", cycle, head_bad ? ", head unreadable" : "",
             tail_bad ? ", tail unreadable" : "");
    clear_models();
    c = wide_rule(78, 870, 33);
    place_wide(c);
    sh_uncorrectable[78] = head_bad;
    sh_uncorrectable[79] = tail_bad;
    q = '0;
    q.opcode = OPC_READ;
    q.region = c.region;
    q.acl = 1'b1;
    q.wide = 1'b1;
    q.extended = 1'b1;
    q.handle = c.handle;
    q.slot = c.slot;
    run_cmd(q, r);
    exp.push_back(mk(LG_ENTRY_READ, 0, 78, '0));
    if (!head_bad) exp.push_back(mk(LG_ENTRY_READ, 0, 79, '0));
    check_log(exp, "pair read");
    check(r.slot == 16'(78), "pair read reports its head slot");
    if (head_bad || tail_bad) begin
      check(r.reason == RSN_ECC_ERROR, "pair read of an unreadable entry");
      check(
          r.key == '0 && r.mask == '0 && r.action == '0 && ext_result.key == '0
              && ext_result.mask == '0,
          "no halves returned");
    end else begin
      check(r.reason == RSN_OK, "pair read OK");
      check(
          r.key == 140'(c.key) && r.mask == 140'(c.mask) && r.action == c.action
            && r.rule_priority == c.rule_priority,
          "command completion carries the head halves, action and priority");
      check(ext_result.key == 140'(c.tail_key) && ext_result.mask == 140'(c.tail_mask),
            "EXTENSION completion carries the tail halves");
    end
  endtask

  typedef enum int {
    WM_CLEAN,
    WM_TAIL_DATA,
    WM_TAIL_MASK,
    WM_HEAD_DATA,
    WM_HEAD_MASK,
    WM_SOURCE_HEAD_RETRY,
    WM_SOURCE_HEAD_STUCK,
    WM_SOURCE_TAIL_RETRY,
    WM_SOURCE_TAIL_STUCK,
    WM_TARGET_STUCK
  } wide_move_e;

  // Shift a chain of m pairs one pair toward first_dst, then insert the new pair where the last
  // one left; fault names what goes wrong on move fail_at
  task automatic test_wide_moves(input int m, input int first_dst, input int step,
                                 input wide_move_e fault, input int fail_at, input logic missing,
                                 input int hold_first);
    cmd_t rules[$];
    int src[$];
    int dst[$];
    cmd_t n;
    cmd_t at;
    atc_cpl_t r;
    log_t exp_device[$];
    log_t exp_state[$];
    log_t logged_state[$];
    log_t all[$];
    log_t reads[$];
    int done_moves;
    int moves_before;
    int err_before;
    int rec_before;
    int handle_base;
    int reads_min;
    int reads_max;
    int errors_expected;
    logic write_fault;
    logic source_stuck;
    logic finished;
    logic ok;
    longint unsigned freed;
    string name;
    name = $sformatf(
        "%0d pair moves from slot %0d, fault %0d at move %0d%s",
        m,
        first_dst,
        fault,
        fail_at,
        missing ? " (missing response)" : ""
    );
    $display("[%0d] test: %s", cycle, name);
    clear_models();
    degraded_seen = '0;
    fail_closed_seen = '0;
    moves_before = event_count[EV_MOVES];
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    rec_before = rec_log.size() + drop_count;
    handle_base = 1200 + 16 * m + fail_at + 64 * int'(fault);

    // Build the chain: move i takes pair src[i] into pair dst[i], and dst[i] = src[i-1]
    for (int i = 0; i < m; i++) begin
      int slot;
      slot = first_dst - step * (i + 1);
      src.push_back(slot);
      dst.push_back((i == 0) ? first_dst : src[i-1]);
      rules.push_back(wide_rule(slot, handle_base + i, (step > 0) ? 40 - i : 40 + i));
      place_wide(rules[i]);
      move_list[i] = SW'(slot);
    end
    n = wide_rule(src[m-1], handle_base + m, (step > 0) ? 40 - m : 40 + m);
    plan_moves = m;
    plan_first_dst = first_dst;
    if (hold_first > 0) begin
      force_busy_slot = first_dst + 1;
      force_busy_left = hold_first;
      freed = cycle + hold_first;
    end

    // Each move writes data twice (tail, head), masks twice and invalidates twice (head, tail)
    fail_missing = missing;
    unique case (fault)
      WM_TAIL_DATA, WM_HEAD_DATA, WM_TARGET_STUCK: begin
        fail_skip[TCAM_WRITE_DATA]  = 2 * fail_at + ((fault == WM_HEAD_DATA) ? 1 : 0);
        fail_count[TCAM_WRITE_DATA] = 1;
      end
      WM_TAIL_MASK, WM_HEAD_MASK: begin
        fail_skip[TCAM_WRITE_MASK_VALID]  = 2 * fail_at + ((fault == WM_HEAD_MASK) ? 1 : 0);
        fail_count[TCAM_WRITE_MASK_VALID] = 1;
        fail_taken[TCAM_WRITE_MASK_VALID] = 1'b1;
      end
      WM_SOURCE_HEAD_RETRY, WM_SOURCE_HEAD_STUCK, WM_SOURCE_TAIL_RETRY, WM_SOURCE_TAIL_STUCK: begin
        fail_skip[TCAM_INVALIDATE] = 2 * fail_at
            + ((fault == WM_SOURCE_TAIL_RETRY || fault == WM_SOURCE_TAIL_STUCK) ? 1 : 0);
        fail_count[TCAM_INVALIDATE] =
            (fault == WM_SOURCE_HEAD_STUCK || fault == WM_SOURCE_TAIL_STUCK) ?
            INVALIDATE_ATTEMPTS : INVALIDATE_ATTEMPTS - 1;
      end
      default: begin
      end
    endcase
    if (fault == WM_TARGET_STUCK) begin
      fail_skip[TCAM_INVALIDATE]  = 2 * fail_at;
      fail_count[TCAM_INVALIDATE] = INVALIDATE_ATTEMPTS;
    end
    write_fault = (fault >= WM_TAIL_DATA && fault <= WM_HEAD_MASK) || (fault == WM_TARGET_STUCK);
    source_stuck = (fault == WM_SOURCE_HEAD_STUCK) || (fault == WM_SOURCE_TAIL_STUCK);
    // A source tail left valid after a clean head still lets its pair move
    finished = (fault == WM_CLEAN || fault == WM_SOURCE_HEAD_RETRY || fault == WM_SOURCE_TAIL_RETRY);
    done_moves = finished ? m : (fault == WM_SOURCE_TAIL_STUCK) ? fail_at + 1 : fail_at;
    run_cmd(n, r, 1'b0, done_moves);
    clear_faults();
    plan_moves = 0;
    plan_first_dst = 0;

    // Reference device ops: each move's pair writes, then its source head and tail
    for (int i = 0; i < done_moves; i++) begin
      expect_wide_install(exp_device, rules[i], dst[i]);
      expect_invalidates(exp_device, src[i],
                         (fault == WM_SOURCE_HEAD_RETRY && i == fail_at) ? INVALIDATE_ATTEMPTS : 1);
      expect_invalidates(exp_device, src[i] + 1,
                         ((fault == WM_SOURCE_TAIL_RETRY
                         || fault == WM_SOURCE_TAIL_STUCK) && i == fail_at) ? INVALIDATE_ATTEMPTS : 1);
    end
    if (finished) begin
      expect_wide_install(exp_device, n, n.slot);
    end else if (fault != WM_SOURCE_TAIL_STUCK) begin
      cmd_t c;
      int   s;
      int   t;
      c = rules[fail_at];
      s = src[fail_at];
      t = dst[fail_at];
      exp_device.push_back(mk(LG_ACTION, 0, t, WW'(c.action)));
      exp_device.push_back(mk(LG_DEV, TCAM_WRITE_DATA, t + 1, tail_data_word(c)));
      if (fault != WM_TAIL_DATA && fault != WM_TARGET_STUCK) begin
        exp_device.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, t + 1, tail_mask_word(c)));
      end
      if (fault != WM_TAIL_DATA && fault != WM_TARGET_STUCK && fault != WM_TAIL_MASK) begin
        exp_device.push_back(mk(LG_DEV, TCAM_WRITE_DATA, t, data_word(c)));
      end
      if (fault == WM_HEAD_MASK || source_stuck) begin
        exp_device.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, t, mask_word(c)));
      end
      if (source_stuck) begin
        expect_invalidates(exp_device, s, INVALIDATE_ATTEMPTS);
      end else begin
        expect_invalidates(exp_device, t + 1, (fault == WM_TARGET_STUCK) ? INVALIDATE_ATTEMPTS : 1);
        expect_invalidates(exp_device, t, 1);
      end
    end

    // Reference state requests, the source reads aside: each move's commit, then the new pair's,
    // or what a stuck move keeps accounted
    for (int i = 0; i < done_moves; i++) begin
      expect_wide_move_commit(exp_state, rules[i], src[i], dst[i]);
    end
    if (fault == WM_SOURCE_TAIL_STUCK) begin
      foreach (exp_state[i]) begin
        if (exp_state[i] == mk(
                LG_FREE, FREE_RELEASE, src[fail_at] + 1, free_value(rules[fail_at], 1'b0, 1'b0)
            )) begin
          exp_state.delete(i);
          break;
        end
      end
    end
    if (finished) begin
      expect_wide_insert_commit(exp_state, n, n.slot);
    end else if (fault == WM_SOURCE_HEAD_STUCK) begin
      exp_state.push_back(mk(LG_ENTRY_WRITE, 1, dst[fail_at], WW'(rules[fail_at].action)));
      exp_state.push_back(mk(LG_ENTRY_WRITE, 1, dst[fail_at] + 1, '0));
      exp_state.push_back(
          mk(LG_FREE, FREE_ALLOC, dst[fail_at], free_value(rules[fail_at], 1'b1, 1'b0)));
    end else if (fault == WM_TARGET_STUCK) begin
      exp_state.push_back(mk(LG_FREE, FREE_HOLD, dst[fail_at], hold_value(1'b1)));
    end

    // Source reads: head then tail of each source in list order, at most one move ahead
    all = log_q;
    logged_state.delete();
    foreach (all[i]) begin
      if (all[i].kind == LG_ENTRY_READ) reads.push_back(all[i]);
      else if (all[i].kind != LG_ACTION && all[i].kind != LG_DEV) logged_state.push_back(all[i]);
    end
    reads_min = finished ? 2 * m : 2 * (fail_at + 1);
    reads_max = finished ? 2 * m : ((2 * (fail_at + 2) < 2 * m) ? 2 * (fail_at + 2) : 2 * m);
    ok = (reads.size() >= reads_min) && (reads.size() <= reads_max);
    foreach (reads[i]) begin
      ok &= (reads[i] == mk(LG_ENTRY_READ, 0, src[i/2] + (i % 2), '0));
    end
    check(ok, $sformatf(
          "%s: %0d source reads, head then tail, expected %0d to %0d",
          name,
          reads.size(),
          reads_min,
          reads_max
          ));
    log_side(all, 1'b1, log_q);
    check_log(exp_device, {name, ", device side"});
    log_q = logged_state;
    check_log(exp_state, {name, ", state side"});
    log_q = all;

    // Completion, counters and the tables after the command
    check(r.reason == (finished ? RSN_OK : RSN_DEVICE_ERROR), "pair move command reason");
    check(r.slot == (finished ? 16'(n.slot) : 16'(0)), "pair move command slot");
    check(event_count[EV_MOVES] == moves_before + done_moves, "MOVES counts each pair move");
    errors_expected = (fault == WM_CLEAN) ? 0 : (fault == WM_SOURCE_HEAD_RETRY
        || fault == WM_SOURCE_TAIL_RETRY) ? INVALIDATE_ATTEMPTS - 1 : source_stuck ?
        INVALIDATE_ATTEMPTS : (fault == WM_TARGET_STUCK) ? 1 + INVALIDATE_ATTEMPTS : 1;
    check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + errors_expected, $sformatf(
          "pair move update errors %0d, expected %0d",
          event_count[EV_UPDATE_DEVICE_ERROR] - err_before,
          errors_expected
          ));
    if (hold_first > 0) begin
      check(action_cycle[first_dst] >= freed, "first pair move waits for its tail's quarantine");
    end
    for (int i = 0; i < done_moves; i++) begin
      at = rules[i];
      at.slot = SW'(dst[i]);
      check(wide_at(dst[i], at), $sformatf("pair of move %0d at its new slots", i));
    end
    if (finished) begin
      check(wide_at(n.slot, n), "new pair where the last move left");
      check(degraded_seen == '0, "clean pair moves degrade nothing");
    end else begin
      int s;
      int t;
      s  = src[fail_at];
      t  = dst[fail_at];
      at = rules[fail_at];
      if (fault == WM_SOURCE_TAIL_STUCK) begin
        check(!sh_entry[s].valid && !sh_entry[s+1].valid && !used[s] && used[s+1],
              "moved pair's head released, its stuck tail counted used");
        check(!dv_valid[s] && dv_valid[s+1], "source head invalid, its tail stuck valid");
      end else begin
        check(wide_shadow_at(s, at) && hm_slot[at.handle] == SW'(s), "source pair keeps its rule");
        check(dv_valid[s] && dv_valid[s+1], "source pair left valid in the device");
      end
      check(!hm_mapped[n.handle], "new pair not mapped");
      if (fault == WM_SOURCE_HEAD_STUCK) begin
        check(wide_shadow_at(t, at) && dv_valid[t] && dv_valid[t+1],
              "both copies kept and accounted used");
      end else if (fault == WM_TARGET_STUCK) begin
        check(!sh_entry[t].valid && !sh_entry[t+1].valid && used[t] && used[t+1],
              "stuck target pair accounted used, its entries clear");
        check(!dv_valid[t], "target head taken back after its stuck tail");
      end else if (fault != WM_SOURCE_TAIL_STUCK) begin
        check(wide_clear(t) && !used[t] && !used[t+1], "target pair taken back on both slots");
      end
      if (source_stuck || fault == WM_TARGET_STUCK) begin
        check(
            degraded_seen == REGION_COUNT'(1 << WIDE_REGION)
              && fail_closed_seen == REGION_COUNT'(1 << WIDE_REGION),
            "stuck pair move degrades and fails its region closed");
        check(
            rec_log.size() > 0 && rec_log[rec_log.size()-1].code == FLT_INVALIDATE_FAILED
              && rec_log[rec_log.size()-1].slot == 12'((fault == WM_SOURCE_HEAD_STUCK) ? s :
                (fault == WM_SOURCE_TAIL_STUCK) ? s + 1 : t + 1),
            "INVALIDATE_FAILED names the stuck slot");
      end else begin
        atc_fault_t f;
        check(degraded_seen == '0, "rolled-back pair move degrades nothing");
        check(rec_log.size() + drop_count == rec_before + 1, "one record for the failed write");
        f = (rec_log.size() > 0) ? rec_log[rec_log.size()-1] : '0;
        check(
            f.code == FLT_UPDATE_DEVICE_ERROR && f.detail[8] == missing
              && f.slot == 12'((fault == WM_TAIL_DATA || fault == WM_TAIL_MASK) ? t + 1 : t)
              && f.detail[2:0] == ((fault == WM_TAIL_DATA || fault == WM_HEAD_DATA) ?
                TCAM_WRITE_DATA : TCAM_WRITE_MASK_VALID),
            "record names the failed write's slot and op");
      end
    end
  endtask

  typedef enum int {
    WR_HEAD_DATA,
    WR_TAIL_MASK,
    WR_TAIL_INVALID,
    WR_FREE_VALID,
    WR_AGREED,
    WR_RETRY,
    WR_HALF_ALONE
  } wide_repair_e;

  // Scrub repair in a wide region: a bad half rewrites the whole pair with the region closed
  task automatic test_wide_repair(input wide_repair_e kind);
    cmd_t c;
    log_t exp[$];
    atc_repair_e expected;
    int h;
    int slot;
    int seen;
    int err_before;
    $display("[%0d] test: pair repair case %0d", cycle, kind);
    clear_models();
    degraded_seen = '0;
    fail_closed_seen = '0;
    err_before = event_count[EV_UPDATE_DEVICE_ERROR];
    h = 84;
    c = wide_rule(h, 880 + kind, 7);
    slot = h;
    expected = REPAIR_REWRITTEN;
    if (kind != WR_FREE_VALID) place_wide(c);
    unique case (kind)
      WR_HEAD_DATA: dv_data[h] = dv_data[h] ^ WW'(2);
      WR_TAIL_MASK: begin
        dv_mask[h+1] = dv_mask[h+1] ^ WW'(4);
        slot = h + 1;
      end
      WR_TAIL_INVALID: begin
        dv_valid[h+1] = 1'b0;
        slot = h + 1;
      end
      WR_FREE_VALID: begin
        dv_valid[h+1] = 1'b1;
        slot = h + 1;
        expected = REPAIR_INVALIDATED;
      end
      WR_AGREED: begin
        slot = h + 1;
        expected = REPAIR_AGREED;
      end
      WR_RETRY: begin
        dv_data[h+1] = dv_data[h+1] ^ WW'(1);
        slot = h + 1;
        fail_skip[TCAM_WRITE_DATA] = 1;
        fail_count[TCAM_WRITE_DATA] = 1;
      end
      default: begin
        // The tail's entry is free in the shadow, so the head is rewritten alone
        sh_entry[h+1] = '0;
        dv_data[h] = dv_data[h] ^ WW'(8);
      end
    endcase
    seen = repair_results.size();
    log_q.delete();
    watch_repair = WIDE_REGION;
    @(negedge clk);
    repair_slot  = SW'(slot);
    repair_valid = 1'b1;
    while (repair_results.size() == seen) @(posedge clk);
    watch_repair = -1;
    repeat (4) @(posedge clk);
    clear_faults();
    check(repair_results[seen] == expected, $sformatf(
          "pair repair result %0d, expected %0d", repair_results[seen], expected));

    // Reference: the slot read again and its entry read, the other entry of a live pair, then
    // the pair taken down head first and rewritten tail first
    exp.push_back(mk(LG_DEV, TCAM_READ, slot, '0));
    exp.push_back(mk(LG_DEV, TCAM_READ, slot, '0));
    exp.push_back(mk(LG_ENTRY_READ, 0, slot, '0));
    if (kind == WR_FREE_VALID) begin
      exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, slot, '0));
      exp.push_back(mk(LG_FREE, FREE_FLUSH_SLOT, slot, free_value(c, 1'b0, 1'b0)));
    end else if (kind == WR_HALF_ALONE) begin
      exp.push_back(mk(LG_ENTRY_READ, 0, h + 1, '0));
      exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, h, '0));
      exp.push_back(mk(LG_ACTION, 0, h, WW'(c.action)));
      exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, h, data_word(c)));
      exp.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, h, mask_word(c)));
    end else if (kind != WR_AGREED) begin
      exp.push_back(mk(LG_ENTRY_READ, 0, slot ^ 1, '0));
      if (kind == WR_RETRY) begin
        exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, h, '0));
        exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, h + 1, '0));
        exp.push_back(mk(LG_ACTION, 0, h, WW'(c.action)));
        exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, h + 1, tail_data_word(c)));
        exp.push_back(mk(LG_DEV, TCAM_WRITE_MASK_VALID, h + 1, tail_mask_word(c)));
        exp.push_back(mk(LG_DEV, TCAM_WRITE_DATA, h, data_word(c)));
        exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, h + 1, '0));
        exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, h, '0));
      end
      exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, h, '0));
      exp.push_back(mk(LG_DEV, TCAM_INVALIDATE, h + 1, '0));
      expect_wide_install(exp, c, h);
    end
    check_log(exp, $sformatf("pair repair case %0d", kind));
    check(override.repair == '0, "pair repair override dropped");
    check(event_count[EV_UPDATE_DEVICE_ERROR] == err_before + ((kind == WR_RETRY) ? 1 : 0),
          "pair repair update errors");
    check(degraded_seen == '0, "pair repair degrades nothing");
    if (kind == WR_FREE_VALID) begin
      check(!dv_valid[h+1] && !used[h+1], "free slot of a wide region invalidated");
    end else if (kind == WR_HALF_ALONE) begin
      check(dv_valid[h] && dv_data[h] == data_word(c) && act_bank[h] == c.action,
            "half whose partner is free rewritten alone");
    end else begin
      check(wide_at(h, c), "pair holds the shadow's rule after the repair");
    end
  endtask

  // Random pair commands against a reference of live pairs, the whole region checked after each
  task automatic test_wide_random(input int count);
    cmd_t live[int];
    cmd_t c;
    atc_cpl_t r;
    int handle_next;
    int outcomes[3];
    int moves_total;
    int base;
    int pairs;
    $display("[%0d] test: %0d random pair commands", cycle, count);
    clear_models();
    handle_next = 2000;
    moves_total = 0;
    outcomes = '{0, 0, 0};
    base = int'(cfg[WIDE_REGION].base);
    pairs = int'(cfg[WIDE_REGION].size) / 2;
    for (int n = 0; n < count; n++) begin
      int choice;
      int free_heads[$];
      int live_heads[$];
      choice = main_rand(100);
      for (int p = 0; p < pairs; p++) begin
        int h;
        h = base + 2 * p;
        if (live.exists(h)) live_heads.push_back(h);
        else if (!used[h] && !used[h+1]) free_heads.push_back(h);
      end
      if (choice < 45 && free_heads.size() > 0) begin
        // Insert behind up to three pair moves, maybe with a failed write on one of them
        int m;
        int first;
        int srcs[$];
        int dsts[$];
        int fault;
        int fail_at;
        int done_moves;
        int target;
        m = (live_heads.size() == 0) ? 0 :
            main_rand((live_heads.size() < 3) ? live_heads.size() + 1 : 4);
        first = free_heads[main_rand(free_heads.size())];
        for (int i = 0; i < m; i++) begin
          int pick;
          pick = main_rand(live_heads.size());
          srcs.push_back(live_heads[pick]);
          live_heads.delete(pick);
          dsts.push_back((i == 0) ? first : srcs[i-1]);
          move_list[i] = SW'(srcs[i]);
        end
        target = (m == 0) ? first : srcs[m-1];
        c = wide_rule(target, handle_next, main_rand(256));
        handle_next++;

        // Writes are numbered across the command, two data and two mask writes a pair
        fault   = main_rand(6);
        fail_at = main_rand(m + 1);
        unique case (fault)
          0: begin
            fail_skip[TCAM_WRITE_DATA]  = 2 * fail_at + main_rand(2);
            fail_count[TCAM_WRITE_DATA] = 1;
          end
          1: begin
            fail_skip[TCAM_WRITE_MASK_VALID]  = 2 * fail_at + main_rand(2);
            fail_count[TCAM_WRITE_MASK_VALID] = 1;
            fail_taken[TCAM_WRITE_MASK_VALID] = main_rand(2);
          end
          default: begin
          end
        endcase
        done_moves = (fault <= 1) ? ((fail_at < m) ? fail_at : m) : m;
        plan_moves = m;
        plan_first_dst = first;
        run_cmd(c, r, 1'b0, done_moves);
        plan_moves = 0;
        plan_first_dst = 0;
        for (int i = 0; i < done_moves; i++) begin
          cmd_t moved;
          moved = live[srcs[i]];
          live.delete(srcs[i]);
          moved.slot = SW'(dsts[i]);
          live[dsts[i]] = moved;
        end
        moves_total += done_moves;

        // A failed head mask write that took effect commits the new pair after its read-back
        if (r.reason == RSN_OK) begin
          check(done_moves == m && (fault > 1 || fail_at == m),
                "random pair insert OK only when it may be");
          check(fault != 0, "random pair insert OK despite a failed data write");
          live[target] = c;
          outcomes[0]++;
        end else begin
          check(r.reason == RSN_DEVICE_ERROR && fault <= 1,
                "random pair insert fails on its error");
          outcomes[1]++;
        end
      end else if (live_heads.size() > 0) begin
        int h;
        h = live_heads[main_rand(live_heads.size())];
        c = live[h];
        c.extended = 1'b0;
        c.wide = main_rand(2);
        if (choice < 70) begin
          int failures;
          failures = (main_rand(4) == 0) ? 1 + main_rand(INVALIDATE_ATTEMPTS - 1) : 0;
          fail_count[TCAM_INVALIDATE] = failures;
          c.opcode = OPC_DELETE;
          run_cmd(c, r);
          check(r.reason == RSN_OK && r.slot == 16'(h), "random pair delete OK");
          live.delete(h);
          outcomes[0]++;
        end else if (choice < 85) begin
          c.opcode = OPC_MODIFY_ACTION;
          c.action = 32'(main_rand(1 << 30));
          run_cmd(c, r);
          check(r.reason == RSN_OK, "random pair modify OK");
          c.opcode = OPC_INSERT;
          c.extended = 1'b1;
          c.wide = 1'b1;
          live[h] = c;
          outcomes[0]++;
        end else begin
          cmd_t q;
          q = c;
          q.opcode = OPC_READ;
          q.wide = 1'b1;
          q.extended = 1'b1;
          run_cmd(q, r);
          check(
              r.reason == RSN_OK && r.key == 140'(c.key) && r.mask == 140'(c.mask)
                && r.action == c.action && ext_result.key == 140'(c.tail_key)
                && ext_result.mask == 140'(c.tail_mask),
              "random pair read returns both halves");
          outcomes[0]++;
        end
      end else begin
        c = wide_rule(base, handle_next, 0);
        c.reason = RSN_REGION_FULL;
        run_cmd(c, r);
        check(r.reason == RSN_REGION_FULL, "random reject");
        outcomes[2]++;
      end
      clear_faults();

      // Every live pair whole at its slots, every other pair of the region clear
      for (int p = 0; p < pairs; p++) begin
        int h;
        h = base + 2 * p;
        if (live.exists(h)) begin
          check(wide_at(h, live[h]), $sformatf("random: pair at %0d holds its rule", h));
        end else begin
          check(wide_clear(h) && !used[h] && !used[h+1], $sformatf("random: pair at %0d clear", h));
        end
      end
    end
    $display("[%0d]   outcomes: %0d ok, %0d device error, %0d rejected, %0d pair moves", cycle,
             outcomes[0], outcomes[1], outcomes[2], moves_total);
    check(moves_total > 0 && outcomes[1] > 0, "random pair mix moved pairs and met errors");
  endtask

  // Reset in the middle of a pair move, and between a command's completion and its EXTENSION's
  task automatic test_wide_reset();
    cmd_t c;
    atc_cpl_t r;
    int seen;
    int writes;
    $display("[%0d] test: reset in a pair move and between two completions", cycle);
    clear_models();
    for (int i = 0; i < 3; i++) begin
      c = wide_rule(86 - 4 * i, 1900 + i, 10 + i);
      place_wide(c);
      move_list[i] = SW'(86 - 4 * i);
    end
    c = wide_rule(78, 1903, 13);
    plan_moves = 3;
    plan_first_dst = 90;
    @(negedge clk);
    drive_plan(c);
    writes = 0;
    while (writes < 3) begin
      @(posedge clk);
      if (dev.req_valid && dev.req_ready && dev.req_op == TCAM_WRITE_MASK_VALID) writes++;
    end
    repeat (2) @(posedge clk);
    plan_moves = 0;
    plan_first_dst = 0;
    seen = cpl_log.size();
    reset_dut(3);
    check(override.busy_valid == '0 && override.busy_pair == '0, "busy pairs clear after reset");
    clear_models();
    c = wide_rule(70, 1904, 2);
    run_cmd(c, r, 1'b1);
    check(cpl_log.size() == seen + 2, "only the pair insert after reset completes, twice");
    check(r.reason == RSN_OK && wide_at(70, c), "pair insert in the first cycle after reset");

    // Reset once the command's own completion is taken, before its EXTENSION's
    c = wide_rule(72, 1905, 2);
    c.reason = RSN_DUPLICATE_HANDLE;
    seen = cpl_log.size();
    @(negedge clk);
    drive_plan(c);
    do @(posedge clk); while (!plan.ready);
    @(negedge clk);
    plan.valid = 1'b0;
    do @(negedge clk); while (!dut.cpl_extension_q);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    check(cpl_log.size() == seen + 1, "EXTENSION completion dropped by the reset");
    c = wide_rule(74, 1906, 2);
    seen = cpl_log.size();
    run_cmd(c, r, 1'b1);
    check(cpl_log.size() == seen + 2 && r.reason == RSN_OK && wide_at(74, c),
          "next pair command completes twice after the reset");
  endtask

  // ------------------------------------------------------------------
  // Table swap and batch-error events
  // ------------------------------------------------------------------
  function automatic cmd_t swap_cmd(atc_table_map_t new_map, atc_reason_e reason);
    cmd_t c;
    c = '0;
    c.opcode = OPC_SWAP;
    c.reason = reason;
    c.table_map = new_map;
    return c;
  endfunction

  // Run a SWAP that passed its checks and compare its commit and completion times with the
  // budget of 8 cycles from the start and the lookup wait from the swap point
  task automatic run_swap(input atc_table_map_t new_map, input string what);
    cmd_t c;
    atc_cpl_t r;
    int commits_before;
    atc_table_map_t map_before;
    longint unsigned start;
    longint unsigned commit_at;
    longint unsigned swap_point;
    commits_before = commit_log.size();
    map_before = map_q;
    c = swap_cmd(new_map, RSN_OK);
    run_cmd(c, r);
    start = accept_cycle;
    check(r.reason == RSN_OK, {what, ": SWAP completes OK"});
    check(
        r.slot == '0 && r.moves == '0 && r.rule_priority == '0 && r.action == '0 && r.key == '0
              && r.mask == '0,
        {what, ": SWAP completion carries index, opcode and reason only"});
    check(map_q == new_map, {what, ": new map in force"});
    if (new_map == map_before) begin
      check(commit_log.size() == commits_before, {what, ": equal map not committed"});
      $display("[%0d] %s: no commit, completion offered %0d cycles after the start", cycle, what,
               offer_cycle - start);
    end else begin
      check(commit_log.size() == commits_before + 1, {what, ": one commit"});
      if (commit_log.size() == commits_before + 1) begin
        commit_at  = commit_cycle[commits_before];
        swap_point = commit_at + 1;
        check(commit_log[commits_before] == new_map, {what, ": committed map"});
        check(commit_at > start && commit_at <= start + 8, $sformatf(
              "%s: commit %0d cycles after the start, budget 8", what, commit_at - start));
        check(offer_cycle >= swap_point + LOOKUP_WAIT, $sformatf(
              "%s: completion offered %0d cycles after the swap point, at least %0d",
              what,
              offer_cycle - swap_point,
              LOOKUP_WAIT
              ));
        $display(
            "[%0d] %s: commit %0d cycles after the start, completion offered %0d cycles after the swap point (lookup wait %0d), exec done %0d cycles after the start",
            cycle, what, commit_at - start, offer_cycle - swap_point, LOOKUP_WAIT,
            done_cycle[done_cycle.size()-1] - start);
      end
    end
  endtask

  task automatic test_swap();
    cmd_t c;
    atc_cpl_t r;
    atc_table_map_t exchanged;
    atc_table_map_t rotated;
    atc_table_map_t repeated;
    int commits_before;
    $display("[%0d] test: table swap", cycle);
    clear_models();
    exchanged = TABLE_MAP_IDENTITY;
    exchanged[0] = 3'd6;
    exchanged[6] = 3'd0;
    for (int t = 0; t < REGION_COUNT; t++) rotated[t] = REGION_W'((t + 3) % REGION_COUNT);
    repeated = '0;
    run_swap(exchanged, "SWAP of tables 0 and 6");
    run_swap(exchanged, "SWAP to the map in force");
    run_swap(rotated, "SWAP of all eight tables");
    run_swap(TABLE_MAP_IDENTITY, "SWAP back to the identity");
    check_log(log_q, "SWAPs touch no other unit");

    // Rejected SWAPs commit nothing and name no region, whatever their fields hold
    commits_before = commit_log.size();
    c = swap_cmd(repeated, RSN_BAD_TABLE_MAP);
    run_cmd(c, r);
    check(r.reason == RSN_BAD_TABLE_MAP, "SWAP with a repeated region rejected");
    c = swap_cmd(exchanged, RSN_STALE_TABLE_MAP);
    run_cmd(c, r);
    check(r.reason == RSN_STALE_TABLE_MAP, "stale SWAP rejected");
    c = swap_cmd(rotated, RSN_BATCH_FAILED);
    run_cmd(c, r);
    check(r.reason == RSN_BATCH_FAILED, "SWAP of a failed batch rejected");
    c = swap_cmd(exchanged, RSN_RESERVED_BITS);
    c.handle = HANDLE_W'(77);
    c.region = 3'd4;
    c.key = KW'(5);
    c.mask = KW'(9);
    c.action = 32'h1234;
    run_cmd(c, r);
    check(r.reason == RSN_RESERVED_BITS && r.handle == '0 && r.key == '0 && r.action == '0,
          "SWAP with reserved bits rejected with its fields zero");
    check(commit_log.size() == commits_before && map_q == TABLE_MAP_IDENTITY,
          "rejected SWAPs leave the map");
    check(batch_error_q == '0, "rejected SWAPs set no batch-error flag");
  endtask

  // Reset while a SWAP waits out the lookup latency: nothing of it completes after reset
  task automatic test_swap_reset();
    cmd_t c;
    atc_cpl_t r;
    atc_table_map_t exchanged;
    int seen;
    int commits_before;
    $display("[%0d] test: reset while a SWAP waits", cycle);
    exchanged = TABLE_MAP_IDENTITY;
    exchanged[2] = 3'd5;
    exchanged[5] = 3'd2;
    commits_before = commit_log.size();
    seen = cpl_log.size();
    c = swap_cmd(exchanged, RSN_OK);
    @(negedge clk);
    drive_plan(c);
    do @(posedge clk); while (!plan.ready);
    @(negedge clk);
    plan.valid = 1'b0;
    while (commit_log.size() == commits_before) @(posedge clk);
    repeat (3) @(posedge clk);
    reset_dut(3);
    check(map_q == TABLE_MAP_IDENTITY, "map is the identity after reset");
    c = '0;
    c.opcode = OPC_FENCE;
    run_cmd(c, r, 1'b1);
    check(cpl_log.size() == seen + 1, "only the command after reset completes");
    check(r.reason == RSN_OK && commit_log.size() == commits_before + 1,
          "fence after reset, no second commit");
  endtask

  // Batch-error events of each kind of completion; run_cmd checks every event and its time
  task automatic test_batch_events();
    cmd_t c;
    atc_cpl_t r;
    int sets_before;
    $display("[%0d] test: batch-error events", cycle);
    clear_models();

    // Rejected INSERT sets its region, a rejected READ and a FENCE set nothing
    c = route_rule(9, 41, 8);
    c.reason = RSN_REGION_FULL;
    run_cmd(c, r);
    check(batch_error_q == region_bit(2), "rejected INSERT sets its region's flag");
    c = route_rule(10, 42, 8);
    c.opcode = OPC_READ;
    c.region = 3'd3;
    c.reason = RSN_UNKNOWN_HANDLE;
    run_cmd(c, r);
    c = '0;
    c.opcode = OPC_FENCE;
    c.region = 3'd3;
    run_cmd(c, r);
    check(batch_error_q == region_bit(2), "rejected READ and FENCE set no flag");

    // A command whose table field names no region sets nothing
    c = route_rule(11, 43, 8);
    c.region = 3'd3;
    c.outside_table = 1'b1;
    c.reason = RSN_TABLE_INVALID;
    run_cmd(c, r);
    check(batch_error_q == region_bit(2), "command outside the regions sets no flag");

    // Unknown opcode found by the engine, and a device error of an ACL insert
    c = route_rule(12, 44, 8);
    c.opcode = atc_opcode_e'(8'h3C);
    c.region = 3'd3;
    run_cmd(c, r);
    check(r.reason == RSN_UNKNOWN_OPCODE, "unknown opcode rejected by the engine");
    check(batch_error_q == (region_bit(2) | region_bit(3)), "unknown opcode sets its region");
    c = acl_rule(50, 45, 3);
    fail_count[TCAM_WRITE_DATA] = 1;
    run_cmd(c, r);
    check(r.reason == RSN_DEVICE_ERROR, "device error fails the ACL insert");
    check(batch_error_q == (region_bit(2) | region_bit(3) | region_bit(5)),
          "device error sets its region");

    // A clean flush clears its own region alone
    c = '0;
    c.opcode = OPC_FLUSH_REGION;
    c.region = 3'd3;
    watch_flush = 3;
    run_cmd(c, r);
    watch_flush = -1;
    check(r.reason == RSN_OK, "flush of an empty region");
    check(batch_error_q == (region_bit(2) | region_bit(5)), "flush clears its region's flag");

    // A lost descriptor sets every flag
    sets_before = set_log.size();
    c = '0;
    c.opcode = OPC_NONE;
    c.reason = RSN_FETCH_ERROR;
    run_cmd(c, r);
    check(batch_error_q == '1 && set_log.size() == sets_before + 1, "fetch error sets every flag");
    for (int region_id = 0; region_id < REGION_COUNT; region_id++) begin
      if (cfg[region_id].enable) begin
        c = '0;
        c.opcode = OPC_FLUSH_REGION;
        c.region = REGION_W'(region_id);
        watch_flush = region_id;
        run_cmd(c, r);
        watch_flush = -1;
        check(r.reason == RSN_OK && !batch_error_q[region_id], "flush clears the flag");
      end
    end
  endtask


  // ------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------
  initial begin
    int plans_before;
    checks = 0;
    errors = 0;
    mark_cover_checks = 0;
    mark_clear_checks = 0;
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
    plan.move_count = '0;
    plan.first_dst = '0;
    plan.wide = 1'b0;
    plan.extended = 1'b0;
    plan.ext_index = '0;
    plan.tail_key = '0;
    plan.tail_mask = '0;
    plan.table_map = TABLE_MAP_IDENTITY;
    plan.batch_named = 1'b0;
    plan_moves = 0;
    plan_first_dst = 0;
    move_reads = 0;
    watch_flush = -1;
    flush_overlaps = 0;
    ready_period = 0;
    dev_extra_delay = 0;
    dev_pending_max = 0;
    watch_repair = -1;
    repair_valid = 1'b0;
    repair_slot = '0;
    enable_seen = '0;
    stray_overflows = 0;
    repair_flag_mismatches = 0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      cfg[r] = '0;
      recover_count[r] = 0;
    end
    cfg[2] = region_cfg(1'b0, 0, 40);
    cfg[3] = region_cfg(1'b0, 40, 8);
    cfg[5] = region_cfg(1'b1, 48, 16);
    cfg[WIDE_REGION] = region_cfg(1'b1, 64, 32);
    cfg[WIDE_REGION].wide = 1'b1;
    for (int i = 0; i < MOVE_MAX; i++) move_list[i] = '0;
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
    test_fence();
    test_quarantine();
    test_trie_full();
    test_insert_stuck(1'b0);
    test_insert_stuck(1'b1);
    test_insert_mask_stuck();
    test_slow_trie();
    for (int u = 0; u < 2; u++) begin
      test_slow_trie_failure(u[0], 0);
      test_slow_trie_failure(u[0], 2);
    end
    test_slow_trie_failure(1'b1, INVALIDATE_ATTEMPTS);
    test_record_backpressure();
    test_rollback_reuse();

    // Moves in both directions and region types, then each fault on a move
    test_moves(1'b0, 3, 20, 2, MV_CLEAN, 0, 1'b0, 0);
    test_moves(1'b0, 4, 5, -3, MV_CLEAN, 0, 1'b0, 0);
    test_moves(1'b1, 3, 60, 2, MV_CLEAN, 0, 1'b0, 0);
    test_moves(1'b1, 5, 50, -1, MV_CLEAN, 0, 1'b0, 0);
    test_moves(1'b0, 11, 33, 1, MV_CLEAN, 0, 1'b0, 0);
    test_moves(1'b0, 2, 30, 3, MV_CLEAN, 0, 1'b0, 40);
    for (int at = 0; at < 3; at++) begin
      for (int missing = 0; missing < 2; missing++) begin
        test_moves(1'b0, 3, 20, 2, MV_DATA_ERROR, at, missing[0], 0);
        test_moves(1'b1, 3, 60, 2, MV_MASK_ERROR, at, missing[0], 0);
      end
      test_moves(1'b0, 3, 20, 2, MV_SOURCE_STUCK, at, at[0], 0);
      test_moves(1'b1, 3, 60, 2, MV_TARGET_STUCK, at, at[0], 0);
      test_moves(1'b1, 3, 60, 2, MV_SOURCE_RETRY, at, at[0], 0);
    end
    test_move_retry();

    // Flushes, clean and with a slot that stays valid, then the recovery of that region
    test_flush(3, 0);
    test_flush(3, 2);
    test_flush(3, INVALIDATE_ATTEMPTS);
    test_flush(3, 0);
    test_flush(5, INVALIDATE_ATTEMPTS);
    test_flush(5, 1);
    test_flush(5, 3);
    check(flush_overlaps > 0, "some flush had two INVALIDATEs out at once");
    test_flush_rate();

    // Every repair outcome
    for (int k = 0; k <= RP_REWRITTEN_RETRY; k++) test_repair(repair_case_e'(k), 1'b0);
    test_repair(RP_REWRITTEN, 1'b1);
    test_repair_outside();
    test_repair_stray_full();
    check(stray_overflows == 1, "only the ninth stray slot's HOLD found the list full");
    clear_models();
    plans_before = plan_count;
    test_random();
    check(
        event_count[EV_COMMANDS_OK] + event_count[EV_COMMANDS_FAILED]
          + event_count[EV_COMMANDS_REJECTED] == plan_count,
        "one count per completion");
    check(done_count == plan_count, "one exec done per command");
    check(cpl_log.size() == plan_count, "one completion per command");
    test_reset();
    test_reset_move();

    // Double-slot rules: rejects, inserts with each write failing, deletes, modify and read
    test_wide_rejected();
    for (int k = 0; k <= WI_HEAD_STUCK; k++) test_wide_insert(wide_insert_e'(k), 1'b0);
    test_wide_insert(WI_CLEAN, 1'b1);
    test_wide_delete(0, 0, 1'b1);
    test_wide_delete(0, 0, 1'b0);
    test_wide_delete(2, 0, 1'b0);
    test_wide_delete(0, 3, 1'b0);
    test_wide_delete(INVALIDATE_ATTEMPTS, 0, 1'b0);
    test_wide_delete(0, INVALIDATE_ATTEMPTS, 1'b1);
    test_wide_modify();
    test_wide_read(1'b0, 1'b0);
    test_wide_read(1'b1, 1'b0);
    test_wide_read(1'b0, 1'b1);

    // Pair moves up and down, then a device error on every op of a pair move
    test_wide_moves(3, 90, 2, WM_CLEAN, 0, 1'b0, 0);
    test_wide_moves(4, 66, -2, WM_CLEAN, 0, 1'b0, 0);
    test_wide_moves(1, 80, 6, WM_CLEAN, 0, 1'b0, 0);
    test_wide_moves(2, 76, 4, WM_CLEAN, 0, 1'b0, 30);
    for (int f = WM_TAIL_DATA; f <= WM_TARGET_STUCK; f++) begin
      for (int at = 0; at < 3; at++) begin
        test_wide_moves(3, (at == 1) ? 70 : 90, (at == 1) ? -2 : 2, wide_move_e'(f), at, at[0], 0);
      end
    end

    // Flush of a wide region, and repairs of each half
    test_flush(WIDE_REGION, 0);
    test_flush(WIDE_REGION, INVALIDATE_ATTEMPTS);
    test_flush(WIDE_REGION, 0);
    for (int k = 0; k <= WR_HALF_ALONE; k++) test_wide_repair(wide_repair_e'(k));
    test_wide_random(RANDOM_COMMANDS / 2);
    test_wide_reset();

    // Table swap and batch-error events
    test_swap();
    test_swap_reset();
    test_batch_events();

    check(repair_flag_mismatches == 0, "repair flag high exactly while each repair ran");
    $display("mark: %0d cycles checked marked, %0d checked unmarked", mark_cover_checks,
             mark_clear_checks);
    check(mark_cover_checks > 0 && mark_clear_checks > 0, "mark checked both ways");
    check(
        dut.u_atc_shuf_chk.failures == 0 && dut.u_atc_shuf_order_chk.failures == 0
              && dut.u_atc_shuf_swap_chk.failures == 0,
        "no assertion failed");
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
