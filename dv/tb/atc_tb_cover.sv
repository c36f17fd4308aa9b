// Test plan cover points

module atc_tb_cover
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH
) (
    input logic                                          clk,
    input logic                                          rst_n,
    // Command, plan and completion streams
    input logic                                          cmd_valid,
    input logic                                          cmd_ready,
    input atc_opcode_e                                   cmd_opcode,
    input atc_reason_e                                   cmd_reason,
    input logic        [         REGION_W-1:0]           cmd_region,
    input logic                                          cmd_acl,
    input logic        [         HANDLE_W-1:0]           cmd_handle,
    input logic        [       PRIORITY_W-1:0]           cmd_priority,
    input logic        [        KEY_WIDTH-1:0]           cmd_key,
    input logic        [        KEY_WIDTH-1:0]           cmd_mask,
    input logic        [                  7:0]           cmd_prefix_len,
    input logic                                          exec_busy,
    input logic                                          exec_done,
    input logic                                          plan_valid,
    input logic                                          plan_ready,
    input logic                                          plan_acl,
    input logic        [$clog2(SLOT_COUNT)-1:0]          plan_target,
    input logic        [$clog2(SLOT_COUNT)-1:0]          plan_first_dst,
    input logic        [     MOVE_COUNT_W-1:0]           plan_move_count,
    input logic                                          cpl_valid,
    input logic                                          cpl_ready,
    input atc_cpl_t                                      cpl,
    // Searches and results
    input logic                                          lookup_valid,
    input logic                                          lookup_ready,
    input logic        [        KEY_WIDTH-1:0]           lookup_key,
    input logic        [          TABLE_W-1:0]           lookup_table,
    input logic                                          result_valid,
    input logic        [         STATUS_W-1:0]           result_status,
    input logic                                          search_rsp_valid,
    input logic                                          search_rsp_hit,
    input logic        [$clog2(SLOT_COUNT)-1:0]          search_rsp_index,
    // Update engine
    input logic                                          move_active,
    input logic        [$clog2(SLOT_COUNT)-1:0]          move_source,
    input logic        [$clog2(SLOT_COUNT)-1:0]          move_target,
    input logic                                          flush_active,
    input logic                                          dev_req_valid,
    input logic                                          dev_req_ready,
    input atc_tcam_op_e                                  dev_req_op,
    input logic                                          dev_rsp_valid,
    input logic                                          dev_rsp_error,
    input logic                                          quarantine_busy,
    // Regions and rings
    input logic        [     REGION_COUNT-1:0]           degraded,
    input logic        [     REGION_COUNT-1:0][$clog2(SLOT_COUNT):0] used_count,
    input logic        [                  3:0]           cmd_log2_size,
    input logic        [     RING_INDEX_W-1:0]           cmd_cons,
    input logic                                          cmd_cons_advance,
    input logic        [                  3:0]           cpl_log2_size,
    input logic        [     RING_INDEX_W-1:0]           cpl_prod,
    input logic        [     RING_INDEX_W-1:0]           cpl_cons,
    input logic                                          cpl_prod_advance,
    input logic                                          cpl_halted,
    // Host memory and register ports
    input logic                                          m_axi_arvalid,
    input logic                                          m_axi_arready,
    input logic                                          m_axi_rvalid,
    input logic                                          m_axi_rready,
    input logic        [                  0:0]           m_axi_rid,
    input logic        [                  1:0]           m_axi_rresp,
    input logic                                          m_axi_rlast,
    input logic                                          m_axi_awvalid,
    input logic                                          m_axi_awready,
    input logic                                          m_axi_wvalid,
    input logic                                          m_axi_wready,
    input logic                                          m_axi_wlast,
    input logic                                          m_axi_bvalid,
    input logic                                          m_axi_bready,
    input logic        [                  1:0]           m_axi_bresp,
    input logic                                          s_axil_bvalid,
    input logic                                          s_axil_bready,
    input logic                                          s_axil_rvalid,
    input logic                                          s_axil_rready,
    // Scrub repairs and ECC walks
    input logic                                          repair_req_valid,
    input logic                                          repair_req_ready,
    input logic        [    SCRUB_CAUSE_W-1:0]           repair_req_cause,
    input logic                                          repair_done_valid,
    input atc_repair_e                                   repair_done_result,
    input logic        [                  2:0]           walk_req_valid,
    input logic        [                  2:0]           walk_req_ready,
    input atc_walk_ram_e [                2:0]           walk_req_ram,
    input logic        [                  2:0]           walk_rsp_valid,
    input logic        [                  2:0]           walk_rsp_corrected,
    // Fault records of every source
    input logic        [                  7:0]           fault_valid,
    input logic        [                  7:0]           fault_ready,
    input atc_fault_t  [                  7:0]           fault_rec,
    // Double-slot entries
    input logic                                          lookup_more,
    input logic        [            TAG_W-1:0]           lookup_tag,
    input atc_region_cfg_t [         REGION_COUNT-1:0]    region_cfg,
    input logic                                          desc_valid,
    input logic                                          desc_ready,
    input logic        [      CMD_INDEX_W-1:0]           desc_index,
    input logic                                          desc_fetch_error,
    input logic        [      CMD_INDEX_W-1:0]           cmd_index,
    input logic                                          cmd_wide,
    input logic                                          cmd_extended,
    input logic        [      CMD_INDEX_W-1:0]           cmd_ext_index,
    input logic                                          plan_wide,
    input logic        [$clog2(SLOT_COUNT)-1:0]          dev_req_index,
    input logic                                          ops_pair,
    input logic                                          repair_active,
    input logic                                          repair_pair,
    input logic        [$clog2(SLOT_COUNT)-1:0]          repair_slot,
    input logic                                          search_tap_valid,
    input logic                                          search_tap_load,
    input logic                                          search_tap_wide,
    input logic                                          search_tap_framing,
    input logic                                          search_rsp_parity_error,
    input logic                                          search_rsp_missing,
    // Kept slots
    input logic                                          free_find_used,
    input logic        [$clog2(SLOT_COUNT)-1:0]          free_find_lo,
    input logic        [$clog2(SLOT_COUNT)-1:0]          free_find_hi,
    input logic        [       SLOT_COUNT-1:0]           free_held_map,
    input logic                                          result_no_rule,
    input logic                                          result_no_rule_in_range,
    input logic                                          sweep_hold_valid,
    input logic                                          sweep_hold_ready,
    input logic                                          sweep_hold_lost,
    input logic                                          stray_lost,
    input logic                                          check_decide,
    input logic                                          check_disabled_late,
    input logic                                          csr_startup_active,
    input logic                                          csr_cfg_refused,
    // Marked slot and lost-sweep region status
    input logic                                          held_rd_valid,
    input logic        [$clog2(SLOT_COUNT)-1:0]          held_rd_slot,
    input logic                                          held_mark_valid,
    input logic        [$clog2(SLOT_COUNT)-1:0]          held_mark_slot,
    input logic                                          mark_settled,
    input logic                                          mark_start_clear,
    input logic        [     REGION_COUNT-1:0]           arb_degrade,
    input logic        [     REGION_COUNT-1:0]           arb_fail_close
);

  localparam int BEAT_W = $clog2(DESC_BEATS);

  // Command in the execute stage
  logic                 cmd_taken;
  logic                 cpl_taken;
  logic [KEY_WIDTH-1:0] exec_key;
  logic [KEY_WIDTH-1:0] exec_mask;
  logic [  TABLE_W-1:0] exec_region;
  logic                 exec_keyed;
  logic                 lookup_taken;
  logic                 own_key;
  logic [         31:0] own_searches;
  logic [         31:0] other_searches;

  assign cmd_taken = cmd_valid && cmd_ready;
  assign cpl_taken = cpl_valid && cpl_ready;
  assign lookup_taken = lookup_valid && lookup_ready;
  assign own_key = exec_keyed && (lookup_table == exec_region) &&
      ((lookup_key & exec_mask) == (exec_key & exec_mask));

  // Latch the key of the command that enters the execute stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_keyed <= 1'b0;
      own_searches <= '0;
      other_searches <= '0;
    end else begin
      if (cmd_taken) begin
        exec_key <= cmd_key;
        exec_mask <= cmd_mask;
        exec_region <= cmd_region;
        exec_keyed <= (cmd_reason == RSN_OK) &&
            (cmd_opcode inside {OPC_INSERT, OPC_DELETE, OPC_MODIFY_ACTION});
      end else if (exec_done) begin
        exec_keyed <= 1'b0;
      end
      if (exec_done || !exec_busy) begin
        own_searches <= '0;
        other_searches <= '0;
      end else if (lookup_taken) begin
        own_searches <= own_searches + (own_key ? 32'd1 : 32'd0);
        other_searches <= other_searches + (own_key ? 32'd0 : 32'd1);
      end
    end
  end

  // Count ACL rules per region and priority, by handle
  logic                  handle_live     [HANDLE_COUNT];
  logic [  TABLE_W-1:0]  handle_region   [HANDLE_COUNT];
  logic [PRIORITY_W-1:0] handle_priority [HANDLE_COUNT];
  int                    band_rules      [REGION_COUNT][PRIORITY_COUNT];
  logic                  pending_acl;
  logic [  TABLE_W-1:0]  pending_region;
  logic [PRIORITY_W-1:0] pending_priority;
  logic [ HANDLE_W-1:0]  pending_handle;
  logic                  pending_degraded;
  logic                  pending_empty;
  logic                  acl_tie;

  always_ff @(posedge clk) begin
    if (cmd_taken) begin
      pending_acl <= cmd_acl;
      pending_region <= cmd_region;
      pending_priority <= cmd_priority;
      pending_handle <= cmd_handle;
      pending_degraded <= degraded[cmd_region];
      pending_empty <= (used_count[cmd_region] == '0);
    end
  end

  assign acl_tie = cpl_taken && (cpl.opcode == OPC_INSERT) && (cpl.reason == RSN_OK) && pending_acl &&
      (band_rules[pending_region][pending_priority] > 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int handle = 0; handle < HANDLE_COUNT; handle++) begin
        handle_live[handle] <= 1'b0;
      end
      for (int region = 0; region < REGION_COUNT; region++) begin
        for (int rule_priority = 0; rule_priority < PRIORITY_COUNT; rule_priority++) begin
          band_rules[region][rule_priority] <= 0;
        end
      end
    end else if (cpl_taken && (cpl.reason == RSN_OK)) begin
      if ((cpl.opcode == OPC_INSERT) && pending_acl) begin
        handle_live[pending_handle] <= 1'b1;
        handle_region[pending_handle] <= pending_region;
        handle_priority[pending_handle] <= pending_priority;
        band_rules[pending_region][pending_priority] <= band_rules[pending_region][pending_priority] + 1;
      end else if ((cpl.opcode == OPC_DELETE) && handle_live[pending_handle]) begin
        handle_live[pending_handle] <= 1'b0;
        band_rules[handle_region[pending_handle]][handle_priority[pending_handle]] <=
            band_rules[handle_region[pending_handle]][handle_priority[pending_handle]] - 1;
      end else if (cpl.opcode == OPC_FLUSH_REGION) begin
        for (int handle = 0; handle < HANDLE_COUNT; handle++) begin
          if (handle_region[handle] == pending_region) begin
            handle_live[handle] <= 1'b0;
          end
        end
        for (int rule_priority = 0; rule_priority < PRIORITY_COUNT; rule_priority++) begin
          band_rules[pending_region][rule_priority] <= 0;
        end
      end
    end
  end

  // Track the device op that the next update response answers
  atc_tcam_op_e dev_op_q;

  always_ff @(posedge clk) begin
    if (dev_req_valid && dev_req_ready) begin
      dev_op_q <= dev_req_op;
    end
  end

  // Track host memory bursts
  logic [          3:0] bursts_open;
  logic [   BEAT_W-1:0] r_beat;
  logic                 r_taken;
  logic                 r_bad;
  logic                 burst_all_bad;
  logic [          3:0] writes_open;
  logic                 w_done;
  logic                 cpl_write_error_seen;

  assign r_taken = m_axi_rvalid && m_axi_rready;
  assign r_bad = m_axi_rresp != AXI_RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_open <= '0;
      r_beat <= '0;
      burst_all_bad <= 1'b1;
      writes_open <= '0;
      w_done <= 1'b0;
      cpl_write_error_seen <= 1'b0;
    end else begin
      bursts_open <= bursts_open + 4'(m_axi_arvalid && m_axi_arready) -
          4'(r_taken && (bursts_open != '0) && (m_axi_rlast || (r_beat == BEAT_W'(DESC_BEATS - 1))));
      if (r_taken && (bursts_open != '0)) begin
        r_beat <= (m_axi_rlast || (r_beat == BEAT_W'(DESC_BEATS - 1))) ? '0 : r_beat + 1'b1;
        burst_all_bad <= (m_axi_rlast || (r_beat == BEAT_W'(DESC_BEATS - 1))) ? 1'b1 : burst_all_bad && r_bad;
      end
      writes_open <= writes_open + 4'(m_axi_awvalid && m_axi_awready) - 4'(m_axi_bvalid && m_axi_bready);
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
        w_done <= 1'b1;
      end else if (m_axi_bvalid && m_axi_bready) begin
        w_done <= 1'b0;
      end
      if (m_axi_bvalid && m_axi_bready && (m_axi_bresp != AXI_RESP_OKAY)) begin
        cpl_write_error_seen <= 1'b1;
      end
    end
  end

  // Mark the end of the first reset
  // Count a reset point only after the first reset edge, because until then the flops that it
  // reads hold random values in the random-start runs. An initial block sets this flag, since no
  // reset can clear it before that edge.
  logic first_reset_done;

  initial begin
    first_reset_done = 1'b0;
    do begin
      @(posedge clk);
    end while (rst_n);
    @(posedge clk);
    first_reset_done <= 1'b1;
  end

  // Track the repair in flight and the RAM each walk port reads
  logic                repair_open;
  atc_walk_ram_e [2:0] walk_ram_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_open <= 1'b0;
    end else if (repair_req_valid && repair_req_ready) begin
      repair_open <= 1'b1;
    end else if (repair_done_valid) begin
      repair_open <= 1'b0;
    end
    for (int port = 0; port < 3; port++) begin
      if (walk_req_valid[port] && walk_req_ready[port]) begin
        walk_ram_q[port] <= walk_req_ram[port];
      end
    end
  end

  // Find the moves that each plan makes
  logic plan_moves;
  logic plan_to_higher;

  assign plan_moves = rst_n && plan_valid && plan_ready && (plan_move_count != '0);
  assign plan_to_higher = plan_first_dst > plan_target;

  // Register every event that a covergroup below samples, with its values.
  // The coverage build samples a covergroup among the clocked updates without ordering it
  // against the signals that it reads, so some can already hold their values from after the
  // edge. Each covergroup samples these flops instead, a cycle after the event and only while
  // rst_n is high, because the flops hold no value before their first edge. An event in the
  // cycle before a reset is not counted. Cover properties read the values from before the edge
  // and need no copies.
  logic                             completion_event_q;
  logic         [     OPCODE_W-1:0] completion_opcode_q;
  logic         [     REASON_W-1:0] completion_reason_q;
  logic                             result_event_q;
  logic         [     STATUS_W-1:0] result_status_q;
  logic                             prefix_event_q;
  logic         [              7:0] prefix_len_q;
  logic                             move_event_q;
  logic                             move_acl_q;
  logic                             move_higher_q;
  logic                             move_error_event_q;
  atc_tcam_op_e                     move_error_op_q;
  logic                             cmd_wrap_event_q;
  logic         [              3:0] cmd_wrap_size_q;
  logic                             cpl_wrap_event_q;
  logic         [              3:0] cpl_wrap_size_q;
  logic                             fetch_beat_event_q;
  logic         [       BEAT_W-1:0] fetch_beat_q;
  logic                             fetch_response_event_q;
  logic         [              1:0] fetch_response_q;
  logic                             repair_request_event_q;
  logic         [SCRUB_CAUSE_W-1:0] repair_cause_q;
  logic                             repair_done_event_q;
  atc_repair_e                      repair_result_q;

  always_ff @(posedge clk) begin
    completion_event_q <= rst_n && cpl_taken;
    completion_opcode_q <= cpl.opcode;
    completion_reason_q <= cpl.reason;
    result_event_q <= rst_n && result_valid;
    result_status_q <= result_status;
    prefix_event_q <= rst_n && cmd_taken && !cmd_acl && (cmd_opcode == OPC_INSERT) && (cmd_reason == RSN_OK);
    prefix_len_q <= cmd_prefix_len;
    move_event_q <= plan_moves;
    move_acl_q <= plan_acl;
    move_higher_q <= plan_to_higher;
    move_error_event_q <= rst_n && move_active && dev_rsp_valid && dev_rsp_error;
    move_error_op_q <= dev_op_q;
    cmd_wrap_event_q <= rst_n && cmd_cons_advance &&
        ((cmd_cons & ((RING_INDEX_W'(1) << cmd_log2_size) - 1'b1)) ==
         ((RING_INDEX_W'(1) << cmd_log2_size) - 1'b1));
    cmd_wrap_size_q <= cmd_log2_size;
    cpl_wrap_event_q <= rst_n && cpl_prod_advance &&
        ((cpl_prod & ((RING_INDEX_W'(1) << cpl_log2_size) - 1'b1)) ==
         ((RING_INDEX_W'(1) << cpl_log2_size) - 1'b1));
    cpl_wrap_size_q <= cpl_log2_size;
    fetch_beat_event_q <= rst_n && r_taken && r_bad && (bursts_open != '0);
    fetch_beat_q <= r_beat;
    fetch_response_event_q <= rst_n && r_taken && r_bad;
    fetch_response_q <= m_axi_rresp;
    repair_request_event_q <= rst_n && repair_req_valid && repair_req_ready;
    repair_cause_q <= repair_req_cause;
    repair_done_event_q <= rst_n && repair_done_valid;
    repair_result_q <= repair_done_result;
  end

  // Sample the completion, result and prefix fields
  covergroup completion_cg @(posedge clk);
    opcode: coverpoint completion_opcode_q iff (rst_n && completion_event_q) {
      bins insert = {OPC_INSERT};
      bins delete = {OPC_DELETE};
      bins modify_action = {OPC_MODIFY_ACTION};
      bins read = {OPC_READ};
      bins flush_region = {OPC_FLUSH_REGION};
      bins fence = {OPC_FENCE};
    }
    reason: coverpoint completion_reason_q iff (rst_n && completion_event_q) {
      bins ok = {RSN_OK};
      bins reserved_bits = {RSN_RESERVED_BITS};
      bins unknown_opcode = {RSN_UNKNOWN_OPCODE};
      bins handle_range = {RSN_HANDLE_RANGE};
      bins unknown_handle = {RSN_UNKNOWN_HANDLE};
      bins duplicate_handle = {RSN_DUPLICATE_HANDLE};
      bins table_invalid = {RSN_TABLE_INVALID};
      bins prefix_too_long = {RSN_PREFIX_TOO_LONG};
      bins key_outside_mask = {RSN_KEY_OUTSIDE_MASK};
      bins mask_noncontig = {RSN_MASK_NONCONTIG};
      bins duplicate_prefix = {RSN_DUPLICATE_PREFIX};
      bins region_full = {RSN_REGION_FULL};
      bins trie_full = {RSN_TRIE_FULL};
      bins region_degraded = {RSN_REGION_DEGRADED};
      bins fetch_error = {RSN_FETCH_ERROR};
      bins handle_region = {RSN_HANDLE_REGION};
      bins device_error = {RSN_DEVICE_ERROR};
      bins ecc_error = {RSN_ECC_ERROR};
    }
  endgroup

  covergroup result_cg @(posedge clk);
    status: coverpoint result_status_q iff (rst_n && result_event_q) {
      bins ok = {ST_OK};
      bins key_parity = {ST_KEY_PARITY};
      bins device_error = {ST_DEVICE_ERROR};
      bins no_table = {ST_NO_TABLE};
      bins ecc = {ST_ECC};
      bins fail_closed = {ST_FAIL_CLOSED};
    }
  endgroup

  covergroup prefix_cg @(posedge clk);
    length: coverpoint prefix_len_q iff (rst_n && prefix_event_q) {
      bins zero = {0};
      bins ipv4 = {[1:31]};
      bins full_ipv4 = {32};
      bins ipv6 = {[33:127]};
      bins full_ipv6 = {128};
    }
  endgroup

  // Sample the move direction in each kind of region
  covergroup move_cg @(posedge clk);
    region_kind: coverpoint move_acl_q iff (rst_n && move_event_q) {bins route = {1'b0}; bins acl = {1'b1};}
    direction: coverpoint move_higher_q iff (rst_n && move_event_q) {bins to_lower = {1'b0}; bins to_higher = {1'b1};}
    kind_direction: cross region_kind, direction;
  endgroup

  // Sample device errors during a move by the op they answer
  covergroup move_error_cg @(posedge clk);
    op: coverpoint move_error_op_q iff (rst_n && move_error_event_q) {
      bins write_data = {TCAM_WRITE_DATA};
      bins write_mask_valid = {TCAM_WRITE_MASK_VALID};
      bins invalidate = {TCAM_INVALIDATE};
    }
  endgroup

  // Sample ring wraps by ring size
  covergroup ring_wrap_cg @(posedge clk);
    command: coverpoint cmd_wrap_size_q iff (rst_n && cmd_wrap_event_q) {
      bins entries_16 = {4};
      bins entries_32 = {5};
      bins entries_64 = {6};
    }
    completion: coverpoint cpl_wrap_size_q iff (rst_n && cpl_wrap_event_q) {
      bins entries_16 = {4};
      bins entries_32 = {5};
      bins entries_64 = {6};
    }
  endgroup

  // Sample fetch errors by beat and response
  covergroup fetch_error_cg @(posedge clk);
    beat: coverpoint fetch_beat_q iff (rst_n && fetch_beat_event_q) {
      bins first = {0};
      bins last = {DESC_BEATS - 1};
    }
    response: coverpoint fetch_response_q iff (rst_n && fetch_response_event_q) {
      bins slverr = {AXI_RESP_SLVERR};
      bins decerr = {AXI_RESP_DECERR};
    }
  endgroup

  // Sample scrub repairs by cause and outcome
  covergroup repair_cg @(posedge clk);
    data: coverpoint repair_cause_q[CAUSE_DATA] iff (rst_n && repair_request_event_q) {
      bins set = {1'b1};
    }
    mask: coverpoint repair_cause_q[CAUSE_MASK] iff (rst_n && repair_request_event_q) {
      bins set = {1'b1};
    }
    valid: coverpoint repair_cause_q[CAUSE_VALID] iff (rst_n && repair_request_event_q) {
      bins set = {1'b1};
    }
    parity: coverpoint repair_cause_q[CAUSE_PARITY] iff (rst_n && repair_request_event_q) {
      bins set = {1'b1};
    }
    outcome: coverpoint repair_result_q iff (rst_n && repair_done_event_q) {
      bins agreed = {REPAIR_AGREED};
      bins invalidated = {REPAIR_INVALIDATED};
      bins rewritten = {REPAIR_REWRITTEN};
      bins failed = {REPAIR_FAILED};
      bins skipped = {REPAIR_SKIPPED};
    }
  endgroup

  completion_cg completion_cov = new();
  result_cg result_cov = new();
  prefix_cg prefix_cov = new();
  move_cg move_cov = new();
  move_error_cg move_error_cov = new();
  ring_wrap_cg ring_wrap_cov = new();
  fetch_error_cg fetch_error_cov = new();
  repair_cg repair_cov = new();

  // Find single-bit corrections and uncorrectable records per RAM
  logic [4:0] corrected;
  logic [4:0] uncorrectable;

  always_comb begin
    corrected = '0;
    for (int port = 0; port < 3; port++) begin
      if (walk_rsp_valid[port] && walk_rsp_corrected[port]) begin
        corrected[walk_ram_q[port]] = 1'b1;
      end
    end
    uncorrectable = '0;
    for (int source = 0; source < 8; source++) begin
      if (fault_valid[source] && fault_ready[source]) begin
        case (fault_rec[source].code)
          FLT_ECC_SHADOW: uncorrectable[WALK_SHADOW] = 1'b1;
          FLT_ECC_ACTION: uncorrectable[WALK_ACTION] = 1'b1;
          FLT_ECC_HANDLE: uncorrectable[WALK_HANDLE] = 1'b1;
          FLT_ECC_TRIE: uncorrectable[WALK_TRIE] = 1'b1;
          FLT_ECC_BAND: uncorrectable[WALK_BAND] = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // ACL tie and searches on the running command's key
  cover_acl_tie :
  cover property (@(posedge clk) disable iff (!rst_n) acl_tie);
  cover_own_key_search :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_taken && own_key);
  cover_own_key_every_search :
  cover property (@(posedge clk) disable iff (!rst_n)
      exec_done && exec_keyed && (own_searches >= 8) && (other_searches == 0));

  // Searches that meet a rule being moved
  cover_move_search_source :
  cover property (@(posedge clk) disable iff (!rst_n)
      move_active && search_rsp_valid && search_rsp_hit && (search_rsp_index == move_source));
  cover_move_search_target :
  cover property (@(posedge clk) disable iff (!rst_n)
      move_active && search_rsp_valid && search_rsp_hit && (search_rsp_index == move_target));

  // Long moves
  cover_route_chain_shift_33 :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan_valid && plan_ready && !plan_acl && (plan_move_count >= MOVE_COUNT_W'(32)));
  cover_route_chain_shift_129 :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan_valid && plan_ready && !plan_acl && (plan_move_count >= MOVE_COUNT_W'(128)));
  cover_acl_255_bands :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan_valid && plan_ready && plan_acl && (plan_move_count >= MOVE_COUNT_W'(255)));

  // Move into a slot still in quarantine
  cover_move_waits_quarantine :
  cover property (@(posedge clk) disable iff (!rst_n) move_active && quarantine_busy);

  // Completion ring full with the execute stage held
  cover_completion_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready && exec_busy &&
      (((cpl_prod - cpl_cons) & ((RING_INDEX_W'(2) << cpl_log2_size) - 1'b1)) ==
       (RING_INDEX_W'(1) << cpl_log2_size)));

  // Fetch faults
  cover_fetch_error_all_beats :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_taken && (bursts_open != '0) && r_bad && burst_all_bad && (r_beat == BEAT_W'(DESC_BEATS - 1)));
  cover_fetch_wrong_rid :
  cover property (@(posedge clk) disable iff (!rst_n) r_taken && (m_axi_rid != '0));
  cover_fetch_early_rlast :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_taken && (bursts_open != '0) && m_axi_rlast && (r_beat != BEAT_W'(DESC_BEATS - 1)));
  cover_fetch_missing_rlast :
  cover property (@(posedge clk) disable iff (!rst_n)
      r_taken && (bursts_open != '0) && !m_axi_rlast && (r_beat == BEAT_W'(DESC_BEATS - 1)));
  cover_fetch_stray_beat :
  cover property (@(posedge clk) disable iff (!rst_n) r_taken && (bursts_open == '0));

  // Completion write error, then the ring runs again
  cover_completion_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && (m_axi_bresp != AXI_RESP_OKAY));
  cover_completion_ring_restarted :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_write_error_seen && $fell(cpl_halted));

  // Backpressure on every AXI channel
  cover_stall_ar :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);
  cover_stall_r :
  cover property (@(posedge clk) disable iff (!rst_n) (bursts_open != '0) && (r_beat != '0) && !m_axi_rvalid);
  cover_stall_aw :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);
  cover_stall_w :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);
  cover_stall_b :
  cover property (@(posedge clk) disable iff (!rst_n) (writes_open != '0) && w_done && !m_axi_bvalid);
  cover_stall_lite_b :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);
  cover_stall_lite_r :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);

  // Flushes of healthy, degraded and empty regions, and a failed one
  cover_flush_healthy :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_taken && (cpl.opcode == OPC_FLUSH_REGION) && (cpl.reason == RSN_OK) && !pending_degraded &&
      !pending_empty);
  cover_flush_degraded :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_taken && (cpl.opcode == OPC_FLUSH_REGION) && (cpl.reason == RSN_OK) && pending_degraded);
  cover_flush_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_taken && (cpl.opcode == OPC_FLUSH_REGION) && (cpl.reason == RSN_OK) && pending_empty);
  cover_flush_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpl_taken && (cpl.opcode == OPC_FLUSH_REGION) && (cpl.reason == RSN_DEVICE_ERROR));

  // Single-bit and uncorrectable errors in each protected RAM
  cover_corrected_shadow :
  cover property (@(posedge clk) disable iff (!rst_n) corrected[WALK_SHADOW]);
  cover_corrected_action :
  cover property (@(posedge clk) disable iff (!rst_n) corrected[WALK_ACTION]);
  cover_corrected_handle :
  cover property (@(posedge clk) disable iff (!rst_n) corrected[WALK_HANDLE]);
  cover_corrected_trie :
  cover property (@(posedge clk) disable iff (!rst_n) corrected[WALK_TRIE]);
  cover_corrected_band :
  cover property (@(posedge clk) disable iff (!rst_n) corrected[WALK_BAND]);
  cover_uncorrectable_shadow :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable[WALK_SHADOW]);
  cover_uncorrectable_action :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable[WALK_ACTION]);
  cover_uncorrectable_handle :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable[WALK_HANDLE]);
  cover_uncorrectable_trie :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable[WALK_TRIE]);
  cover_uncorrectable_band :
  cover property (@(posedge clk) disable iff (!rst_n) uncorrectable[WALK_BAND]);

  // Reset in the middle of a move, a flush, a repair and a ring
  cover_reset_in_move :
  cover property (@(posedge clk) first_reset_done && !rst_n && move_active);
  cover_reset_in_flush :
  cover property (@(posedge clk) first_reset_done && !rst_n && flush_active);
  cover_reset_in_repair :
  cover property (@(posedge clk) first_reset_done && !rst_n && repair_open);
  cover_reset_in_ring :
  cover property (@(posedge clk) first_reset_done && !rst_n && (exec_busy || (bursts_open != '0)));


  // Pair the lookup beats as the specification's pairing table does
  localparam logic [2:0] FRAMING_NONE = 3'd0;
  localparam logic [2:0] FRAMING_LONE_SECOND = 3'd1;
  localparam logic [2:0] FRAMING_FIRST_ENDED = 3'd2;
  localparam logic [2:0] FRAMING_TABLE = 3'd3;
  localparam logic [2:0] FRAMING_TAG = 3'd4;
  localparam logic [2:0] FRAMING_NARROW_TABLE = 3'd5;
  localparam logic [2:0] FRAMING_DISABLED_TABLE = 3'd6;

  logic               beat_held;
  logic               beat_held_ended_other;
  logic [TABLE_W-1:0] beat_held_table;
  logic [  TAG_W-1:0] beat_held_tag;
  logic [        7:0] beat_held_cycles;
  logic               beat_table_wide;
  logic               beat_pair_good;
  logic [        2:0] framing_case;

  assign beat_table_wide = region_cfg[lookup_table].enable && region_cfg[lookup_table].acl &&
      region_cfg[lookup_table].wide;
  assign beat_pair_good = beat_held && !lookup_more && (lookup_table == beat_held_table) &&
      (lookup_tag == beat_held_tag) && beat_table_wide;

  always_comb begin
    framing_case = FRAMING_NONE;
    if (lookup_more) begin
      if (beat_held) begin
        framing_case = FRAMING_FIRST_ENDED;
      end
    end else if (!beat_held) begin
      if (beat_table_wide) begin
        framing_case = FRAMING_LONE_SECOND;
      end
    end else if (lookup_table != beat_held_table) begin
      framing_case = FRAMING_TABLE;
    end else if (lookup_tag != beat_held_tag) begin
      framing_case = FRAMING_TAG;
    end else if (!beat_table_wide) begin
      framing_case = region_cfg[lookup_table].enable ? FRAMING_NARROW_TABLE : FRAMING_DISABLED_TABLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_held <= 1'b0;
      beat_held_ended_other <= 1'b0;
      beat_held_cycles <= '0;
    end else begin
      if (lookup_taken) begin
        beat_held <= lookup_more;
        beat_held_ended_other <= lookup_more && beat_held;
      end
      if (lookup_taken && lookup_more) begin
        beat_held_table <= lookup_table;
        beat_held_tag <= lookup_tag;
        beat_held_cycles <= '0;
      end else if (beat_held && (beat_held_cycles != '1)) begin
        beat_held_cycles <= beat_held_cycles + 1'b1;
      end
    end
  end

  // Classify each SEARCH_WIDE and LOAD_KEY response
  localparam logic [1:0] RESPONSE_HIT = 2'd0;
  localparam logic [1:0] RESPONSE_MISS = 2'd1;
  localparam logic [1:0] RESPONSE_PARITY = 2'd2;
  localparam logic [1:0] RESPONSE_MISSING = 2'd3;

  logic [1:0] search_response;

  always_comb begin
    if (!search_rsp_valid || search_rsp_missing) begin
      search_response = RESPONSE_MISSING;
    end else if (search_rsp_parity_error) begin
      search_response = RESPONSE_PARITY;
    end else if (search_rsp_hit) begin
      search_response = RESPONSE_HIT;
    end else begin
      search_response = RESPONSE_MISS;
    end
  end

  // Remember, by ring index, each entry's fetch error and that of the entry before it
  logic entry_fetch_error       [2**CMD_INDEX_W];
  logic entry_after_fetch_error [2**CMD_INDEX_W];
  logic last_fetch_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_fetch_error <= 1'b0;
    end else if (desc_valid && desc_ready) begin
      last_fetch_error <= desc_fetch_error;
      entry_fetch_error[desc_index] <= desc_fetch_error;
      entry_after_fetch_error[desc_index] <= last_fetch_error;
    end
  end

  // Sort wide commands and lone EXTENSIONs by how their pairing ended
  localparam logic [2:0] EXTENSION_OTHER = 3'd0;
  localparam logic [2:0] EXTENSION_PAIR_OK = 3'd1;
  localparam logic [2:0] EXTENSION_MISSING = 3'd2;
  localparam logic [2:0] EXTENSION_MISMATCH = 3'd3;
  localparam logic [2:0] EXTENSION_FETCH_EXTENSION = 3'd4;
  localparam logic [2:0] EXTENSION_ORPHAN = 3'd5;
  localparam logic [2:0] EXTENSION_FETCH_COMMAND = 3'd6;

  logic [2:0] extension_case;

  always_comb begin
    extension_case = EXTENSION_OTHER;
    if (cmd_extended && (cmd_reason == RSN_OK)) begin
      extension_case = EXTENSION_PAIR_OK;
    end else if (cmd_wide && (cmd_reason == RSN_MISSING_EXTENSION)) begin
      extension_case = EXTENSION_MISSING;
    end else if (cmd_extended && (cmd_reason == RSN_EXTENSION_MISMATCH)) begin
      extension_case = EXTENSION_MISMATCH;
    end else if (cmd_wide && cmd_extended && (cmd_reason == RSN_FETCH_ERROR) &&
                 entry_fetch_error[cmd_ext_index]) begin
      extension_case = EXTENSION_FETCH_EXTENSION;
    end else if ((cmd_opcode == OPC_EXTENSION) && !cmd_extended) begin
      if (cmd_reason == RSN_ORPHAN_EXTENSION) begin
        extension_case = EXTENSION_ORPHAN;
      end else if ((cmd_reason == RSN_FETCH_ERROR) && !entry_fetch_error[cmd_index] &&
                   entry_after_fetch_error[cmd_index]) begin
        extension_case = EXTENSION_FETCH_COMMAND;
      end
    end
  end

  // Track the kind of job and the pair slot of each update op
  localparam logic [1:0] JOB_INSERT = 2'd0;
  localparam logic [1:0] JOB_MOVE = 2'd1;
  localparam logic [1:0] JOB_REPAIR = 2'd2;
  localparam logic [1:0] JOB_FLUSH = 2'd3;

  logic [1:0] dev_job_q;
  logic       dev_pair_q;
  logic       dev_tail_q;

  always_ff @(posedge clk) begin
    if (dev_req_valid && dev_req_ready) begin
      dev_pair_q <= ops_pair;
      dev_tail_q <= dev_req_index[0];
      if (move_active) begin
        dev_job_q <= JOB_MOVE;
      end else if (flush_active) begin
        dev_job_q <= JOB_FLUSH;
      end else if (repair_active) begin
        dev_job_q <= JOB_REPAIR;
      end else begin
        dev_job_q <= JOB_INSERT;
      end
    end
  end

  // Find whether the repaired slot lies in an enabled wide region
  logic repair_in_wide;

  always_comb begin
    repair_in_wide = 1'b0;
    for (int region = 0; region < REGION_COUNT; region++) begin
      if (region_cfg[region].enable && region_cfg[region].wide &&
          (13'(repair_slot) >= 13'(region_cfg[region].base)) &&
          (13'(repair_slot) < 13'(region_cfg[region].base) + region_cfg[region].size)) begin
        repair_in_wide = 1'b1;
      end
    end
  end

  // Register every double-slot event as the events above are registered, and count each only
  // while rst_n is high, except the reset between beats.
  // Sampled straight from the lookup pipeline's response tap, clean runs under the coverage build
  // counted missing responses.
  logic       framing_event_q;
  logic [2:0] framing_case_q;
  logic       lost_second_beat_q;
  logic       pair_split_q;
  logic       reset_between_beats_q;
  logic       search_wide_event_q;
  logic       load_key_event_q;
  logic [1:0] search_response_q;
  logic       extension_event_q;
  logic [2:0] extension_case_q;
  atc_opcode_e extension_opcode_q;
  logic       pair_move_event_q;
  logic       pair_move_higher_q;
  logic       pair_write_error_q;
  logic [1:0] pair_write_job_q;
  logic [1:0] pair_step_q;
  logic       repair_live_q;
  logic       repair_free_q;
  logic       repair_tail_q;

  always_ff @(posedge clk) begin
    reset_between_beats_q <= first_reset_done && !rst_n && beat_held;
    framing_event_q <= rst_n && lookup_taken;
    framing_case_q <= framing_case;
    lost_second_beat_q <= rst_n && lookup_taken && beat_pair_good && beat_held_ended_other;
    pair_split_q <= rst_n && lookup_taken && beat_pair_good && (beat_held_cycles != '0);
    search_wide_event_q <= rst_n && search_tap_valid && search_tap_wide && !search_tap_framing;
    load_key_event_q <= rst_n && search_tap_valid && search_tap_load;
    search_response_q <= search_response;
    extension_event_q <= rst_n && cmd_taken;
    extension_case_q <= extension_case;
    extension_opcode_q <= cmd_opcode;
    pair_move_event_q <= plan_moves && plan_wide;
    pair_move_higher_q <= plan_to_higher;
    pair_write_error_q <= rst_n && dev_rsp_valid && dev_rsp_error && dev_pair_q &&
        (dev_op_q inside {TCAM_WRITE_DATA, TCAM_WRITE_MASK_VALID});
    pair_write_job_q <= dev_job_q;
    pair_step_q <= {!dev_tail_q, dev_op_q == TCAM_WRITE_MASK_VALID};
    repair_live_q <= rst_n && repair_done_valid && (repair_done_result == REPAIR_REWRITTEN) &&
        repair_pair;
    repair_free_q <= rst_n && repair_done_valid && (repair_done_result == REPAIR_INVALIDATED) &&
        repair_in_wide;
    repair_tail_q <= repair_slot[0];
  end

  // Sample the framing cases of wide requests
  covergroup wide_framing_cg @(posedge clk);
    cause: coverpoint framing_case_q iff (rst_n && framing_event_q) {
      bins lone_second_beat = {FRAMING_LONE_SECOND};
      bins two_first_beats = {FRAMING_FIRST_ENDED};
      bins table_mismatch = {FRAMING_TABLE};
      bins tag_mismatch = {FRAMING_TAG};
      bins narrow_table_pair = {FRAMING_NARROW_TABLE};
      bins disabled_table_pair = {FRAMING_DISABLED_TABLE};
    }
  endgroup

  // A good pair behind a lost second beat, a pair split in time, and a reset between beats
  cover_wide_lost_second_beat :
  cover property (@(posedge clk) disable iff (!rst_n) lost_second_beat_q);
  cover_wide_pair_split :
  cover property (@(posedge clk) disable iff (!rst_n) pair_split_q);
  cover_wide_reset_between_beats :
  cover property (@(posedge clk) reset_between_beats_q);

  // Sample each SEARCH_WIDE and LOAD_KEY response
  covergroup wide_search_cg @(posedge clk);
    search_wide: coverpoint search_response_q iff (rst_n && search_wide_event_q) {
      bins hit = {RESPONSE_HIT};
      bins miss = {RESPONSE_MISS};
      bins parity_error = {RESPONSE_PARITY};
      bins missing = {RESPONSE_MISSING};
    }
    load_key: coverpoint search_response_q iff (rst_n && load_key_event_q) {
      bins parity_error = {RESPONSE_PARITY};
      bins missing = {RESPONSE_MISSING};
    }
  endgroup

  // Sample the EXTENSION cases of wide INSERTs and READs, and lone EXTENSIONs
  covergroup extension_cg @(posedge clk);
    insert: coverpoint extension_case_q iff (rst_n && extension_event_q && (extension_opcode_q == OPC_INSERT)) {
      bins pair_ok = {EXTENSION_PAIR_OK};
      bins missing_extension = {EXTENSION_MISSING};
      bins extension_mismatch = {EXTENSION_MISMATCH};
      bins fetch_error_extension = {EXTENSION_FETCH_EXTENSION};
    }
    read: coverpoint extension_case_q iff (rst_n && extension_event_q && (extension_opcode_q == OPC_READ)) {
      bins pair_ok = {EXTENSION_PAIR_OK};
      bins missing_extension = {EXTENSION_MISSING};
      bins extension_mismatch = {EXTENSION_MISMATCH};
      bins fetch_error_extension = {EXTENSION_FETCH_EXTENSION};
    }
    lone: coverpoint extension_case_q iff (rst_n && extension_event_q && (extension_opcode_q == OPC_EXTENSION)) {
      bins orphan_extension = {EXTENSION_ORPHAN};
      bins fetch_error_command = {EXTENSION_FETCH_COMMAND};
    }
  endgroup

  // Sample pair moves by direction
  covergroup pair_move_cg @(posedge clk);
    direction: coverpoint pair_move_higher_q iff (rst_n && pair_move_event_q) {
      bins to_lower = {1'b0};
      bins to_higher = {1'b1};
    }
  endgroup

  // Sample device errors on each write of a pair, in an INSERT and in a move
  covergroup pair_write_error_cg @(posedge clk);
    insert: coverpoint pair_step_q iff (rst_n && pair_write_error_q && (pair_write_job_q == JOB_INSERT)) {
      bins tail_data = {2'b00};
      bins tail_mask = {2'b01};
      bins head_data = {2'b10};
      bins head_mask = {2'b11};
    }
    move: coverpoint pair_step_q iff (rst_n && pair_write_error_q && (pair_write_job_q == JOB_MOVE)) {
      bins tail_data = {2'b00};
      bins tail_mask = {2'b01};
      bins head_data = {2'b10};
      bins head_mask = {2'b11};
    }
  endgroup

  // Sample scrub repairs of each half, of a live pair and of a free one
  covergroup wide_repair_cg @(posedge clk);
    live: coverpoint repair_tail_q iff (rst_n && repair_live_q) {
      bins head = {1'b0};
      bins tail = {1'b1};
    }
    free: coverpoint repair_tail_q iff (rst_n && repair_free_q) {
      bins head = {1'b0};
      bins tail = {1'b1};
    }
  endgroup

  // Search a span that holds a kept slot for its rules
  logic [SLOT_COUNT-1:0] find_span;
  logic                  find_span_kept;
  logic                  result_wide_q;

  always_comb begin
    find_span = '0;
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      find_span[slot] = (slot >= int'(free_find_lo)) && (slot <= int'(free_find_hi));
    end
  end

  assign find_span_kept = free_find_used && ((find_span & free_held_map) != '0);

  // Line the result stage up with the tap a cycle earlier
  always_ff @(posedge clk) begin
    result_wide_q <= search_tap_wide;
  end

  // Split the kept-slot answer into the free map's kept bit and the update engine's mark, both
  // taken in the cycle of the read as the free map takes them
  logic held_read_kept_q;
  logic held_read_marked_q;

  always_ff @(posedge clk) begin
    held_read_kept_q   <= free_held_map[held_rd_slot];
    held_read_marked_q <= held_rd_valid && held_mark_valid && (held_mark_slot == held_rd_slot);
  end

  cover_kept_slot_in_used_search :
  cover property (@(posedge clk) disable iff (!rst_n) find_span_kept);

  // Hits that hold no rule of the searched region
  cover_hit_outside_region_narrow :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_no_rule && !result_no_rule_in_range && !result_wide_q);
  cover_hit_outside_region_wide :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_no_rule && !result_no_rule_in_range && result_wide_q);
  cover_hit_kept_slot_narrow :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_no_rule && result_no_rule_in_range && held_read_kept_q && !result_wide_q);
  cover_hit_kept_slot_wide :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_no_rule && result_no_rule_in_range && held_read_kept_q && result_wide_q);

  // Hits on an INSERT's head slot marked by the update engine, and not kept
  cover_hit_marked_slot_narrow :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_no_rule && result_no_rule_in_range && held_read_marked_q && !held_read_kept_q &&
      !result_wide_q);
  cover_hit_marked_slot_wide :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_no_rule && result_no_rule_in_range && held_read_marked_q && !held_read_kept_q &&
      result_wide_q);

  // Mark settled by a clean read-back that shows the rule, and a mark left by an earlier job
  // dropped when a later job starts on its slot
  cover_mark_settled_by_read_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      held_mark_valid && mark_settled && (dev_op_q == TCAM_READ));
  cover_mark_cleared_by_later_job :
  cover property (@(posedge clk) disable iff (!rst_n) held_mark_valid && mark_start_clear);

  // Start-up sweep hand-off and lost counts
  cover_sweep_slot_kept :
  cover property (@(posedge clk) disable iff (!rst_n) sweep_hold_valid && sweep_hold_ready);
  cover_sweep_lost :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(sweep_hold_lost));
  cover_stray_lost_after_start :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(stray_lost) && !sweep_hold_lost);
  cover_sweep_lost_degrades_every_region :
  cover property (@(posedge clk) disable iff (!rst_n)
      (arb_degrade == '1) && (arb_fail_close == '1) && csr_startup_active);

  // Region disabled in a command's entry cycle, and enables refused in start-up
  cover_disable_in_entry_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) check_decide && check_disabled_late);
  cover_enable_refused_in_start_up :
  cover property (@(posedge clk) disable iff (!rst_n) csr_cfg_refused && csr_startup_active);

  wide_framing_cg wide_framing_cov = new();
  wide_search_cg wide_search_cov = new();
  extension_cg extension_cov = new();
  pair_move_cg pair_move_cov = new();
  pair_write_error_cg pair_write_error_cov = new();
  wide_repair_cg wide_repair_cov = new();
endmodule
