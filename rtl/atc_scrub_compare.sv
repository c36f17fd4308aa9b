// Device readback and shadow compare

module atc_scrub_compare
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    parameter int DEPTH = 4,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int WORD_W = KEY_WIDTH + TABLE_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    atc_dev_if.requester dev,
    atc_shadow_if.client shadow,
    atc_override_if.unit override,
    atc_region_if.unit   region,

    // Room for a mismatch record and for a repair request
    input logic record_free,
    input logic repair_free,

    // Finished comparisons
    output logic                     mismatch_valid,
    output logic                     report_valid,
    output logic                     report_unreadable,
    output logic [       SLOT_W-1:0] mismatch_slot,
    output logic [     REGION_W-1:0] mismatch_region,
    output logic                     mismatch_region_known,
    output logic [SCRUB_CAUSE_W-1:0] mismatch_cause,
    output logic                     mismatch_repair,
    output logic                     pass_done,
    output logic                     read_issued
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(SLOT_COUNT - 1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam int MASK_FILL_W = WORD_W - KEY_WIDTH;
  localparam int BUSY_COUNT = 2;

  // Entry flags
  logic [        DEPTH-1:0]                   used_q;
  logic [        DEPTH-1:0]                   started_q;
  logic [        DEPTH-1:0]                   shadow_sent_q;
  logic [        DEPTH-1:0]                   data_done_q;
  logic [        DEPTH-1:0]                   mask_done_q;
  logic [        DEPTH-1:0]                   shadow_done_q;
  logic [        DEPTH-1:0]                   drop_q;
  logic [        DEPTH-1:0][      SLOT_W-1:0] slot_q;
  logic [        DEPTH-1:0][REGION_COUNT-1:0] owner_q;
  logic [        DEPTH-1:0]                   flush_q;

  // Entry contents
  logic [        DEPTH-1:0][      WORD_W-1:0] data_word_q;
  logic [        DEPTH-1:0]                   data_valid_q;
  logic [        DEPTH-1:0]                   data_error_q;
  logic [        DEPTH-1:0][      WORD_W-1:0] mask_word_q;
  logic [        DEPTH-1:0]                   mask_valid_q;
  logic [        DEPTH-1:0]                   mask_error_q;
  logic [        DEPTH-1:0]                   expect_valid_q;
  logic [        DEPTH-1:0]                   expect_bad_q;
  logic [        DEPTH-1:0]                   expect_tail_q;
  logic [        DEPTH-1:0][    REGION_W-1:0] expect_region_q;
  logic [        DEPTH-1:0][   KEY_WIDTH-1:0] expect_key_q;
  logic [        DEPTH-1:0][   KEY_WIDTH-1:0] expect_mask_q;

  // Pointers
  logic [        PTR_W-1:0]                   head_q;
  logic [        PTR_W-1:0]                   tail_q;
  logic [        PTR_W-1:0]                   shadow_issue_q;
  logic [        PTR_W-1:0]                   shadow_rsp_q;
  logic [        PTR_W-1:0]                   dev_rsp_q;
  logic                                       dev_rsp_mask_q;
  logic [      COUNT_W-1:0]                   count_q;

  // Issue stage
  logic                                       issue_busy_q;
  logic                                       issue_mask_q;
  logic [       SLOT_W-1:0]                   issue_slot_q;
  logic [        PTR_W-1:0]                   issue_entry_q;
  logic [       SLOT_W-1:0]                   cursor_q;
  logic                                       redo_valid_q;
  logic [       SLOT_W-1:0]                   redo_slot_q;
  logic                                       data_accept;
  logic                                       mask_accept;
  logic                                       take;
  logic                                       load;
  logic                                       skip;
  logic                                       load_flushed;
  logic [       SLOT_W-1:0]                   load_slot;
  logic [ REGION_COUNT-1:0]                   load_owner;
  logic                                       shadow_accept;

  // Head comparison
  logic                                       head_complete;
  logic                                       head_dropped;
  logic [SCRUB_CAUSE_W-1:0]                   head_cause;
  logic                                       head_mismatch;
  logic                                       head_unreadable;
  logic                                       head_noted;
  logic                                       head_quiet;
  logic                                       head_settled;
  logic                                       note_clear_busy;
  logic [     REGION_W-1:0]                   head_region;
  logic                                       head_region_known;
  logic                                       head_degraded;
  logic                                       retire;
  logic [        DEPTH-1:0]                   watch;
  logic [        DEPTH-1:0]                   busy_seen;
  logic [        DEPTH-1:0]                   flush_seen;
  logic                                       head_flushed;
  logic [ REGION_COUNT-1:0]                   head_owner;
  logic [       WORD_W-1:0]                   expect_data;
  logic [       WORD_W-1:0]                   expect_mask;

  // Match a slot against the slots the update engine is working on, where a busy pair covers
  // both slots of its aligned pair
  function automatic logic busy_hit(
      input logic [BUSY_COUNT-1:0] busy_valid, input logic [BUSY_COUNT-1:0][11:0] busy_slot,
      input logic [BUSY_COUNT-1:0] busy_pair, input logic [SLOT_W-1:0] slot);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < BUSY_COUNT; b++) begin
      if (busy_valid[b] && (busy_slot[b] | 12'(busy_pair[b])) == (12'(slot) | 12'(busy_pair[b])))
      begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Issue the data word READ, then the mask word READ, held until taken and low in reset
  assign dev.req_valid = rst_n && issue_busy_q;
  assign dev.req_op = TCAM_READ;
  assign dev.req_index = issue_slot_q;
  assign dev.req_data = '0;
  assign dev.req_word_sel = issue_mask_q ? WORD_SEL_MASK : WORD_SEL_DATA;

  assign data_accept = dev.req_valid && !issue_mask_q && dev.req_ready;
  assign mask_accept = dev.req_valid && issue_mask_q && dev.req_ready;
  assign read_issued = dev.req_valid && dev.req_ready;

  // Take the next slot, a dropped one first. A slot of a region under flush is passed over
  // without a READ, and the others are loaded into the issue stage.
  assign take = run && (!issue_busy_q || mask_accept) && (count_q != COUNT_FULL);
  assign load_slot = redo_valid_q ? redo_slot_q : cursor_q;
  assign load_flushed = (load_owner & override.flush) != '0;
  assign load = take && !load_flushed;
  assign skip = take && load_flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_busy_q  <= 1'b0;
      issue_mask_q  <= 1'b0;
      issue_slot_q  <= '0;
      issue_entry_q <= '0;
      cursor_q      <= '0;
    end else begin
      if (data_accept) begin
        issue_mask_q <= 1'b1;
      end
      if (mask_accept) begin
        issue_busy_q <= 1'b0;
      end
      if (load) begin
        issue_busy_q  <= 1'b1;
        issue_mask_q  <= 1'b0;
        issue_slot_q  <= load_slot;
        issue_entry_q <= tail_q;
      end
      if (take && !redo_valid_q) begin
        cursor_q <= (cursor_q == SLOT_LAST) ? '0 : cursor_q + 1'b1;
      end
    end
  end

  // Read the shadow entry once the first device read of its slot is out
  assign shadow.entry_req_valid = rst_n && used_q[shadow_issue_q] && started_q[shadow_issue_q] &&
      !shadow_sent_q[shadow_issue_q];
  assign shadow.entry_req_write = 1'b0;
  assign shadow.entry_req_slot = slot_q[shadow_issue_q];
  assign shadow_accept = shadow.entry_req_valid && shadow.entry_req_ready;

  // Tie off the write, handle and flush fields
  assign shadow.entry_wr_valid = 1'b0;
  assign shadow.entry_wr_region = '0;
  assign shadow.entry_wr_key = '0;
  assign shadow.entry_wr_mask = '0;
  assign shadow.entry_wr_action = '0;
  assign shadow.entry_wr_handle = '0;
  assign shadow.entry_wr_priority = '0;
  assign shadow.entry_wr_node = '0;
  assign shadow.entry_wr_tail = 1'b0;
  assign shadow.handle_req_valid = 1'b0;
  assign shadow.handle_req_write = 1'b0;
  assign shadow.handle_req_handle = '0;
  assign shadow.handle_wr_mapped = 1'b0;
  assign shadow.handle_wr_slot = '0;
  assign shadow.flush_req_valid = 1'b0;
  assign shadow.flush_req_region = '0;

  // Find the region whose range holds the slot being loaded
  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      load_owner[r] = region.cfg[r].enable && (13'(load_slot) >= 13'(region.cfg[r].base)) &&
          (13'(load_slot) < 13'(region.cfg[r].base) + region.cfg[r].size);
    end
  end

  // Watch every entry from its first read issue until it retires. The window runs past the
  // shadow response on purpose, so that a mask READ taken after that response is covered too.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      watch[i] = used_q[i] && (started_q[i] || (data_accept && issue_entry_q == PTR_W'(i)));
      busy_seen[i] = watch[i] &&
          busy_hit(override.busy_valid, override.busy_slot, override.busy_pair, slot_q[i]);
      flush_seen[i] = watch[i] && ((owner_q[i] & override.flush) != '0);
    end
  end

  // Compare the head entry with its shadow copy, whose tail bit is the word's reserved bit
  assign expect_data = {
    expect_tail_q[head_q], TABLE_W'(expect_region_q[head_q]), expect_key_q[head_q]
  };
  assign expect_mask = {{MASK_FILL_W{1'b1}}, expect_mask_q[head_q]};

  always_comb begin
    head_cause = '0;
    head_cause[CAUSE_VALID] = (data_valid_q[head_q] != expect_valid_q[head_q]) ||
        (mask_valid_q[head_q] != expect_valid_q[head_q]);
    head_cause[CAUSE_DATA] = expect_valid_q[head_q] && (data_word_q[head_q] != expect_data);
    head_cause[CAUSE_MASK] = expect_valid_q[head_q] && (mask_word_q[head_q] != expect_mask);
    head_cause[CAUSE_PARITY] = data_error_q[head_q] || mask_error_q[head_q];
  end

  // Name the region, from the shadow or else from the region ranges
  assign head_owner = owner_q[head_q];

  always_comb begin
    head_region = expect_region_q[head_q];
    head_region_known = expect_valid_q[head_q] && !expect_bad_q[head_q];
    if (!head_region_known) begin
      head_region = '0;
      for (int r = REGION_COUNT - 1; r >= 0; r--) begin
        if (head_owner[r]) begin
          head_region = REGION_W'(r);
          head_region_known = 1'b1;
        end
      end
    end
  end

  assign head_degraded = head_region_known && region.degraded[head_region];
  assign head_complete = used_q[head_q] && data_done_q[head_q] && mask_done_q[head_q] &&
      shadow_done_q[head_q];
  assign head_dropped = drop_q[head_q] || busy_hit(
      override.busy_valid, override.busy_slot, override.busy_pair, slot_q[head_q]
  );

  // A flush clears the shadow entries of its region only at its end, so a slot it has already
  // invalidated would look like a mismatch. Pass over slots of a region under flush instead.
  assign head_flushed = flush_q[head_q] || ((head_owner & override.flush) != '0);

  // An unreadable shadow entry gives nothing to compare against, so it is reported on its own
  assign head_mismatch = !expect_bad_q[head_q] && (head_cause != '0);
  assign head_unreadable = expect_bad_q[head_q];

  // Report a slot once while its region stays degraded. An unreadable entry degrades its region
  // through the shadow a few cycles later, so it counts as degraded already.
  assign head_settled = head_degraded || head_unreadable;
  assign head_quiet = head_settled && head_noted;

  atc_scrub_note #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_note (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (region.cfg),
      .degraded        (region.degraded),
      .query_slot_valid(used_q[head_q]),
      .query_slot      (slot_q[head_q]),
      .noted           (head_noted),
      .update          (retire && !head_flushed && !head_dropped),
      .update_noted    ((head_mismatch || head_unreadable) && head_settled),
      .clear_busy      (note_clear_busy)
  );

  // Retire in order, holding a dropped or reported head until there is room
  always_comb begin
    retire = 1'b0;
    if (head_complete) begin
      if (head_flushed) begin
        retire = 1'b1;
      end else if (head_dropped) begin
        retire = !redo_valid_q;
      end else if ((head_mismatch || head_unreadable) && note_clear_busy) begin
        retire = 1'b0;
      end else if (head_quiet) begin
        retire = 1'b1;
      end else if (head_unreadable) begin
        retire = record_free && repair_free;
      end else if (head_mismatch) begin
        retire = record_free && (head_degraded || repair_free);
      end else begin
        retire = 1'b1;
      end
    end
  end

  assign mismatch_valid = retire && !head_flushed && !head_dropped && head_mismatch;
  assign report_valid = retire && !head_flushed && !head_dropped &&
      (head_mismatch || head_unreadable) && !head_quiet;
  assign report_unreadable = head_unreadable;
  assign mismatch_slot = slot_q[head_q];
  assign mismatch_region = head_region;
  assign mismatch_region_known = head_region_known;
  assign mismatch_cause = head_unreadable ? '0 : head_cause;
  assign mismatch_repair = head_unreadable || !head_degraded;
  assign pass_done = (retire && (head_flushed || !head_dropped) && (slot_q[head_q] == SLOT_LAST)) ||
      (skip && (load_slot == SLOT_LAST));

  // Entry flags and pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q         <= '0;
      started_q      <= '0;
      shadow_sent_q  <= '0;
      data_done_q    <= '0;
      mask_done_q    <= '0;
      shadow_done_q  <= '0;
      drop_q         <= '0;
      flush_q        <= '0;
      owner_q        <= '0;
      slot_q         <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      shadow_issue_q <= '0;
      shadow_rsp_q   <= '0;
      dev_rsp_q      <= '0;
      dev_rsp_mask_q <= 1'b0;
      count_q        <= '0;
      redo_valid_q   <= 1'b0;
      redo_slot_q    <= '0;
    end else begin
      drop_q  <= drop_q | busy_seen;
      flush_q <= flush_q | flush_seen;

      if (data_accept) begin
        started_q[issue_entry_q] <= 1'b1;
      end

      if (shadow_accept) begin
        shadow_sent_q[shadow_issue_q] <= 1'b1;
        shadow_issue_q <= (shadow_issue_q == PTR_LAST) ? '0 : shadow_issue_q + 1'b1;
      end

      if (shadow.entry_rsp_valid) begin
        shadow_done_q[shadow_rsp_q] <= 1'b1;
        shadow_rsp_q <= (shadow_rsp_q == PTR_LAST) ? '0 : shadow_rsp_q + 1'b1;
      end

      if (dev.rsp_valid) begin
        dev_rsp_mask_q <= !dev_rsp_mask_q;
        if (dev_rsp_mask_q) begin
          mask_done_q[dev_rsp_q] <= 1'b1;
          dev_rsp_q <= (dev_rsp_q == PTR_LAST) ? '0 : dev_rsp_q + 1'b1;
        end else begin
          data_done_q[dev_rsp_q] <= 1'b1;
        end
      end

      if (retire) begin
        used_q[head_q] <= 1'b0;
        head_q <= (head_q == PTR_LAST) ? '0 : head_q + 1'b1;
        if (head_dropped && !head_flushed) begin
          redo_valid_q <= 1'b1;
          redo_slot_q  <= slot_q[head_q];
        end
      end

      if (load) begin
        used_q[tail_q] <= 1'b1;
        started_q[tail_q] <= 1'b0;
        shadow_sent_q[tail_q] <= 1'b0;
        data_done_q[tail_q] <= 1'b0;
        mask_done_q[tail_q] <= 1'b0;
        shadow_done_q[tail_q] <= 1'b0;
        drop_q[tail_q] <= 1'b0;
        flush_q[tail_q] <= 1'b0;
        owner_q[tail_q] <= load_owner;
        slot_q[tail_q] <= load_slot;
        tail_q <= (tail_q == PTR_LAST) ? '0 : tail_q + 1'b1;
      end
      if (take && redo_valid_q) begin
        redo_valid_q <= 1'b0;
      end

      count_q <= count_q + COUNT_W'(load) - COUNT_W'(retire);
    end
  end

  // Store responses
  always_ff @(posedge clk) begin
    if (dev.rsp_valid) begin
      if (dev_rsp_mask_q) begin
        mask_word_q[dev_rsp_q]  <= dev.rsp_data;
        mask_valid_q[dev_rsp_q] <= dev.rsp_entry_valid;
        mask_error_q[dev_rsp_q] <= dev.rsp_error;
      end else begin
        data_word_q[dev_rsp_q]  <= dev.rsp_data;
        data_valid_q[dev_rsp_q] <= dev.rsp_entry_valid;
        data_error_q[dev_rsp_q] <= dev.rsp_error;
      end
    end
    if (shadow.entry_rsp_valid) begin
      expect_valid_q[shadow_rsp_q]  <= shadow.entry_rsp_entry_valid;
      expect_bad_q[shadow_rsp_q]    <= shadow.entry_rsp_uncorrectable;
      expect_tail_q[shadow_rsp_q]   <= shadow.entry_rsp_tail;
      expect_region_q[shadow_rsp_q] <= shadow.entry_rsp_region;
      expect_key_q[shadow_rsp_q]    <= shadow.entry_rsp_key;
      expect_mask_q[shadow_rsp_q]   <= shadow.entry_rsp_mask;
    end
  end

  // Fields a readback does not compare
  logic unused_fields;
  assign unused_fields = ^{
    dev.rsp_missing,
    dev.rsp_hit,
    dev.rsp_index,
    shadow.entry_rsp_action,
    shadow.entry_rsp_handle,
    shadow.entry_rsp_priority,
    shadow.entry_rsp_node,
    shadow.handle_req_ready,
    shadow.handle_rsp_valid,
    shadow.handle_rsp_uncorrectable,
    shadow.handle_rsp_mapped,
    shadow.handle_rsp_slot,
    shadow.flush_req_ready,
    shadow.flush_rsp_valid,
    shadow.flush_rsp_rebuilt,
    override.repair,
    region.global_fail_action,
    region.device_latency,
    region.started,
    region.scrub_enable,
    region.fail_closed
  };

endmodule
