// Shadow port checker

module atc_shadow_chk
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int ENTRY_W       = 1 + REGION_W + HANDLE_W + PRIORITY_W + NODE_W + ACTION_W + 2 * KEY_WIDTH + 1,
    localparam int WORD_DATA_W = 64,
    localparam int WORD_CODE_W = WORD_DATA_W + atc_secded_check_w(WORD_DATA_W) + 1,
    localparam int ENTRY_CODE_W = ((ENTRY_W + WORD_DATA_W - 1) / WORD_DATA_W) * WORD_CODE_W,
    localparam int MAP_W = 1 + SLOT_W,
    localparam int MAP_CODE_W = MAP_W + atc_secded_check_w(MAP_W) + 1,
    localparam int ACTION_CODE_W = ACTION_W + atc_secded_check_w(ACTION_W) + 1,
    localparam int LOST_LIMIT = 8
) (
    input logic                      clk,
    input logic                      rst_n,
          atc_shadow_if.server       check_port,
          atc_shadow_if.server       shuf_port,
          atc_shadow_if.server       scrub_port,
          atc_walk_if.owner          walk,
          atc_action_if.bank         action,
          atc_init_if.shadow         init,
          atc_fault_if.source        fault,
    input logic                [7:0] corrected_pending,
    input logic                [7:0] uncorrectable_pending,
    input logic                [7:0] drop_pending,
    input logic                      flush_busy,
    input logic                      walk_busy,
    input logic                      flush_action_write,

    // RAM writes, and the ECC walk write-backs among them
    input logic                     entry_ram_write,
    input logic [       SLOT_W-1:0] entry_ram_addr,
    input logic [ ENTRY_CODE_W-1:0] entry_ram_wdata,
    input logic                     entry_walk_write,
    input logic                     handle_ram_write,
    input logic [     HANDLE_W-1:0] handle_ram_addr,
    input logic [   MAP_CODE_W-1:0] handle_ram_wdata,
    input logic                     handle_walk_write,
    input logic                     action_ram_write,
    input logic [       SLOT_W-1:0] action_ram_addr,
    input logic [ACTION_CODE_W-1:0] action_ram_wdata,
    input logic                     action_walk_write,

    // Entry RAM reads, and the read outcomes as reported
    input logic                    entry_ram_read,
    input logic                    entry_outcome_valid,
    input logic                    entry_outcome_lost,
    input logic [      SLOT_W-1:0] entry_outcome_slot,
    input logic                    entry_record,
    input logic [REGION_COUNT-1:0] degraded,

    // Internal: the remembered unreadable entries
    input logic [LOST_LIMIT-1:0]             lost_valid,
    input logic [LOST_LIMIT-1:0][SLOT_W-1:0] lost_slot
);

  localparam int RSP_LATENCY = 2;

  // Hold a request until it is taken
  property p_hold(valid, ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_stable(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  // Answer every read exactly once at the fixed latency
  property p_answer(valid, ready, write, rsp_valid);
    @(posedge clk) disable iff (!rst_n) valid && ready && !write |-> ##RSP_LATENCY rsp_valid;
  endproperty

  property p_asked(valid, ready, write, rsp_valid);
    @(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(
        valid && ready && !write, RSP_LATENCY
    );
  endproperty

  // Entry ports
  a_check_entry_hold :
  assert property (p_hold(check_port.entry_req_valid, check_port.entry_req_ready));
  a_shuf_entry_hold :
  assert property (p_hold(shuf_port.entry_req_valid, shuf_port.entry_req_ready));
  a_check_entry_stable :
  assert property (p_stable(
      check_port.entry_req_valid,
      check_port.entry_req_ready,
      {
        check_port.entry_req_write,
        check_port.entry_req_slot,
        check_port.entry_wr_valid,
        check_port.entry_wr_region,
        check_port.entry_wr_key,
        check_port.entry_wr_mask,
        check_port.entry_wr_action,
        check_port.entry_wr_handle,
        check_port.entry_wr_priority,
        check_port.entry_wr_node
      }
  ));
  a_shuf_entry_stable :
  assert property (p_stable(
      shuf_port.entry_req_valid,
      shuf_port.entry_req_ready,
      {
        shuf_port.entry_req_write,
        shuf_port.entry_req_slot,
        shuf_port.entry_wr_valid,
        shuf_port.entry_wr_region,
        shuf_port.entry_wr_key,
        shuf_port.entry_wr_mask,
        shuf_port.entry_wr_action,
        shuf_port.entry_wr_handle,
        shuf_port.entry_wr_priority,
        shuf_port.entry_wr_node
      }
  ));
  a_check_entry_answer :
  assert property (p_answer(
      check_port.entry_req_valid,
      check_port.entry_req_ready,
      check_port.entry_req_write,
      check_port.entry_rsp_valid
  ));
  a_shuf_entry_answer :
  assert property (p_answer(
      shuf_port.entry_req_valid,
      shuf_port.entry_req_ready,
      shuf_port.entry_req_write,
      shuf_port.entry_rsp_valid
  ));
  a_check_entry_asked :
  assert property (p_asked(
      check_port.entry_req_valid,
      check_port.entry_req_ready,
      check_port.entry_req_write,
      check_port.entry_rsp_valid
  ));
  a_shuf_entry_asked :
  assert property (p_asked(
      shuf_port.entry_req_valid,
      shuf_port.entry_req_ready,
      shuf_port.entry_req_write,
      shuf_port.entry_rsp_valid
  ));

  // Scrub entry port, reads only, behind the other two
  a_scrub_entry_hold :
  assert property (p_hold(scrub_port.entry_req_valid, scrub_port.entry_req_ready));
  a_scrub_entry_stable :
  assert property (p_stable(
      scrub_port.entry_req_valid, scrub_port.entry_req_ready, scrub_port.entry_req_slot
  ));
  a_scrub_entry_answer :
  assert property (p_answer(
      scrub_port.entry_req_valid,
      scrub_port.entry_req_ready,
      scrub_port.entry_req_write,
      scrub_port.entry_rsp_valid
  ));
  a_scrub_entry_asked :
  assert property (p_asked(
      scrub_port.entry_req_valid,
      scrub_port.entry_req_ready,
      scrub_port.entry_req_write,
      scrub_port.entry_rsp_valid
  ));
  a_scrub_reads_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_port.entry_req_valid |-> !scrub_port.entry_req_write);
  a_scrub_behind_others :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_port.entry_req_ready |-> !shuf_port.entry_req_valid && !check_port.entry_req_valid);
  a_scrub_no_handle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !scrub_port.handle_req_valid && !scrub_port.flush_req_valid);

  // Flush handshake, one sweep at a time, with every port held meanwhile
  logic flush_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pending_q <= 1'b0;
    end else if (shuf_port.flush_req_valid && shuf_port.flush_req_ready) begin
      flush_pending_q <= 1'b1;
    end else if (shuf_port.flush_rsp_valid) begin
      flush_pending_q <= 1'b0;
    end
  end

  a_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      shuf_port.flush_req_valid && !shuf_port.flush_req_ready |=> shuf_port.flush_req_valid &&
      $stable(
      shuf_port.flush_req_region
  ));
  a_flush_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_pending_q |-> !shuf_port.flush_req_ready);
  a_flush_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) shuf_port.flush_rsp_valid |-> flush_pending_q);
  a_flush_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      shuf_port.flush_rsp_valid |=> !shuf_port.flush_rsp_valid);
  a_flush_holds_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_busy |-> !(check_port.entry_req_ready || shuf_port.entry_req_ready ||
                       scrub_port.entry_req_ready || check_port.handle_req_ready ||
                       shuf_port.handle_req_ready || walk.req_ready));

  // ECC walk, one row at a time, locked against the entry and handle ports
  logic walk_pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_pending_q <= 1'b0;
    end else if (walk.req_valid && walk.req_ready) begin
      walk_pending_q <= 1'b1;
    end else if (walk.rsp_valid) begin
      walk_pending_q <= 1'b0;
    end
  end

  a_walk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk.req_valid && !walk.req_ready |=> walk.req_valid && $stable(
      {walk.req_ram, walk.req_row}
  ));
  // Bound the handle map by its own row count, which does not follow the slot count
  a_walk_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk.req_valid |->
      ((walk.req_ram == WALK_SHADOW || walk.req_ram == WALK_ACTION) &&
       (32'(walk.req_row) < SLOT_COUNT)) ||
      ((walk.req_ram == WALK_HANDLE) && (32'(walk.req_row) < HANDLE_COUNT)));
  a_walk_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) walk_pending_q |-> !walk.req_ready);
  a_walk_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) walk.rsp_valid |-> walk_pending_q);
  a_walk_rsp_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) walk.rsp_valid |-> $onehot0(
      {walk.rsp_corrected, walk.rsp_uncorrectable, walk.rsp_dropped}
  ));
  a_walk_locks_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_busy |-> !(check_port.entry_req_ready || shuf_port.entry_req_ready ||
                      scrub_port.entry_req_ready || check_port.handle_req_ready ||
                      shuf_port.handle_req_ready));

  // Never run a flush and a walk together, whichever RAM the walk reads
  a_flush_walk_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(flush_pending_q && walk_pending_q));

  // Clear action words only in a free cycle of the bank's write port
  a_flush_action_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_action_write |-> flush_pending_q && !action.wr_valid);

  // Keep every ECC tally below its limit, so the counters stay exact
  a_tallies_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (corrected_pending < 8'd224) && (uncorrectable_pending < 8'd224) && (drop_pending < 8'd224))
  else $error("shadow: ECC tally close to overflow");

  // Handle map ports
  a_check_handle_hold :
  assert property (p_hold(check_port.handle_req_valid, check_port.handle_req_ready));
  a_shuf_handle_hold :
  assert property (p_hold(shuf_port.handle_req_valid, shuf_port.handle_req_ready));
  a_check_handle_stable :
  assert property (p_stable(
      check_port.handle_req_valid,
      check_port.handle_req_ready,
      {
        check_port.handle_req_write,
        check_port.handle_req_handle,
        check_port.handle_wr_mapped,
        check_port.handle_wr_slot
      }
  ));
  a_shuf_handle_stable :
  assert property (p_stable(
      shuf_port.handle_req_valid,
      shuf_port.handle_req_ready,
      {
        shuf_port.handle_req_write,
        shuf_port.handle_req_handle,
        shuf_port.handle_wr_mapped,
        shuf_port.handle_wr_slot
      }
  ));
  a_check_handle_answer :
  assert property (p_answer(
      check_port.handle_req_valid,
      check_port.handle_req_ready,
      check_port.handle_req_write,
      check_port.handle_rsp_valid
  ));
  a_shuf_handle_answer :
  assert property (p_answer(
      shuf_port.handle_req_valid,
      shuf_port.handle_req_ready,
      shuf_port.handle_req_write,
      shuf_port.handle_rsp_valid
  ));
  a_check_handle_asked :
  assert property (p_asked(
      check_port.handle_req_valid,
      check_port.handle_req_ready,
      check_port.handle_req_write,
      check_port.handle_rsp_valid
  ));
  a_shuf_handle_asked :
  assert property (p_asked(
      shuf_port.handle_req_valid,
      shuf_port.handle_req_ready,
      shuf_port.handle_req_write,
      shuf_port.handle_rsp_valid
  ));

  // Grant one port at a time, none during the init sweep
  a_entry_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(check_port.entry_req_ready && shuf_port.entry_req_valid));
  a_handle_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(check_port.handle_req_ready && shuf_port.handle_req_valid));
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init.shadow_done |-> !(check_port.entry_req_ready || shuf_port.entry_req_ready ||
                              check_port.handle_req_ready || shuf_port.handle_req_ready));

  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  a_init_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n || (reset_history_q != 2'b11)) init.shadow_done |=> init.shadow_done);

  // Keep ready low in reset, and every valid from its second cycle
  a_reset_no_ready :
  assert property (@(posedge clk) !rst_n |-> !(check_port.entry_req_ready ||
      shuf_port.entry_req_ready || check_port.handle_req_ready || shuf_port.handle_req_ready ||
      scrub_port.entry_req_ready || shuf_port.flush_req_ready || walk.req_ready));
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> rst_n || !(init.shadow_done || fault.rec_valid ||
      check_port.entry_rsp_valid || shuf_port.entry_rsp_valid || check_port.handle_rsp_valid ||
      shuf_port.handle_rsp_valid));

  // Use the action bank only after the sweep
  a_action_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init.shadow_done |-> !(action.wr_valid || action.rd_valid));

  // Hold a fault record until it is taken
  a_fault_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault.rec_valid && !fault.rec_ready |=> fault.rec_valid && $stable(
      fault.rec
  ));

  // Only the update engine flushes, and the scrub only reads entries
  a_flush_from_shuf_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !check_port.flush_req_valid && !scrub_port.flush_req_valid)
  else $error("shadow: flush request from the check stage or the scrub");

  a_scrub_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(scrub_port.entry_req_valid && scrub_port.entry_req_write) && !scrub_port.handle_req_valid)
  else $error("shadow: scrub port write or handle map request");

  // Newest word written to each row of the entries, the handle map and the action bank. The
  // arrays take blocking writes after every read of the cycle, because the simulator does not
  // schedule nonblocking writes to their elements.
  logic [ ENTRY_CODE_W-1:0] entry_newest   [int unsigned];
  logic [   MAP_CODE_W-1:0] handle_newest  [int unsigned];
  logic [ACTION_CODE_W-1:0] action_newest  [int unsigned];
  logic                     entry_check_q;
  logic                     entry_same_q;
  logic                     handle_check_q;
  logic                     handle_same_q;
  logic                     action_check_q;
  logic                     action_same_q;

  always_ff @(posedge clk) begin
    // Compare each walk write-back with the newest word of its row
    entry_check_q <= rst_n && entry_walk_write;
    entry_same_q <= !entry_newest.exists(
        int'(entry_ram_addr)
    ) || (entry_newest[int'(entry_ram_addr)] == entry_ram_wdata);
    handle_check_q <= rst_n && handle_walk_write;
    handle_same_q <= !handle_newest.exists(
        int'(handle_ram_addr)
    ) || (handle_newest[int'(handle_ram_addr)] == handle_ram_wdata);
    action_check_q <= rst_n && action_walk_write;
    action_same_q <= !action_newest.exists(
        int'(action_ram_addr)
    ) || (action_newest[int'(action_ram_addr)] == action_ram_wdata);

    // Record every write
    if (entry_ram_write) begin
      entry_newest[int'(entry_ram_addr)] = entry_ram_wdata;
    end
    if (handle_ram_write) begin
      handle_newest[int'(handle_ram_addr)] = handle_ram_wdata;
    end
    if (action_ram_write) begin
      action_newest[int'(action_ram_addr)] = action_ram_wdata;
    end
  end

  // A write-back of the ECC walk writes the newest word of its row, so it never undoes a
  // newer write
  a_entry_walk_newest :
  assert property (@(posedge clk) disable iff (!rst_n) entry_check_q |-> entry_same_q)
  else $error("shadow: walk write-back differs from the newest word of its entry row");

  a_handle_walk_newest :
  assert property (@(posedge clk) disable iff (!rst_n) handle_check_q |-> handle_same_q)
  else $error("shadow: walk write-back differs from the newest word of its handle row");

  a_action_walk_newest :
  assert property (@(posedge clk) disable iff (!rst_n) action_check_q |-> action_same_q)
  else $error("shadow: walk write-back differs from the newest word of its action row");

  // Tail bit of the newest entry written to each row: a port's tail bit of a valid entry, kept by
  // a walk write-back, and cleared by every other write (the start-up sweep and a flush)
  logic tail_newest    [int unsigned];
  logic tail_known_q;
  logic tail_expect_q;
  logic tail_known_qq;
  logic tail_expect_qq;

  always_ff @(posedge clk) begin
    tail_known_q   <= rst_n && entry_ram_read && tail_newest.exists(int'(entry_ram_addr));
    tail_expect_q  <= tail_newest.exists(int'(entry_ram_addr)) && tail_newest[int'(entry_ram_addr)];
    tail_known_qq  <= tail_known_q;
    tail_expect_qq <= tail_expect_q;
    if (shuf_port.entry_req_valid && shuf_port.entry_req_ready && shuf_port.entry_req_write) begin
      tail_newest[int'(shuf_port.entry_req_slot)] = shuf_port.entry_wr_valid &&
          shuf_port.entry_wr_tail;
    end else if (check_port.entry_req_valid && check_port.entry_req_ready &&
                 check_port.entry_req_write) begin
      tail_newest[int'(check_port.entry_req_slot)] = check_port.entry_wr_valid &&
          check_port.entry_wr_tail;
    end else if (entry_ram_write && !entry_walk_write) begin
      tail_newest[int'(entry_ram_addr)] = 1'b0;
    end
  end

  // Return the stored tail bit of a readable entry on the port that asked
  a_check_tail_round_trip :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_port.entry_rsp_valid && !check_port.entry_rsp_uncorrectable && tail_known_qq |->
      check_port.entry_rsp_tail == tail_expect_qq)
  else $error("shadow: tail bit on the check port differs from the one written");

  a_shuf_tail_round_trip :
  assert property (@(posedge clk) disable iff (!rst_n)
      shuf_port.entry_rsp_valid && !shuf_port.entry_rsp_uncorrectable && tail_known_qq |->
      shuf_port.entry_rsp_tail == tail_expect_qq)
  else $error("shadow: tail bit on the shuffler port differs from the one written");

  a_scrub_tail_round_trip :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_port.entry_rsp_valid && !scrub_port.entry_rsp_uncorrectable && tail_known_qq |->
      scrub_port.entry_rsp_tail == tail_expect_qq)
  else $error("shadow: tail bit on the scrub port differs from the one written");

  // Reported unreadable entries, at most LOST_LIMIT of them, each forgotten when its row is
  // written or read clean, and all forgotten when a region leaves degraded. Writes are taken two
  // cycles late, in step with the read outcomes.
  int unsigned                    lost_slots      [$];
  logic                           write_q;
  logic                           write_qq;
  logic        [      SLOT_W-1:0] write_slot_q;
  logic        [      SLOT_W-1:0] write_slot_qq;
  logic                           record_check_q;
  logic                           record_expect_q;
  logic                           record_seen_q;
  logic                           outcome_clash_q;
  logic        [REGION_COUNT-1:0] degraded_q;

  always_ff @(posedge clk) begin
    int found[$];
    if (!rst_n) begin
      write_q <= 1'b0;
      write_qq <= 1'b0;
      record_check_q <= 1'b0;
      outcome_clash_q <= 1'b0;
      degraded_q <= '0;
      lost_slots.delete();
    end else begin
      write_q <= entry_ram_write;
      write_qq <= write_q;
      write_slot_q <= entry_ram_addr;
      write_slot_qq <= write_slot_q;
      outcome_clash_q <= write_qq && entry_outcome_valid;

      found = lost_slots.find_first_index(x) with (x == int'(entry_outcome_slot));
      record_check_q <= entry_outcome_valid;
      record_expect_q <= entry_outcome_lost && (found.size() == 0);
      record_seen_q <= entry_record;
      degraded_q <= degraded;

      if ((degraded_q & ~degraded) != '0) begin
        lost_slots.delete();
      end else if (write_qq) begin
        found = lost_slots.find_first_index(x) with (x == int'(write_slot_qq));
        if (found.size() != 0) lost_slots.delete(found[0]);
      end else if (entry_outcome_valid && !entry_outcome_lost) begin
        if (found.size() != 0) lost_slots.delete(found[0]);
      end else if (entry_outcome_valid && found.size() == 0 && lost_slots.size() < LOST_LIMIT) begin
        lost_slots.push_back(int'(entry_outcome_slot));
      end
    end
  end

  // Queue one ECC_SHADOW record per unreadable spell of an entry, and one on every read of an
  // entry found while the limit is reached
  a_shadow_record_once :
  assert property (@(posedge clk) disable iff (!rst_n) record_check_q |->
      record_seen_q == record_expect_q)
  else
    $error(
        "shadow: ECC_SHADOW record %0s for an entry %0s",
        $sampled(
            record_seen_q
        ) ? "queued" : "missing",
        $sampled(
            record_expect_q
        ) ? "not yet reported" : "already reported and still unreadable"
    );

  a_shadow_record_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) entry_record |-> entry_outcome_valid &&
      entry_outcome_lost);

  // Remember an entry at most once
  for (genvar first = 0; first < LOST_LIMIT; first++) begin : g_lost
    for (genvar second = first + 1; second < LOST_LIMIT; second++) begin : g_other
      a_lost_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(lost_valid[first] && lost_valid[second] && lost_slot[first] == lost_slot[second]));
    end
  end

  // A write and a read outcome never reach the report stage together
  a_outcome_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !outcome_clash_q);

endmodule
