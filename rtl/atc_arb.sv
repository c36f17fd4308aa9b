// TCAM bus arbiter

module atc_arb
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    parameter int SLOT_PERIOD = atc_pkg::SLOT_PERIOD,
    parameter int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int WORD_W = KEY_WIDTH + TABLE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // TCAM command
    output logic                  tcam_cmd_valid,
    output logic [ TCAM_OP_W-1:0] tcam_cmd_op,
    output logic [    SLOT_W-1:0] tcam_cmd_index,
    output logic [TCAM_TAG_W-1:0] tcam_cmd_tag,
    output logic [    WORD_W-1:0] tcam_cmd_data,
    output logic                  tcam_cmd_word_sel,
    output logic                  tcam_cmd_parity,

    // TCAM response
    input logic                  tcam_rsp_valid,
    input logic [TCAM_TAG_W-1:0] tcam_rsp_tag,
    input logic                  tcam_rsp_hit,
    input logic [    SLOT_W-1:0] tcam_rsp_index,
    input logic [    WORD_W-1:0] tcam_rsp_data,
    input logic                  tcam_rsp_entry_valid,
    input logic                  tcam_rsp_parity_error,

    atc_search_if.arb       search,
    atc_dev_if.arbiter      shuf_port,
    atc_dev_if.arbiter      scrub_port,
    atc_region_if.unit      region,
    atc_init_if.arb         init,
    atc_sweep_hold_if.sweep sweep_hold,
    atc_fault_if.source     fault
);

  localparam int PERIOD_W = $clog2(SLOT_PERIOD);
  localparam logic [PERIOD_W-1:0] PERIOD_LAST = PERIOD_W'(SLOT_PERIOD - 1);
  localparam int CREDIT_W = $clog2(SCRUB_CREDIT_MAX + 1);
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = CREDIT_W'(SCRUB_CREDIT_MAX);
  localparam int EARN_W = $clog2(SCRUB_CREDIT_PERIODS);
  localparam logic [EARN_W-1:0] EARN_LAST = EARN_W'(SCRUB_CREDIT_PERIODS - 1);
  localparam logic [LATENCY_W-1:0] LATENCY_MIN = LATENCY_W'(DEVICE_LATENCY_MIN);
  localparam logic [LATENCY_W-1:0] LATENCY_MAX = LATENCY_W'(DEVICE_LATENCY_MAX);

  // Op owners, one-hot in the expectation line
  localparam int OWNER_SEARCH = 0;
  localparam int OWNER_SHUF = 1;
  localparam int OWNER_SCRUB = 2;
  localparam int OWNER_SWEEP = 3;
  localparam int OWNER_W = 4;

  localparam int SEARCH_TABLE_LSB = WORD_W - 1 - TABLE_W;

  // Bus slot counter and scrub credit
  logic       [  PERIOD_W-1:0] slot_q;
  logic                        reserved;
  logic       [  CREDIT_W-1:0] credit_q;
  logic       [    EARN_W-1:0] earn_q;
  logic                        earn;
  logic                        credit_taken_q;

  // Start-up sweep
  logic                        running;
  logic                        discard;
  logic                        sweep_issue;
  logic       [    SLOT_W-1:0] sweep_index;
  logic                        sweep_done;
  logic                        sweep_error;
  logic                        sweep_fault;
  logic       [      SLOT_W:0] sweep_failed;
  logic       [ LATENCY_W-1:0] latency_q;

  // Bus choice for the next cycle
  logic                        search_take;
  logic                        scrub_credit_take;
  logic                        shuf_take;
  logic                        scrub_take;
  logic                        issue_valid;
  logic       [ TCAM_OP_W-1:0] issue_op;
  logic       [    SLOT_W-1:0] issue_index;
  logic       [    WORD_W-1:0] issue_data;
  logic                        issue_word_sel;
  logic                        issue_parity;
  logic       [   OWNER_W-1:0] issue_owner;
  logic       [   TABLE_W-1:0] issue_table;
  logic       [TCAM_TAG_W-1:0] tag_q;

  // Matched responses
  logic                        out_valid;
  logic       [   OWNER_W-1:0] out_owner;
  logic       [ TCAM_OP_W-1:0] out_op;
  logic       [    SLOT_W-1:0] out_index;
  logic       [   TABLE_W-1:0] out_table;
  logic                        out_missing;
  logic                        out_parity_error;
  logic                        out_hit;
  logic       [    SLOT_W-1:0] out_rsp_index;
  logic       [    WORD_W-1:0] out_data;
  logic                        out_entry_valid;
  logic                        missing_event;
  logic                        wrong_tag_event;
  logic                        extra_event;
  logic       [TCAM_TAG_W-1:0] expected_tag;
  logic       [TCAM_TAG_W-1:0] received_tag;
  logic                        line_busy;

  // Fault records
  logic                        rsp_fault;
  atc_fault_t                  rsp_record;
  atc_fault_t                  sweep_record;
  logic                        sweep_pending_q;
  logic                        record_free;
  logic                        record_valid_q;
  atc_fault_t                  record_q;
  logic                        record_drop_q;

  // Latch the device latency until START, clamped to the supported range
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latency_q <= LATENCY_MAX;
    end else if (!region.started) begin
      if (region.device_latency < LATENCY_MIN) begin
        latency_q <= LATENCY_MIN;
      end else if (region.device_latency > LATENCY_MAX) begin
        latency_q <= LATENCY_MAX;
      end else begin
        latency_q <= region.device_latency;
      end
    end
  end

  // Count bus slots, slot_q numbers the bus cycle of the op chosen now
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (slot_q == PERIOD_LAST) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign reserved = (slot_q == PERIOD_LAST);
  assign search.slot_open = !reserved;

  // Earn one scrub read per SCRUB_CREDIT_PERIODS reserved slots
  assign earn = running && reserved && (earn_q == EARN_LAST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      earn_q         <= '0;
      credit_taken_q <= 1'b0;
    end else if (running && reserved) begin
      earn_q         <= (earn_q == EARN_LAST) ? '0 : earn_q + 1'b1;
      credit_taken_q <= scrub_credit_take;
    end
  end

  // Spend credit on every scrub read, idle-cycle reads included, so that the scrub
  // takes a reserved slot from an update only while it is behind its share
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (earn && !scrub_take) begin
      if (credit_q != CREDIT_MAX) begin
        credit_q <= credit_q + 1'b1;
      end
    end else if (!earn && scrub_take && (credit_q != '0)) begin
      credit_q <= credit_q - 1'b1;
    end
  end

  // Start-up sweep
  atc_arb_sweep #(
      .SLOT_COUNT        (SLOT_COUNT),
      .DEVICE_LATENCY_MAX(DEVICE_LATENCY_MAX)
  ) u_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .started     (region.started),
      .line_busy   (line_busy),
      .rsp_valid   (out_valid && out_owner[OWNER_SWEEP]),
      .rsp_error   (out_missing || out_parity_error),
      .rsp_index   (out_index),
      .discard     (discard),
      .issue_valid (sweep_issue),
      .issue_index (sweep_index),
      .hold_valid  (sweep_hold.valid),
      .hold_slot   (sweep_hold.slot),
      .hold_ready  (sweep_hold.ready),
      .hold_lost   (sweep_hold.lost),
      .done        (sweep_done),
      .error       (sweep_error),
      .fault_valid (sweep_fault),
      .failed_count(sweep_failed)
  );

  assign running = sweep_done;
  assign init.arb_done = sweep_done;
  assign init.arb_error = sweep_error;

  // Choose the op for the next bus cycle, searches first
  assign search_take = rst_n && running && search.req_valid;

  // Take a reserved slot from a waiting update never twice in a row, to bound its wait
  assign scrub_credit_take = rst_n && running && !search_take && reserved &&
      shuf_port.req_valid && scrub_port.req_valid && (credit_q != '0) && !credit_taken_q;
  assign shuf_take = rst_n && running && !search_take && !scrub_credit_take && shuf_port.req_valid;
  assign scrub_take = scrub_credit_take || (rst_n && running && !search_take &&
      !shuf_port.req_valid && scrub_port.req_valid);

  assign shuf_port.req_ready = shuf_take;
  assign scrub_port.req_ready = scrub_take;

  always_comb begin
    issue_valid = search_take || shuf_take || scrub_take || sweep_issue;
    issue_op = TCAM_SEARCH;
    issue_index = '0;
    issue_data = search.req_word;
    issue_word_sel = WORD_SEL_DATA;
    issue_owner = '0;
    issue_table = search.req_word[SEARCH_TABLE_LSB+:TABLE_W];
    issue_parity = ^{search.req_op, search.req_word};
    if (search_take) begin
      issue_op = search.req_op;
      issue_owner[OWNER_SEARCH] = 1'b1;
    end else if (shuf_take) begin
      issue_op = shuf_port.req_op;
      issue_index = shuf_port.req_index;
      issue_data = shuf_port.req_data;
      issue_word_sel = shuf_port.req_word_sel;
      issue_owner[OWNER_SHUF] = 1'b1;
      issue_parity = ^{shuf_port.req_op, shuf_port.req_index, shuf_port.req_data};
    end else if (scrub_take) begin
      issue_op = scrub_port.req_op;
      issue_index = scrub_port.req_index;
      issue_data = scrub_port.req_data;
      issue_word_sel = scrub_port.req_word_sel;
      issue_owner[OWNER_SCRUB] = 1'b1;
      issue_parity = ^{scrub_port.req_op, scrub_port.req_index, scrub_port.req_data};
    end else if (sweep_issue) begin
      issue_op = TCAM_INVALIDATE;
      issue_index = sweep_index;
      issue_data = '0;
      issue_owner[OWNER_SWEEP] = 1'b1;
      issue_parity = ^{TCAM_INVALIDATE, sweep_index};
    end
  end

  logic cmd_valid_q;

  // Keep the bus quiet in reset, also before the first edge clears the register
  assign tcam_cmd_valid = rst_n && cmd_valid_q;

  // Load the bus command register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q       <= 1'b0;
      tcam_cmd_op       <= TCAM_SEARCH;
      tcam_cmd_index    <= '0;
      tcam_cmd_tag      <= '0;
      tcam_cmd_word_sel <= WORD_SEL_DATA;
      tcam_cmd_parity   <= 1'b0;
      tag_q             <= '0;
    end else begin
      cmd_valid_q <= issue_valid;
      if (issue_valid) begin
        tcam_cmd_op       <= issue_op;
        tcam_cmd_index    <= issue_index;
        tcam_cmd_tag      <= tag_q;
        tcam_cmd_word_sel <= issue_word_sel;
        tcam_cmd_parity   <= issue_parity;
        tag_q             <= tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      tcam_cmd_data <= issue_data;
    end
  end

  // Match responses against the ops in flight
  atc_arb_expect #(
      .SLOT_COUNT        (SLOT_COUNT),
      .KEY_WIDTH         (KEY_WIDTH),
      .DEVICE_LATENCY_MAX(DEVICE_LATENCY_MAX),
      .OWNER_W           (OWNER_W)
  ) u_expect (
      .clk                  (clk),
      .rst_n                (rst_n),
      .latency              (latency_q),
      .discard              (discard),
      .issue_valid          (issue_valid),
      .issue_tag            (tag_q),
      .issue_owner          (issue_owner),
      .issue_op             (issue_op),
      .issue_index          (issue_index),
      .issue_table          (issue_table),
      .tcam_rsp_valid       (tcam_rsp_valid),
      .tcam_rsp_tag         (tcam_rsp_tag),
      .tcam_rsp_hit         (tcam_rsp_hit),
      .tcam_rsp_index       (tcam_rsp_index),
      .tcam_rsp_data        (tcam_rsp_data),
      .tcam_rsp_entry_valid (tcam_rsp_entry_valid),
      .tcam_rsp_parity_error(tcam_rsp_parity_error),
      .out_valid            (out_valid),
      .out_owner            (out_owner),
      .out_op               (out_op),
      .out_index            (out_index),
      .out_table            (out_table),
      .out_missing          (out_missing),
      .out_parity_error     (out_parity_error),
      .out_hit              (out_hit),
      .out_rsp_index        (out_rsp_index),
      .out_data             (out_data),
      .out_entry_valid      (out_entry_valid),
      .missing_event        (missing_event),
      .wrong_tag_event      (wrong_tag_event),
      .extra_event          (extra_event),
      .expected_tag         (expected_tag),
      .received_tag         (received_tag),
      .busy                 (line_busy)
  );

  // Route each outcome to the owner of its op
  assign search.rsp_valid = out_valid && out_owner[OWNER_SEARCH];
  assign search.rsp_hit = out_hit;
  assign search.rsp_index = out_rsp_index;
  assign search.rsp_parity_error = out_parity_error;
  assign search.rsp_missing = out_missing;

  assign shuf_port.rsp_valid = out_valid && out_owner[OWNER_SHUF];
  assign shuf_port.rsp_error = out_missing || out_parity_error;
  assign shuf_port.rsp_missing = out_missing;
  assign shuf_port.rsp_hit = out_hit;
  assign shuf_port.rsp_index = out_rsp_index;
  assign shuf_port.rsp_data = out_data;
  assign shuf_port.rsp_entry_valid = out_entry_valid;

  assign scrub_port.rsp_valid = out_valid && out_owner[OWNER_SCRUB];
  assign scrub_port.rsp_error = out_missing || out_parity_error;
  assign scrub_port.rsp_missing = out_missing;
  assign scrub_port.rsp_hit = out_hit;
  assign scrub_port.rsp_index = out_rsp_index;
  assign scrub_port.rsp_data = out_data;
  assign scrub_port.rsp_entry_valid = out_entry_valid;

  // Build the fault record of a response fault
  assign rsp_fault = missing_event || wrong_tag_event || extra_event;

  always_comb begin
    rsp_record = '0;
    if (extra_event) begin
      rsp_record.code = FLT_EXTRA_RSP;
    end else if (wrong_tag_event) begin
      rsp_record.code = FLT_WRONG_TAG;
    end else begin
      rsp_record.code = FLT_MISSING_RSP;
    end
    rsp_record.region = out_table;
    rsp_record.region_valid = !extra_event && out_owner[OWNER_SEARCH];
    rsp_record.slot = 12'(out_index);
    rsp_record.detail[TCAM_TAG_W-1:0] = received_tag;
    rsp_record.detail[8+:TCAM_TAG_W] = expected_tag;
    rsp_record.detail[16+:TCAM_OP_W] = extra_event ? '0 : out_op;
  end

  always_comb begin
    sweep_record = '0;
    sweep_record.code = FLT_INIT_SWEEP_ERROR;
    sweep_record.detail = FAULT_DETAIL_W'(sweep_failed);
  end

  // Hold one record for the fault queue, drop what cannot wait
  assign record_free = !record_valid_q || fault.rec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q  <= 1'b0;
      record_q        <= '0;
      record_drop_q   <= 1'b0;
      sweep_pending_q <= 1'b0;
    end else begin
      record_drop_q <= 1'b0;
      if (sweep_fault) begin
        sweep_pending_q <= 1'b1;
      end
      if (record_free) begin
        record_valid_q <= 1'b0;
        if (sweep_pending_q) begin
          record_valid_q  <= 1'b1;
          record_q        <= sweep_record;
          sweep_pending_q <= 1'b0;
          record_drop_q   <= rsp_fault;
        end else if (rsp_fault) begin
          record_valid_q <= 1'b1;
          record_q       <= rsp_record;
        end
      end else begin
        record_drop_q <= rsp_fault;
      end
    end
  end

  assign fault.rec_valid = record_valid_q;
  assign fault.rec = record_q;
  assign fault.rec_drop = record_drop_q;

  // Strobe the response event counters
  always_comb begin
    fault.event_strobe = '0;
    fault.event_strobe[EV_MISSING_RSP] = missing_event;
    fault.event_strobe[EV_EXTRA_RSP] = extra_event;
    fault.event_strobe[EV_WRONG_TAG] = wrong_tag_event;
  end

  // Degrade and close every region once when the sweep loses count, since the block cannot tell
  // which slots are still valid and a region enabled before START could take an INSERT into one.
  // The request lands while the sweep still offers its sixteen followed slots, so before done.
  logic lost_seen_q;
  logic lost_pulse_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_seen_q  <= 1'b0;
      lost_pulse_q <= 1'b0;
    end else begin
      lost_seen_q  <= sweep_hold.lost;
      lost_pulse_q <= sweep_hold.lost && !lost_seen_q;
    end
  end

  assign fault.degrade = {REGION_COUNT{lost_pulse_q}};
  assign fault.fail_close = {REGION_COUNT{lost_pulse_q}};
  assign fault.recover = '0;

endmodule
