// Check unit checker

module atc_check_chk
  import atc_pkg::*;
#(
    parameter int CMD_KEY_W = atc_pkg::KEY_WIDTH
) (
    input logic                                  clk,
    input logic                                  rst_n,
          atc_desc_if.sink                       desc,
          atc_cmd_if.source                      cmd,
          atc_shadow_if.client                   shadow,
          atc_exec_if.check                      exec,
          atc_region_if.unit                     region,
    input logic                                  held_take,
    input logic                                  raw_waiting,
    input logic                                  raw_move,
    input logic                [CMD_INDEX_W-1:0] raw_index
);

  localparam int HANDLE_RSP_LATENCY = 2;
  localparam int ENTRY_DEPTH = 8;
  localparam int ENTRY_PTR_W = $clog2(ENTRY_DEPTH);
  localparam int ENTRY_COUNT_W = ENTRY_PTR_W + 1;
  // Raw stage, a held pair and a pair in execute
  localparam int ENTRIES_IN_FLIGHT = 5;

  // Ring entries taken and not yet handed on as a command or its EXTENSION
  typedef struct packed {
    logic [CMD_INDEX_W-1:0]  index;
    logic                    fetch_error;
    logic [OPCODE_W-1:0]     opcode;
    logic [7:0]              table_id;
    logic [15:0]             handle;
    logic [KEY_WIDTH-1:0]    key;
    logic [KEY_WIDTH-1:0]    mask;
    logic                    extension_clean;
    logic                    swap_clean;
    atc_table_map_t          new_map;
    logic [REGION_COUNT-1:0] commit_set;
    atc_table_map_t          expected_map;
  } entry_t;

  // A SWAP that passes its syntax checks: every field but its maps and commit set is zero, and
  // the new map names every region once
  function automatic logic swap_syntax_ok(entry_t entry);
    return !entry.fetch_error && (entry.opcode == OPC_SWAP) && entry.swap_clean &&
        atc_map_is_permutation(entry.new_map);
  endfunction

  // Some committed table would reach a region that is disabled, degraded or has a failed batch,
  // or one of another type than the enabled region it leaves
  function automatic logic swap_batch_fails(
      entry_t entry, atc_table_map_t current_map, atc_region_cfg_t [REGION_COUNT-1:0] cfg,
      logic [REGION_COUNT-1:0] degraded, logic [REGION_COUNT-1:0] batch_error);
    logic [REGION_W-1:0] new_region;
    logic [REGION_W-1:0] old_region;
    for (int t = 0; t < REGION_COUNT; t++) begin
      new_region = entry.new_map[t];
      old_region = current_map[t];
      if (entry.commit_set[t]) begin
        if (!cfg[new_region].enable || degraded[new_region] || batch_error[new_region]) begin
          return 1'b1;
        end
        if (cfg[old_region].enable && ((cfg[new_region].acl != cfg[old_region].acl) ||
                                       (cfg[new_region].acl &&
                                        (cfg[new_region].wide != cfg[old_region].wide)))) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Regions that a SWAP's commit set moves tables to
  function automatic logic [REGION_COUNT-1:0] swap_targets(entry_t entry);
    logic [REGION_COUNT-1:0] targets;
    targets = '0;
    for (int t = 0; t < REGION_COUNT; t++) begin
      if (entry.commit_set[t]) targets[entry.new_map[t]] = 1'b1;
    end
    return targets;
  endfunction

  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;
  logic       checks_off;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  assign checks_off = !rst_n || (reset_history_q != 2'b11);

  logic issued_q;
  logic handle_outstanding_q;
  logic handle_read_q;

  entry_t [ENTRY_DEPTH-1:0] entry_q;
  logic [ENTRY_PTR_W-1:0] entry_head_q;
  logic [ENTRY_PTR_W-1:0] entry_tail_q;
  logic [ENTRY_COUNT_W-1:0] entry_count_q;
  logic desc_taken;
  logic cmd_taken;
  entry_t first;
  entry_t second;
  entry_t newest;
  logic pair_clean;
  logic early_reason;
  logic map_reason;

  // SWAP state at its entry into the execute stage
  logic entry_swap_q;
  logic entry_stale_q;
  logic entry_failed_q;
  logic [REGION_COUNT-1:0] entry_targets_q;
  logic entry_after_q;
  logic late_disabled_q;
  logic [REGION_COUNT-1:0] region_enable;

  // Enable of the execute stage's region in the cycle after entry
  logic enabled_after_entry_q;
  logic names_region;

  // Note a SWAP whose fields outside its maps and commit set are clear
  logic desc_swap_clean;
  assign desc_swap_clean = (desc.desc.word0_reserved == '0) &&
      (desc.desc.action_reserved[31:SWAP_ACTION_RESERVED_LSB] == '0) &&
      (desc.desc.key_reserved == '0) && (desc.desc.mask_reserved == '0) &&
      (desc.desc.table_id == '0) && (desc.desc.handle == '0) && (desc.desc.rule_priority == '0) &&
      (desc.desc.key == '0) && (desc.desc.mask == '0);

  // Queue each entry taken, and remove one per command and one per EXTENSION it consumed
  assign desc_taken = desc.valid && desc.ready;
  assign cmd_taken = cmd.valid && cmd.ready;
  assign first = entry_q[entry_head_q];
  assign second = entry_q[entry_head_q+ENTRY_PTR_W'(1)];
  assign newest = entry_q[entry_tail_q-ENTRY_PTR_W'(1)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_head_q  <= '0;
      entry_tail_q  <= '0;
      entry_count_q <= '0;
    end else begin
      if (desc_taken) begin
        entry_q[entry_tail_q] <= '{
            index: desc.index,
            fetch_error: desc.fetch_error,
            opcode: desc.desc.opcode,
            table_id: desc.desc.table_id,
            handle: desc.desc.handle,
            key: desc.desc.key,
            mask: desc.desc.mask,
            extension_clean:
            (
            desc.desc.word0_reserved == '0
            ) && (
            desc.desc.action_reserved == '0
            ) && (
            desc.desc.key_reserved == '0
            ) && (
            desc.desc.mask_reserved == '0
            ) && (
            desc.desc.rule_priority == '0
            ) && (
            desc.desc.action == '0
            ),
            swap_clean: desc_swap_clean,
            new_map: desc.desc.action[SWAP_NEW_MAP_LSB+:SWAP_MAP_W],
            commit_set: desc.desc.action[SWAP_COMMIT_LSB+:REGION_COUNT],
            expected_map: desc.desc.action_reserved[SWAP_EXPECTED_MAP_LSB+:SWAP_MAP_W]
        };
        entry_tail_q <= entry_tail_q + ENTRY_PTR_W'(1);
      end
      if (cmd_taken) begin
        entry_head_q <= entry_head_q + ENTRY_PTR_W'(1) + ENTRY_PTR_W'(cmd.extended);
      end
      entry_count_q <= entry_count_q + ENTRY_COUNT_W'(desc_taken) -
          (cmd_taken ? ENTRY_COUNT_W'(1) + ENTRY_COUNT_W'(cmd.extended) : '0);
    end
  end

  // Note a handle map read in this execute period
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handle_read_q <= 1'b0;
    end else if (shadow.handle_req_valid && shadow.handle_req_ready) begin
      handle_read_q <= 1'b1;
    end else if (!exec.busy) begin
      handle_read_q <= 1'b0;
    end
  end

  // Match the second entry of an OK pair, an EXTENSION of the same rule with its reserved
  // fields clear, whose halves are the tail
  assign pair_clean = !first.fetch_error && !second.fetch_error &&
      (second.opcode == OPC_EXTENSION) && (second.table_id == first.table_id) &&
      (second.handle == first.handle) && second.extension_clean &&
      ((first.opcode != OPC_READ) || ((second.key == '0) && (second.mask == '0))) &&
      (cmd.tail_key == second.key[CMD_KEY_W-1:0]) && (cmd.tail_mask == second.mask[CMD_KEY_W-1:0]);

  // Reasons ranked ahead of the handle map read, and those that need it
  assign early_reason = cmd.reason inside {RSN_FETCH_ERROR, RSN_UNKNOWN_OPCODE, RSN_RESERVED_BITS,
      RSN_TABLE_INVALID, RSN_HANDLE_RANGE, RSN_REGION_DEGRADED, RSN_PREFIX_TOO_LONG,
      RSN_MASK_NONCONTIG, RSN_KEY_OUTSIDE_MASK, RSN_MISSING_EXTENSION, RSN_ORPHAN_EXTENSION,
      RSN_EXTENSION_MISMATCH};
  assign map_reason = (cmd.reason inside {RSN_UNKNOWN_HANDLE, RSN_DUPLICATE_HANDLE,
      RSN_HANDLE_REGION}) || ((cmd.reason == RSN_OK) && (cmd.opcode inside {OPC_INSERT,
      OPC_DELETE, OPC_MODIFY_ACTION, OPC_READ}));

  // Record the SWAP that enters, against the map and region registers of its entry cycle,
  // and the enables one cycle later
  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) region_enable[r] = region.cfg[r].enable;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_swap_q  <= 1'b0;
      entry_after_q <= 1'b0;
    end else begin
      entry_after_q <= held_take;
      if (held_take) begin
        entry_swap_q <= swap_syntax_ok(first);
      end else if (exec.done) begin
        entry_swap_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (held_take) begin
      entry_stale_q <= region.table_map != first.expected_map;
      entry_failed_q <= swap_batch_fails(
          first, region.table_map, region.cfg, region.degraded, region.batch_error
      );
      entry_targets_q <= swap_targets(first);
    end
    if (entry_after_q) begin
      late_disabled_q <= (entry_targets_q & ~region_enable) != '0;
      enabled_after_entry_q <= region.cfg[exec.region].enable;
    end
  end

  assign names_region = cmd.opcode inside {OPC_INSERT, OPC_DELETE, OPC_MODIFY_ACTION, OPC_READ,
      OPC_FLUSH_REGION};

  // Track the command handed on in this execute period
  always_ff @(posedge clk) begin
    if (!rst_n || !exec.busy) begin
      issued_q <= 1'b0;
    end else if (cmd.valid && cmd.ready) begin
      issued_q <= 1'b1;
    end
  end

  // Track the one handle map read in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handle_outstanding_q <= 1'b0;
    end else if (shadow.handle_req_valid && shadow.handle_req_ready) begin
      handle_outstanding_q <= 1'b1;
    end else if (shadow.handle_rsp_valid) begin
      handle_outstanding_q <= 1'b0;
    end
  end

  // Descriptor stream
  a_desc_hold :
  assert property (@(posedge clk) disable iff (checks_off) desc.valid && !desc.ready |=> desc.valid);
  a_desc_stable :
  assert property (@(posedge clk) disable iff (checks_off) desc.valid && !desc.ready |=> $stable(
      {desc.index, desc.fetch_error, desc.desc}
  ));

  // Command stream
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid && !cmd.ready |=> cmd.valid);
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid && !cmd.ready |=> $stable(
      {
        cmd.index,
        cmd.opcode,
        cmd.reason,
        cmd.region,
        cmd.acl,
        cmd.handle_field,
        cmd.handle,
        cmd.rule_priority,
        cmd.action,
        cmd.key,
        cmd.mask,
        cmd.prefix,
        cmd.prefix_len,
        cmd.slot,
        cmd.wide,
        cmd.extended,
        cmd.ext_index,
        cmd.tail_key,
        cmd.tail_mask,
        cmd.table_map,
        cmd.batch_named
      }
  ));

  // Every entry leaves as one command, or as the EXTENSION of the command before it, in ring order
  a_entry_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      entry_count_q <= ENTRY_COUNT_W'(ENTRIES_IN_FLIGHT));
  a_cmd_from_entry :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid |-> entry_count_q >= ENTRY_COUNT_W'(1) + ENTRY_COUNT_W'(cmd.extended));
  a_cmd_in_order :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid |-> cmd.index == first.index);
  a_extension_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.extended |-> cmd.ext_index == second.index);

  // Pair only a wide INSERT or READ, with an EXTENSION or an entry whose fetch failed
  a_pair_of_wide :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.extended |-> cmd.wide && !first.fetch_error &&
      (cmd.opcode == OPC_INSERT || cmd.opcode == OPC_READ) &&
      (second.fetch_error || second.opcode == OPC_EXTENSION));
  a_wide_sees_next :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.wide |-> entry_count_q >= ENTRY_COUNT_W'(2));
  a_missing_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.wide && !cmd.extended |-> cmd.reason == RSN_MISSING_EXTENSION &&
      !second.fetch_error && second.opcode != OPC_EXTENSION);
  a_missing_only_unpaired :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.reason == RSN_MISSING_EXTENSION |-> cmd.wide && !cmd.extended);

  // A rejected pair never reaches the update engine as OK, and takes the pair's first reason
  a_pair_ok_clean :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.extended && cmd.reason == RSN_OK |-> pair_clean);
  a_pair_fetch_error :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.extended && second.fetch_error |-> cmd.reason == RSN_FETCH_ERROR);
  a_pair_mismatch :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.extended && !second.fetch_error &&
      (second.table_id != first.table_id || second.handle != first.handle) |->
      cmd.reason == RSN_EXTENSION_MISMATCH);
  a_single_no_extension_index :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && !cmd.extended |-> cmd.ext_index == '0);
  a_no_tail :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && (!cmd.extended || second.fetch_error) |-> cmd.tail_key == '0 &&
      cmd.tail_mask == '0);

  // An EXTENSION left alone is an orphan, or a fetch error after a failed fetch
  a_extension_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && !first.fetch_error && first.opcode == OPC_EXTENSION |->
      !cmd.extended && !cmd.wide &&
      (cmd.reason == RSN_ORPHAN_EXTENSION || cmd.reason == RSN_FETCH_ERROR));
  a_orphan_is_extension :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.reason == RSN_ORPHAN_EXTENSION |-> cmd.opcode == OPC_EXTENSION &&
      !first.fetch_error);

  // A waiting wide command is the newest entry taken, and leaves with the next one taken
  a_wait_newest :
  assert property (@(posedge clk) disable iff (checks_off)
      raw_waiting |-> entry_count_q != '0 && newest.index == raw_index);
  a_wait_moves :
  assert property (@(posedge clk) disable iff (checks_off) raw_waiting && desc_taken |-> raw_move);

  // Read the handle map only for a command that passed every check ranked ahead of it
  a_early_no_map :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && early_reason |-> !handle_read_q);
  a_map_read :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && map_reason |-> handle_read_q);

  // Execute stage occupancy
  a_busy_until_done :
  assert property (@(posedge clk) disable iff (checks_off) exec.busy && !exec.done |=> exec.busy);
  a_busy_ends_on_done :
  assert property (@(posedge clk) disable iff (checks_off) $fell(exec.busy) |-> $past(exec.done));
  a_region_stable :
  assert property (@(posedge clk) disable iff (checks_off) exec.busy |=> !exec.busy || $stable(
      exec.region
  ));
  a_done_while_busy :
  assert property (@(posedge clk) disable iff (checks_off) exec.done |-> exec.busy && issued_q);
  a_cmd_while_busy :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid |-> exec.busy);
  a_one_cmd_per_period :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid |-> !issued_q);
  a_enter_when_empty :
  assert property (@(posedge clk) disable iff (checks_off) held_take |-> !exec.busy);

  // Pass a command of a region on as OK only if the region was enabled in the cycle after entry
  // and still is
  a_ok_region_enabled :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && (cmd.reason == RSN_OK) && names_region |-> enabled_after_entry_q &&
      region.cfg[cmd.region].enable);

  // SWAP reasons
  a_swap_bad_map :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && !first.fetch_error && first.opcode == OPC_SWAP |->
      (cmd.reason == RSN_BAD_TABLE_MAP) ==
      (first.swap_clean && !atc_map_is_permutation(
      first.new_map
  )));
  a_bad_map_is_swap :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.reason == RSN_BAD_TABLE_MAP |-> !first.fetch_error &&
      first.opcode == OPC_SWAP);
  a_stale_map :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.reason == RSN_STALE_TABLE_MAP |-> swap_syntax_ok(
      first
  ) && entry_stale_q);
  a_stale_first :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid && swap_syntax_ok(
      first
  ) && entry_stale_q |-> cmd.reason == RSN_STALE_TABLE_MAP);
  a_swap_ok :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && first.opcode == OPC_SWAP && cmd.reason == RSN_OK |-> swap_syntax_ok(
      first
  ) && atc_map_is_permutation(
      cmd.table_map
  ) && cmd.table_map == first.new_map && !entry_stale_q);
  a_swap_batch :
  assert property (@(posedge clk) disable iff (checks_off) cmd.valid && swap_syntax_ok(
      first
  ) && !entry_stale_q |-> (cmd.reason == RSN_BATCH_FAILED) == (entry_failed_q || late_disabled_q));
  a_batch_failed_is_swap :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && cmd.reason == RSN_BATCH_FAILED |-> swap_syntax_ok(
      first
  ));
  a_swap_no_handle :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && !first.fetch_error && first.opcode == OPC_SWAP |-> cmd.handle_field == '0);

  // A command counts against the batch of the region it names, unless it only reads
  a_batch_named :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd.valid && !first.fetch_error |-> cmd.batch_named ==
      (first.table_id < 8'(REGION_COUNT) &&
       !(first.opcode inside {OPC_READ, OPC_FENCE, OPC_SWAP})));

  // exec.swap marks exactly the execute periods of a SWAP that passed its syntax checks
  a_swap_only_busy :
  assert property (@(posedge clk) disable iff (checks_off) exec.swap |-> exec.busy);
  a_swap_marks_swap :
  assert property (@(posedge clk) disable iff (checks_off) exec.busy |-> exec.swap == entry_swap_q);

  // Shadow use: handle map reads only, one at a time
  a_no_entry_port :
  assert property (@(posedge clk) disable iff (checks_off) !shadow.entry_req_valid);
  a_no_handle_write :
  assert property (@(posedge clk) disable iff (checks_off)
      !(shadow.handle_req_valid && shadow.handle_req_write));
  a_handle_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      shadow.handle_req_valid && !shadow.handle_req_ready |=> shadow.handle_req_valid &&
      $stable(
      shadow.handle_req_handle
  ));
  a_handle_single :
  assert property (@(posedge clk) disable iff (checks_off)
      shadow.handle_req_valid |-> !handle_outstanding_q);
  a_handle_rsp_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      shadow.handle_rsp_valid |-> handle_outstanding_q);
  a_handle_rsp_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      shadow.handle_req_valid && shadow.handle_req_ready |-> ##HANDLE_RSP_LATENCY
      shadow.handle_rsp_valid);

  // Keep ready low in reset, and every valid from its second cycle
  a_reset_no_ready :
  assert property (@(posedge clk) !rst_n |-> !desc.ready);
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> rst_n || !(cmd.valid || exec.busy ||
      shadow.handle_req_valid));

endmodule
