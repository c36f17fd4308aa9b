// Top-level testbench

module atc_tb
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
);

  localparam int POOL_DEPTH = 16384;
  localparam int POOL_W = 160;
  localparam int GAP_W = 8;

  // Pool entry fields above {bad parity, table, key}
  localparam int POOL_MORE = WORD_W;
  localparam int POOL_FOLLOW = WORD_W + 1;
  localparam int POOL_NEW_TAG = WORD_W + 2;
  localparam int POOL_PAUSE = WORD_W + 3;
  localparam int POOL_GAP = WORD_W + 4;
  localparam int FOLLOW_REACH = 16;
  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int WINDOW = SLOT_PERIOD;
  localparam string POOL_FILE = "lookup_pool.hex";
  localparam string REQUEST_LOG = "lookup_requests.log";
  localparam string RESULT_LOG = "lookup_results.log";
  localparam string OP_LOG = "tcam_ops.log";

  // Clock, reset and cycle count
  logic                  clk;
  logic                  rst_n;
  logic [          63:0] cycle;
  logic [          63:0] watchdog_limit;

  // Settings written by the tests
  logic [           3:0] device_latency;
  logic [           4:0] expected_latency;

  // Device fault injection and backdoor
  logic [          31:0] fault_seq;
  logic [           2:0] fault_kind;
  logic [    SLOT_W-1:0] fault_slot;
  logic [           1:0] fault_field;
  logic [           7:0] fault_bit;
  logic [           2:0] fault_op;
  logic                  fault_any_op;
  logic                  fault_index_only;
  logic                  fault_perform;
  logic [TCAM_TAG_W-1:0] fault_tag;
  logic [           7:0] fault_count;
  logic [           3:0] fault_pending;
  logic [          63:0] fault_fired_cycle;
  logic [    SLOT_W-1:0] peek_slot;
  logic [    WORD_W-1:0] peek_data;
  logic [    WORD_W-1:0] peek_mask;
  logic                  peek_valid;
  logic                  peek_parity_ok;
  logic [          31:0] dev_search_count;
  logic [          31:0] dev_write_data_count;
  logic [          31:0] dev_write_mask_valid_count;
  logic [          31:0] dev_read_count;
  logic [          31:0] dev_invalidate_count;
  logic [          31:0] dev_load_key_count;
  logic [          31:0] dev_search_wide_count;
  logic [          31:0] dev_parity_discard_count;
  logic [          31:0] dev_fault_fired_count;

  // RAM soft errors and dumps
  logic [          31:0] ram_seq;
  logic [           1:0] ram_kind;
  logic [           2:0] ram_select;
  logic [          15:0] ram_row;
  logic [          15:0] ram_bit_a;
  logic [          15:0] ram_bit_b;
  logic [          31:0] ram_done_seq;
  logic [          31:0] ram_width;
  logic [          31:0] ram_depth;

  // Lookup driver controls
  logic                  drv_enable;
  logic [          31:0] drv_count;
  logic [           8:0] drv_rate;
  logic                  drv_random;
  logic [          31:0] drv_seed;
  logic [          31:0] drv_pool_size;
  logic [          31:0] drv_issued;
  logic [          31:0] pool_load_seq;
  logic [          31:0] pool_loaded_size;
  logic [          31:0] log_flush_seq;
  logic [          31:0] drv_release_seq;
  logic                  drv_paused;
  logic                  drv_drop_cut;
  logic [          31:0] drv_cut_drops;

  // Check counters
  logic [          31:0] stat_accepted;
  logic [          31:0] stat_results;
  logic [          31:0] stat_windows;
  logic [          31:0] stat_window_errors;
  logic [          31:0] stat_latency_errors;
  logic [          31:0] stat_reset_errors;
  logic [          31:0] check_errors;

  assign check_errors = stat_window_errors + stat_latency_errors + stat_reset_errors;

  // Ports and design under test, built at SLOT_COUNT unless it is the netlist, which synthesis sized
`ifndef ATC_TB_NETLIST
  `define ATC_TB_DUT_SIZED
`endif
  `include "atc_tb_dut.svh"
  `undef ATC_TB_DUT_SIZED

  // TCAM device
  atc_tcam_model #(
      .SLOT_COUNT(SLOT_COUNT),
      .OP_LOG    (OP_LOG)
  ) device (
      .clk                   (clk),
      .latency               (device_latency),
      .cmd_valid             (tcam_cmd_valid),
      .cmd_op                (tcam_cmd_op),
      .cmd_index             (tcam_cmd_index),
      .cmd_tag               (tcam_cmd_tag),
      .cmd_data              (tcam_cmd_data),
      .cmd_word_sel          (tcam_cmd_word_sel),
      .cmd_parity            (tcam_cmd_parity),
      .rsp_valid             (tcam_rsp_valid),
      .rsp_tag               (tcam_rsp_tag),
      .rsp_hit               (tcam_rsp_hit),
      .rsp_index             (tcam_rsp_index),
      .rsp_data              (tcam_rsp_data),
      .rsp_entry_valid       (tcam_rsp_entry_valid),
      .rsp_parity_error      (tcam_rsp_parity_error),
      .fault_seq             (fault_seq),
      .fault_kind            (fault_kind),
      .fault_slot            (fault_slot),
      .fault_field           (fault_field),
      .fault_bit             (fault_bit),
      .fault_op              (fault_op),
      .fault_any_op          (fault_any_op),
      .fault_index_only      (fault_index_only),
      .fault_perform         (fault_perform),
      .fault_tag             (fault_tag),
      .fault_count           (fault_count),
      .fault_pending         (fault_pending),
      .fault_fired_cycle     (fault_fired_cycle),
      .peek_slot             (peek_slot),
      .peek_data             (peek_data),
      .peek_mask             (peek_mask),
      .peek_valid            (peek_valid),
      .peek_parity_ok        (peek_parity_ok),
      .search_count          (dev_search_count),
      .write_data_count      (dev_write_data_count),
      .write_mask_valid_count(dev_write_mask_valid_count),
      .read_count            (dev_read_count),
      .invalidate_count      (dev_invalidate_count),
      .load_key_count        (dev_load_key_count),
      .search_wide_count     (dev_search_wide_count),
      .parity_discard_count  (dev_parity_discard_count),
      .fault_fired_count     (dev_fault_fired_count)
  );

  // Protected RAM backdoor
  atc_tb_ram_access ram_access (
      .clk     (clk),
      .seq     (ram_seq),
      .kind    (ram_kind),
      .ram     (ram_select),
      .row     (ram_row),
      .bit_a   (ram_bit_a),
      .bit_b   (ram_bit_b),
      .done_seq(ram_done_seq),
      .width   (ram_width),
      .depth   (ram_depth)
  );

  // Start values of everything the tests drive
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = '0;
    watchdog_limit = 64'd20_000_000;
    device_latency = 4'(DEVICE_LATENCY_MAX);
    expected_latency = 5'(DEVICE_LATENCY_MAX + LOOKUP_EXTRA);
    {s_axil_awvalid, s_axil_awaddr, s_axil_awprot, s_axil_wvalid, s_axil_wdata, s_axil_wstrb} = '0;
    {s_axil_bready, s_axil_arvalid, s_axil_araddr, s_axil_arprot, s_axil_rready} = '0;
    {m_axi_awready, m_axi_wready, m_axi_bvalid, m_axi_bid, m_axi_bresp} = '0;
    {m_axi_arready, m_axi_rvalid, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} = '0;
    {fault_seq, fault_kind, fault_slot, fault_field, fault_bit} = '0;
    {fault_op, fault_any_op, fault_index_only, fault_perform, fault_tag, fault_count, peek_slot} = '0;
    {ram_seq, ram_kind, ram_select, ram_row, ram_bit_a, ram_bit_b} = '0;
    drv_enable = 1'b0;
    drv_count = '0;
    drv_rate = 9'd256;
    drv_random = 1'b0;
    drv_seed = 32'd1;
    drv_pool_size = '0;
    pool_load_seq = '0;
    log_flush_seq = '0;
    drv_release_seq = '0;
    drv_drop_cut = 1'b0;
  end

  // Wake-ups for waits in Python, which then sleep through the cycles between
  logic [31:0] drv_issued_wait;
  logic        drv_issued_reached;
  logic [31:0] dev_logged_ops;

  initial drv_issued_wait = '1;

  assign drv_issued_reached = drv_issued >= drv_issued_wait;
  assign dev_logged_ops = dev_write_data_count + dev_write_mask_valid_count + dev_read_count +
      dev_invalidate_count + dev_parity_discard_count;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Lookup driver

  logic [POOL_W-1:0] pool         [POOL_DEPTH];
  logic [ TAG_W-1:0] expect_tag   [         $];
  logic [      63:0] expect_cycle [         $];
  logic [      31:0] pool_seen;
  logic [      31:0] pool_cursor;
  logic [      31:0] pool_index;
  logic [      31:0] seq_next;
  logic [      31:0] random_state;
  logic              drv_enable_q;
  logic [      31:0] flush_seen;
  logic [      31:0] release_seen;
  logic              chain_next;
  logic              group_open;
  logic              group_cut;
  logic [ GAP_W-1:0] gap_left;
  logic [ TAG_W-1:0] last_tag;
  logic              held_valid;
  logic [ TAG_W-1:0] held_tag;
  int                request_file;
  int                result_file;

  initial begin
    request_file = $fopen(REQUEST_LOG, "w");
    result_file = $fopen(RESULT_LOG, "w");
    pool_seen = '0;
    pool_loaded_size = '0;
    pool_cursor = '0;
    pool_index = '0;
    seq_next = '0;
    random_state = 32'h1;
    drv_enable_q = 1'b0;
    drv_issued = '0;
    flush_seen = '0;
    release_seen = '0;
    drv_paused = 1'b0;
    drv_cut_drops = '0;
    chain_next = 1'b0;
    group_open = 1'b0;
    group_cut = 1'b0;
    gap_left = '0;
    last_tag = '0;
    held_valid = 1'b0;
    held_tag = '0;
    lookup_valid = 1'b0;
    lookup_more = 1'b0;
    lookup_key = '0;
    lookup_table = '0;
    lookup_parity = 1'b0;
    lookup_tag = '0;
  end

  function automatic logic [31:0] next_random(logic [31:0] state);
    logic [31:0] value;
    value = state;
    value = value ^ (value << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    return value;
  endfunction

  // First entry of the group that holds a randomly drawn entry
  function automatic logic [31:0] group_start(logic [31:0] index);
    logic [31:0] start;
    start = index;
    for (int step = 0; step < FOLLOW_REACH; step++) begin
      if (start == 0 || pool[start][POOL_FOLLOW] !== 1'b1) break;
      start = start - 1;
    end
    return start;
  endfunction

  // Each pool entry is {gap, pause, new tag, follow, more, bad parity, table,
  // key}. An entry with follow set goes right after the entry before it, also
  // in random order, and keeps that entry's tag unless new tag is set. An
  // entry waits `gap` cycles with valid low before it is presented, and one
  // with pause set waits further until drv_release_seq changes.
  always @(posedge clk) begin
    logic accepted;
    logic offer;
    logic [31:0] following;
    logic [POOL_W-1:0] entry;

    // Load a new pool
    if (pool_load_seq !== pool_seen) begin
      pool_seen = pool_load_seq;
      $readmemh(POOL_FILE, pool, 0, int'(drv_pool_size) - 1);
      pool_loaded_size = drv_pool_size;
      pool_cursor = '0;
      chain_next = 1'b0;
      group_open = 1'b0;
      group_cut = 1'b0;
    end

    // Flush the logs for a read from Python
    if (log_flush_seq !== flush_seen) begin
      flush_seen = log_flush_seq;
      $fflush(request_file);
      $fflush(result_file);
    end

    // Restart counts and the random stream on enable
    if (drv_enable && !drv_enable_q) begin
      drv_issued   = '0;
      random_state = (drv_seed == 0) ? 32'h1 : drv_seed;
      chain_next   = 1'b0;
      group_open   = 1'b0;
      group_cut    = 1'b0;
      gap_left     = '0;
      drv_paused   = 1'b0;
      release_seen = drv_release_seq;
    end
    drv_enable_q = drv_enable;

    // Mark a wide request that a reset cut after its first beat was taken
    if (rst_n !== 1'b1 && group_open) group_cut = 1'b1;

    // Log the beat taken in this cycle
    accepted = lookup_valid && lookup_ready === 1'b1;
    if (accepted) begin
      $fdisplay(request_file, "Q %0d %0d %0d %0d %0d", seq_next, pool_index, cycle, lookup_more,
                lookup_tag);
      stat_accepted = stat_accepted + 1;
      last_tag = lookup_tag;

      // Expect one result per request at this beat's result cycle: a first
      // beat is held, a first beat over a held one ends the held one, and a
      // last beat ends what is held with itself or goes alone
      if (lookup_more && !held_valid) begin
        held_valid = 1'b1;
        held_tag   = lookup_tag;
      end else begin
        expect_tag.push_back((lookup_more && held_valid) ? held_tag : lookup_tag);
        expect_cycle.push_back(cycle);
        held_valid = lookup_more;
        held_tag   = lookup_tag;
      end
      seq_next   = seq_next + 1;
      drv_issued = drv_issued + 1;
      group_cut  = 1'b0;

      // Chain the next entry of a group
      following = (pool_index + 1 >= pool_loaded_size) ? '0 : pool_index + 1;
      chain_next = pool_index + 1 < pool_loaded_size && pool[following][POOL_FOLLOW] === 1'b1;
      group_open = chain_next;
      if (chain_next) begin
        gap_left = pool[following][POOL_GAP+:GAP_W];
        drv_paused = pool[following][POOL_PAUSE];
        release_seen = drv_release_seq;
      end
    end

    // Drop the rest of a cut request on a stop that asks for it. The block
    // dropped the held beat at the reset, and lookup_ready stays low until
    // the next start-up sweep ends, so the rest could not be taken.
    if (drv_drop_cut && !drv_enable && group_cut) begin
      chain_next    = 1'b0;
      group_open    = 1'b0;
      group_cut     = 1'b0;
      gap_left      = '0;
      drv_paused    = 1'b0;
      drv_cut_drops = drv_cut_drops + 1;
    end

    // Present the next beat, or hold the one not yet taken. A group already
    // started is finished after a stop or at the count, so that no first beat
    // is left held in the block.
    offer = pool_loaded_size != 0 &&
        ((drv_enable && (drv_count == 0 || drv_issued < drv_count)) || group_open);
    if (!offer) begin
      lookup_valid <= 1'b0;
    end else if (accepted || !lookup_valid) begin
      if (drv_paused && drv_release_seq !== release_seen) drv_paused = 1'b0;
      if (gap_left != 0) begin
        gap_left = gap_left - 1;
        lookup_valid <= 1'b0;
      end else if (drv_paused) begin
        lookup_valid <= 1'b0;
      end else begin
        random_state = next_random(random_state);
        if (chain_next || drv_rate >= 9'd256 || {1'b0, random_state[7:0]} < drv_rate) begin
          if (chain_next) begin
            pool_index  = (pool_index + 1 >= pool_loaded_size) ? '0 : pool_index + 1;
            pool_cursor = (pool_index + 1 >= pool_loaded_size) ? '0 : pool_index + 1;
          end else if (drv_random) begin
            random_state = next_random(random_state);
            pool_index   = group_start(random_state % pool_loaded_size);
          end else begin
            pool_index  = pool_cursor;
            pool_cursor = (pool_cursor + 1 >= pool_loaded_size) ? '0 : pool_cursor + 1;
          end
          entry = pool[pool_index];

          // A group's first entry may carry a gap or a pause of its own
          if (!chain_next && (entry[POOL_GAP+:GAP_W] != 0 || entry[POOL_PAUSE])) begin
            gap_left = entry[POOL_GAP+:GAP_W];
            if (gap_left != 0) gap_left = gap_left - 1;
            drv_paused = entry[POOL_PAUSE];
            release_seen = drv_release_seq;
            chain_next = 1'b1;
            pool_index = (pool_index == 0) ? pool_loaded_size - 1 : pool_index - 1;
            lookup_valid <= 1'b0;
          end else begin
            chain_next = 1'b0;
            lookup_valid <= 1'b1;
            lookup_more <= entry[POOL_MORE];
            lookup_key <= entry[KEY_WIDTH-1:0];
            lookup_table <= entry[KEY_WIDTH+:TABLE_W];
            lookup_parity <= ^{entry[KEY_WIDTH-1:0], entry[KEY_WIDTH+:TABLE_W]} ^
                entry[WORD_W-1];
            lookup_tag <= (entry[POOL_FOLLOW] && !entry[POOL_NEW_TAG]) ? last_tag :
                seq_next[TAG_W-1:0];
          end
        end else begin
          lookup_valid <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result collector and lookup checks

  logic [WINDOW-1:0] eligible_history;
  logic [WINDOW-1:0] accept_history;
  logic init_seen;
  logic rst_n_q;
  logic [31:0] cycles_since_reset;

  initial begin
    eligible_history = '0;
    accept_history = '0;
    init_seen = 1'b0;
    rst_n_q = 1'b0;
    cycles_since_reset = '0;
    stat_accepted = '0;
    stat_results = '0;
    stat_windows = '0;
    stat_window_errors = '0;
    stat_latency_errors = '0;
    stat_reset_errors = '0;
  end

  always @(posedge clk) begin
    logic [TAG_W-1:0] tag;
    logic [63:0] issued;
    logic outputs_idle;
    logic valid_idle;

    // Valid and ready outputs are low while rst_n is held low. In the cycle
    // after any reset edge, even of a one-cycle reset, the valid outputs and
    // lookup_ready are low too (the readies of idle AXI subordinates may rise).
    outputs_idle = {lookup_ready, result_valid, tcam_cmd_valid, irq_completion, irq_fault,
                    m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
                    s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                    s_axil_rvalid} === '0;
    valid_idle = {lookup_ready, result_valid, tcam_cmd_valid, irq_completion, irq_fault,
                  m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, s_axil_bvalid,
                  s_axil_rvalid} === '0;
    if (cycle > 0 && !rst_n_q && (rst_n !== 1'b1 ? !outputs_idle : !valid_idle)) begin
      stat_reset_errors = stat_reset_errors + 1;
      $error("cycle %0d: output high after a reset edge: lookup_ready %b result_valid %b %s %b",
             cycle, lookup_ready, result_valid,
             "tcam_cmd_valid, irq, m_axi aw/w/b/ar/r, s_axil aw/w/b/ar/r", {
             tcam_cmd_valid, irq_completion, irq_fault, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
             m_axi_arvalid, m_axi_rready, s_axil_awready, s_axil_wready, s_axil_bvalid,
             s_axil_arready, s_axil_rvalid});
    end

    // lookup_ready stays low until a start-up sweep over every slot can have ended
    if (rst_n !== 1'b1) cycles_since_reset = '0;
    else if (cycles_since_reset != '1) cycles_since_reset = cycles_since_reset + 1;
    if (lookup_ready === 1'b1 && cycles_since_reset < 32'(SLOT_COUNT)) begin
      stat_reset_errors = stat_reset_errors + 1;
      $error("cycle %0d: lookup_ready high %0d cycles after reset", cycle, cycles_since_reset);
    end

    if (rst_n !== 1'b1) begin
      // Forget everything in flight at reset
      if (rst_n_q) $fdisplay(request_file, "X %0d", cycle);
      expect_tag.delete();
      expect_cycle.delete();
      held_valid = 1'b0;
      eligible_history = '0;
      accept_history = '0;
      init_seen = 1'b0;
    end else begin
      if (lookup_ready === 1'b1 && !init_seen) begin
        init_seen = 1'b1;
        $fdisplay(request_file, "I %0d", cycle);
      end

      // 15 of any 16 cycles accept while the request is held valid
      eligible_history = {eligible_history[WINDOW-2:0], init_seen && lookup_valid};
      accept_history   = {accept_history[WINDOW-2:0], lookup_valid && lookup_ready === 1'b1};
      if (eligible_history == '1) begin
        stat_windows = stat_windows + 1;
        if ($countones(accept_history) != WINDOW - 1) begin
          stat_window_errors = stat_window_errors + 1;
          $error("cycle %0d: %0d of %0d cycles accepted", cycle, $countones(accept_history),
                 WINDOW);
        end
      end

      // Result, checked for tag and latency
      if (result_valid !== 1'b0) begin
        stat_results = stat_results + 1;
        $fdisplay(result_file, "R %0d %0d %0d %0d %0d %0d", cycle, result_tag, result_hit,
                  result_slot, result_action, result_status);
        if (result_valid !== 1'b1) begin
          stat_latency_errors = stat_latency_errors + 1;
          $error("cycle %0d: result_valid unknown", cycle);
        end else if (expect_tag.size() == 0) begin
          stat_latency_errors = stat_latency_errors + 1;
          $error("cycle %0d: result tag %0d with no request outstanding", cycle, result_tag);
        end else begin
          tag = expect_tag.pop_front();
          issued = expect_cycle.pop_front();
          if (result_tag !== tag || cycle - issued != 64'(expected_latency)) begin
            stat_latency_errors = stat_latency_errors + 1;
            $error("cycle %0d: result tag %0d latency %0d, expected tag %0d latency %0d", cycle,
                   result_tag, cycle - issued, tag, expected_latency);
          end
        end
      end
    end
    rst_n_q = rst_n === 1'b1;
  end

  final begin
    $fflush(request_file);
    $fflush(result_file);
  end

endmodule
