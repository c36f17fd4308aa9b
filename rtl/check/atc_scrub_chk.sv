// Scrub checker

module atc_scrub_chk
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int COMPARE_DEPTH = 4,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int WALK_COUNT = 3,
    localparam int BUSY_COUNT = 2
) (
    input logic clk,
    input logic rst_n,

    input logic scrub_enable,
    input logic init_done,
    input logic [REGION_COUNT-1:0] degraded,
    input logic [BUSY_COUNT-1:0] busy_valid,
    input logic [BUSY_COUNT-1:0][11:0] busy_slot,
    input logic [BUSY_COUNT-1:0] busy_pair,

    // Device reads
    input logic                 dev_req_valid,
    input logic                 dev_req_ready,
    input logic [TCAM_OP_W-1:0] dev_req_op,
    input logic [   SLOT_W-1:0] dev_req_index,
    input logic                 dev_req_word_sel,

    // Shadow reads
    input logic              shadow_req_valid,
    input logic              shadow_req_ready,
    input logic              shadow_req_write,
    input logic [SLOT_W-1:0] shadow_req_slot,
    input logic              shadow_handle_valid,
    input logic              shadow_flush_valid,

    // Repairs
    input logic                            repair_req_valid,
    input logic                            repair_req_ready,
    input logic        [       SLOT_W-1:0] repair_req_slot,
    input logic        [SCRUB_CAUSE_W-1:0] repair_req_cause,
    input logic                            repair_done_valid,
    input atc_repair_e                     repair_done_result,
    input logic        [     REGION_W-1:0] repair_region,
    input logic                            repair_region_known,

    // Walks
    input logic          [WALK_COUNT-1:0]                 walk_req_valid,
    input logic          [WALK_COUNT-1:0]                 walk_req_ready,
    input atc_walk_ram_e [WALK_COUNT-1:0]                 walk_req_ram,
    input logic          [WALK_COUNT-1:0][WALK_ROW_W-1:0] walk_req_row,
    input logic          [WALK_COUNT-1:0]                 walk_rsp_valid,

    // Fault records and events
    input logic                          rec_valid,
    input logic                          rec_ready,
    input atc_fault_t                    rec,
    input logic                          rec_drop,
    input logic       [ EVENT_COUNT-1:0] event_strobe,
    input logic       [REGION_COUNT-1:0] degrade,
    input logic       [REGION_COUNT-1:0] fail_close,
    input logic       [REGION_COUNT-1:0] recover,

    // Internal: finished comparisons and the compare depth
    input logic                           mismatch_valid,
    input logic                           report_valid,
    input logic                           report_unreadable,
    input logic                           note_clear_busy,
    input logic                           pass_done,
    input logic [             SLOT_W-1:0] head_slot,
    input logic [$clog2(COMPARE_DEPTH):0] in_flight,

    // Internal: a slot leaves the compare, and whether its words were compared
    input logic retire,
    input logic retire_compared
);

  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(SLOT_COUNT - 1);

  default clocking @(posedge clk);
  endclocking

  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  default disable iff (!rst_n || (reset_history_q != 2'b11));

  // Track the requests in progress
  logic                          dev_held_q;
  logic                          last_data_q;
  logic [      SLOT_W-1:0]       last_index_q;
  logic                          repair_held_q;
  logic                          repair_open_q;
  logic [  WALK_COUNT-1:0]       walk_open_q;
  logic                          dev_accept;
  logic                          repair_accept;
  logic                          new_repair;
  logic                          busy_before;
  logic [  BUSY_COUNT-1:0]       busy_valid_q;
  logic [  BUSY_COUNT-1:0][11:0] busy_slot_q;
  logic [  BUSY_COUNT-1:0]       busy_pair_q;
  logic [REGION_COUNT-1:0]       degraded_q;
  logic                          run_q;

  assign dev_accept = dev_req_valid && dev_req_ready;
  assign repair_accept = repair_req_valid && repair_req_ready;
  assign new_repair = repair_req_valid && !repair_held_q;

  always_ff @(posedge clk) begin
    busy_valid_q <= busy_valid;
    busy_slot_q  <= busy_slot;
    busy_pair_q  <= busy_pair;
    degraded_q   <= degraded;
    run_q        <= scrub_enable && init_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dev_held_q    <= 1'b0;
      last_data_q   <= 1'b0;
      last_index_q  <= '0;
      repair_held_q <= 1'b0;
      repair_open_q <= 1'b0;
      walk_open_q   <= '0;
    end else begin
      dev_held_q    <= dev_req_valid && !dev_req_ready;
      repair_held_q <= repair_req_valid && !repair_req_ready;
      if (dev_accept) begin
        last_data_q  <= (dev_req_word_sel == WORD_SEL_DATA);
        last_index_q <= dev_req_index;
      end
      if (repair_accept) begin
        repair_open_q <= 1'b1;
      end else if (repair_done_valid) begin
        repair_open_q <= 1'b0;
      end
      for (int w = 0; w < WALK_COUNT; w++) begin
        if (walk_req_valid[w] && walk_req_ready[w] && !walk_rsp_valid[w]) begin
          walk_open_q[w] <= 1'b1;
        end else if (walk_rsp_valid[w]) begin
          walk_open_q[w] <= 1'b0;
        end
      end
    end
  end

  logic repair_unreadable;

  // A busy entry covers its slot, or both slots of its aligned pair
  function automatic logic busy_covers(
      input logic [BUSY_COUNT-1:0] valid, input logic [BUSY_COUNT-1:0][11:0] slot,
      input logic [BUSY_COUNT-1:0] pair, input logic [SLOT_W-1:0] probe);
    for (int b = 0; b < BUSY_COUNT; b++) begin
      if (valid[b] && (slot[b] == 12'(probe) || (pair[b] && (slot[b] >> 1) == (12'(probe) >> 1))))
      begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Slot busy in the cycle before, against the slot requested now
  assign busy_before = busy_covers(busy_valid_q, busy_slot_q, busy_pair_q, repair_req_slot);

  // Device reads are READs, held until taken, started only while enabled
  a_dev_read_only :
  assert property (dev_req_valid |-> dev_req_op == TCAM_READ);
  a_dev_hold :
  assert property (dev_req_valid && !dev_req_ready |=> dev_req_valid && $stable(
      dev_req_index
  ) && $stable(
      dev_req_word_sel
  ));
  a_dev_start :
  assert property (dev_req_valid && !dev_held_q && dev_req_word_sel == WORD_SEL_DATA |-> run_q);

  // Each slot is read as a data word and then a mask word
  a_dev_mask_follows_data :
  assert property (dev_accept && dev_req_word_sel == WORD_SEL_MASK |->
                   last_data_q && dev_req_index == last_index_q);
  a_dev_data_follows_mask :
  assert property (dev_accept && dev_req_word_sel == WORD_SEL_DATA |-> !last_data_q);

  // Shadow reads only, held until taken
  a_shadow_read_only :
  assert property (!(shadow_req_valid && shadow_req_write) && !shadow_handle_valid &&
                   !shadow_flush_valid);
  a_shadow_hold :
  assert property (shadow_req_valid && !shadow_req_ready |=> shadow_req_valid && $stable(
      shadow_req_slot
  ));

  // One repair at a time, held until taken
  a_repair_hold :
  assert property (repair_req_valid && !repair_req_ready |=> repair_req_valid && $stable(
      repair_req_slot
  ) && $stable(
      repair_req_cause
  ));
  a_repair_one :
  assert property (repair_req_valid |-> !repair_open_q);
  a_repair_done_expected :
  assert property (repair_done_valid |-> repair_open_q);
  // A request without cause bits is a slot whose shadow entry could not be read
  assign repair_unreadable = repair_req_cause == '0;

  // Never ask to repair a busy slot, nor a slot of a degraded region unless its entry is unreadable
  a_repair_not_busy :
  assert property (new_repair |-> !busy_before);
  a_repair_not_degraded :
  assert property (new_repair && !repair_unreadable |->
                   !(repair_region_known && degraded_q[repair_region]));

  // Walks: one row per owner at a time, held until taken
  for (genvar w = 0; w < WALK_COUNT; w++) begin : g_walk
    a_walk_hold :
    assert property (walk_req_valid[w] && !walk_req_ready[w] |=> walk_req_valid[w] && $stable(
        walk_req_ram[w]
    ) && $stable(
        walk_req_row[w]
    ));
    a_walk_one :
    assert property (walk_req_valid[w] |-> !walk_open_q[w]);
    a_walk_response :
    assert property (walk_rsp_valid[w] |-> walk_open_q[w] ||
                     (walk_req_valid[w] && walk_req_ready[w]));
    a_walk_after_init :
    assert property (!init_done |-> !walk_req_valid[w]);
  end

  // Nothing is asked of the device, the shadow or the update engine before start-up ends
  a_quiet_before_init :
  assert property (!init_done |-> !dev_req_valid && !shadow_req_valid && !repair_req_valid);

  // Records held until taken, never dropped, no region requests
  a_record_hold :
  assert property (rec_valid && !rec_ready |=> rec_valid && $stable(rec));
  a_record_kind :
  assert property (rec_valid |-> rec.code == FLT_SCRUB_MISMATCH || rec.code == FLT_SCRUB_REPAIR ||
                   rec.code == FLT_SCRUB_UNREADABLE);
  a_no_drop :
  assert property (!rec_drop);
  a_no_region_requests :
  assert property (degrade == '0 && fail_close == '0 && recover == '0);
  a_mismatch_record :
  assert property (report_valid |=> rec_valid);

  // A record only for a mismatch or an unreadable entry, and none while reported slots are cleared
  a_report_cause :
  assert property (report_valid |-> mismatch_valid || report_unreadable);
  a_report_not_in_clear :
  assert property (report_valid |-> !note_clear_busy);

  // Event strobes, one per event and only the scrub's own
  a_event_reads :
  assert property (event_strobe[EV_SCRUB_READS] == $past(dev_accept));
  a_event_mismatches :
  assert property (event_strobe[EV_SCRUB_MISMATCHES] == $past(mismatch_valid));
  a_event_repairs :
  assert property (event_strobe[EV_SCRUB_REPAIRS] == $past(
      repair_done_valid && repair_open_q &&
      (repair_done_result == REPAIR_REWRITTEN || repair_done_result == REPAIR_INVALIDATED)
  ));
  a_event_passes :
  assert property (event_strobe[EV_SCRUB_PASSES] == $past(pass_done));
  a_event_own :
  assert property ((event_strobe & ~((EVENT_COUNT'(1) << EV_SCRUB_READS) |
                                     (EVENT_COUNT'(1) << EV_SCRUB_MISMATCHES) |
                                     (EVENT_COUNT'(1) << EV_SCRUB_REPAIRS) |
                                     (EVENT_COUNT'(1) << EV_SCRUB_PASSES))) == '0);
  a_pass_last_slot :
  assert property (pass_done |-> head_slot == SLOT_LAST);

  // Slots from their data READ to their retire, oldest first, each with whether a busy entry
  // covered it on any cycle of that window
  logic [SLOT_W-1:0] window_slot   [$];
  logic              window_busy   [$];
  logic              front_busy_q;
  logic [SLOT_W-1:0] front_slot_q;
  logic              front_valid_q;
  logic              compared_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_slot.delete();
      window_busy.delete();
      compared_q <= 1'b0;
    end else begin
      for (int k = 0; k < window_busy.size(); k++) begin
        window_busy[k] |= busy_covers(busy_valid, busy_slot, busy_pair, window_slot[k]);
      end
      compared_q <= retire && retire_compared;
      front_valid_q <= window_slot.size() != 0;
      if (window_slot.size() != 0) begin
        front_slot_q <= window_slot[0];
        front_busy_q <= window_busy[0];
      end
      if (retire && window_slot.size() != 0) begin
        window_slot.pop_front();
        window_busy.pop_front();
      end
      if (dev_accept && dev_req_word_sel == WORD_SEL_DATA) begin
        window_slot.push_back(dev_req_index);
        window_busy.push_back(busy_covers(busy_valid, busy_slot, busy_pair, dev_req_index));
      end
    end
  end

  // Never compare a slot that a busy slot or busy pair covered while it was read
  a_busy_never_compared :
  assert property (compared_q |-> front_valid_q && front_slot_q == $past(
      head_slot
  ) && !front_busy_q)
  else $error("scrub: slot %0d compared although an update had it busy", $sampled(front_slot_q));

  // Compare pipeline depth
  a_in_flight :
  assert property (in_flight <= ($clog2(COMPARE_DEPTH) + 1)'(COMPARE_DEPTH));

endmodule
