// Execute-stage state checks

module atc_check_state
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH  = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W     = $clog2(SLOT_COUNT),
    localparam int PREFIX_W   = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         held_valid,
    output logic                                         held_ready,
    input  logic                [       CMD_INDEX_W-1:0] held_index,
    input  atc_desc_t                                    held_desc,
    input  atc_reason_e                                  held_reason,
    input  logic                                         held_wide,
    input  logic                                         held_extended,
    input  logic                [       CMD_INDEX_W-1:0] held_ext_index,
    input  logic                [atc_pkg::KEY_WIDTH-1:0] held_ext_key,
    input  logic                [atc_pkg::KEY_WIDTH-1:0] held_ext_mask,
           atc_cmd_if.source                             cmd,
           atc_region_if.unit                            region,
           atc_shadow_if.client                          shadow,
           atc_usage_if.sink                             usage,
           atc_exec_if.check                             exec
);

  localparam int DESC_KEY_W = atc_pkg::KEY_WIDTH;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);
  localparam int TRAILING_W = $clog2(KEY_WIDTH + 1);
  localparam int SHIFT_W = $clog2(PREFIX_W + 1);
  localparam int SHIFT_LOW_W = (SHIFT_W + 1) / 2;
  localparam int SIZE_W = 13;
  localparam int BASE_W = 12;
  localparam int FREE_NODES_W = NODE_W + 1;
  localparam int INSERT_NODES = 2;

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_HANDLE,
    STEP_DECIDE,
    STEP_SEND,
    STEP_WAIT_DONE
  } step_e;

  // Key and mask decode of the held descriptor, which runs while the command before executes
  typedef enum logic [2:0] {
    DECODE_REGION,
    DECODE_DERIVE,
    DECODE_MASK,
    DECODE_LENGTH,
    DECODE_READY
  } decode_e;

  // Region types that a SWAP must keep for each table it commits
  typedef enum logic [1:0] {
    TYPE_ROUTE,
    TYPE_ACL,
    TYPE_WIDE_ACL
  } region_type_e;

  step_e                            step_q;
  decode_e                          decode_q;
  logic                             entry;
  logic                             decode_stale;
  logic        [      REGION_W-1:0] held_region;
  logic                             busy_q;
  logic        [      REGION_W-1:0] exec_region_q;
  logic                             handle_pending_q;
  logic                             cmd_valid_q;
  logic                             entered_q;
  logic                             disabled_late_q;
  logic                             disabled_late;

  // Command under check
  logic        [   CMD_INDEX_W-1:0] cur_index_q;
  atc_opcode_e                      cur_opcode_q;
  atc_reason_e                      cur_reason_q;
  logic        [      REGION_W-1:0] cur_region_q;
  logic        [HANDLE_FIELD_W-1:0] cur_handle_q;
  logic        [    PRIORITY_W-1:0] cur_priority_q;
  logic        [      ACTION_W-1:0] cur_action_q;
  logic        [     KEY_WIDTH-1:0] cur_key_q;
  logic        [     KEY_WIDTH-1:0] cur_mask_q;
  logic                             cur_wide_q;
  logic                             cur_extended_q;
  logic        [   CMD_INDEX_W-1:0] cur_ext_index_q;
  logic        [     KEY_WIDTH-1:0] cur_tail_key_q;
  logic        [     KEY_WIDTH-1:0] cur_tail_mask_q;
  logic                             entry_past_build;
  logic                             entry_wide_changed;
  logic                             entry_reads_handle;
  logic                             entry_early_reject;
  logic                             entry_swap;
  logic                             entry_swap_field;
  logic                             entry_batch_named;
  logic                             cur_swap_q;
  logic                             cur_batch_named_q;

  // Region registers used by the decode, and derived values
  logic        [   KEY_WIDTH_W-1:0] decode_key_width_q;
  logic        [        BASE_W-1:0] decode_base_q;
  logic        [        SIZE_W-1:0] decode_size_q;
  logic        [     KEY_WIDTH-1:0] below_width_q;
  logic        [     KEY_WIDTH-1:0] below_high_q;
  logic        [        SIZE_W-1:0] decode_end_q;
  logic        [       SHIFT_W-1:0] shift_q;

  // Key and mask decode results
  logic                             decode_too_long_q;
  logic                             decode_outside_q;
  logic                             decode_noncontig_q;
  logic        [    TRAILING_W-1:0] trailing_q;
  logic        [      PREFIX_W-1:0] prefix_low_q;
  logic        [      PREFIX_W-1:0] decode_prefix_q;
  logic        [  PREFIX_LEN_W-1:0] decode_prefix_len_q;
  logic        [     KEY_WIDTH-1:0] mask_filled;
  logic        [       KEY_WIDTH:0] mask_edge;
  logic        [    TRAILING_W-1:0] trailing;
  logic        [      PREFIX_W-1:0] prefix_source;
  logic        [     KEY_WIDTH-1:0] below_width;
  logic        [     KEY_WIDTH-1:0] below_high;

  // Halves of the key under decode, the low one from a pair's EXTENSION
  logic        [     KEY_WIDTH-1:0] low_key;
  logic        [     KEY_WIDTH-1:0] low_mask;
  logic        [     KEY_WIDTH-1:0] high_key;
  logic        [     KEY_WIDTH-1:0] high_mask;

  // Region registers at entry, and the decode of the command in execute
  logic                             enable_q;
  logic                             wide_changed_q;
  logic                             acl_q;
  logic        [        BASE_W-1:0] base_q;
  logic        [        SIZE_W-1:0] size_q;
  logic                             degraded_q;
  logic        [        SIZE_W-1:0] region_end_q;
  logic                             too_long_q;
  logic                             outside_mask_q;
  logic                             noncontig_q;
  logic        [      PREFIX_W-1:0] prefix_q;
  logic        [  PREFIX_LEN_W-1:0] prefix_len_q;

  // Handle map result, from the response in its own cycle
  logic                             handle_mapped_q;
  logic                             handle_uncorrectable_q;
  logic        [        SLOT_W-1:0] handle_slot_q;
  logic                             handle_mapped;
  logic                             handle_uncorrectable;
  logic        [        SLOT_W-1:0] handle_slot;

  // Decision
  logic                             is_insert;
  logic                             is_route_insert;
  logic                             names_rule;
  logic                             slot_in_region;
  logic                             region_full;
  logic        [          SIZE_W:0] used_after;
  logic                             trie_full;
  logic                             decide;
  atc_reason_e                      decision;

  // Command output registers
  logic        [      REGION_W-1:0] out_region_q;
  atc_reason_e                      out_reason_q;
  logic                             out_acl_q;
  logic        [      PREFIX_W-1:0] out_prefix_q;
  logic        [  PREFIX_LEN_W-1:0] out_prefix_len_q;
  logic        [        SLOT_W-1:0] out_slot_q;

  // Reserved fields are already checked zero
  logic                             unused_reserved;
  assign unused_reserved = ^{
      held_desc.word0_reserved,
      held_desc.action_reserved[31:SWAP_ACTION_RESERVED_LSB],
      held_desc.key_reserved,
      held_desc.mask_reserved
  };

  // Flag descriptor key or mask bits above this build's key width
  if (KEY_WIDTH < DESC_KEY_W) begin : g_past_build
    assign entry_past_build = (held_desc.key[DESC_KEY_W-1:KEY_WIDTH] != '0) ||
        (held_desc.mask[DESC_KEY_W-1:KEY_WIDTH] != '0) ||
        (held_ext_key[DESC_KEY_W-1:KEY_WIDTH] != '0) ||
        (held_ext_mask[DESC_KEY_W-1:KEY_WIDTH] != '0);
  end else begin : g_full_build
    assign entry_past_build = 1'b0;
  end

  // Split a pair into its halves, the EXTENSION holding the low one
  assign low_key = held_extended ? held_ext_key[KEY_WIDTH-1:0] : held_desc.key[KEY_WIDTH-1:0];
  assign low_mask = held_extended ? held_ext_mask[KEY_WIDTH-1:0] : held_desc.mask[KEY_WIDTH-1:0];
  assign high_key = held_extended ? held_desc.key[KEY_WIDTH-1:0] : '0;
  assign high_mask = held_extended ? held_desc.mask[KEY_WIDTH-1:0] : '0;

  // Refuse a command whose region changed its wide bit since the syntax check, as a disabled
  // region does, since a pair cannot go into a narrow region nor a single entry into a wide one
  assign entry_wide_changed = ((held_desc.opcode == OPC_INSERT) || (held_desc.opcode == OPC_READ)) &&
      (held_wide != (region.cfg[held_region].acl && region.cfg[held_region].wide));

  // Find a refusal that ranks ahead of the handle map word. A command refused there must not
  // read the map, since an uncorrectable word it met would degrade every region.
  assign entry_early_reject = !region.cfg[held_region].enable || entry_wide_changed ||
      (region.degraded[held_region] && (held_desc.opcode != OPC_READ)) ||
      ((held_desc.opcode == OPC_INSERT) &&
       (decode_too_long_q || decode_outside_q ||
        (!region.cfg[held_region].acl && decode_noncontig_q)));

  // Read the handle map for every command that names a rule and passed the earlier checks
  assign entry_reads_handle = (held_reason == RSN_OK) && !entry_early_reject &&
      ((held_desc.opcode == OPC_INSERT) || (held_desc.opcode == OPC_DELETE) ||
       (held_desc.opcode == OPC_MODIFY_ACTION) || (held_desc.opcode == OPC_READ));

  assign held_region = held_desc.table_id[REGION_W-1:0];

  // A region reconfigured since the decode read it is decoded again before entry
  assign decode_stale = (region.cfg[held_region].key_width != decode_key_width_q) ||
      (region.cfg[held_region].base != decode_base_q) ||
      (region.cfg[held_region].size != decode_size_q);

  // Enter the execute stage once it is empty and the decode still holds
  assign entry = rst_n && (step_q == STEP_IDLE) && !exec.hold && held_valid &&
      (decode_q == DECODE_READY) && !decode_stale;
  assign held_ready = entry;

  // Decode the held descriptor one step a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_q <= DECODE_REGION;
    end else if (!held_valid || entry) begin
      decode_q <= DECODE_REGION;
    end else begin
      case (decode_q)
        DECODE_REGION: decode_q <= DECODE_DERIVE;
        DECODE_DERIVE: decode_q <= DECODE_MASK;
        DECODE_MASK: decode_q <= DECODE_LENGTH;
        DECODE_LENGTH: decode_q <= DECODE_READY;
        DECODE_READY: begin
          if (decode_stale) begin
            decode_q <= DECODE_REGION;
          end
        end
        default: decode_q <= DECODE_REGION;
      endcase
    end
  end

  // Read the region's key width and range for the decode
  always_ff @(posedge clk) begin
    if (decode_q == DECODE_REGION) begin
      decode_key_width_q <= region.cfg[held_region].key_width;
      decode_base_q <= region.cfg[held_region].base;
      decode_size_q <= region.cfg[held_region].size;
    end
  end

  // Derive the width mask, region end and prefix shift
  always_comb begin
    for (int position = 0; position < KEY_WIDTH; position++) begin
      below_width[position] = KEY_WIDTH_W'(position) < decode_key_width_q;
      below_high[position]  = KEY_WIDTH_W'(position + DESC_KEY_W) < decode_key_width_q;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_q == DECODE_DERIVE) begin
      below_width_q <= below_width;
      below_high_q  <= below_high;
      decode_end_q  <= SIZE_W'(decode_base_q) + decode_size_q;
      if (32'(decode_key_width_q) <= PREFIX_W) begin
        shift_q <= SHIFT_W'(PREFIX_W - 32'(decode_key_width_q));
      end else begin
        shift_q <= '0;
      end
    end
  end

  // Fill the mask above the key width, so a legal route mask is all ones down to its edge
  assign mask_filled = held_desc.mask[KEY_WIDTH-1:0] | ~below_width_q;
  assign mask_edge = {1'b1, mask_filled} & ~{mask_filled, 1'b0};
  assign prefix_source = held_desc.key[PREFIX_W-1:0] & held_desc.mask[PREFIX_W-1:0];

  // Encode the lowest set position of the filled mask
  always_comb begin
    trailing = '0;
    for (int position = 0; position <= KEY_WIDTH; position++) begin
      if (mask_edge[position]) begin
        trailing |= TRAILING_W'(position);
      end
    end
  end

  // Check the key and mask, and shift the prefix by the low shift bits
  always_ff @(posedge clk) begin
    if (decode_q == DECODE_MASK) begin
      decode_too_long_q <= entry_past_build || (((low_key | low_mask) & ~below_width_q) != '0) ||
          (((high_key | high_mask) & ~below_high_q) != '0);
      decode_outside_q <= ((low_key & ~low_mask) != '0) || ((high_key & ~high_mask) != '0);
      decode_noncontig_q <= (mask_filled[KEY_WIDTH-2:0] & ~mask_filled[KEY_WIDTH-1:1]) != '0;
      trailing_q <= trailing;
      prefix_low_q <= prefix_source << shift_q[SHIFT_LOW_W-1:0];
    end
  end

  // Finish the prefix shift and its length
  always_ff @(posedge clk) begin
    if (decode_q == DECODE_LENGTH) begin
      decode_prefix_q <= prefix_low_q << {shift_q[SHIFT_W-1:SHIFT_LOW_W], {SHIFT_LOW_W{1'b0}}};
      decode_prefix_len_q <= PREFIX_LEN_W'(decode_key_width_q - KEY_WIDTH_W'(trailing_q));
    end
  end

  // SWAP checks against the map and the region flags at entry
  atc_table_map_t                    swap_new_map;
  atc_table_map_t                    swap_expected_map;
  logic           [REGION_COUNT-1:0] swap_commit_set;
  region_type_e   [REGION_COUNT-1:0] region_type;
  logic           [REGION_COUNT-1:0] region_unfit;
  logic           [REGION_COUNT-1:0] table_failed;
  logic           [REGION_COUNT-1:0] swap_targets;
  logic           [REGION_COUNT-1:0] region_enable;
  logic                              swap_q;
  logic                              swap_stale_q;
  logic                              swap_failed_q;
  logic           [REGION_COUNT-1:0] swap_targets_q;
  logic                              swap_disabled_late;

  // Split the SWAP's action word
  assign swap_new_map = held_desc.action[SWAP_NEW_MAP_LSB+:SWAP_MAP_W];
  assign swap_commit_set = held_desc.action[SWAP_COMMIT_LSB+:REGION_COUNT];
  assign swap_expected_map = held_desc.action_reserved[SWAP_EXPECTED_MAP_LSB+:SWAP_MAP_W];
  assign entry_swap = (held_desc.opcode == OPC_SWAP) && (held_reason == RSN_OK);

  // Pass a SWAP's handle on as zero, since its completion carries none
  assign entry_swap_field = (held_desc.opcode == OPC_SWAP) && (held_reason != RSN_FETCH_ERROR);

  // Count a command against its region's batch unless it only reads or names no region
  assign entry_batch_named = (held_desc.table_id < 8'(REGION_COUNT)) &&
      !((held_desc.opcode == OPC_READ) || (held_desc.opcode == OPC_FENCE) ||
        (held_desc.opcode == OPC_SWAP));

  // Classify every region, and find those that cannot take a table
  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      region_enable[r] = region.cfg[r].enable;
      region_unfit[r]  = !region.cfg[r].enable || region.degraded[r] || region.batch_error[r];
      if (!region.cfg[r].acl) begin
        region_type[r] = TYPE_ROUTE;
      end else if (!region.cfg[r].wide) begin
        region_type[r] = TYPE_ACL;
      end else begin
        region_type[r] = TYPE_WIDE_ACL;
      end
    end
  end

  // Judge each committed table by its new region, and by the old one where that is enabled
  always_comb begin
    swap_targets = '0;
    for (int t = 0; t < REGION_COUNT; t++) begin
      table_failed[t] = swap_commit_set[t] && (region_unfit[swap_new_map[t]] ||
          (region_enable[region.table_map[t]] &&
           (region_type[swap_new_map[t]] != region_type[region.table_map[t]])));
      if (swap_commit_set[t]) begin
        swap_targets[swap_new_map[t]] = 1'b1;
      end
    end
  end

  // Check the new regions' enables again in the decide cycle. A disable that lands at the
  // end of the entry cycle is not refused, since exec.swap rises one cycle later.
  assign swap_disabled_late = (swap_targets_q & ~region_enable) != '0;

  // Read the enable of the command's region again in the cycle after entry. A disable that lands
  // at the end of the entry cycle is not refused, since exec.busy rises one cycle later. Keep the
  // reading until the decision, since the region may be enabled again before a handle response.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entered_q <= 1'b0;
      disabled_late_q <= 1'b0;
    end else begin
      entered_q <= entry;
      if (entered_q) begin
        disabled_late_q <= !region.cfg[cur_region_q].enable;
      end
    end
  end

  assign disabled_late = entered_q ? !region.cfg[cur_region_q].enable : disabled_late_q;

  // Step through the checks, one command in the execute stage at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= STEP_IDLE;
      busy_q <= 1'b0;
      swap_q <= 1'b0;
      exec_region_q <= '0;
      handle_pending_q <= 1'b0;
      cmd_valid_q <= 1'b0;
    end else begin
      case (step_q)
        STEP_IDLE: begin
          if (entry) begin
            step_q <= entry_reads_handle ? STEP_HANDLE : STEP_DECIDE;
            busy_q <= 1'b1;
            swap_q <= entry_swap;
            exec_region_q <= held_region;
            handle_pending_q <= entry_reads_handle;
          end
        end
        STEP_HANDLE: begin
          if (disabled_late) begin
            step_q <= STEP_SEND;
            cmd_valid_q <= 1'b1;
            handle_pending_q <= 1'b0;
          end else if (shadow.handle_rsp_valid) begin
            step_q <= STEP_SEND;
            cmd_valid_q <= 1'b1;
          end
        end
        STEP_DECIDE: begin
          step_q <= STEP_SEND;
          cmd_valid_q <= 1'b1;
        end
        STEP_SEND: begin
          if (cmd.ready) begin
            cmd_valid_q <= 1'b0;
            step_q <= STEP_WAIT_DONE;
          end
        end
        STEP_WAIT_DONE: begin
          if (exec.done) begin
            busy_q <= 1'b0;
            swap_q <= 1'b0;
            step_q <= STEP_IDLE;
          end
        end
        default: step_q <= STEP_IDLE;
      endcase

      // Track the handle map read
      if (shadow.handle_req_valid && shadow.handle_req_ready) begin
        handle_pending_q <= 1'b0;
      end
    end
  end

  // Capture the command, its decode and the region registers at entry
  always_ff @(posedge clk) begin
    if (entry) begin
      cur_index_q <= held_index;
      cur_opcode_q <= atc_opcode_e'(held_desc.opcode);
      cur_reason_q <= held_reason;
      cur_region_q <= held_region;
      cur_swap_q <= held_desc.opcode == OPC_SWAP;
      cur_batch_named_q <= entry_batch_named;
      cur_handle_q <= entry_swap_field ? '0 : held_desc.handle;
      cur_priority_q <= held_desc.rule_priority;
      cur_action_q <= held_desc.action;
      cur_key_q <= held_desc.key[KEY_WIDTH-1:0];
      cur_mask_q <= held_desc.mask[KEY_WIDTH-1:0];
      cur_wide_q <= held_wide;
      cur_extended_q <= held_extended;
      cur_ext_index_q <= held_ext_index;
      cur_tail_key_q <= held_ext_key[KEY_WIDTH-1:0];
      cur_tail_mask_q <= held_ext_mask[KEY_WIDTH-1:0];
      enable_q <= region.cfg[held_region].enable;
      wide_changed_q <= entry_wide_changed;
      acl_q <= region.cfg[held_region].acl;
      base_q <= decode_base_q;
      size_q <= decode_size_q;
      degraded_q <= region.degraded[held_region];
      region_end_q <= decode_end_q;
      too_long_q <= decode_too_long_q;
      outside_mask_q <= decode_outside_q;
      noncontig_q <= decode_noncontig_q;
      prefix_q <= decode_prefix_q;
      prefix_len_q <= decode_prefix_len_q;
      swap_stale_q <= region.table_map != swap_expected_map;
      swap_failed_q <= table_failed != '0;
      swap_targets_q <= swap_targets;
    end
  end

  // Never flush from the check stage
  assign shadow.flush_req_valid  = 1'b0;
  assign shadow.flush_req_region = '0;
  logic unused_flush;
  assign unused_flush = ^{shadow.flush_req_ready, shadow.flush_rsp_valid, shadow.flush_rsp_rebuilt};

  // Drive the handle map read from the cycle after entry, once the enable has been read again.
  // A command refused for a late disable must not read the map, as for any refusal ranked ahead
  // of the handle map word.
  always_comb begin
    shadow.entry_req_valid = 1'b0;
    shadow.entry_req_write = 1'b0;
    shadow.entry_req_slot = '0;
    shadow.entry_wr_valid = 1'b0;
    shadow.entry_wr_region = '0;
    shadow.entry_wr_key = '0;
    shadow.entry_wr_mask = '0;
    shadow.entry_wr_action = '0;
    shadow.entry_wr_handle = '0;
    shadow.entry_wr_priority = '0;
    shadow.entry_wr_node = '0;
    shadow.entry_wr_tail = 1'b0;
    shadow.handle_req_valid = handle_pending_q && !disabled_late;
    shadow.handle_req_write = 1'b0;
    shadow.handle_req_handle = cur_handle_q[HANDLE_W-1:0];
    shadow.handle_wr_mapped = 1'b0;
    shadow.handle_wr_slot = '0;
  end

  always_ff @(posedge clk) begin
    if (shadow.handle_rsp_valid) begin
      handle_mapped_q <= shadow.handle_rsp_mapped;
      handle_uncorrectable_q <= shadow.handle_rsp_uncorrectable;
      handle_slot_q <= shadow.handle_rsp_slot;
    end
  end

  // Decide in the handle response cycle, whose fields are registered in the shadow
  assign handle_mapped = shadow.handle_rsp_valid ? shadow.handle_rsp_mapped : handle_mapped_q;
  assign handle_uncorrectable = shadow.handle_rsp_valid ? shadow.handle_rsp_uncorrectable :
      handle_uncorrectable_q;
  assign handle_slot = shadow.handle_rsp_valid ? shadow.handle_rsp_slot : handle_slot_q;
  assign decide = ((step_q == STEP_HANDLE) && (shadow.handle_rsp_valid || disabled_late)) ||
      (step_q == STEP_DECIDE);

  // Apply the state rules in precedence order
  assign is_insert = cur_opcode_q == OPC_INSERT;
  assign is_route_insert = is_insert && !acl_q;
  assign names_rule = (cur_opcode_q == OPC_DELETE) || (cur_opcode_q == OPC_MODIFY_ACTION) ||
      (cur_opcode_q == OPC_READ);

  // Compare the slot and the occupancy
  assign slot_in_region = (SIZE_W'(handle_slot) >= SIZE_W'(base_q)) &&
      (SIZE_W'(handle_slot) < region_end_q);
  // Count two slots for a wide rule
  assign used_after = (SIZE_W + 1)'(usage.used_count[cur_region_q]) + (cur_wide_q ? 2 : 1);
  assign region_full = used_after > {1'b0, size_q};
  assign trie_full = usage.free_nodes < FREE_NODES_W'(INSERT_NODES);

  always_comb begin
    if (cur_reason_q != RSN_OK) begin
      decision = cur_reason_q;
    end else if (cur_opcode_q == OPC_FENCE) begin
      decision = RSN_OK;
    end else if (cur_swap_q && swap_stale_q) begin
      decision = RSN_STALE_TABLE_MAP;
    end else if (cur_swap_q && (swap_failed_q || swap_disabled_late)) begin
      decision = RSN_BATCH_FAILED;
    end else if (cur_swap_q) begin
      decision = RSN_OK;
    end else if (!enable_q || disabled_late || wide_changed_q) begin
      decision = RSN_TABLE_INVALID;
    end else if (degraded_q && (cur_opcode_q != OPC_READ) && (cur_opcode_q != OPC_FLUSH_REGION)) begin
      decision = RSN_REGION_DEGRADED;
    end else if (is_insert && too_long_q) begin
      decision = RSN_PREFIX_TOO_LONG;
    end else if (is_route_insert && noncontig_q) begin
      decision = RSN_MASK_NONCONTIG;
    end else if (is_insert && outside_mask_q) begin
      decision = RSN_KEY_OUTSIDE_MASK;
    end else if ((is_insert || names_rule) && handle_uncorrectable) begin
      decision = RSN_ECC_ERROR;
    end else if (names_rule && !handle_mapped) begin
      decision = RSN_UNKNOWN_HANDLE;
    end else if (is_insert && handle_mapped) begin
      decision = RSN_DUPLICATE_HANDLE;
    end else if (names_rule && !slot_in_region) begin
      decision = RSN_HANDLE_REGION;
    end else if (is_insert && region_full) begin
      decision = RSN_REGION_FULL;
    end else if (is_route_insert && trie_full) begin
      decision = RSN_TRIE_FULL;
    end else begin
      decision = RSN_OK;
    end
  end

  // Register the command for the planner
  always_ff @(posedge clk) begin
    if (decide) begin
      out_reason_q <= decision;
      out_region_q <= cur_region_q;
      out_acl_q <= acl_q;
      out_slot_q <= (decision == RSN_OK) && names_rule ? handle_slot : '0;
      out_prefix_q <= (decision == RSN_OK) && is_route_insert ? prefix_q : '0;
      out_prefix_len_q <= (decision == RSN_OK) && is_route_insert ? prefix_len_q : '0;
    end
  end

  assign cmd.valid         = cmd_valid_q;
  assign cmd.index         = cur_index_q;
  assign cmd.opcode        = cur_opcode_q;
  assign cmd.reason        = out_reason_q;
  assign cmd.region        = out_region_q;
  assign cmd.acl           = out_acl_q;
  assign cmd.handle_field  = cur_handle_q;
  assign cmd.handle        = cur_handle_q[HANDLE_W-1:0];
  assign cmd.rule_priority = cur_priority_q;
  assign cmd.action        = cur_action_q;
  assign cmd.wide          = cur_wide_q;
  assign cmd.extended      = cur_extended_q;
  assign cmd.ext_index     = cur_ext_index_q;
  assign cmd.tail_key      = cur_tail_key_q;
  assign cmd.tail_mask     = cur_tail_mask_q;
  assign cmd.key           = cur_key_q;
  assign cmd.mask          = cur_mask_q;
  assign cmd.prefix        = out_prefix_q;
  assign cmd.prefix_len    = out_prefix_len_q;
  assign cmd.slot          = out_slot_q;
  assign cmd.table_map     = cur_action_q[SWAP_NEW_MAP_LSB+:SWAP_MAP_W];
  assign cmd.batch_named   = cur_batch_named_q;

  assign exec.busy         = busy_q;
  assign exec.region       = exec_region_q;
  assign exec.swap         = swap_q;

endmodule
