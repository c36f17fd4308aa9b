// Register file checker

module atc_csr_chk
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      s_axil_awready,
    input logic                                                      s_axil_wready,
    input logic                                                      s_axil_bvalid,
    input logic                                                      s_axil_bready,
    input logic            [                  1:0]                   s_axil_bresp,
    input logic                                                      s_axil_arready,
    input logic                                                      s_axil_rvalid,
    input logic                                                      s_axil_rready,
    input logic            [      AXIL_DATA_W-1:0]                   s_axil_rdata,
    input logic            [                  1:0]                   s_axil_rresp,
    input logic                                                      irq_completion,
    input logic                                                      irq_fault,
    input logic                                                      cmd_enable,
    input logic            [                  3:0]                   cmd_log2_size,
    input logic            [     RING_INDEX_W-1:0]                   cmd_prod,
    input logic            [     RING_INDEX_W-1:0]                   cmd_cons,
    input logic                                                      cpl_enable,
    input logic            [                  3:0]                   cpl_log2_size,
    input logic            [     RING_INDEX_W-1:0]                   cpl_prod,
    input logic            [     RING_INDEX_W-1:0]                   cpl_cons,
    input logic            [                  7:0][ EVENT_COUNT-1:0] unit_events,
    input logic                                                      index_illegal,
    input logic            [      EVENT_COUNT-1:0][            31:0] counter_value,
    input logic            [      EVENT_COUNT-1:0]                   counter_clear,
    input logic            [                  8:0]                   source_ready,
    input logic                                                      record_push,
    input logic                                                      record_pop,
    input logic            [$clog2(FAULT_DEPTH):0]                   fault_count,
    input logic            [                  1:0]                   irq_status,
    input atc_region_cfg_t [     REGION_COUNT-1:0]                   region_cfg,
    input logic                                                      exec_swap,
    input logic                                                      exec_repair,
    input logic                                                      stray_lost,
    input logic                                                      started,
    input logic                                                      init_done,
    input atc_table_map_t                                            table_map,
    input logic                                                      swap_commit,
    input atc_table_map_t                                            swap_table_map,
    input logic            [     REGION_COUNT-1:0]                   batch_set,
    input logic            [     REGION_COUNT-1:0]                   batch_clear,
    input logic            [                  7:0][REGION_COUNT-1:0] unit_degrade,
    input logic            [     REGION_COUNT-1:0]                   batch_error
);

  localparam logic [$clog2(FAULT_DEPTH):0] QUEUE_FULL = ($clog2(FAULT_DEPTH) + 1)'(FAULT_DEPTH);

  logic [EVENT_COUNT-1:0][31:0] expected_events;
  logic [RING_INDEX_W-1:0] cmd_size;
  logic [RING_INDEX_W-1:0] cpl_size;
  logic [RING_INDEX_W-1:0] cmd_pending;
  logic [RING_INDEX_W-1:0] cpl_pending;

  // Count each unit's strobe, so events of several units in one cycle all add
  always_comb begin
    for (int i = 0; i < EVENT_COUNT; i++) begin
      expected_events[i] = 32'((i == EV_INDEX_ILLEGAL) && index_illegal);
      for (int unit = 0; unit < 8; unit++) begin
        expected_events[i] += 32'(unit_events[unit][i]);
      end
    end
  end
  assign cmd_size = RING_INDEX_W'(1) << cmd_log2_size;
  assign cpl_size = RING_INDEX_W'(1) << cpl_log2_size;
  assign cmd_pending = (cmd_prod - cmd_cons) & ((cmd_size << 1) - RING_INDEX_W'(1));
  assign cpl_pending = (cpl_prod - cpl_cons) & ((cpl_size << 1) - RING_INDEX_W'(1));

  // Accept and answer nothing in reset
  reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !irq_completion && !irq_fault);

  // Hold each response until taken
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Take one write and one read at a time
  one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);
  one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);
  legal_bresp :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> s_axil_bresp == AXI_RESP_OKAY || s_axil_bresp == AXI_RESP_SLVERR);

  // Keep ring indices inside their window
  cmd_window :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_enable |-> cmd_pending <= cmd_size);
  cpl_window :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_enable |-> cpl_pending <= cpl_size);

  // Grant one fault record per cycle and never hold more than the queue
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(source_ready));
  queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fault_count <= QUEUE_FULL);
  // Start only on a cycle whose sampled reset is high. disable iff looks at the current reset,
  // which a one-cycle pulse has already released when the next edge is checked.
  queue_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> fault_count == $past(
      fault_count
  ) + ($clog2(
      FAULT_DEPTH
  ) + 1)'($past(
      record_push
  )) - ($clog2(
      FAULT_DEPTH
  ) + 1)'($past(
      record_pop
  )));
  fault_irq :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |=> irq_status[IRQ_FAULT]);

  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  // Count every event exactly once, a cycle after its strobe
  logic [EVENT_COUNT-1:0][31:0] expected_events_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_events_q <= '0;
    end else begin
      expected_events_q <= expected_events;
    end
  end

  for (genvar i = 0; i < EVENT_COUNT; i++) begin : g_counter

    counter_step :
    assert property (@(posedge clk) disable iff (!rst_n || (reset_history_q != 2'b11)) 1'b1 |=> counter_value[i] == ($past(
        counter_clear[i]
    ) ? 32'd0 : $past(
        counter_value[i]
    )) + $past(
        expected_events_q[i]
    ));
  end

  // Keep every enabled region legal: a range inside the device, a key width that its type
  // allows, and a wide region only as ACL on whole aligned pairs
  function automatic logic region_legal(atc_region_cfg_t r);
    int limit;
    if (!r.acl) limit = ROUTE_KEY_MAX;
    else if (r.wide) limit = WIDE_KEY_WIDTH;
    else limit = KEY_WIDTH;
    return (r.size != '0) && (int'(r.base) + int'(r.size) <= SLOT_COUNT) && (r.key_width != '0) &&
        (int'(r.key_width) <= limit) && (!r.wide || (r.acl && !r.base[0] && !r.size[0]));
  endfunction

  for (genvar r = 0; r < REGION_COUNT; r++) begin : g_region

    enabled_legal :
    assert property (@(posedge clk) disable iff (!rst_n) region_cfg[r].enable |-> region_legal(
        region_cfg[r]
    ));

    // Change the type, width and range of a region only while it is disabled
    shape_locked :
    assert property (@(posedge clk) disable iff (!rst_n || (reset_history_q != 2'b11)) $past(
        region_cfg[r].enable
    ) |-> $stable(
        {
          region_cfg[r].acl,
          region_cfg[r].wide,
          region_cfg[r].key_width,
          region_cfg[r].base,
          region_cfg[r].size
        }
    ));

    for (genvar q = r + 1; q < REGION_COUNT; q++) begin : g_other
      apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          region_cfg[r].enable && region_cfg[q].enable |->
          (int'(region_cfg[r].base) + int'(region_cfg[r].size) <= int'(region_cfg[q].base)) ||
          (int'(region_cfg[q].base) + int'(region_cfg[q].size) <= int'(region_cfg[r].base)));
    end
  end

  // Batch-error events, with the moved regions found from both maps' inverses
  logic [REGION_COUNT-1:0][REGION_W-1:0] old_table_of;
  logic [REGION_COUNT-1:0][REGION_W-1:0] new_table_of;
  logic [REGION_COUNT-1:0]               flag_set;
  logic [REGION_COUNT-1:0]               flag_clear;

  always_comb begin
    old_table_of = '0;
    new_table_of = '0;
    for (int t = 0; t < REGION_COUNT; t++) begin
      old_table_of[table_map[t]] = REGION_W'(t);
      new_table_of[swap_table_map[t]] = REGION_W'(t);
    end
    flag_set = batch_set;
    for (int unit = 0; unit < 8; unit++) begin
      flag_set |= unit_degrade[unit];
    end
    for (int r = 0; r < REGION_COUNT; r++) begin
      flag_clear[r] = batch_clear[r] || (swap_commit && old_table_of[r] != new_table_of[r]);
    end
  end

  // Keep the map a permutation, changed only by a commit and then to its map
  map_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) atc_map_is_permutation(table_map));
  commit_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) swap_commit |-> atc_map_is_permutation(
      swap_table_map
  ));
  map_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> table_map == ($past(
      swap_commit
  ) ? $past(
      swap_table_map
  ) : $past(
      table_map
  )));

  for (genvar r = 0; r < REGION_COUNT; r++) begin : g_batch

    // Raise a flag only on a set event, and keep it through a clear in the same cycle
    flag_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !batch_error[r] && !flag_set[r] |=> !batch_error[r]);
    flag_set_wins :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && flag_set[r] |=> batch_error[r]);

    // Drop a flag only on a clear event or a commit that moves its region
    flag_fall :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && batch_error[r] && !flag_clear[r] |=> batch_error[r]);
    flag_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && flag_clear[r] && !flag_set[r] |=> !batch_error[r]);

    // Keep every enabled region enabled while a SWAP holds the execute stage
    swap_no_disable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && exec_swap && region_cfg[r].enable |=> region_cfg[r].enable);

    // Keep every enable as it is while a scrub repair runs
    repair_no_toggle :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && exec_repair |=> $stable(
        region_cfg[r].enable
    ));

    // Keep every enable as it is from START until INIT_DONE
    startup_no_toggle :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && started && !init_done |=> $stable(
        region_cfg[r].enable
    ));

    // Enable no region once a kept slot found the stray list full
    stray_lost_no_enable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && stray_lost && !region_cfg[r].enable |=> !region_cfg[r].enable);
  end

endmodule
