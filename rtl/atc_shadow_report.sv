// Shadow ECC events and fault records

module atc_shadow_report
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter  int WORD_COUNT = 6,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                entry_valid,
    input logic               [WORD_COUNT-1:0] entry_corrected,
    input logic               [WORD_COUNT-1:0] entry_uncorrectable,
    input logic               [    SLOT_W-1:0] entry_slot,
    input logic                                entry_region_known,
    input logic               [  REGION_W-1:0] entry_region,
    input logic                                handle_valid,
    input logic                                handle_corrected,
    input logic                                handle_uncorrectable,
    input logic               [  HANDLE_W-1:0] handle_index,
    input logic                                action_corrected,
          atc_fault_if.source                  fault
);

  localparam int PENDING_W = 8;
  localparam int INCREMENT_W = $clog2(WORD_COUNT + 3);
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int FAULT_SLOT_W = 12;

  logic       [  INCREMENT_W-1:0] corrected_increment;
  logic       [  INCREMENT_W-1:0] uncorrectable_increment;
  logic       [  INCREMENT_W-1:0] drop_increment;
  logic       [    PENDING_W-1:0] corrected_pending_q;
  logic       [    PENDING_W-1:0] uncorrectable_pending_q;
  logic       [    PENDING_W-1:0] drop_pending_q;
  logic                           corrected_strobe;
  logic                           uncorrectable_strobe;
  logic                           drop_strobe;
  logic       [    PENDING_W-1:0] corrected_pending_next;
  logic       [    PENDING_W-1:0] uncorrectable_pending_next;
  logic       [    PENDING_W-1:0] drop_pending_next;

  logic                           entry_push;
  logic                           handle_push;
  atc_fault_t                     entry_record;
  atc_fault_t                     handle_record;
  atc_fault_t                     queue_q                    [QUEUE_DEPTH];
  logic       [  QUEUE_PTR_W-1:0] write_ptr_q;
  logic       [  QUEUE_PTR_W-1:0] read_ptr_q;
  logic       [QUEUE_COUNT_W-1:0] count_q;
  logic       [QUEUE_COUNT_W-1:0] space;
  logic                           entry_accept;
  logic                           handle_accept;
  logic                           pop;
  logic       [ REGION_COUNT-1:0] degrade_q;

  // Count every corrected and uncorrectable codeword
  always_comb begin
    corrected_increment = INCREMENT_W'(handle_corrected) + INCREMENT_W'(action_corrected);
    uncorrectable_increment = INCREMENT_W'(handle_uncorrectable);
    for (int word = 0; word < WORD_COUNT; word++) begin
      corrected_increment += INCREMENT_W'(entry_corrected[word]);
      uncorrectable_increment += INCREMENT_W'(entry_uncorrectable[word]);
    end
  end

  // Drain each tally one strobe per cycle, saturating the backlog
  function automatic logic [PENDING_W:0] tally(logic [PENDING_W-1:0] pending,
                                               logic [INCREMENT_W-1:0] increment);
    logic [PENDING_W+1:0] total;
    logic                 strobe;
    total  = (PENDING_W + 2)'(pending) + (PENDING_W + 2)'(increment);
    strobe = total != '0;
    total  = total - (PENDING_W + 2)'(strobe);
    if (total > (PENDING_W + 2)'({PENDING_W{1'b1}})) begin
      total = (PENDING_W + 2)'({PENDING_W{1'b1}});
    end
    return {strobe, total[PENDING_W-1:0]};
  endfunction

  assign {corrected_strobe, corrected_pending_next} = tally(
      corrected_pending_q, corrected_increment
  );
  assign {uncorrectable_strobe, uncorrectable_pending_next} = tally(
      uncorrectable_pending_q, uncorrectable_increment
  );
  assign {drop_strobe, drop_pending_next} = tally(drop_pending_q, drop_increment);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_pending_q <= '0;
      uncorrectable_pending_q <= '0;
      drop_pending_q <= '0;
    end else begin
      corrected_pending_q <= corrected_pending_next;
      uncorrectable_pending_q <= uncorrectable_pending_next;
      drop_pending_q <= drop_pending_next;
    end
  end

  // Build the records
  assign entry_push  = entry_valid && (entry_uncorrectable != '0);
  assign handle_push = handle_valid && handle_uncorrectable;

  always_comb begin
    entry_record = '0;
    entry_record.code = FLT_ECC_SHADOW;
    entry_record.region = entry_region;
    entry_record.region_valid = entry_region_known;
    entry_record.slot = FAULT_SLOT_W'(entry_slot);
    entry_record.detail = FAULT_DETAIL_W'(entry_uncorrectable);
    handle_record = '0;
    handle_record.code = FLT_ECC_HANDLE;
    handle_record.slot = FAULT_SLOT_W'(handle_index);
  end

  // Queue up to two records per cycle, entry first
  assign space = QUEUE_COUNT_W'(QUEUE_DEPTH) - count_q;
  assign entry_accept = entry_push && (space != '0);
  assign handle_accept = handle_push && (space > QUEUE_COUNT_W'(entry_accept));
  assign drop_increment = INCREMENT_W'(entry_push && !entry_accept) +
      INCREMENT_W'(handle_push && !handle_accept);
  assign pop = fault.rec_valid && fault.rec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + QUEUE_PTR_W'(entry_accept) + QUEUE_PTR_W'(handle_accept);
      read_ptr_q <= read_ptr_q + QUEUE_PTR_W'(pop);
      count_q <= count_q + QUEUE_COUNT_W'(entry_accept) + QUEUE_COUNT_W'(handle_accept) -
          QUEUE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (entry_accept) begin
      queue_q[write_ptr_q] <= entry_record;
    end
    if (handle_accept) begin
      queue_q[write_ptr_q+QUEUE_PTR_W'(entry_accept)] <= handle_record;
    end
  end

  // Degrade the entry's region, or every region when the word cannot tell
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      degrade_q <= '0;
    end else begin
      degrade_q <= '0;
      if (entry_push) begin
        degrade_q <= entry_region_known ? REGION_COUNT'(1) << entry_region : '1;
      end
      if (handle_push) begin
        degrade_q <= '1;
      end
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
