// Shadow ECC events and fault records

module atc_shadow_report
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter  int WORD_COUNT = 6,
    parameter  int LOST_DEPTH = 8,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  atc_region_cfg_t    [REGION_COUNT-1:0] region_cfg,
    input  logic               [REGION_COUNT-1:0] region_degraded,
    input  logic                                  entry_valid,
    input  logic               [  WORD_COUNT-1:0] entry_corrected,
    input  logic               [  WORD_COUNT-1:0] entry_uncorrectable,
    input  logic               [      SLOT_W-1:0] entry_slot,
    input  logic                                  entry_region_known,
    input  logic               [    REGION_W-1:0] entry_region,
    input  logic                                  entry_written,
    input  logic               [      SLOT_W-1:0] entry_written_slot,
    input  logic                                  handle_valid,
    input  logic                                  handle_repair,
    input  logic                                  handle_corrected,
    input  logic                                  handle_uncorrectable,
    input  logic               [    HANDLE_W-1:0] handle_index,
    input  logic                                  action_corrected,
    input  logic                                  action_uncorrectable,
    input  logic                                  lookup_uncorrectable,
    input  logic               [      SLOT_W-1:0] action_slot,
    input  logic                                  action_region_known,
    input  logic               [    REGION_W-1:0] action_region,
    output logic                                  backlog_high,
           atc_fault_if.source                    fault
);

  // A tally at or above half its range holds new reads until it drains
  localparam int PENDING_W = 8;
  localparam int INCREMENT_W = $clog2(WORD_COUNT + 4);
  localparam int SOURCE_COUNT = 3;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int FAULT_SLOT_W = 12;
  localparam int RANGE_W = 14;

  logic       [  INCREMENT_W-1:0]                  corrected_increment;
  logic       [  INCREMENT_W-1:0]                  uncorrectable_increment;
  logic       [  INCREMENT_W-1:0]                  drop_increment;
  logic       [  INCREMENT_W-1:0]                  corrected_increment_q;
  logic       [  INCREMENT_W-1:0]                  uncorrectable_increment_q;
  logic       [  INCREMENT_W-1:0]                  drop_increment_q;
  logic       [    PENDING_W-1:0]                  corrected_pending_q;
  logic       [    PENDING_W-1:0]                  uncorrectable_pending_q;
  logic       [    PENDING_W-1:0]                  drop_pending_q;
  logic                                            corrected_strobe;
  logic                                            uncorrectable_strobe;
  logic                                            drop_strobe;
  logic       [    PENDING_W-1:0]                  corrected_pending_next;
  logic       [    PENDING_W-1:0]                  uncorrectable_pending_next;
  logic       [    PENDING_W-1:0]                  drop_pending_next;

  logic       [ SOURCE_COUNT-1:0]                  push;
  atc_fault_t [ SOURCE_COUNT-1:0]                  record;
  logic       [ SOURCE_COUNT-1:0]                  accept;
  logic       [ SOURCE_COUNT-1:0][QUEUE_PTR_W-1:0] offset;
  atc_fault_t                                      queue_q                    [QUEUE_DEPTH];
  logic       [  QUEUE_PTR_W-1:0]                  write_ptr_q;
  logic       [  QUEUE_PTR_W-1:0]                  read_ptr_q;
  logic       [QUEUE_COUNT_W-1:0]                  count_q;
  logic       [QUEUE_COUNT_W-1:0]                  accept_count;
  logic                                            pop;
  logic       [ REGION_COUNT-1:0]                  degrade_next;
  logic                                            slot_region_known;
  logic       [     REGION_W-1:0]                  slot_region;
  logic                                            shadow_region_known;
  logic       [     REGION_W-1:0]                  shadow_region;
  logic       [ REGION_COUNT-1:0]                  degrade_q;

  // Unreadable entries already reported
  logic       [   LOST_DEPTH-1:0]                  lost_valid_q;
  logic       [   LOST_DEPTH-1:0][     SLOT_W-1:0] lost_slot_q;
  logic       [   LOST_DEPTH-1:0]                  lost_read_hit;
  logic       [   LOST_DEPTH-1:0]                  lost_write_hit;
  logic       [   LOST_DEPTH-1:0]                  lost_free;
  logic                                            entry_lost;
  logic                                            entry_clean;
  logic                                            entry_known;
  logic       [ REGION_COUNT-1:0]                  degraded_q;
  logic                                            region_recovered;

  // Count every corrected and uncorrectable codeword
  always_comb begin
    corrected_increment = INCREMENT_W'(handle_corrected) + INCREMENT_W'(action_corrected);
    uncorrectable_increment = INCREMENT_W'(handle_uncorrectable) +
        INCREMENT_W'(action_uncorrectable) + INCREMENT_W'(lookup_uncorrectable);
    for (int word = 0; word < WORD_COUNT; word++) begin
      corrected_increment += INCREMENT_W'(entry_corrected[word]);
      uncorrectable_increment += INCREMENT_W'(entry_uncorrectable[word]);
    end
  end

  // Register the increments before the tallies, since the ECC flags come late in the
  // cycle from the RAM reads. The half-range hold leaves room for the extra cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_increment_q <= '0;
      uncorrectable_increment_q <= '0;
      drop_increment_q <= '0;
    end else begin
      corrected_increment_q <= corrected_increment;
      uncorrectable_increment_q <= uncorrectable_increment;
      drop_increment_q <= drop_increment;
    end
  end

  // Drain each tally one strobe per cycle
  function automatic logic [PENDING_W:0] tally(logic [PENDING_W-1:0] pending,
                                               logic [INCREMENT_W-1:0] increment);
    logic [PENDING_W-1:0] total;
    logic                 strobe;
    total  = pending + PENDING_W'(increment);
    strobe = total != '0;
    total  = total - PENDING_W'(strobe);
    return {strobe, total};
  endfunction

  assign {corrected_strobe, corrected_pending_next} = tally(
      corrected_pending_q, corrected_increment_q
  );
  assign {uncorrectable_strobe, uncorrectable_pending_next} = tally(
      uncorrectable_pending_q, uncorrectable_increment_q
  );
  assign {drop_strobe, drop_pending_next} = tally(drop_pending_q, drop_increment_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_pending_q <= '0;
      uncorrectable_pending_q <= '0;
      drop_pending_q <= '0;
      backlog_high <= 1'b0;
    end else begin
      corrected_pending_q <= corrected_pending_next;
      uncorrectable_pending_q <= uncorrectable_pending_next;
      drop_pending_q <= drop_pending_next;
      backlog_high <= corrected_pending_next[PENDING_W-1] ||
          uncorrectable_pending_next[PENDING_W-1] || drop_pending_next[PENDING_W-1];
    end
  end

  // Find the enabled region whose slot range holds the entry
  always_comb begin
    slot_region_known = 1'b0;
    slot_region = '0;
    for (int index = REGION_COUNT - 1; index >= 0; index--) begin
      if (region_cfg[index].enable && (RANGE_W'(entry_slot) >= RANGE_W'(region_cfg[index].base)) &&
          (RANGE_W'(entry_slot) < RANGE_W'(region_cfg[index].base) + RANGE_W'(region_cfg[index].size)))
      begin
        slot_region_known = 1'b1;
        slot_region = REGION_W'(index);
      end
    end
  end

  // Take the region from the slot, or else from a clean region field
  assign shadow_region_known = slot_region_known || entry_region_known;
  assign shadow_region = slot_region_known ? slot_region : entry_region;

  // Match the outcome against the entries already reported. Writes arrive here in RAM access
  // order with the read outcomes, so a write and an outcome never meet in one cycle.
  assign entry_lost = entry_valid && (entry_uncorrectable != '0);
  assign entry_clean = entry_valid && (entry_uncorrectable == '0);

  always_comb begin
    for (int index = 0; index < LOST_DEPTH; index++) begin
      lost_read_hit[index]  = lost_valid_q[index] && (lost_slot_q[index] == entry_slot);
      lost_write_hit[index] = lost_valid_q[index] && (lost_slot_q[index] == entry_written_slot);
    end
  end

  assign entry_known = lost_read_hit != '0;
  assign lost_free   = ~lost_valid_q & (lost_valid_q + 1'b1);

  // Forget every remembered entry when a region leaves degraded, so an entry still unreadable
  // then is reported afresh, as the scrub reports a recovered region's slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      degraded_q <= '0;
    end else begin
      degraded_q <= region_degraded;
    end
  end

  assign region_recovered = (degraded_q & ~region_degraded) != '0;

  // Remember a newly reported entry in the lowest free place, and forget it once it is written
  // or read clean. With every place taken, a new one is reported on each read instead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_valid_q <= '0;
    end else if (region_recovered) begin
      lost_valid_q <= '0;
    end else if (entry_written) begin
      lost_valid_q <= lost_valid_q & ~lost_write_hit;
    end else if (entry_clean) begin
      lost_valid_q <= lost_valid_q & ~lost_read_hit;
    end else if (push[0]) begin
      lost_valid_q <= lost_valid_q | lost_free;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < LOST_DEPTH; index++) begin
      if (push[0] && lost_free[index]) begin
        lost_slot_q[index] <= entry_slot;
      end
    end
  end

  // Build the records, one per unreadable spell of an entry
  assign push[0] = entry_lost && !entry_known;
  assign push[1] = handle_valid && handle_uncorrectable;
  assign push[2] = action_uncorrectable;

  always_comb begin
    record = '0;
    record[0].code = FLT_ECC_SHADOW;
    record[0].region = shadow_region;
    record[0].region_valid = shadow_region_known;
    record[0].slot = FAULT_SLOT_W'(entry_slot);
    record[0].detail = FAULT_DETAIL_W'(entry_uncorrectable);
    record[1].code = FLT_ECC_HANDLE;
    record[1].slot = FAULT_SLOT_W'(handle_index);
    record[1].detail = FAULT_DETAIL_W'(handle_repair);
    record[2].code = FLT_ECC_ACTION;
    record[2].region = action_region;
    record[2].region_valid = action_region_known;
    record[2].slot = FAULT_SLOT_W'(action_slot);
  end

  // Queue up to three records per cycle in source order
  always_comb begin
    logic [QUEUE_COUNT_W-1:0] taken;
    taken = '0;
    for (int source = 0; source < SOURCE_COUNT; source++) begin
      offset[source] = QUEUE_PTR_W'(taken);
      accept[source] = push[source] && ((count_q + taken) < QUEUE_COUNT_W'(QUEUE_DEPTH));
      taken = taken + QUEUE_COUNT_W'(accept[source]);
    end
    accept_count = taken;
  end

  assign drop_increment = INCREMENT_W'(push[0] && !accept[0]) +
      INCREMENT_W'(push[1] && !accept[1]) + INCREMENT_W'(push[2] && !accept[2]);
  assign pop = fault.rec_valid && fault.rec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + QUEUE_PTR_W'(accept_count);
      read_ptr_q <= read_ptr_q + QUEUE_PTR_W'(pop);
      count_q <= count_q + accept_count - QUEUE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCE_COUNT; source++) begin
      if (accept[source]) begin
        queue_q[write_ptr_q+offset[source]] <= record[source];
      end
    end
  end

  // Degrade the word's region, or every region when the word cannot tell
  always_comb begin
    degrade_next = '0;
    if (entry_lost) begin
      degrade_next = shadow_region_known ? REGION_COUNT'(1) << shadow_region : '1;
    end
    if (push[2] && action_region_known) begin
      degrade_next = degrade_next | (REGION_COUNT'(1) << action_region);
    end
    // A flush rebuilds the handle words it cannot read, so those degrade nothing
    if (push[1] && !handle_repair) begin
      degrade_next = '1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      degrade_q <= '0;
    end else begin
      degrade_q <= degrade_next;
    end
  end

  // Drive the fault port
  always_comb begin
    fault.event_strobe = '0;
    fault.event_strobe[EV_ECC_CORRECTED] = corrected_strobe;
    fault.event_strobe[EV_ECC_UNCORRECTABLE] = uncorrectable_strobe;
  end

  assign fault.rec_valid  = count_q != '0;
  assign fault.rec        = queue_q[read_ptr_q];
  assign fault.rec_drop   = drop_strobe;
  assign fault.degrade    = degrade_q;
  assign fault.fail_close = '0;
  assign fault.recover    = '0;

endmodule
