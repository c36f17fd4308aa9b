// Lookup pipeline

module atc_lkp
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    parameter int DEVICE_LATENCY_MAX = atc_pkg::DEVICE_LATENCY_MAX,
    localparam int SLOT_W = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    // Lookup request
    input  logic                 lookup_valid,
    output logic                 lookup_ready,
    input  logic                 lookup_more,
    input  logic [KEY_WIDTH-1:0] lookup_key,
    input  logic [  TABLE_W-1:0] lookup_table,
    input  logic                 lookup_parity,
    input  logic [    TAG_W-1:0] lookup_tag,

    // Lookup result
    output logic                result_valid,
    output logic                result_hit,
    output logic [  SLOT_W-1:0] result_slot,
    output logic [ACTION_W-1:0] result_action,
    output logic [   TAG_W-1:0] result_tag,
    output logic [STATUS_W-1:0] result_status,

    atc_search_if.lkp    search,
    atc_action_if.reader action,
    atc_held_if.reader   held,
    atc_region_if.unit   region,
    atc_override_if.unit override,
    atc_init_if.sink     init,
    atc_fault_if.source  fault
);

  // The context is read when the response arrives, L+1 stages after acceptance
  localparam int CONTEXT_DEPTH = DEVICE_LATENCY_MAX + 2;
  localparam logic [LATENCY_W-1:0] LATENCY_MIN = LATENCY_W'(DEVICE_LATENCY_MIN);
  localparam logic [LATENCY_W-1:0] LATENCY_MAX = LATENCY_W'(DEVICE_LATENCY_MAX);

  // A region's end, base plus size, needs one bit over the size field
  localparam atc_region_cfg_t CFG_ZERO = '0;
  localparam int BASE_W = $bits(CFG_ZERO.base);
  localparam int SIZE_W = $bits(CFG_ZERO.size);
  localparam int RANGE_W = SIZE_W + 1;

  // What the result needs, and what the response stage needs besides
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [REGION_W-1:0] region;
    logic                framing;
    logic                parity_error;
    logic                no_table;
    logic                fail_closed;
    logic                flush;
  } lookup_t;

  typedef struct packed {
    lookup_t lookup;
    logic    result;
    logic    load;
    logic    wide;
  } context_t;

  logic                                         accept;
  context_t                                     accept_context;

  // Pairing of wide beats
  logic                                         held_q;
  logic        [      TABLE_W-1:0]              held_table_q;
  logic        [        TAG_W-1:0]              held_tag_q;
  logic                                         held_parity_error_q;
  logic                                         beat_parity_error;
  logic        [     REGION_W-1:0]              beat_region;
  logic        [     REGION_W-1:0]              held_region;
  logic                                         table_wide;
  logic                                         pair_good;
  logic                                         issue_load;
  logic                                         issue_wide;
  logic                                         issue_narrow;
  logic                                         end_held;
  logic                                         framing;
  logic        [     REGION_W-1:0]              context_region;

  // LOAD_KEY outcome, kept for the SEARCH_WIDE that follows it
  logic                                         load_missing_q;
  logic                                         load_parity_error_q;
  logic                                         tap_load_missing;
  logic                                         tap_load_parity_error;
  logic        [ REGION_COUNT-1:0]              region_in_range;
  logic        [ REGION_COUNT-1:0][RANGE_W-1:0] region_end_q;
  logic                                         tap_in_range;

  logic        [    LATENCY_W-1:0]              latency_q;

  logic        [CONTEXT_DEPTH-1:0]              context_valid_q;
  context_t                                     context_q               [CONTEXT_DEPTH];
  logic                                         tap_valid;
  context_t                                     tap;

  // Response stage, action data arrives here
  logic                                         response_valid_q;
  lookup_t                                      response_context_q;
  logic                                         response_hit_q;
  logic        [       SLOT_W-1:0]              response_index_q;
  logic                                         response_device_error_q;
  logic                                         response_missing_q;
  logic                                         response_parity_error_q;
  logic                                         response_in_range_q;

  // Result selection
  logic        [     ACTION_W-1:0]              fail_action;
  logic        [     ACTION_W-1:0]              default_action;
  logic        [       BASE_W-1:0]              select_base;
  logic        [       SIZE_W-1:0]              select_size;
  logic                                         select_in_range;
  logic                                         select_no_rule;
  logic                                         early_decided;
  logic        [     ACTION_W-1:0]              early_action;
  atc_status_e                                  early_status;
  logic                                         hit_no_rule;
  logic                                         hit_ecc;
  logic                                         select_hit;
  logic        [       SLOT_W-1:0]              select_slot;
  logic        [     ACTION_W-1:0]              select_action;
  atc_status_e                                  select_status;

  logic                                         record_valid_q;
  atc_fault_t                                   record_q;
  logic                                         record_drop_q;
  logic                                         new_record;
  atc_fault_t                                   new_record_value;
  logic        [  EVENT_COUNT-1:0]              event_q;
  logic        [ REGION_COUNT-1:0]              degrade_q;

  // Slot inside [base, base + size) of a region
  function automatic logic slot_in_range(logic [SLOT_W-1:0] slot, logic [BASE_W-1:0] base,
                                         logic [SIZE_W-1:0] size);
    logic [RANGE_W-1:0] first;
    logic [RANGE_W-1:0] index;
    first = RANGE_W'(base);
    index = RANGE_W'(slot);
    return (index >= first) && (index < first + RANGE_W'(size));
  endfunction

  // Accept when the sweeps are done and the next bus cycle is free for searches
  assign lookup_ready = rst_n && init.all_done && search.slot_open;
  assign accept = lookup_valid && lookup_ready;

  // Map the beat's table to its region, read only here in the accept cycle
  assign beat_region = region.table_map[lookup_table];
  assign held_region = region.table_map[held_table_q];

  // Classify the beat against the held first half
  assign beat_parity_error = ^{lookup_key, lookup_table, lookup_parity};
  assign table_wide = region.cfg[beat_region].enable && region.cfg[beat_region].acl &&
      region.cfg[beat_region].wide;
  assign pair_good = (lookup_table == held_table_q) && (lookup_tag == held_tag_q) && table_wide;

  assign issue_load = accept && lookup_more;
  assign issue_wide = accept && !lookup_more && held_q && pair_good;
  assign issue_narrow = accept && !lookup_more && !held_q && !table_wide;
  assign end_held = lookup_more && held_q;
  assign framing = end_held || (!lookup_more && (held_q ? !pair_good : table_wide));

  // Issue LOAD_KEY for a first half, SEARCH_WIDE for a good pair, SEARCH for a narrow beat
  assign search.req_valid = issue_load || issue_wide || issue_narrow;

  always_comb begin
    search.req_op   = TCAM_SEARCH;
    search.req_word = {WORD_HEAD, beat_region, lookup_key};
    if (lookup_more) begin
      search.req_op = TCAM_LOAD_KEY;
    end else if (held_q) begin
      search.req_op   = TCAM_SEARCH_WIDE;
      search.req_word = {WORD_TAIL, beat_region, lookup_key};
    end
  end

  // Check parity and look up the region in parallel with the bus. A FRAMING result for a held
  // beat ended by a new first half names the region of the held beat's table under the map of
  // this cycle.
  assign context_region = end_held ? held_region : beat_region;

  always_comb begin
    accept_context.lookup.tag = end_held ? held_tag_q : lookup_tag;
    accept_context.lookup.region = context_region;
    accept_context.lookup.framing = framing;
    accept_context.lookup.parity_error = beat_parity_error ||
        (!lookup_more && held_q && held_parity_error_q);
    accept_context.lookup.no_table = !region.cfg[context_region].enable;
    accept_context.lookup.fail_closed = region.fail_closed[beat_region] ||
        override.repair[beat_region];
    accept_context.lookup.flush = override.flush[beat_region];
    accept_context.result = !lookup_more || held_q;
    accept_context.load = lookup_more;
    accept_context.wide = !lookup_more && held_q;
  end

  // Hold a first half until the next beat decides its fate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (accept) begin
      held_q <= lookup_more;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) begin
      held_table_q        <= lookup_table;
      held_tag_q          <= lookup_tag;
      held_parity_error_q <= beat_parity_error;
    end
  end

  // Latch the device latency until START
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

  // Delay the context to the response cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_valid_q <= '0;
    end else begin
      context_valid_q <= {context_valid_q[CONTEXT_DEPTH-2:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    context_q[0] <= accept_context;
    for (int k = 1; k < CONTEXT_DEPTH; k++) begin
      context_q[k] <= context_q[k-1];
    end
  end

  always_comb begin
    tap_valid = 1'b0;
    tap = context_q[0];
    for (int k = 1; k < CONTEXT_DEPTH; k++) begin
      if (latency_q == LATENCY_W'(k - 1)) begin
        tap_valid = context_valid_q[k];
        tap = context_q[k];
      end
    end
  end

  // Keep each LOAD_KEY outcome for the SEARCH_WIDE of its pair, which is the next lookup op
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_missing_q      <= 1'b0;
      load_parity_error_q <= 1'b0;
    end else if (tap_valid && tap.load) begin
      load_missing_q      <= !search.rsp_valid || search.rsp_missing;
      load_parity_error_q <= search.rsp_valid && search.rsp_parity_error;
    end
  end

  assign tap_load_missing = tap.wide && load_missing_q;
  assign tap_load_parity_error = tap.wide && load_parity_error_q;

  // Keep each region's end a cycle behind its registers, off the path to the action read. Base
  // and size change only while the region is disabled.
  always_ff @(posedge clk) begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      region_end_q[r] <= RANGE_W'(region.cfg[r].base) + RANGE_W'(region.cfg[r].size);
    end
  end

  // Test the hit index against every region's range, then take the result's region. The tap
  // multiplexer and the compares then run side by side ahead of the action read.
  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      region_in_range[r] = (RANGE_W'(search.rsp_index) >= RANGE_W'(region.cfg[r].base)) &&
          (RANGE_W'(search.rsp_index) < region_end_q[r]);
    end
  end

  assign tap_in_range = region_in_range[tap.lookup.region];

  // Read the action bank at the response index, only for a result that uses the word. A word
  // read for nothing would count as uncorrectable without its fault record.
  assign action.rd_valid = tap_valid && tap.result && !tap.lookup.framing && search.rsp_valid &&
      search.rsp_hit && !search.rsp_missing && !search.rsp_parity_error && !tap_load_missing &&
      !tap_load_parity_error && !tap.lookup.no_table && !tap.lookup.parity_error &&
      !tap.lookup.fail_closed && !tap.lookup.flush && tap_in_range;
  assign action.rd_slot = search.rsp_index;

  // Ask the free map whether the slot is kept, alongside the action word
  assign held.rd_valid = action.rd_valid;
  assign held.rd_slot = search.rsp_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= tap_valid && tap.result;
    end
  end

  always_ff @(posedge clk) begin
    response_context_q <= tap.lookup;
    response_hit_q <= search.rsp_valid && search.rsp_hit && !search.rsp_missing;
    response_index_q <= search.rsp_index;
    response_in_range_q <= tap_in_range;
    response_missing_q <= !search.rsp_valid || search.rsp_missing || tap_load_missing;
    response_parity_error_q <= (search.rsp_valid && search.rsp_parity_error) ||
        tap_load_parity_error;
    response_device_error_q <= !search.rsp_valid || search.rsp_missing || search.rsp_parity_error ||
        tap_load_missing || tap_load_parity_error;
  end

  // Select the result, first rule that applies
  assign fail_action = region.cfg[response_context_q.region].fail_action;
  assign default_action = region.cfg[response_context_q.region].default_action;
  assign select_base = region.cfg[response_context_q.region].base;
  assign select_size = region.cfg[response_context_q.region].size;

  // Decide every row that the context and the response settle alone, the miss included
  always_comb begin
    early_decided = 1'b1;
    early_action  = fail_action;
    early_status  = ST_OK;
    if (response_context_q.framing) begin
      if (response_context_q.no_table) begin
        early_action = region.global_fail_action;
      end
      early_status = ST_FRAMING;
    end else if (response_context_q.no_table) begin
      early_action = region.global_fail_action;
      early_status = ST_NO_TABLE;
    end else if (response_context_q.parity_error) begin
      early_status = ST_KEY_PARITY;
    end else if (response_context_q.fail_closed) begin
      early_status = ST_FAIL_CLOSED;
    end else if (response_device_error_q) begin
      early_status = ST_DEVICE_ERROR;
    end else if (response_context_q.flush || !response_hit_q) begin
      early_action = default_action;
    end else begin
      early_decided = 1'b0;
    end
  end

  // Fail closed on a hit that holds no rule of the region: out of range, or kept. The range is
  // tested again with the actions, and a hit must pass both tests, since a slot out of range at
  // the response had no action read.
  assign select_in_range = response_in_range_q && slot_in_range(
      response_index_q, select_base, select_size
  );
  assign select_no_rule = !select_in_range || held.rd_held;

  // Settle a hit by the kept bit and the action word. They arrive last, so they only pick
  // between results that are already formed.
  assign hit_no_rule = !early_decided && select_no_rule;
  assign hit_ecc = !early_decided && !select_no_rule && action.rd_uncorrectable;

  always_comb begin
    select_hit = 1'b0;
    select_slot = '0;
    select_action = early_action;
    select_status = early_status;
    if (hit_no_rule) begin
      select_status = ST_FAIL_CLOSED;
    end else if (hit_ecc) begin
      select_status = ST_ECC;
    end else if (!early_decided) begin
      select_hit = 1'b1;
      select_slot = response_index_q;
      select_action = action.rd_action;
    end
  end

  logic result_valid_q;

  // Keep the result port quiet in reset, also before the first edge clears the register
  assign result_valid = rst_n && result_valid_q;

  // Register the result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_hit    <= 1'b0;
      result_slot   <= '0;
      result_action <= '0;
      result_tag    <= '0;
      result_status <= ST_OK;
    end else begin
      result_valid_q <= response_valid_q;
      if (response_valid_q) begin
        result_hit    <= select_hit;
        result_slot   <= select_slot;
        result_action <= select_action;
        result_tag    <= response_context_q.tag;
        result_status <= select_status;
      end
    end
  end

  // Count each result under its status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q   <= '0;
      degrade_q <= '0;
    end else begin
      event_q <= '0;
      degrade_q <= '0;
      event_q[EV_WIDE_SEARCHES] <= issue_wide;
      if (response_valid_q) begin
        event_q[EV_SEARCHES] <= 1'b1;
        event_q[EV_FRAMING] <= (select_status == ST_FRAMING);
        event_q[EV_NO_TABLE] <= (select_status == ST_NO_TABLE);
        event_q[EV_KEY_PARITY] <= (select_status == ST_KEY_PARITY);
        event_q[EV_FAIL_CLOSED_RESULTS] <= (select_status == ST_FAIL_CLOSED);
        event_q[EV_SEARCH_DEVICE_ERROR] <= (select_status == ST_DEVICE_ERROR);
        event_q[EV_ACTION_ECC] <= (select_status == ST_ECC);
        degrade_q[response_context_q.region] <= (select_status == ST_ECC);
      end
    end
  end

  // Build a fault record for parity, device and ECC errors. Only the ECC record waits for the
  // action word, and only to be queued, not to be formed.
  always_comb begin
    new_record = response_valid_q && ((early_status == ST_KEY_PARITY) ||
        (early_status == ST_DEVICE_ERROR) || (early_status == ST_FRAMING) || hit_ecc);
    new_record_value = '0;
    new_record_value.region = response_context_q.region;
    new_record_value.region_valid = !response_context_q.no_table;
    new_record_value.detail[TAG_W-1:0] = response_context_q.tag;
    unique case (early_status)
      ST_FRAMING: begin
        new_record_value.code = FLT_FRAMING;
      end
      ST_KEY_PARITY: begin
        new_record_value.code = FLT_KEY_PARITY;
      end
      ST_DEVICE_ERROR: begin
        new_record_value.code = FLT_SEARCH_DEVICE_ERROR;
        new_record_value.detail[TAG_W] = response_missing_q;
        new_record_value.detail[TAG_W+1] = response_parity_error_q;
      end
      default: begin
        new_record_value.code = FLT_ECC_ACTION;
        new_record_value.slot = 12'(response_index_q);
      end
    endcase
  end

  // Hold one record for the fault queue, drop what cannot wait
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      record_q       <= '0;
      record_drop_q  <= 1'b0;
    end else begin
      record_drop_q <= 1'b0;
      if (!record_valid_q || fault.rec_ready) begin
        record_valid_q <= new_record;
        if (new_record) begin
          record_q <= new_record_value;
        end
      end else begin
        record_drop_q <= new_record;
      end
    end
  end

  assign fault.rec_valid = record_valid_q;
  assign fault.rec = record_q;
  assign fault.rec_drop = record_drop_q;
  assign fault.event_strobe = event_q;
  assign fault.degrade = degrade_q;
  assign fault.fail_close = '0;
  assign fault.recover = '0;

endmodule
