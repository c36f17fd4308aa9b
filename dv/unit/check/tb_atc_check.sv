// Check unit testbench

module tb_atc_check;
  import atc_pkg::*;

  localparam int SLOTS = atc_pkg::SLOT_COUNT;
  localparam int KW_MAX = atc_pkg::KEY_WIDTH;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int PREFIX_BITS = (KW_MAX < ROUTE_KEY_MAX) ? KW_MAX : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_BITS = $clog2(PREFIX_BITS + 1);
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_COMMANDS = 1500;
  localparam int FREE_NODES_PLENTY = 100;
  localparam int DISABLE_DELAY_MAX = 8;
  localparam int TRIAL_CYCLES_MAX = 500;

  typedef struct {
    bit          fetch_error;
    atc_desc_t   desc;
    logic [15:0] index;
    string       name;
    bit          has_reason;
    atc_reason_e reason;
    bit          wide;
  } item_t;

  typedef struct {
    atc_reason_e                reason;
    logic [SLOT_BITS-1:0]       slot;
    logic [PREFIX_BITS-1:0]     prefix;
    logic [PREFIX_LEN_BITS-1:0] prefix_len;
  } expect_t;

  typedef struct {
    bit                   mapped;
    logic [SLOT_BITS-1:0] slot;
    bit                   poisoned;
  } map_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int checks;
  int errors;
  int commands_seen;
  int pairs_seen[atc_reason_e];
  int singles_seen[atc_reason_e];
  int entries_added;
  int index_span;
  bit last_fetch_error;

  atc_desc_if desc ();
  atc_cmd_if #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KW_MAX)
  ) cmd ();
  atc_region_if region ();
  atc_shadow_if #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KW_MAX)
  ) check_shadow ();
  atc_shadow_if #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KW_MAX)
  ) shuf_shadow ();
  atc_action_if #(.SLOT_COUNT(SLOTS)) action ();
  atc_usage_if #(.SLOT_COUNT(SLOTS)) usage ();
  atc_exec_if exec ();
  atc_init_if init ();
  atc_fault_if fault ();

  atc_check #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KW_MAX)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .desc  (desc),
      .cmd   (cmd),
      .region(region),
      .shadow(check_shadow),
      .usage (usage),
      .exec  (exec)
  );

  // The handle map comes from the shadow unit itself
  atc_walk_if walk_shadow ();
  assign walk_shadow.req_valid = 1'b0;
  assign walk_shadow.req_ram   = atc_pkg::WALK_SHADOW;
  assign walk_shadow.req_row   = '0;
  atc_shadow_if scrub_shadow ();
  assign scrub_shadow.entry_req_valid = 1'b0;
  assign scrub_shadow.entry_req_write = 1'b0;
  assign scrub_shadow.entry_req_slot = '0;
  assign scrub_shadow.entry_wr_valid = 1'b0;
  assign scrub_shadow.entry_wr_region = '0;
  assign scrub_shadow.entry_wr_key = '0;
  assign scrub_shadow.entry_wr_mask = '0;
  assign scrub_shadow.entry_wr_action = '0;
  assign scrub_shadow.entry_wr_handle = '0;
  assign scrub_shadow.entry_wr_priority = '0;
  assign scrub_shadow.entry_wr_node = '0;
  assign scrub_shadow.handle_req_valid = 1'b0;
  assign scrub_shadow.handle_req_write = 1'b0;
  assign scrub_shadow.handle_req_handle = '0;
  assign scrub_shadow.handle_wr_mapped = 1'b0;
  assign scrub_shadow.handle_wr_slot = '0;
  assign scrub_shadow.flush_req_valid = 1'b0;
  assign scrub_shadow.flush_req_region = '0;

  atc_shadow #(
      .SLOT_COUNT(SLOTS),
      .KEY_WIDTH (KW_MAX)
  ) u_shadow (
      .clk       (clk),
      .rst_n     (rst_n),
      .check_port(check_shadow),
      .shuf_port (shuf_shadow),
      .action    (action),
      .region    (region),
      .init      (init),
      .scrub_port(scrub_shadow),
      .walk      (walk_shadow),
      .fault     (fault)
  );

  assign init.arb_done = 1'b1;
  assign init.arb_error = 1'b0;
  assign init.trie_done = 1'b1;
  assign init.free_done = 1'b1;
  assign action.wr_valid = 1'b0;
  assign action.wr_slot = '0;
  assign action.wr_action = '0;
  assign action.rd_valid = 1'b0;
  assign action.rd_slot = '0;
  assign fault.rec_ready = 1'b1;
  assign region.global_fail_action = '0;
  assign region.device_latency = '0;
  assign region.started = 1'b0;
  assign region.scrub_enable = 1'b0;
  assign region.fail_closed = '0;

  // Environment state seen by the unit
  atc_region_cfg_t [REGION_COUNT-1:0] cfg;
  logic [REGION_COUNT-1:0] degraded;
  logic [REGION_COUNT-1:0][SLOT_BITS:0] used_count;
  logic [NODE_W:0] free_nodes;
  map_t map_model[HANDLE_COUNT];
  atc_table_map_t current_map;
  logic [REGION_COUNT-1:0] batch_error;
  assign region.cfg = cfg;
  assign region.degraded = degraded;
  assign region.table_map = current_map;
  assign region.batch_error = batch_error;

  // Region state at a command's entry into the execute stage, and the enables one cycle later,
  // which the state check reads for every command that names a region
  atc_region_cfg_t [REGION_COUNT-1:0] entry_cfg;
  logic [REGION_COUNT-1:0] entry_degraded;
  logic [REGION_COUNT-1:0] entry_batch_error;
  atc_table_map_t entry_map;
  logic [REGION_COUNT-1:0] late_enable;
  bit late_pending;

  // SWAP outcomes and batch_named values seen
  int swap_reasons_seen[atc_reason_e];
  int named_seen[string];
  int swap_periods;
  bit churn;
  assign usage.used_count = used_count;
  assign usage.free_nodes = free_nodes;

  item_t pending_q[$];
  item_t sent_q[$];
  int cmd_ready_percent;
  int done_delay_max;
  bit hold_done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // Take the region state at each entry, as the execute stage does
  always @(posedge clk) begin
    if (late_pending) begin
      for (int r = 0; r < REGION_COUNT; r++) late_enable[r] = cfg[r].enable;
      late_pending = 1'b0;
    end
    if (rst_n && dut.held_valid && dut.held_ready) begin
      entry_cfg = cfg;
      entry_degraded = degraded;
      entry_batch_error = batch_error;
      entry_map = current_map;
      late_pending = 1'b1;
    end
  end

  // Watch exec.swap: only with the stage busy, and steady for the whole execute period
  always @(posedge clk) begin
    bit busy_before;
    bit swap_before;
    if (rst_n) begin
      if (exec.swap && !exec.busy) begin
        check_true(1'b0, "exec.swap high with the execute stage empty");
      end
      if (exec.busy && busy_before && (exec.swap != swap_before)) begin
        check_true(1'b0, "exec.swap changed within one execute period");
      end
      if (exec.swap && !swap_before) swap_periods++;
    end
    busy_before = rst_n && exec.busy;
    swap_before = rst_n && exec.swap;
  end

  task automatic check_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Reference rules, written from the descriptor and reason code tables
  function automatic bit reserved_broken(atc_desc_t d);
    bit uses_table;
    bit uses_handle;
    bit uses_action;
    bit uses_rule;
    uses_table = d.opcode inside {OPC_INSERT, OPC_DELETE, OPC_MODIFY_ACTION, OPC_READ,
                                  OPC_FLUSH_REGION};
    uses_handle = d.opcode inside {OPC_INSERT, OPC_DELETE, OPC_MODIFY_ACTION, OPC_READ};
    uses_action = d.opcode inside {OPC_INSERT, OPC_MODIFY_ACTION, OPC_SWAP};
    uses_rule = d.opcode == OPC_INSERT;
    if (d.word0_reserved != 0 || d.key_reserved != 0 || d.mask_reserved != 0) return 1'b1;
    if (d.opcode == OPC_SWAP) begin
      if (d.action_reserved[31:24] != 0) return 1'b1;
    end else if (d.action_reserved != 0) begin
      return 1'b1;
    end
    if (!uses_table && d.table_id != 0) return 1'b1;
    if (!uses_handle && d.handle != 0) return 1'b1;
    if (!uses_action && d.action != 0) return 1'b1;
    if (!uses_rule && (d.rule_priority != 0 || d.key != 0 || d.mask != 0)) return 1'b1;
    return 1'b0;
  endfunction

  // Every region named by exactly one table
  function automatic bit names_each_region_once(logic [23:0] map);
    int count[REGION_COUNT];
    foreach (count[r]) count[r] = 0;
    for (int t = 0; t < REGION_COUNT; t++) count[map[3*t+:3]]++;
    foreach (count[r]) if (count[r] != 1) return 1'b0;
    return 1'b1;
  endfunction

  // Route 0, ACL 1, wide ACL 2
  function automatic int type_of(atc_region_cfg_t value);
    if (!value.acl) return 0;
    return value.wide ? 2 : 1;
  endfunction

  // State checks of a SWAP, against the state at its entry and the enables one cycle later
  function automatic atc_reason_e reference_swap(atc_desc_t d);
    logic [23:0] new_map;
    logic [7:0] commit_set;
    logic [23:0] expected_map;
    int new_region;
    int old_region;
    new_map = d.action[23:0];
    commit_set = d.action[31:24];
    expected_map = d.action_reserved[23:0];
    if (expected_map != 24'(entry_map)) return RSN_STALE_TABLE_MAP;
    for (int t = 0; t < REGION_COUNT; t++) begin
      if (commit_set[t]) begin
        new_region = int'(new_map[3*t+:3]);
        old_region = int'(entry_map[t]);
        if (!entry_cfg[new_region].enable || !late_enable[new_region] ||
            entry_degraded[new_region] || entry_batch_error[new_region]) begin
          return RSN_BATCH_FAILED;
        end
        if (entry_cfg[old_region].enable && type_of(
                entry_cfg[new_region]
            ) != type_of(
                entry_cfg[old_region]
            )) begin
          return RSN_BATCH_FAILED;
        end
      end
    end
    return RSN_OK;
  endfunction

  function automatic string opcode_name(logic [OPCODE_W-1:0] opcode);
    atc_opcode_e known;
    if (!(opcode inside {[OPC_INSERT : OPC_SWAP]})) return "unknown";
    known = atc_opcode_e'(opcode);
    return known.name();
  endfunction

  // batch_named as the update engine expects it
  function automatic bit named_in_batch(atc_desc_t d);
    return d.table_id < REGION_COUNT && !(d.opcode inside {OPC_READ, OPC_FENCE, OPC_SWAP});
  endfunction

  function automatic expect_t reference(item_t item, bit after_fetch_error);
    expect_t result;
    atc_desc_t d;
    atc_region_cfg_t config_now;
    int width;
    int length;
    int table_id;
    bit route;
    bit too_long;
    bit noncontig;
    bit outside;
    bit seen_zero;
    map_t map;
    d = item.desc;
    result = '{RSN_OK, '0, '0, '0};
    table_id = int'(d.table_id[2:0]);
    config_now = cfg[table_id];
    width = int'(config_now.key_width);
    route = !config_now.acl;
    map = map_model[d.handle[HANDLE_W-1:0]];

    // Syntax rules
    if (item.fetch_error) begin
      result.reason = RSN_FETCH_ERROR;
      return result;
    end
    if (d.opcode == OPC_EXTENSION) begin
      result.reason = after_fetch_error ? RSN_FETCH_ERROR : RSN_ORPHAN_EXTENSION;
      return result;
    end
    if (item.wide) begin
      result.reason = RSN_MISSING_EXTENSION;
      return result;
    end
    if (!(d.opcode inside {[OPC_INSERT : OPC_FENCE], OPC_SWAP})) begin
      result.reason = RSN_UNKNOWN_OPCODE;
      return result;
    end
    if (reserved_broken(d)) begin
      result.reason = RSN_RESERVED_BITS;
      return result;
    end
    if (d.opcode == OPC_SWAP) begin
      result.reason = names_each_region_once(d.action[23:0]) ? reference_swap(d) :
          RSN_BAD_TABLE_MAP;
      return result;
    end
    if (d.opcode != OPC_FENCE && d.table_id >= REGION_COUNT) begin
      result.reason = RSN_TABLE_INVALID;
      return result;
    end
    if (d.opcode inside {OPC_INSERT, OPC_DELETE, OPC_MODIFY_ACTION, OPC_READ} &&
        d.handle >= HANDLE_COUNT) begin
      result.reason = RSN_HANDLE_RANGE;
      return result;
    end
    if (d.opcode == OPC_FENCE) return result;

    // State rules
    if (!entry_cfg[table_id].enable || !late_enable[table_id]) begin
      result.reason = RSN_TABLE_INVALID;
      return result;
    end
    if (d.opcode inside {OPC_INSERT, OPC_READ} && config_now.acl && config_now.wide) begin
      result.reason = RSN_TABLE_INVALID;
      return result;
    end
    if (degraded[table_id] && d.opcode != OPC_READ && d.opcode != OPC_FLUSH_REGION) begin
      result.reason = RSN_REGION_DEGRADED;
      return result;
    end
    if (d.opcode == OPC_INSERT) begin
      too_long = 1'b0;
      outside = 1'b0;
      noncontig = 1'b0;
      length = 0;
      seen_zero = 1'b0;
      for (int position = 0; position < KW_MAX; position++) begin
        if (position >= width && (d.key[position] || d.mask[position])) too_long = 1'b1;
        if (d.key[position] && !d.mask[position]) outside = 1'b1;
      end
      for (int position = width - 1; position >= 0; position--) begin
        if (d.mask[position]) begin
          if (seen_zero) noncontig = 1'b1;
          else length++;
        end else begin
          seen_zero = 1'b1;
        end
      end
      if (too_long) begin
        result.reason = RSN_PREFIX_TOO_LONG;
        return result;
      end
      if (route && noncontig) begin
        result.reason = RSN_MASK_NONCONTIG;
        return result;
      end
      if (outside) begin
        result.reason = RSN_KEY_OUTSIDE_MASK;
        return result;
      end
      if (map.poisoned) begin
        result.reason = RSN_ECC_ERROR;
        return result;
      end
      if (map.mapped) begin
        result.reason = RSN_DUPLICATE_HANDLE;
        return result;
      end
      if (used_count[table_id] >= config_now.size) begin
        result.reason = RSN_REGION_FULL;
        return result;
      end
      if (route && free_nodes < 2) begin
        result.reason = RSN_TRIE_FULL;
        return result;
      end
      if (route) begin
        result.prefix_len = PREFIX_LEN_BITS'(length);
        for (int bit_index = 0; bit_index < length; bit_index++) begin
          result.prefix[PREFIX_BITS-1-bit_index] = d.key[width-1-bit_index];
        end
      end
      return result;
    end
    if (d.opcode inside {OPC_DELETE, OPC_MODIFY_ACTION, OPC_READ}) begin
      if (map.poisoned) begin
        result.reason = RSN_ECC_ERROR;
        return result;
      end
      if (!map.mapped) begin
        result.reason = RSN_UNKNOWN_HANDLE;
        return result;
      end
      if (int'(map.slot) < int'(config_now.base) ||
          int'(map.slot) >= int'(config_now.base) + int'(config_now.size)) begin
        result.reason = RSN_HANDLE_REGION;
        return result;
      end
      result.slot = map.slot;
      return result;
    end
    result.reason = RSN_OK;
    return result;
  endfunction

  // Reference of a wide command and the entry behind it that it consumes
  function automatic bit extension_reserved(atc_desc_t d, atc_opcode_e command);
    if (d.word0_reserved != 0 || d.action_reserved != 0 || d.key_reserved != 0 ||
        d.mask_reserved != 0 || d.rule_priority != 0 || d.action != 0) begin
      return 1'b1;
    end
    return command == OPC_READ && (d.key != 0 || d.mask != 0);
  endfunction

  function automatic expect_t reference_pair(item_t item, item_t next);
    expect_t result;
    atc_desc_t d;
    atc_region_cfg_t config_now;
    logic [2*KW_MAX-1:0] key;
    logic [2*KW_MAX-1:0] mask;
    int width;
    int table_id;
    map_t map;
    d = item.desc;
    result = '{RSN_OK, '0, '0, '0};
    table_id = int'(d.table_id[2:0]);
    config_now = cfg[table_id];
    width = int'(config_now.key_width);
    map = map_model[d.handle[HANDLE_W-1:0]];
    key = {d.key, next.desc.key};
    mask = {d.mask, next.desc.mask};

    if (next.fetch_error) begin
      result.reason = RSN_FETCH_ERROR;
      return result;
    end
    if (next.desc.table_id != d.table_id || next.desc.handle != d.handle) begin
      result.reason = RSN_EXTENSION_MISMATCH;
      return result;
    end
    if (reserved_broken(d) || extension_reserved(next.desc, atc_opcode_e'(d.opcode))) begin
      result.reason = RSN_RESERVED_BITS;
      return result;
    end
    if (d.handle >= HANDLE_COUNT) begin
      result.reason = RSN_HANDLE_RANGE;
      return result;
    end
    if (!entry_cfg[table_id].enable || !late_enable[table_id] ||
        !(config_now.acl && config_now.wide)) begin
      result.reason = RSN_TABLE_INVALID;
      return result;
    end
    if (degraded[table_id] && d.opcode != OPC_READ) begin
      result.reason = RSN_REGION_DEGRADED;
      return result;
    end
    if (d.opcode == OPC_INSERT) begin
      for (int position = 0; position < 2 * KW_MAX; position++) begin
        if (position >= width && (key[position] || mask[position])) begin
          result.reason = RSN_PREFIX_TOO_LONG;
          return result;
        end
      end
      if ((key & ~mask) != 0) begin
        result.reason = RSN_KEY_OUTSIDE_MASK;
        return result;
      end
      if (map.poisoned) begin
        result.reason = RSN_ECC_ERROR;
        return result;
      end
      if (map.mapped) begin
        result.reason = RSN_DUPLICATE_HANDLE;
        return result;
      end
      if (int'(used_count[table_id]) + 2 > int'(config_now.size)) begin
        result.reason = RSN_REGION_FULL;
        return result;
      end
      return result;
    end
    if (map.poisoned) begin
      result.reason = RSN_ECC_ERROR;
      return result;
    end
    if (!map.mapped) begin
      result.reason = RSN_UNKNOWN_HANDLE;
      return result;
    end
    if (int'(map.slot) < int'(config_now.base) ||
        int'(map.slot) >= int'(config_now.base) + int'(config_now.size)) begin
      result.reason = RSN_HANDLE_REGION;
      return result;
    end
    result.slot = map.slot;
    return result;
  endfunction

  // Descriptor builders
  function automatic atc_desc_t blank();
    return '0;
  endfunction

  function automatic atc_desc_t insert(int table_id, int handle, logic [KW_MAX-1:0] key,
                                       logic [KW_MAX-1:0] mask);
    atc_desc_t d;
    d = '0;
    d.opcode = OPC_INSERT;
    d.table_id = 8'(table_id);
    d.handle = 16'(handle);
    d.rule_priority = 8'(handle * 7);
    d.action = 32'hA000_0000 + 32'(handle);
    d.key = key;
    d.mask = mask;
    return d;
  endfunction

  function automatic atc_desc_t by_handle(atc_opcode_e opcode, int table_id, int handle);
    atc_desc_t d;
    d = '0;
    d.opcode = opcode;
    d.table_id = 8'(table_id);
    d.handle = 16'(handle);
    if (opcode == OPC_MODIFY_ACTION) d.action = 32'h1234_5678;
    return d;
  endfunction

  function automatic atc_desc_t extension(int table_id, int handle, logic [KW_MAX-1:0] key = '0,
                                          logic [KW_MAX-1:0] mask = '0);
    atc_desc_t d;
    d = '0;
    d.opcode = OPC_EXTENSION;
    d.table_id = 8'(table_id);
    d.handle = 16'(handle);
    d.key = key;
    d.mask = mask;
    return d;
  endfunction

  function automatic logic [KW_MAX-1:0] top_mask(int width, int length);
    logic [KW_MAX-1:0] mask;
    mask = '0;
    for (int bit_index = 0; bit_index < length; bit_index++) mask[width-1-bit_index] = 1'b1;
    return mask;
  endfunction

  function automatic logic [KW_MAX-1:0] random_key();
    logic [KW_MAX-1:0] key;
    for (int part = 0; part < KW_MAX; part += 32) key[part+:32] = $urandom();
    return key;
  endfunction

  task automatic add(string name, atc_desc_t d, atc_reason_e reason, bit fetch_error = 1'b0);
    item_t item;
    item.fetch_error = fetch_error;
    item.desc = d;
    item.index = 16'(entries_added % index_span);
    item.name = name;
    item.has_reason = 1'b1;
    item.reason = reason;
    item.wide = 1'b0;
    entries_added++;
    pending_q.push_back(item);
  endtask

  // A wide command and its EXTENSION, both expecting the one reason
  task automatic add_pair(string name, atc_desc_t command, atc_desc_t tail, atc_reason_e reason);
    add(name, command, reason);
    add({name, ", EXTENSION"}, tail, reason);
  endtask

  task automatic add_wide_insert(string name, int table_id, int handle, logic [2*KW_MAX-1:0] key,
                                 logic [2*KW_MAX-1:0] mask, atc_reason_e reason);
    add_pair(name, insert(table_id, handle, key[2*KW_MAX-1:KW_MAX], mask[2*KW_MAX-1:KW_MAX]),
             extension(table_id, handle, key[KW_MAX-1:0], mask[KW_MAX-1:0]), reason);
  endtask

  task automatic add_wide_read(string name, int table_id, int handle, atc_reason_e reason);
    add_pair(name, by_handle(OPC_READ, table_id, handle), extension(table_id, handle), reason);
  endtask

  // Queue an entry whose reason only the reference gives
  task automatic add_unscored(string name, atc_desc_t d);
    item_t item;
    item.fetch_error = 1'b0;
    item.desc = d;
    item.index = 16'(entries_added % index_span);
    item.name = name;
    item.has_reason = 1'b0;
    item.reason = RSN_OK;
    item.wide = 1'b0;
    entries_added++;
    pending_q.push_back(item);
  endtask

  // Feed descriptors with random gaps, holding each until taken
  initial begin
    item_t item;
    desc.valid = 1'b0;
    desc.index = '0;
    desc.fetch_error = 1'b0;
    desc.desc = '0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        #1 desc.valid = 1'b0;
      end else if (!desc.valid || desc.ready) begin
        if (desc.valid) begin
          item.wide = !item.fetch_error && item.desc.opcode inside {OPC_INSERT, OPC_READ} &&
              item.desc.table_id < REGION_COUNT && cfg[item.desc.table_id[2:0]].acl &&
              cfg[item.desc.table_id[2:0]].wide;
          sent_q.push_back(item);
        end
        #1;
        if (pending_q.size() != 0 && $urandom_range(0, 3) != 0) begin
          item = pending_q.pop_front();
          desc.valid = 1'b1;
          desc.index = item.index;
          desc.fetch_error = item.fetch_error;
          if (item.fetch_error) item.desc = {16{$urandom()}};
          desc.desc = item.desc;
        end else begin
          desc.valid = 1'b0;
          desc.index = 'x;
          desc.fetch_error = 1'bx;
          desc.desc = 'x;
        end
      end
    end
  end

  // Act as the rest of the execute stage
  initial begin
    bit in_flight;
    int countdown;
    cmd.ready = 1'b0;
    exec.done = 1'b0;
    exec.hold = 1'b0;
    in_flight = 1'b0;
    countdown = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        in_flight = 1'b0;
      end else if (cmd.valid && cmd.ready) begin
        in_flight = 1'b1;
        countdown = $urandom_range(1, done_delay_max + 1);
      end else if (in_flight && !hold_done && !exec.done) begin
        countdown--;
      end
      #1;
      exec.done = 1'b0;
      if (in_flight && countdown == 0 && !hold_done) begin
        exec.done = 1'b1;
        in_flight = 1'b0;
      end
      cmd.ready = rst_n && !in_flight && ($urandom_range(0, 99) < cmd_ready_percent);
    end
  end

  // Score every command handed on, pairing a wide command with the entry behind it
  always @(posedge clk) begin
    item_t          item;
    item_t          next;
    bit             paired;
    expect_t        expected;
    bit             is_swap;
    logic    [15:0] handle_field;
    string          named_key;
    if (rst_n && cmd.valid && cmd.ready) begin
      check_true(sent_q.size() != 0, "command with no descriptor sent");
      if (sent_q.size() != 0) begin
        item   = sent_q.pop_front();
        paired = 1'b0;
        if (item.wide) begin
          check_true(sent_q.size() != 0, $sformatf(
                     "%s: wide command handed on before the entry behind it", item.name));
          if (sent_q.size() != 0) begin
            next   = sent_q[0];
            paired = next.fetch_error || next.desc.opcode == OPC_EXTENSION;
          end
        end
        if (paired) begin
          void'(sent_q.pop_front());
          expected = reference_pair(item, next);
          last_fetch_error = next.fetch_error;
          pairs_seen[expected.reason]++;
        end else begin
          expected = reference(item, last_fetch_error);
          last_fetch_error = item.fetch_error;
          singles_seen[expected.reason]++;
        end
        commands_seen++;
        check_true(exec.busy && exec.region == item.desc.table_id[2:0], $sformatf(
                   "%s: execute stage not held for region", item.name));
        check_true(cmd.index == item.index, $sformatf(
                   "%s: index %0d, expected %0d", item.name, cmd.index, item.index));
        check_true(cmd.opcode == atc_opcode_e'(item.desc.opcode), $sformatf("%s: opcode", item.name
                   ));
        check_true(cmd.wide == item.wide && cmd.extended == paired, $sformatf(
                   "%s: wide %b extended %b, expected %b %b",
                   item.name,
                   cmd.wide,
                   cmd.extended,
                   item.wide,
                   paired
                   ));
        if (paired) begin
          check_true(cmd.ext_index == next.index, $sformatf(
                     "%s: EXTENSION index %0d, expected %0d", item.name, cmd.ext_index, next.index
                     ));
          if (next.has_reason) begin
            check_true(expected.reason == next.reason, $sformatf(
                       "%s: reference gives %s, table says %s for the EXTENSION",
                       next.name,
                       expected.reason.name(),
                       next.reason.name()
                       ));
          end
          if (!next.fetch_error) begin
            check_true(cmd.tail_key == next.desc.key && cmd.tail_mask == next.desc.mask, $sformatf(
                       "%s: tail key or mask", item.name));
          end else begin
            check_true(cmd.tail_key == '0 && cmd.tail_mask == '0, $sformatf(
                       "%s: tail key or mask of a failed fetch", item.name));
          end
        end else begin
          check_true(cmd.tail_key == '0 && cmd.tail_mask == '0, $sformatf(
                     "%s: tail key or mask of a single entry", item.name));
        end
        if (item.has_reason) begin
          check_true(expected.reason == item.reason, $sformatf(
                     "%s: reference gives %s, table says %s",
                     item.name,
                     expected.reason.name(),
                     item.reason.name()
                     ));
        end
        check_true(
            cmd.reason == expected.reason, $sformatf(
            "%s: reason %s, expected %s", item.name, cmd.reason.name(), expected.reason.name()));
        check_true(cmd.slot == expected.slot, $sformatf(
                   "%s: slot %0d, expected %0d", item.name, cmd.slot, expected.slot));
        check_true(cmd.prefix == expected.prefix && cmd.prefix_len == expected.prefix_len,
                   $sformatf(
                   "%s: prefix %h/%0d, expected %h/%0d",
                   item.name,
                   cmd.prefix,
                   cmd.prefix_len,
                   expected.prefix,
                   expected.prefix_len
                   ));
        is_swap = !item.fetch_error && item.desc.opcode == OPC_SWAP;
        handle_field = is_swap ? '0 : item.desc.handle;
        check_true(
            cmd.region == item.desc.table_id[2:0] &&
                       cmd.acl == cfg[item.desc.table_id[2:0]].acl &&
                       cmd.handle_field == handle_field &&
                       cmd.handle == handle_field[HANDLE_W-1:0],
            $sformatf("%s: region, acl or handle fields", item.name));

        // The SWAP's map, its mark in the execute stage, and the batch a command counts against
        check_true(cmd.table_map == item.desc.action[23:0], $sformatf(
                   "%s: table_map %h, expected %h", item.name, cmd.table_map, item.desc.action[23:0]
                   ));
        check_true(
            exec.swap == (is_swap && (expected.reason inside {RSN_OK, RSN_STALE_TABLE_MAP,
                                                                      RSN_BATCH_FAILED})),
            $sformatf("%s: exec.swap %b", item.name, exec.swap));
        if (is_swap) swap_reasons_seen[expected.reason]++;
        if (!item.fetch_error) begin
          check_true(cmd.batch_named == named_in_batch(item.desc), $sformatf(
                     "%s: batch_named %b", item.name, cmd.batch_named));
          named_key = $sformatf("%s/%0d", opcode_name(item.desc.opcode), cmd.batch_named);
          named_seen[named_key]++;
        end
        if (!item.fetch_error) begin
          check_true(
              cmd.key == item.desc.key && cmd.mask == item.desc.mask &&
                         cmd.action == item.desc.action &&
                         cmd.rule_priority == item.desc.rule_priority,
              $sformatf("%s: rule fields", item.name));
        end
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Wait for every queued command to come out, failing on a stall
  task automatic drain();
    longint last_progress;
    int last_seen;
    last_progress = cycle;
    last_seen = commands_seen;
    while (pending_q.size() != 0 || sent_q.size() != 0 || exec.busy || desc.valid) begin
      @(posedge clk);
      if (commands_seen != last_seen) begin
        last_seen = commands_seen;
        last_progress = cycle;
      end
      if (cycle - last_progress > 2000) begin
        $fatal(1, "no command for 2000 cycles: pending %0d sent %0d busy %b, first sent: %s",
               pending_q.size(), sent_q.size(), exec.busy,
               sent_q.size() != 0 ? sent_q[0].name : "none");
      end
    end
    wait_cycles(4);
  endtask

  // Write one handle map word through the shuffler port
  task automatic map_handle(int handle, bit mapped, int slot);
    @(posedge clk);
    #1;
    shuf_shadow.handle_req_valid = 1'b1;
    shuf_shadow.handle_req_write = 1'b1;
    shuf_shadow.handle_req_handle = HANDLE_W'(handle);
    shuf_shadow.handle_wr_mapped = mapped;
    shuf_shadow.handle_wr_slot = SLOT_BITS'(slot);
    do @(posedge clk); while (!shuf_shadow.handle_req_ready);
    #1 shuf_shadow.handle_req_valid = 1'b0;
    map_model[handle] = '{mapped, SLOT_BITS'(slot), 1'b0};
  endtask

  task automatic poison_handle(int handle);
    u_shadow.u_handle.u_ram.backdoor.flip(handle, 3);
    u_shadow.u_handle.u_ram.backdoor.flip(handle, 9);
    map_model[handle].poisoned = 1'b1;
  endtask

  function automatic atc_region_cfg_t region_of(bit enable, bit acl, int width, int base, int size);
    atc_region_cfg_t value;
    value = '0;
    value.enable = enable;
    value.acl = acl;
    value.key_width = KEY_WIDTH_W'(width);
    value.base = 12'(base);
    value.size = 13'(size);
    value.default_action = 32'hD000_0000 + 32'(base);
    value.fail_action = 32'hF000_0000 + 32'(base);
    return value;
  endfunction

  // Region and handle map set-up shared by the directed cases
  task automatic set_up();
    cfg[0] = region_of(1, 0, 32, 0, 64);
    cfg[1] = region_of(1, 1, 140, 64, 32);
    cfg[2] = region_of(1, 0, 32, 96, 16);
    cfg[3] = region_of(0, 0, 32, 112, 16);
    cfg[4] = region_of(1, 0, 8, 200, 4);
    cfg[5] = region_of(1, 0, 128, 300, 100);
    cfg[6] = region_of(1, 1, 20, 400, 50);
    cfg[7] = region_of(1, 0, 1, 500, 8);
    degraded = 8'b0000_0100;
    used_count = '0;
    used_count[4] = 4;
    used_count[0] = 10;
    free_nodes = FREE_NODES_PLENTY;
    for (int handle = 0; handle < HANDLE_COUNT; handle++) map_model[handle] = '{0, '0, 0};
    map_handle(10, 1, 5);
    map_handle(11, 1, 70);
    map_handle(12, 1, 100);
    map_handle(13, 1, 300 + 100);
    map_handle(15, 1, 63);
    map_handle(16, 1, 64);
    map_handle(17, 1, 350);
    map_handle(14, 1, 6);
    poison_handle(14);
  endtask

  // Every outcome of a pair
  localparam atc_reason_e PAIR_REASONS[14] = '{
      RSN_OK,
      RSN_FETCH_ERROR,
      RSN_EXTENSION_MISMATCH,
      RSN_RESERVED_BITS,
      RSN_HANDLE_RANGE,
      RSN_TABLE_INVALID,
      RSN_REGION_DEGRADED,
      RSN_PREFIX_TOO_LONG,
      RSN_KEY_OUTSIDE_MASK,
      RSN_ECC_ERROR,
      RSN_UNKNOWN_HANDLE,
      RSN_DUPLICATE_HANDLE,
      RSN_HANDLE_REGION,
      RSN_REGION_FULL
  };

  // Regions and handles of the wide cases
  task automatic set_up_wide();
    atc_region_cfg_t value;
    cfg[0] = region_of(1, 0, 32, 0, 64);
    cfg[1] = region_of(1, 1, 140, 64, 32);
    for (int r = 2; r < REGION_COUNT; r++) begin
      value = region_of(1, 1, 280, 0, 0);
      value.wide = 1'b1;
      cfg[r] = value;
    end
    cfg[2].base = 12'(96);
    cfg[2].size = 13'(16);
    cfg[3].base = 12'(112);
    cfg[3].size = 13'(16);
    cfg[3].enable = 1'b0;
    cfg[4].base = 12'(200);
    cfg[4].size = 13'(4);
    cfg[4].key_width = KEY_WIDTH_W'(150);
    cfg[5].base = 12'(300);
    cfg[5].size = 13'(100);
    cfg[6].base = 12'(400);
    cfg[6].size = 13'(50);
    cfg[6].key_width = KEY_WIDTH_W'(100);
    cfg[7].base = 12'(500);
    cfg[7].size = 13'(8);
    cfg[7].key_width = KEY_WIDTH_W'(141);
    degraded = 8'b0000_0100;
    used_count = '0;
    used_count[4] = 3;
    used_count[5] = 10;
    used_count[7] = 6;
    free_nodes = FREE_NODES_PLENTY;
    for (int handle = 0; handle < HANDLE_COUNT; handle++) map_model[handle] = '{0, '0, 0};
    map_handle(10, 1, 5);
    map_handle(11, 1, 70);
    map_handle(12, 1, 100);
    map_handle(13, 1, 400);
    map_handle(17, 1, 350);
    map_handle(19, 1, 302);
    map_handle(14, 1, 6);
    poison_handle(14);
  endtask

  function automatic logic [2*KW_MAX-1:0] wide_bit(int position);
    return (2 * KW_MAX)'(1) << position;
  endfunction

  // Wide commands, one rule broken each, and every EXTENSION case
  task automatic wide_directed();
    atc_desc_t d;
    atc_desc_t tail;
    logic [2*KW_MAX-1:0] key;
    logic [2*KW_MAX-1:0] mask;

    // Accepted pairs and the one-entry commands of a wide region
    key = wide_bit(279) | wide_bit(200) | wide_bit(3);
    add_wide_insert("wide INSERT", 5, 60, key, key | wide_bit(0) | wide_bit(150), RSN_OK);
    add_wide_insert("wide INSERT of all ones", 5, 61, '1, '1, RSN_OK);
    add_wide_insert("wide INSERT of all don't-cares", 5, 61, '0, '0, RSN_OK);
    add_wide_read("wide READ", 5, 17, RSN_OK);
    add_wide_read("wide READ in a degraded region", 2, 12, RSN_OK);
    add("DELETE in a wide region", by_handle(OPC_DELETE, 5, 17), RSN_OK);
    add("MODIFY_ACTION in a wide region", by_handle(OPC_MODIFY_ACTION, 5, 17), RSN_OK);
    add("FLUSH_REGION of a wide region", by_handle(OPC_FLUSH_REGION, 5, 0), RSN_OK);
    add("narrow ACL READ", by_handle(OPC_READ, 1, 11), RSN_OK);
    add("narrow ACL INSERT", insert(1, 62, 140'h5, 140'hF), RSN_OK);

    // Region state
    add_wide_insert("wide INSERT in a degraded region", 2, 62, '0, '0, RSN_REGION_DEGRADED);
    add_wide_insert("wide INSERT in a disabled region", 3, 63, '0, '0, RSN_TABLE_INVALID);
    add_wide_read("wide READ in a disabled region", 3, 17, RSN_TABLE_INVALID);

    // Key width of the 280-bit key, and key bits outside the mask in either half
    add_wide_insert("head bit at key width 150", 4, 64, '0, wide_bit(150), RSN_PREFIX_TOO_LONG);
    add_wide_insert("head bit below key width 150 in a full region", 4, 64, wide_bit(149), wide_bit(
                    149), RSN_REGION_FULL);
    add_wide_insert("tail bit at key width 100", 6, 65, wide_bit(100), wide_bit(100),
                    RSN_PREFIX_TOO_LONG);
    add_wide_insert("lowest head bit over key width 100", 6, 65, '0, wide_bit(140),
                    RSN_PREFIX_TOO_LONG);
    add_wide_insert("tail bit below key width 100", 6, 65, wide_bit(99), wide_bit(99), RSN_OK);
    add_wide_insert("lowest head bit under key width 141", 7, 66, wide_bit(140), wide_bit(140),
                    RSN_OK);
    add_wide_insert("head bit at key width 141", 7, 66, '0, wide_bit(141), RSN_PREFIX_TOO_LONG);
    add_wide_insert("head key outside mask", 5, 67, wide_bit(250), wide_bit(251),
                    RSN_KEY_OUTSIDE_MASK);
    add_wide_insert("tail key outside mask", 5, 67, wide_bit(5), wide_bit(6), RSN_KEY_OUTSIDE_MASK);
    add_wide_insert("too long before key outside mask", 6, 67, wide_bit(200), '0,
                    RSN_PREFIX_TOO_LONG);

    // Handles and room
    add_wide_insert("wide INSERT, uncorrectable handle word", 5, 14, '0, '0, RSN_ECC_ERROR);
    add_wide_read("wide READ, uncorrectable handle word", 5, 14, RSN_ECC_ERROR);
    add_wide_insert("wide INSERT, duplicate handle", 5, 17, '0, '0, RSN_DUPLICATE_HANDLE);
    add_wide_read("wide READ, unknown handle", 5, 90, RSN_UNKNOWN_HANDLE);
    add_wide_read("wide READ, handle of another region", 5, 13, RSN_HANDLE_REGION);
    add_wide_insert("wide INSERT, one slot left", 4, 68, '0, '0, RSN_REGION_FULL);
    add_wide_insert("wide INSERT, handle 5000", 5, 5000, '0, '0, RSN_HANDLE_RANGE);
    add_wide_read("wide READ, handle 4096", 5, 4096, RSN_HANDLE_RANGE);

    // Reserved bits in either entry
    d = insert(5, 69, '0, '0);
    d.word0_reserved[50] = 1'b1;
    add_pair("command reserved bits", d, extension(5, 69), RSN_RESERVED_BITS);
    tail = extension(5, 69);
    tail.rule_priority = 8'd1;
    add_pair("EXTENSION priority", insert(5, 69, '0, '0), tail, RSN_RESERVED_BITS);
    tail = extension(5, 69);
    tail.action = 32'h8000_0000;
    add_pair("EXTENSION action", insert(5, 69, '0, '0), tail, RSN_RESERVED_BITS);
    tail = extension(5, 69);
    tail.mask_reserved[63] = 1'b1;
    add_pair("EXTENSION word7 reserved", insert(5, 69, '0, '0), tail, RSN_RESERVED_BITS);
    tail = extension(5, 17, 140'h1 << 139);
    add_pair("READ EXTENSION with key", by_handle(OPC_READ, 5, 17), tail, RSN_RESERVED_BITS);
    tail = extension(5, 17, '0, 140'h1);
    add_pair("READ EXTENSION with mask", by_handle(OPC_READ, 5, 17), tail, RSN_RESERVED_BITS);
    d = by_handle(OPC_READ, 5, 17);
    d.action = 32'h1;
    add_pair("wide READ with action", d, extension(5, 17), RSN_RESERVED_BITS);
    tail = extension(5, 5000);
    tail.action = 32'h1;
    add_pair("reserved bits before handle range", insert(5, 5000, '0, '0), tail, RSN_RESERVED_BITS);

    // EXTENSION naming another rule
    add_pair("EXTENSION of another table", insert(5, 70, '0, '0), extension(6, 70),
             RSN_EXTENSION_MISMATCH);
    add_pair("EXTENSION of another handle", insert(5, 70, '0, '0), extension(5, 71),
             RSN_EXTENSION_MISMATCH);
    add_pair("EXTENSION of table 13", by_handle(OPC_READ, 5, 17), extension(13, 17),
             RSN_EXTENSION_MISMATCH);
    add_pair("EXTENSION of handle 17 + 65536 - 4096", by_handle(OPC_READ, 5, 17), extension(
             5, 17 + 61440), RSN_EXTENSION_MISMATCH);
    tail = extension(6, 70);
    tail.rule_priority = 8'd9;
    add_pair("mismatch before reserved bits", insert(5, 70, '0, '0), tail, RSN_EXTENSION_MISMATCH);

    // Missing EXTENSION: the entry behind is checked on its own
    add("wide INSERT before a FENCE", insert(5, 72, '0, '0), RSN_MISSING_EXTENSION);
    add("FENCE behind a wide INSERT", blank() | OPC_FENCE, RSN_OK);
    add("wide INSERT before a DELETE", insert(5, 72, '0, '0), RSN_MISSING_EXTENSION);
    add("DELETE behind a wide INSERT", by_handle(OPC_DELETE, 5, 17), RSN_OK);
    add("wide READ before a wide INSERT", by_handle(OPC_READ, 5, 17), RSN_MISSING_EXTENSION);
    add_wide_insert("wide INSERT behind a wide READ", 5, 73, '0, '0, RSN_OK);
    d = insert(5, 74, '0, '0);
    d.word0_reserved[63] = 1'b1;
    add("missing EXTENSION before reserved bits", d, RSN_MISSING_EXTENSION);
    add("narrow INSERT behind a wide INSERT", insert(1, 75, '0, '0), RSN_OK);
    add("wide INSERT before an unknown opcode", insert(5, 76, '0, '0), RSN_MISSING_EXTENSION);
    d = blank();
    d.opcode = 8'h09;
    add("unknown opcode behind a wide INSERT", d, RSN_UNKNOWN_OPCODE);
    add("wide INSERT before a narrow-region READ", insert(5, 77, '0, '0), RSN_MISSING_EXTENSION);
    add("wide READ behind a wide INSERT, missing too", by_handle(OPC_READ, 5, 17),
        RSN_MISSING_EXTENSION);
    add("FENCE ends the chain", blank() | OPC_FENCE, RSN_OK);

    // Fetch errors on either entry
    add("wide INSERT before a failed fetch", insert(5, 78, '0, '0), RSN_FETCH_ERROR);
    add("failed fetch behind a wide INSERT", extension(5, 78), RSN_FETCH_ERROR, 1'b1);
    add("wide READ before a failed fetch", by_handle(OPC_READ, 5, 17), RSN_FETCH_ERROR);
    add("failed fetch behind a wide READ", by_handle(OPC_READ, 5, 17), RSN_FETCH_ERROR, 1'b1);
    add("EXTENSION after a consumed failed fetch", extension(5, 78), RSN_FETCH_ERROR);
    add("failed fetch of a wide INSERT", insert(5, 79, '0, '0), RSN_FETCH_ERROR, 1'b1);
    add("EXTENSION after a failed fetch", extension(5, 79), RSN_FETCH_ERROR);
    add("EXTENSION after that EXTENSION", extension(5, 79), RSN_ORPHAN_EXTENSION);
    add("failed fetch of a command", insert(5, 80, '0, '0), RSN_FETCH_ERROR, 1'b1);
    add("failed fetch of its EXTENSION", extension(5, 80), RSN_FETCH_ERROR, 1'b1);
    add("narrow failed fetch", insert(1, 81, '0, '0), RSN_FETCH_ERROR, 1'b1);
    add("FENCE after a failed fetch", blank() | OPC_FENCE, RSN_OK);

    // Orphans
    add("EXTENSION after a FENCE", extension(5, 82), RSN_ORPHAN_EXTENSION);
    add("EXTENSION after an EXTENSION", extension(5, 82), RSN_ORPHAN_EXTENSION);
    add("narrow ACL INSERT before an EXTENSION", insert(1, 83, '0, '0), RSN_OK);
    add("EXTENSION after a narrow INSERT", extension(1, 83), RSN_ORPHAN_EXTENSION);
    add_wide_insert("pair before an EXTENSION", 5, 84, '0, '0, RSN_OK);
    add("EXTENSION after a pair", extension(5, 84), RSN_ORPHAN_EXTENSION);
    add("DELETE in a wide region before an EXTENSION", by_handle(OPC_DELETE, 5, 17), RSN_OK);
    add("EXTENSION after a DELETE", extension(5, 17), RSN_ORPHAN_EXTENSION);
    tail = extension(9, 70000 % 65536);
    tail.rule_priority = 8'hFF;
    tail.word0_reserved = '1;
    add("EXTENSION with every field set", tail, RSN_ORPHAN_EXTENSION);
    add("wide INSERT before a FENCE and an EXTENSION", insert(5, 85, '0, '0),
        RSN_MISSING_EXTENSION);
    add("FENCE between", blank() | OPC_FENCE, RSN_OK);
    add("EXTENSION after the FENCE", extension(5, 85), RSN_ORPHAN_EXTENSION);
    add("route INSERT before an EXTENSION", insert(0, 86, 32'h0A00_0000, top_mask(32, 8)), RSN_OK);
    add("EXTENSION after a route INSERT", extension(0, 86), RSN_ORPHAN_EXTENSION);
  endtask

  // Wait until the check stage has taken every entry queued so far
  task automatic wait_taken();
    while (pending_q.size() != 0 || desc.valid) @(posedge clk);
    wait_cycles(3);
  endtask

  // A wide command waits for its EXTENSION without a limit, across a ring wrap, and a reset
  // drops it
  task automatic wide_waits();
    int seen_before;
    while ((entries_added % index_span) != index_span - 1) begin
      add("FENCE to the ring end", blank() | OPC_FENCE, RSN_OK);
    end
    drain();
    add("wide INSERT at the last ring index", insert(5, 90, 140'h3, 140'h7), RSN_OK);
    wait_taken();
    seen_before = commands_seen;
    wait_cycles(5000);
    check_true(commands_seen == seen_before && !cmd.valid,
               "a wide command must wait for the entry behind it");
    check_true(dut.u_syntax.raw_valid_q && !dut.held_valid && !exec.busy,
               "the wide command waits alone in the syntax stage");
    add("EXTENSION at ring index 0", extension(5, 90, 140'h1, 140'h1), RSN_OK);
    drain();

    // A failed fetch behind a long wait, then a missing one
    add("wide READ waiting for a failed fetch", by_handle(OPC_READ, 5, 17), RSN_FETCH_ERROR);
    wait_taken();
    wait_cycles(700);
    add("failed fetch after the wait", extension(5, 17), RSN_FETCH_ERROR, 1'b1);
    add("wide READ waiting for a FENCE", by_handle(OPC_READ, 5, 17), RSN_MISSING_EXTENSION);
    wait_taken();
    wait_cycles(700);
    add("FENCE after the wait", blank() | OPC_FENCE, RSN_OK);
    drain();

    // Reset while a wide command waits: the EXTENSION after it is an orphan
    add("wide INSERT lost to a reset", insert(5, 91, '0, '0), RSN_OK);
    wait_taken();
    wait_cycles(50);
    reset_unit(2);
    add("EXTENSION after the reset", extension(5, 91), RSN_ORPHAN_EXTENSION);
    drain();

    // Reset also forgets a failed fetch before it
    add("failed fetch before a reset", insert(1, 92, '0, '0), RSN_FETCH_ERROR, 1'b1);
    drain();
    reset_unit(1);
    add("EXTENSION after a failed fetch and a reset", extension(5, 92), RSN_ORPHAN_EXTENSION);
    drain();

    // A pair as the first entries after a reset
    reset_unit(1);
    add_wide_insert("wide INSERT first after a reset", 5, 93, wide_bit(279), wide_bit(279
                    ) | wide_bit(0), RSN_OK);
    drain();
  endtask

  // A wide INSERT needs a free pair: USED + 2 at most the region size
  task automatic wide_room();
    used_count[7] = 7;
    add_wide_insert("wide INSERT with one slot free of eight", 7, 96, '0, '0, RSN_REGION_FULL);
    drain();
    used_count[7] = 8;
    add_wide_insert("wide INSERT into a full wide region", 7, 96, '0, '0, RSN_REGION_FULL);
    add_wide_read("wide READ in a full wide region", 7, 17, RSN_HANDLE_REGION);
    drain();
    used_count[7] = 0;
    add_wide_insert("wide INSERT into an empty wide region", 7, 96, '0, '0, RSN_OK);
    drain();
    used_count[5] = 98;
    add_wide_insert("wide INSERT into the last pair", 5, 97, '0, '0, RSN_OK);
    drain();
    used_count[5] = 99;
    add_wide_insert("wide INSERT with one slot of 100 left", 5, 97, '0, '0, RSN_REGION_FULL);
    drain();
    used_count[5] = 10;
    used_count[7] = 6;
  endtask

  // The execute stage refuses a command whose region changed type since the syntax check
  task automatic wide_reread();
    atc_region_cfg_t narrow_three;
    atc_region_cfg_t wide_three;
    wide_three = cfg[3];
    narrow_three = cfg[3];
    narrow_three.wide = 1'b0;
    narrow_three.key_width = KEY_WIDTH_W'(140);

    // Taken as a pair, entered into a narrow region
    hold_done = 1'b1;
    add("blocker before a narrowed region", by_handle(OPC_READ, 0, 10), RSN_OK);
    add_wide_insert("pair entered into a narrowed region", 3, 93, '0, '0, RSN_TABLE_INVALID);
    while (!(dut.held_valid && dut.held_extended && exec.busy)) @(posedge clk);
    wait_cycles(10);
    cfg[3] = narrow_three;
    cfg[3].enable = 1'b1;
    wait_cycles(2);
    hold_done = 1'b0;
    drain();

    // Taken alone, entered into a region made wide
    hold_done = 1'b1;
    cfg[3] = narrow_three;
    add("blocker before a widened region", by_handle(OPC_READ, 0, 10), RSN_OK);
    add("narrow INSERT entered into a wide region", insert(3, 94, '0, '0), RSN_TABLE_INVALID);
    add("narrow READ entered into a wide region", by_handle(OPC_READ, 3, 17), RSN_TABLE_INVALID);
    add("FENCE behind", blank() | OPC_FENCE, RSN_OK);
    while (!(dut.held_valid && !dut.held_extended && exec.busy && sent_q.size() >= 2)) begin
      @(posedge clk);
    end
    wait_cycles(10);
    cfg[3] = wide_three;
    cfg[3].enable = 1'b1;
    wait_cycles(2);
    hold_done = 1'b0;
    drain();

    // Taken as a pair while the wide region was disabled, entered once it is enabled
    hold_done = 1'b1;
    cfg[3] = wide_three;
    add("blocker before an enabled wide region", by_handle(OPC_READ, 0, 10), RSN_OK);
    add_wide_insert("pair entered into a region enabled meanwhile", 3, 95, '0, '0, RSN_OK);
    while (!(dut.held_valid && dut.held_extended && exec.busy)) @(posedge clk);
    wait_cycles(10);
    cfg[3].enable = 1'b1;
    wait_cycles(2);
    hold_done = 1'b0;
    drain();
    cfg[3] = wide_three;
  endtask

  // Random streams of pairs, broken pairs, orphans and narrow commands, scored by the reference
  task automatic random_wide(int count);
    atc_desc_t d;
    atc_desc_t tail;
    logic [2*KW_MAX-1:0] key;
    logic [2*KW_MAX-1:0] mask;
    int table_id;
    int handle;
    int width;
    int flip_position;
    bit fetch_error;
    item_t item;
    for (int index = 0; index < count; index++) begin
      table_id = ($urandom_range(0, 4) == 0) ? $urandom_range(0, 1) : $urandom_range(2, 7);
      handle = ($urandom_range(0, 19) == 0) ? $urandom_range(4090, 4100) : $urandom_range(10, 40);
      width = int'(cfg[table_id].key_width);
      for (int part = 0; part < 2 * KW_MAX; part += 32) begin
        mask[part+:32] = $urandom() | $urandom();
        key[part+:32]  = $urandom();
      end
      mask &= ~((2 * KW_MAX)'('1) << width);
      key &= mask;
      flip_position = $urandom_range(0, 2 * KW_MAX - 1);
      if ($urandom_range(0, 5) == 0) key[flip_position] = !key[flip_position];
      flip_position = $urandom_range(0, 2 * KW_MAX - 1);
      if ($urandom_range(0, 5) == 0) mask[flip_position] = !mask[flip_position];
      unique case ($urandom_range(
          0, 9
      ))
        0, 1, 2: begin
          d = insert(table_id, handle, key[2*KW_MAX-1:KW_MAX], mask[2*KW_MAX-1:KW_MAX]);
          tail = extension(table_id, handle, key[KW_MAX-1:0], mask[KW_MAX-1:0]);
        end
        3, 4: begin
          d = by_handle(OPC_READ, table_id, handle);
          tail = extension(table_id, handle);
        end
        5: begin
          d = by_handle($urandom_range(0, 1) ? OPC_DELETE : OPC_MODIFY_ACTION, table_id, handle);
          tail = extension(table_id, handle);
        end
        6: begin
          d = extension(table_id, handle, key[KW_MAX-1:0], mask[KW_MAX-1:0]);
          tail = blank() | OPC_FENCE;
        end
        7: begin
          d = blank() | OPC_FENCE;
          tail = extension(table_id, handle);
        end
        default: begin
          d = insert(table_id, handle, key[2*KW_MAX-1:KW_MAX], mask[2*KW_MAX-1:KW_MAX]);
          tail = by_handle(OPC_READ, table_id, handle);
        end
      endcase

      // Break the pair now and then
      if ($urandom_range(0, 15) == 0) tail.table_id = 8'($urandom_range(0, 9));
      if ($urandom_range(0, 15) == 0) tail.handle = 16'(handle + 1);
      if ($urandom_range(0, 15) == 0) tail.rule_priority = 8'($urandom());
      if ($urandom_range(0, 15) == 0) tail.action = $urandom();
      if ($urandom_range(0, 19) == 0) d.word0_reserved[$urandom_range(40, 63)] = 1'b1;
      for (int entry = 0; entry < (($urandom_range(0, 7) == 0) ? 1 : 2); entry++) begin
        fetch_error = ($urandom_range(0, 24) == 0);
        item.fetch_error = fetch_error;
        item.desc = (entry == 0) ? d : tail;
        item.index = 16'(entries_added % index_span);
        item.name = $sformatf("random wide %0d.%0d", index, entry);
        item.has_reason = 1'b0;
        item.reason = RSN_OK;
        item.wide = 1'b0;
        entries_added++;
        pending_q.push_back(item);
      end
    end
  endtask

  task automatic idle_shuf_port();
    shuf_shadow.entry_req_valid = 1'b0;
    shuf_shadow.entry_req_write = 1'b0;
    shuf_shadow.entry_req_slot = '0;
    shuf_shadow.entry_wr_valid = 1'b0;
    shuf_shadow.entry_wr_region = '0;
    shuf_shadow.entry_wr_key = '0;
    shuf_shadow.entry_wr_mask = '0;
    shuf_shadow.entry_wr_action = '0;
    shuf_shadow.entry_wr_handle = '0;
    shuf_shadow.entry_wr_priority = '0;
    shuf_shadow.entry_wr_node = '0;
    shuf_shadow.handle_req_valid = 1'b0;
    shuf_shadow.handle_req_write = 1'b0;
    shuf_shadow.handle_req_handle = '0;
    shuf_shadow.handle_wr_mapped = 1'b0;
    shuf_shadow.handle_wr_slot = '0;
  endtask

  task automatic reset_unit(int reset_cycles);
    #1 rst_n = 1'b0;
    repeat (reset_cycles) begin
      @(negedge clk);
      check_true(!desc.ready, "desc ready in reset");
    end
    @(posedge clk);
    check_true(!cmd.valid && !exec.busy && !exec.swap, "command, busy or swap left in reset");
    #1 rst_n = 1'b1;
    pending_q.delete();
    sent_q.delete();
    last_fetch_error = 1'b0;
    while (!init.all_done) @(posedge clk);
  endtask

  // Directed cases, one rule broken each
  task automatic directed();
    atc_desc_t d;
    logic [KW_MAX-1:0] key;

    // Syntax rules
    add("fetch error", insert(0, 40, 32'h0A00_0000, top_mask(32, 8)), RSN_FETCH_ERROR, 1'b1);
    d = blank();
    add("opcode 0", d, RSN_UNKNOWN_OPCODE);
    d.opcode = 8'h09;
    add("opcode 9", d, RSN_UNKNOWN_OPCODE);
    d.opcode = OPC_EXTENSION;
    add("EXTENSION after no wide command", d, RSN_ORPHAN_EXTENSION);
    d.opcode = 8'hFF;
    d.word0_reserved = 1;
    add("opcode 0xFF with reserved bits", d, RSN_UNKNOWN_OPCODE);
    d = insert(0, 41, 32'h0A00_0000, top_mask(32, 8));
    d.word0_reserved[63] = 1'b1;
    add("word0 reserved", d, RSN_RESERVED_BITS);
    d = insert(0, 41, 32'h0A00_0000, top_mask(32, 8));
    d.action_reserved[31] = 1'b1;
    add("word1 reserved", d, RSN_RESERVED_BITS);
    d = insert(0, 41, 32'h0A00_0000, top_mask(32, 8));
    d.key_reserved[12] = 1'b1;
    add("word4 reserved", d, RSN_RESERVED_BITS);
    d = insert(0, 41, 32'h0A00_0000, top_mask(32, 8));
    d.mask_reserved[63] = 1'b1;
    add("word7 reserved", d, RSN_RESERVED_BITS);
    d = by_handle(OPC_DELETE, 0, 10);
    d.action = 1;
    add("DELETE with action", d, RSN_RESERVED_BITS);
    d = by_handle(OPC_DELETE, 0, 10);
    d.rule_priority = 1;
    add("DELETE with priority", d, RSN_RESERVED_BITS);
    d = by_handle(OPC_READ, 0, 10);
    d.key[139] = 1'b1;
    add("READ with key", d, RSN_RESERVED_BITS);
    d = by_handle(OPC_MODIFY_ACTION, 0, 10);
    d.mask[0] = 1'b1;
    add("MODIFY_ACTION with mask", d, RSN_RESERVED_BITS);
    d = by_handle(OPC_FLUSH_REGION, 0, 0);
    d.handle = 16'd3;
    add("FLUSH_REGION with handle", d, RSN_RESERVED_BITS);
    d = blank();
    d.opcode = OPC_FENCE;
    d.table_id = 8'd1;
    add("FENCE with table", d, RSN_RESERVED_BITS);
    d = by_handle(OPC_DELETE, 9, 10);
    d.action = 5;
    add("reserved bits before table range", d, RSN_RESERVED_BITS);
    add("table 8", insert(8, 42, 32'h0A00_0000, top_mask(32, 8)), RSN_TABLE_INVALID);
    add("table 255 and handle 5000", by_handle(OPC_DELETE, 255, 5000), RSN_TABLE_INVALID);
    add("handle 4096", by_handle(OPC_DELETE, 0, 4096), RSN_HANDLE_RANGE);
    add("handle 65535", insert(0, 65535, 0, 0), RSN_HANDLE_RANGE);
    add("FLUSH_REGION table 9", by_handle(OPC_FLUSH_REGION, 9, 0), RSN_TABLE_INVALID);

    // State rules
    add("region not enabled", insert(3, 43, 140'hF, 140'h1), RSN_TABLE_INVALID);
    add("DELETE in disabled region", by_handle(OPC_DELETE, 3, 10), RSN_TABLE_INVALID);
    add("INSERT in degraded region", insert(2, 44, 32'h0A00_0000, top_mask(32, 8)),
        RSN_REGION_DEGRADED);
    add("DELETE in degraded region", by_handle(OPC_DELETE, 2, 12), RSN_REGION_DEGRADED);
    add("FLUSH_REGION in degraded region", by_handle(OPC_FLUSH_REGION, 2, 0), RSN_OK);
    add("READ in degraded region", by_handle(OPC_READ, 2, 12), RSN_OK);
    add("key bit at key width", insert(0, 45, 33'h1_0000_0000, top_mask(32, 8)),
        RSN_PREFIX_TOO_LONG);
    add("mask bit above key width", insert(0, 45, 0, 140'h1 << 100), RSN_PREFIX_TOO_LONG);
    add("too long before noncontiguous", insert(0, 45, 140'h1 << 139, 140'h5), RSN_PREFIX_TOO_LONG);
    add("ACL key bit at width", insert(6, 45, 140'h1 << 20, 140'h1 << 20), RSN_PREFIX_TOO_LONG);
    add("mask with a hole", insert(0, 46, 0, 32'hFF00_FF00), RSN_MASK_NONCONTIG);
    add("mask not top-aligned", insert(0, 46, 0, 32'h0000_FFFF), RSN_MASK_NONCONTIG);
    add("noncontiguous before key outside", insert(0, 46, 32'h1, 32'hF0F0_0000),
        RSN_MASK_NONCONTIG);
    add("one-bit route key width, hole", insert(7, 46, 0, 0), RSN_OK);
    add("host bits past the prefix", insert(0, 47, 32'h0A01_0201, top_mask(32, 24)),
        RSN_KEY_OUTSIDE_MASK);
    add("ACL key outside mask", insert(1, 47, 140'h3 << 130, 140'h1 << 130), RSN_KEY_OUTSIDE_MASK);
    add("DELETE unknown handle", by_handle(OPC_DELETE, 0, 20), RSN_UNKNOWN_HANDLE);
    add("MODIFY_ACTION unknown handle", by_handle(OPC_MODIFY_ACTION, 0, 21), RSN_UNKNOWN_HANDLE);
    add("READ unknown handle", by_handle(OPC_READ, 1, 4095), RSN_UNKNOWN_HANDLE);
    add("INSERT duplicate handle", insert(0, 10, 32'h0A00_0000, top_mask(32, 8)),
        RSN_DUPLICATE_HANDLE);
    add("DELETE handle of another region", by_handle(OPC_DELETE, 0, 11), RSN_HANDLE_REGION);
    add("READ handle just past the region", by_handle(OPC_READ, 0, 16), RSN_HANDLE_REGION);
    add("MODIFY_ACTION handle outside every region", by_handle(OPC_MODIFY_ACTION, 5, 13),
        RSN_HANDLE_REGION);
    add("DELETE uncorrectable handle word", by_handle(OPC_DELETE, 0, 14), RSN_ECC_ERROR);
    add("INSERT uncorrectable handle word", insert(0, 14, 0, 0), RSN_ECC_ERROR);
    add("INSERT into a full region", insert(4, 48, 8'h80, 8'h80), RSN_REGION_FULL);
    add("FLUSH_REGION", by_handle(OPC_FLUSH_REGION, 0, 0), RSN_OK);
    add("FLUSH_REGION of a disabled region", by_handle(OPC_FLUSH_REGION, 3, 0), RSN_TABLE_INVALID);

    // Accepted commands
    d = blank();
    d.opcode = OPC_FENCE;
    add("FENCE", d, RSN_OK);
    add("route /8", insert(0, 50, 32'h0A00_0000, top_mask(32, 8)), RSN_OK);
    add("route /24", insert(0, 51, 32'hC0A8_0100, top_mask(32, 24)), RSN_OK);
    add("route /32", insert(0, 52, 32'hC0A8_0101, top_mask(32, 32)), RSN_OK);
    add("route /0", insert(0, 53, 0, 0), RSN_OK);
    key = random_key() & top_mask(128, 64);
    add("IPv6 /64", insert(5, 54, key, top_mask(128, 64)), RSN_OK);
    key = random_key() & top_mask(128, 128);
    add("IPv6 /128", insert(5, 55, key, top_mask(128, 128)), RSN_OK);
    add("IPv6 /1", insert(5, 56, 140'h1 << 127, top_mask(128, 1)), RSN_OK);
    add("ACL insert", insert(1, 57, 140'h5 << 70, (140'h7 << 70) | 140'hF0F), RSN_OK);
    add("ACL full width", insert(1, 58, 140'h1 << 139, 140'h1 << 139), RSN_OK);
    add("DELETE", by_handle(OPC_DELETE, 0, 10), RSN_OK);
    add("DELETE at region top", by_handle(OPC_DELETE, 0, 15), RSN_OK);
    add("MODIFY_ACTION", by_handle(OPC_MODIFY_ACTION, 1, 11), RSN_OK);
    add("READ", by_handle(OPC_READ, 5, 17), RSN_OK);
    add("READ at region base", by_handle(OPC_READ, 1, 16), RSN_OK);
    drain();

    // Trie space, checked with the node supply low
    free_nodes = 1;
    add("route INSERT with one free node", insert(0, 60, 32'h0A00_0000, top_mask(32, 8)),
        RSN_TRIE_FULL);
    add("ACL INSERT with one free node", insert(1, 61, 0, 0), RSN_OK);
    add("full region before trie space", insert(4, 62, 0, 0), RSN_REGION_FULL);
    drain();
    free_nodes = 2;
    add("route INSERT with two free nodes", insert(0, 63, 0, 0), RSN_OK);
    drain();
    free_nodes = FREE_NODES_PLENTY;
  endtask

  // The execute stage reads the region again at entry
  task automatic region_reread();
    hold_done = 1'b1;
    add("blocker", by_handle(OPC_READ, 0, 15), RSN_OK);
    add("INSERT into a region enabled while queued", insert(3, 70, 0, top_mask(32, 0)), RSN_OK);
    add("INSERT into a region disabled while queued", insert(6, 71, 0, 0), RSN_TABLE_INVALID);
    add("FENCE queued behind", blank() | OPC_FENCE, RSN_OK);
    while (sent_q.size() != 2 || pending_q.size() != 0 || !desc.valid) @(posedge clk);
    wait_cycles(20);
    check_true(exec.busy && dut.held_valid && dut.u_syntax.raw_valid_q && !desc.ready,
               "syntax stage must hold two descriptors while the execute stage is busy");
    cfg[3].enable = 1'b1;
    cfg[6].enable = 1'b0;
    wait_cycles(2);
    hold_done = 1'b0;
    drain();
    cfg[3].enable = 1'b0;
    cfg[6].enable = 1'b1;

    // The key and mask are decoded while the command before executes, so a region
    // enabled with a new key width and range before entry must be decoded again
    hold_done = 1'b1;
    add("blocker before a new key width", by_handle(OPC_READ, 0, 15), RSN_OK);
    add("INSERT decoded under key width 32, entered under 16", insert(
        3, 72, 140'hAB00, top_mask(16, 8)), RSN_OK);
    add("FENCE behind the new key width", blank() | OPC_FENCE, RSN_OK);
    while (sent_q.size() != 2 || pending_q.size() != 0 || !desc.valid) @(posedge clk);
    wait_cycles(20);
    cfg[3].enable = 1'b1;
    cfg[3].key_width = KEY_WIDTH_W'(16);
    cfg[3].size = 13'(8);
    wait_cycles(2);
    hold_done = 1'b0;
    drain();
    cfg[3] = region_of(0, 0, 32, 112, 16);
  endtask

  // A command of one region, with its reason while the region stays enabled
  typedef struct {
    string       name;
    int          region_id;
    bit          pair;
    atc_desc_t   command;
    atc_desc_t   tail;
    atc_reason_e enabled_reason;
  } disable_case_t;

  // Offsets of the disable from the command's entry, tried for each case
  int disable_offsets_seen[string][int];

  // Try one region disable a given number of cycles after the last cycle of the command ahead.
  // Act as the register file, which takes the disable unless exec.busy names the region. Either
  // the disable is refused and the command completes as in an enabled region, or the disable is
  // taken and the command completes TABLE_INVALID without reading the handle map.
  task automatic disable_trial(disable_case_t test_case, int delay, bit enable_again);
    string name;
    logic [CMD_INDEX_W-1:0] index;
    int count;
    int entry_at;
    int attempt_at;
    int done_at;
    bit accepted;
    bit scored;
    bit map_read;
    bit degrade_seen;
    bit refused_by_rule;
    atc_reason_e got;
    name = $sformatf("%s, disable at step %0d%s", test_case.name, delay,
                     enable_again ? ", enabled again" : "");

    // Hold the command behind a blocker of region 0
    hold_done = 1'b1;
    add({name, ", blocker"}, by_handle(OPC_READ, 0, 10), RSN_OK);
    index = CMD_INDEX_W'(entries_added % index_span);
    add_unscored(name, test_case.command);
    if (test_case.pair) add_unscored({name, ", EXTENSION"}, test_case.tail);
    while (pending_q.size() != 0 || desc.valid || !exec.busy || !dut.held_valid) @(posedge clk);
    wait_cycles(10);
    #1 hold_done = 1'b0;
    do @(posedge clk); while (!exec.done);

    // Step from the blocker's last cycle through the disable and the command's hand-off
    count = 0;
    entry_at = -1;
    attempt_at = -1;
    done_at = -1;
    accepted = 1'b0;
    scored = 1'b0;
    map_read = 1'b0;
    degrade_seen = 1'b0;
    got = RSN_OK;
    while (!scored || attempt_at < 0) begin
      if (dut.held_valid && dut.held_ready && entry_at < 0) entry_at = count;
      if (entry_at >= 0 && check_shadow.handle_req_valid && check_shadow.handle_req_ready) begin
        map_read = 1'b1;
      end
      if (fault.degrade != '0) degrade_seen = 1'b1;
      if (entry_at >= 0 && entry_at < count && exec.done && done_at < 0) done_at = count;
      if (cmd.valid && cmd.ready && cmd.index == index) begin
        got = cmd.reason;
        scored = 1'b1;
      end
      if (count == delay) begin
        attempt_at = count;
        accepted   = !(exec.busy && exec.region == REGION_W'(test_case.region_id));
        if (accepted) #1 cfg[test_case.region_id].enable = 1'b0;
      end else if (enable_again && accepted && entry_at >= 0 && count == entry_at + 1) begin
        #1 cfg[test_case.region_id].enable = 1'b1;
      end
      count++;
      if (count > TRIAL_CYCLES_MAX) $fatal(1, "%s: no hand-off after %0d cycles", name, count);
      @(posedge clk);
    end

    // Refused from the cycle after entry until the command is done, and taken before
    refused_by_rule = (attempt_at > entry_at) && ((done_at < 0) || (attempt_at <= done_at));
    check_true(entry_at >= 0, {name, ": command never entered"});
    check_true(accepted == !refused_by_rule, $sformatf(
               "%s: disable %s at offset %0d from entry",
               name,
               accepted ? "taken" : "refused",
               attempt_at - entry_at
               ));
    if (accepted && attempt_at <= entry_at) begin
      check_true(got == RSN_TABLE_INVALID, $sformatf(
                 "%s: disable taken, command completed %s", name, got.name()));
      check_true(!map_read && !degrade_seen, {name, ": handle map read after the disable"});
    end else if (!accepted) begin
      check_true(got == test_case.enabled_reason, $sformatf(
                 "%s: disable refused, command completed %s, expected %s",
                 name,
                 got.name(),
                 test_case.enabled_reason.name()
                 ));
    end
    disable_offsets_seen[test_case.name][attempt_at-entry_at]++;
    drain();
    cfg[test_case.region_id].enable = 1'b1;
  endtask

  // Sweep the disable across the cycles around entry for each case
  task automatic disable_sweep(disable_case_t cases[$]);
    foreach (cases[k]) begin
      for (int delay = 0; delay <= DISABLE_DELAY_MAX; delay++) begin
        disable_trial(cases[k], delay, 1'b0);
        if (cases[k].command.opcode != OPC_FLUSH_REGION) disable_trial(cases[k], delay, 1'b1);
      end
    end
  endtask

  function automatic disable_case_t single_case(string name, int region_id, atc_desc_t command,
                                                atc_reason_e enabled_reason);
    return '{name, region_id, 1'b0, command, '0, enabled_reason};
  endfunction

  // Region disables in the cycle before entry, the entry cycle and the cycle after it
  task automatic disable_at_entry();
    disable_case_t cases[$];
    logic [2*KW_MAX-1:0] key;
    string offsets;
    disable_offsets_seen.delete();
    set_up();
    cases = {};
    cases.push_back(single_case("ACL INSERT", 1, insert(1, 80, 140'h5, 140'hF), RSN_OK));
    cases.push_back(single_case(
                    "route INSERT", 5, insert(5, 81, 140'h1 << 127, top_mask(128, 1)), RSN_OK));
    cases.push_back(single_case("DELETE", 1, by_handle(OPC_DELETE, 1, 11), RSN_OK));
    cases.push_back(single_case("MODIFY_ACTION", 1, by_handle(OPC_MODIFY_ACTION, 1, 11), RSN_OK));
    cases.push_back(single_case("READ", 1, by_handle(OPC_READ, 1, 16), RSN_OK));
    cases.push_back(single_case("FLUSH_REGION", 1, by_handle(OPC_FLUSH_REGION, 1, 0), RSN_OK));
    cases.push_back(
        single_case(
        "DELETE of an uncorrectable handle word", 1, by_handle(OPC_DELETE, 1, 14), RSN_ECC_ERROR));
    disable_sweep(cases);

    set_up_wide();
    key   = wide_bit(279) | wide_bit(3);
    cases = {};
    cases.push_back('{"wide INSERT", 5, 1'b1,
                    insert(5, 82, key[2*KW_MAX-1:KW_MAX], key[2*KW_MAX-1:KW_MAX]),
                    extension(5, 82, key[KW_MAX-1:0], key[KW_MAX-1:0]), RSN_OK});
    cases.push_back('{"wide READ", 5, 1'b1, by_handle(OPC_READ, 5, 17), extension(5, 17), RSN_OK});
    disable_sweep(cases);

    // Require the cycle before entry, the entry cycle and the cycle after it for every case
    foreach (disable_offsets_seen[name]) begin
      offsets = "";
      foreach (disable_offsets_seen[name][offset]) begin
        offsets = {offsets, $sformatf(" %0d", offset)};
      end
      $display("check: %s, disables at offsets%s from entry", name, offsets);
      for (int offset = -1; offset <= 1; offset++) begin
        check_true(disable_offsets_seen[name].exists(offset), $sformatf(
                   "%s: no disable at offset %0d from entry", name, offset));
      end
    end
  endtask

  // Random descriptors, scored by the reference rules
  task automatic random_commands(int count);
    item_t item;
    atc_desc_t d;
    int width;
    int length;
    int choice;
    int flip_position;
    for (int index = 0; index < count; index++) begin
      choice = $urandom_range(0, 9);
      d = '0;
      d.table_id = 8'($urandom_range(0, 8));
      d.handle =
          16'(($urandom_range(0, 15) == 0) ? $urandom_range(4090, 4100) : $urandom_range(0, 70));
      case (choice)
        0, 1, 2, 3: begin
          width = int'(cfg[d.table_id[2:0]].key_width);
          length = $urandom_range(0, width);
          d.opcode = OPC_INSERT;
          d.mask = top_mask(width, length);
          d.key = random_key() & d.mask;
          d.rule_priority = 8'($urandom());
          d.action = $urandom();
          flip_position = $urandom_range(0, KW_MAX - 1);
          if ($urandom_range(0, 3) == 0) d.key[flip_position] = !d.key[flip_position];
          flip_position = $urandom_range(0, KW_MAX - 1);
          if ($urandom_range(0, 3) == 0) d.mask[flip_position] = !d.mask[flip_position];
        end
        4: d.opcode = OPC_DELETE;
        5: begin
          d.opcode = OPC_MODIFY_ACTION;
          d.action = $urandom();
        end
        6: d.opcode = OPC_READ;
        7: begin
          d.opcode = OPC_FLUSH_REGION;
          d.handle = '0;
        end
        8: begin
          d = '0;
          d.opcode = OPC_FENCE;
        end
        default: d.opcode = 8'($urandom());
      endcase
      if ($urandom_range(0, 19) == 0) d.word0_reserved[$urandom_range(40, 63)] = 1'b1;
      if ($urandom_range(0, 29) == 0) d.action = $urandom();
      item.fetch_error = ($urandom_range(0, 39) == 0);
      item.desc = d;
      item.index = 16'(entries_added % index_span);
      item.name = $sformatf("random %0d", index);
      item.has_reason = 1'b0;
      item.reason = RSN_OK;
      item.wide = 1'b0;
      entries_added++;
      pending_q.push_back(item);
    end
  endtask


  // Outcomes that the SWAP cases must reach
  localparam atc_reason_e SWAP_REASONS[5] = '{
      RSN_OK,
      RSN_RESERVED_BITS,
      RSN_BAD_TABLE_MAP,
      RSN_STALE_TABLE_MAP,
      RSN_BATCH_FAILED
  };
  localparam string NAMED_CASES[14] = '{
      "OPC_INSERT/0",
      "OPC_INSERT/1",
      "OPC_DELETE/0",
      "OPC_DELETE/1",
      "OPC_MODIFY_ACTION/0",
      "OPC_MODIFY_ACTION/1",
      "OPC_READ/0",
      "OPC_FLUSH_REGION/0",
      "OPC_FLUSH_REGION/1",
      "OPC_FENCE/0",
      "OPC_EXTENSION/0",
      "OPC_EXTENSION/1",
      "OPC_SWAP/0",
      "unknown/1"
  };

  // Opcodes and table fields of the batch_named cases
  localparam logic [OPCODE_W-1:0] BATCH_OPCODES[11] = '{
      OPC_NONE,
      OPC_INSERT,
      OPC_DELETE,
      OPC_MODIFY_ACTION,
      OPC_READ,
      OPC_FLUSH_REGION,
      OPC_FENCE,
      OPC_EXTENSION,
      OPC_SWAP,
      8'h09,
      8'hFF
  };
  localparam logic [7:0] BATCH_TABLES[4] = '{8'd0, 8'd6, 8'd8, 8'd200};

  // SWAP descriptor builders
  function automatic atc_desc_t swap(atc_table_map_t new_map, logic [7:0] commit_set,
                                     atc_table_map_t expected_map);
    atc_desc_t d;
    d = '0;
    d.opcode = OPC_SWAP;
    d.action = {commit_set, 24'(new_map)};
    d.action_reserved[23:0] = 24'(expected_map);
    return d;
  endfunction

  function automatic atc_table_map_t exchanged(atc_table_map_t map, int first_table,
                                               int second_table);
    atc_table_map_t result;
    result = map;
    result[first_table] = map[second_table];
    result[second_table] = map[first_table];
    return result;
  endfunction

  function automatic atc_table_map_t random_permutation();
    atc_table_map_t map;
    int other;
    map = TABLE_MAP_IDENTITY;
    for (int t = REGION_COUNT - 1; t > 0; t--) begin
      other = $urandom_range(0, t);
      map   = exchanged(map, t, other);
    end
    return map;
  endfunction

  function automatic logic [7:0] tables(int first_table, int second_table = -1,
                                        int third_table = -1, int fourth_table = -1);
    logic [7:0] set;
    set = '0;
    set[first_table] = 1'b1;
    if (second_table >= 0) set[second_table] = 1'b1;
    if (third_table >= 0) set[third_table] = 1'b1;
    if (fourth_table >= 0) set[fourth_table] = 1'b1;
    return set;
  endfunction

  // Regions of every type for the SWAP cases: 3 is a disabled ACL region, 5 has a failed
  // batch and 7 is degraded
  task automatic set_up_swap();
    atc_region_cfg_t value;
    cfg[0] = region_of(1, 0, 32, 0, 64);
    cfg[1] = region_of(1, 1, 140, 64, 32);
    value = region_of(1, 1, 280, 96, 16);
    value.wide = 1'b1;
    cfg[2] = value;
    cfg[3] = region_of(0, 1, 140, 112, 16);
    cfg[4] = region_of(1, 0, 8, 200, 4);
    cfg[5] = region_of(1, 1, 128, 300, 100);
    value.base = 12'(400);
    value.size = 13'(50);
    cfg[6] = value;
    cfg[7] = region_of(1, 0, 1, 500, 8);
    degraded = 8'b1000_0000;
    batch_error = 8'b0010_0000;
    current_map = TABLE_MAP_IDENTITY;
    used_count = '0;
    free_nodes = FREE_NODES_PLENTY;
    for (int handle = 0; handle < HANDLE_COUNT; handle++) map_model[handle] = '{0, '0, 0};
    map_handle(10, 1, 5);
  endtask

  // Every SWAP reason in check order, and every batch check of a committed table
  task automatic swap_directed();
    atc_table_map_t identity;
    atc_table_map_t moved;
    atc_table_map_t bad_map;
    atc_desc_t d;
    identity = TABLE_MAP_IDENTITY;

    // Fetch error first, then reserved bits in each field
    add("SWAP with a failed fetch", swap(identity, '0, identity), RSN_FETCH_ERROR, 1'b1);
    d = swap(identity, '0, identity);
    d.table_id = 8'd1;
    add("SWAP with table 1", d, RSN_RESERVED_BITS);
    d.table_id = 8'd8;
    add("SWAP with table 8", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.handle = 16'd1;
    add("SWAP with handle 1", d, RSN_RESERVED_BITS);
    d.handle = 16'h8000;
    add("SWAP with handle 0x8000", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.rule_priority = 8'h80;
    add("SWAP with a priority", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.word0_reserved[40] = 1'b1;
    add("SWAP with word 0 bit 40", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.word0_reserved[63] = 1'b1;
    add("SWAP with word 0 bit 63", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.action_reserved[24] = 1'b1;
    add("SWAP with action word bit 56", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.action_reserved[31] = 1'b1;
    add("SWAP with action word bit 63", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.key[0] = 1'b1;
    add("SWAP with key bit 0", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.key[KW_MAX-1] = 1'b1;
    add("SWAP with the top key bit", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.mask[0] = 1'b1;
    add("SWAP with mask bit 0", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.mask[KW_MAX-1] = 1'b1;
    add("SWAP with the top mask bit", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.key_reserved[12] = 1'b1;
    add("SWAP with key word reserved bits", d, RSN_RESERVED_BITS);
    d = swap(identity, '0, identity);
    d.mask_reserved[63] = 1'b1;
    add("SWAP with mask word reserved bits", d, RSN_RESERVED_BITS);
    d = swap('0, 8'hFF, '0);
    d.handle = 16'd2;
    add("reserved bits before a bad map", d, RSN_RESERVED_BITS);

    // New maps that name a region twice
    add("SWAP to the all-zero map", swap('0, '0, identity), RSN_BAD_TABLE_MAP);
    bad_map = identity;
    bad_map[7] = 3'd0;
    add("SWAP naming region 0 twice", swap(bad_map, tables(7), identity), RSN_BAD_TABLE_MAP);
    add("bad map before a stale map", swap(bad_map, '0, exchanged(identity, 2, 6)),
        RSN_BAD_TABLE_MAP);

    // Expected maps that differ from the current one
    add("stale expected map", swap(
        exchanged(identity, 0, 4), tables(0, 4), exchanged(identity, 2, 6)), RSN_STALE_TABLE_MAP);
    add("expected map that is not a permutation", swap(identity, '0, '0), RSN_STALE_TABLE_MAP);
    add("stale map before a failed batch", swap(
        exchanged(identity, 0, 1), tables(0), exchanged(identity, 0, 4)), RSN_STALE_TABLE_MAP);

    // The new region of each committed table, with n equal to o
    add("SWAP to the current map", swap(identity, '0, identity), RSN_OK);
    add("current map, healthy tables committed", swap(
        identity, tables(0, 1, 2, 4) | tables(6), identity), RSN_OK);
    add("current map, disabled region committed", swap(identity, tables(3), identity),
        RSN_BATCH_FAILED);
    add("current map, region with a failed batch committed", swap(identity, tables(5), identity),
        RSN_BATCH_FAILED);
    add("current map, degraded region committed", swap(identity, tables(7), identity),
        RSN_BATCH_FAILED);
    add("current map, every table committed", swap(identity, 8'hFF, identity), RSN_BATCH_FAILED);

    // Two route regions exchanged, and a degraded one
    moved = exchanged(identity, 0, 4);
    add("route tables exchanged", swap(moved, tables(0, 4), identity), RSN_OK);
    add("route table 0 alone committed", swap(moved, tables(0), identity), RSN_OK);
    moved = exchanged(identity, 4, 7);
    add("table 4 onto the degraded region", swap(moved, tables(4), identity), RSN_BATCH_FAILED);
    add("degraded region moved out, table 7 committed", swap(moved, tables(7), identity), RSN_OK);
    add("degraded region moved, nothing committed", swap(moved, '0, identity), RSN_OK);

    // Types: route against ACL, ACL against wide ACL, wide against wide
    moved = exchanged(identity, 0, 1);
    add("route table onto an ACL region", swap(moved, tables(0), identity), RSN_BATCH_FAILED);
    add("ACL table onto a route region", swap(moved, tables(1), identity), RSN_BATCH_FAILED);
    add("route and ACL exchanged, outside the commit set", swap(moved, tables(2), identity),
        RSN_OK);
    moved = exchanged(identity, 1, 2);
    add("ACL table onto a wide ACL region", swap(moved, tables(1), identity), RSN_BATCH_FAILED);
    add("wide ACL table onto an ACL region", swap(moved, tables(2), identity), RSN_BATCH_FAILED);
    moved = exchanged(identity, 2, 6);
    add("wide ACL tables exchanged", swap(moved, tables(2, 6), identity), RSN_OK);

    // A disabled old region takes no type check, a disabled new one fails
    moved = exchanged(identity, 0, 3);
    add("table 3 from a disabled ACL region onto a route region", swap(moved, tables(3), identity),
        RSN_OK);
    add("table 0 onto the disabled region", swap(moved, tables(0), identity), RSN_BATCH_FAILED);

    // The failed batch of region 5
    moved = exchanged(identity, 1, 5);
    add("ACL table onto the region with a failed batch", swap(moved, tables(1), identity),
        RSN_BATCH_FAILED);
    add("region with a failed batch moved out", swap(moved, tables(5), identity), RSN_OK);

    // Several tables at once
    moved = exchanged(exchanged(identity, 0, 4), 2, 6);
    add("route and wide ACL pairs together", swap(moved, tables(0, 2, 4, 6), identity), RSN_OK);
    add("two pairs and an unchanged table", swap(moved, tables(0, 1, 2, 4) | tables(6), identity),
        RSN_OK);
    add("two pairs and the degraded table", swap(moved, tables(0, 2, 4, 7), identity),
        RSN_BATCH_FAILED);
    moved = exchanged(exchanged(identity, 0, 4), 1, 2);
    add("one bad table among three", swap(moved, tables(0, 4, 1), identity), RSN_BATCH_FAILED);
    moved = identity;
    moved[0] = 3'd4;
    moved[4] = 3'd7;
    moved[7] = 3'd0;
    add("three tables rotated, table 0 committed", swap(moved, tables(0), identity), RSN_OK);
    add("three tables rotated, table 4 committed", swap(moved, tables(4), identity),
        RSN_BATCH_FAILED);

    // EXTENSION and wide commands around a SWAP
    add("EXTENSION after a SWAP", extension(2, 30), RSN_ORPHAN_EXTENSION);
    add("wide INSERT before a SWAP", insert(2, 31, '0, '0), RSN_MISSING_EXTENSION);
    add("SWAP behind a wide INSERT", swap(identity, '0, identity), RSN_OK);
    d = swap(identity, '0, identity);
    d.table_id = 8'd2;
    add("SWAP naming a wide region", d, RSN_RESERVED_BITS);
    add("EXTENSION after that SWAP", extension(2, 31), RSN_ORPHAN_EXTENSION);
    add("failed fetch before a SWAP", insert(0, 32, '0, '0), RSN_FETCH_ERROR, 1'b1);
    add("SWAP after a failed fetch", swap(identity, '0, identity), RSN_OK);
    drain();

    // Against a map that is not the identity, the old region is the current map's
    current_map = exchanged(identity, 0, 4);
    add("SWAP built from the identity", swap(identity, tables(0, 4), identity),
        RSN_STALE_TABLE_MAP);
    add("swap back at once", swap(identity, tables(0, 4), exchanged(identity, 0, 4)), RSN_OK);
    drain();
    current_map = exchanged(identity, 1, 3);
    moved = exchanged(current_map, 0, 1);
    add("table 1 leaves the disabled region for a route region", swap(moved, tables(1), current_map
        ), RSN_OK);
    add("table 0 onto the disabled region", swap(moved, tables(0), current_map), RSN_BATCH_FAILED);
    add("table 3 from ACL region 1 onto route region 0", swap(
        exchanged(current_map, 3, 0), tables(3), current_map), RSN_BATCH_FAILED);
    drain();
    current_map = identity;
  endtask

  // Hold a SWAP behind a blocker in the execute stage
  task automatic queue_behind_blocker(string name, atc_desc_t d, atc_reason_e reason);
    hold_done = 1'b1;
    add({name, ", blocker"}, by_handle(OPC_READ, 0, 10), RSN_OK);
    add(name, d, reason);
    while (pending_q.size() != 0 || desc.valid || !exec.busy || !dut.held_valid) @(posedge clk);
    wait_cycles(10);
  endtask

  // Release the blocker, and return just after the SWAP's entry edge
  task automatic enter_swap_behind_blocker(string name, atc_desc_t d, atc_reason_e reason);
    queue_behind_blocker(name, d, reason);
    hold_done = 1'b0;
    @(posedge clk);
    while (!(dut.held_valid && dut.held_ready)) @(posedge clk);
  endtask

  // The checks use the state at entry, and the enables once more in the cycle after it
  task automatic swap_entry_timing();
    atc_table_map_t identity;
    atc_table_map_t moved;
    identity = TABLE_MAP_IDENTITY;
    moved = exchanged(identity, 0, 4);

    enter_swap_behind_blocker("region disabled at the entry edge", swap(moved, tables(0), identity),
                              RSN_BATCH_FAILED);
    #1 cfg[4].enable = 1'b0;
    drain();
    cfg[4].enable = 1'b1;

    enter_swap_behind_blocker("region disabled a cycle after entry", swap(moved, tables(0), identity
                              ), RSN_OK);
    @(posedge clk);
    check_true(exec.swap, "exec.swap low in the cycle after a SWAP's entry");
    #1 cfg[4].enable = 1'b0;
    drain();
    cfg[4].enable = 1'b1;

    enter_swap_behind_blocker("region degraded at the entry edge", swap(moved, tables(0), identity),
                              RSN_OK);
    #1 degraded[4] = 1'b1;
    drain();
    degraded[4] = 1'b0;

    enter_swap_behind_blocker("failed batch flagged at the entry edge", swap(
                              moved, tables(0), identity), RSN_OK);
    #1 batch_error[4] = 1'b1;
    drain();
    batch_error[4] = 1'b0;

    enter_swap_behind_blocker("map changed at the entry edge", swap(moved, tables(0), identity),
                              RSN_OK);
    #1 current_map = exchanged(identity, 2, 6);
    drain();
    current_map = identity;

    // A flag raised or a map changed while the SWAP waits counts
    queue_behind_blocker("failed batch flagged while queued", swap(moved, tables(0), identity),
                         RSN_BATCH_FAILED);
    batch_error[4] = 1'b1;
    wait_cycles(2);
    hold_done = 1'b0;
    drain();
    batch_error[4] = 1'b0;

    queue_behind_blocker("map changed while queued", swap(moved, tables(0), identity),
                         RSN_STALE_TABLE_MAP);
    current_map = exchanged(identity, 2, 6);
    wait_cycles(2);
    hold_done = 1'b0;
    drain();
    current_map = identity;
  endtask

  // batch_named of every opcode, in and out of the table range
  task automatic batch_named_cases();
    atc_desc_t d;
    item_t item;
    foreach (BATCH_OPCODES[k]) begin
      foreach (BATCH_TABLES[j]) begin
        d = '0;
        d.opcode = BATCH_OPCODES[k];
        d.table_id = BATCH_TABLES[j];
        item.fetch_error = 1'b0;
        item.desc = d;
        item.index = 16'(entries_added % index_span);
        item.name = $sformatf("opcode %0h, table %0d", BATCH_OPCODES[k], BATCH_TABLES[j]);
        item.has_reason = 1'b0;
        item.reason = RSN_OK;
        item.wide = 1'b0;
        entries_added++;
        pending_q.push_back(item);
      end
    end
    drain();
  endtask

  // Random SWAPs among random commands, with the map and the batch flags changing meanwhile
  task automatic random_swaps(int count);
    item_t item;
    atc_desc_t d;
    atc_table_map_t new_map;
    atc_table_map_t expected_map;
    logic [7:0] commit_set;
    int choice;
    for (int index = 0; index < count; index++) begin
      // Keep the queue short, so most expected maps are still current at entry
      while (pending_q.size() > 2) @(posedge clk);
      if ($urandom_range(0, 2) == 0) begin
        random_commands(1);
        continue;
      end

      // Pick the new map, the expected map and the commit set
      choice = $urandom_range(0, 9);
      if (choice < 4) new_map = random_permutation();
      else if (choice < 7)
        new_map = exchanged(current_map, $urandom_range(0, 7), $urandom_range(0, 7));
      else if (choice < 8) new_map = current_map;
      else new_map = atc_table_map_t'($urandom());
      choice = $urandom_range(0, 9);
      if (choice == 0) expected_map = random_permutation();
      else if (choice == 1) expected_map = atc_table_map_t'($urandom());
      else expected_map = current_map;
      commit_set = ($urandom_range(0, 1) == 0) ? 8'($urandom()) : tables($urandom_range(0, 7));
      d = swap(new_map, commit_set, expected_map);

      // Set a reserved field now and then
      choice = $urandom_range(0, 29);
      if (choice == 0) d.table_id = 8'($urandom_range(1, 255));
      else if (choice == 1) d.handle = 16'($urandom_range(1, 65535));
      else if (choice == 2) d.word0_reserved[$urandom_range(40, 63)] = 1'b1;
      else if (choice == 3) d.action_reserved[$urandom_range(24, 31)] = 1'b1;
      else if (choice == 4) d.key[$urandom_range(0, KW_MAX-1)] = 1'b1;

      item.fetch_error = ($urandom_range(0, 39) == 0);
      item.desc = d;
      item.index = 16'(entries_added % index_span);
      item.name = $sformatf("random SWAP %0d", index);
      item.has_reason = 1'b0;
      item.reason = RSN_OK;
      item.wide = 1'b0;
      entries_added++;
      pending_q.push_back(item);
    end
  endtask

  // Change the map and the batch flags now and then while churn is set
  initial begin
    forever begin
      @(posedge clk);
      if (churn) begin
        if ($urandom_range(0, 299) == 0) current_map = random_permutation();
        if ($urandom_range(0, 59) == 0) batch_error[$urandom_range(0, 7)] ^= 1'b1;
      end
    end
  end

  initial begin
    checks = 0;
    errors = 0;
    commands_seen = 0;
    entries_added = 0;
    index_span = 1 << CMD_INDEX_W;
    last_fetch_error = 1'b0;
    cmd_ready_percent = 100;
    done_delay_max = 0;
    hold_done = 1'b0;
    rst_n = 1'b0;
    cfg = '0;
    degraded = '0;
    used_count = '0;
    free_nodes = '0;
    current_map = TABLE_MAP_IDENTITY;
    batch_error = '0;
    late_pending = 1'b0;
    churn = 1'b0;
    swap_periods = 0;
    idle_shuf_port();
    wait_cycles(3);
    check_true(!desc.ready && !cmd.valid && !exec.busy, "outputs in reset");
    #1 rst_n = 1'b1;
    while (!init.all_done) @(posedge clk);

    $display("check: directed rules, no backpressure");
    set_up();
    directed();

    $display("check: directed rules with backpressure and slow completion");
    cmd_ready_percent = 30;
    done_delay_max = 12;
    directed();

    $display("check: region registers read again at entry");
    region_reread();

    $display("check: random descriptors");
    cmd_ready_percent = 60;
    done_delay_max = 6;
    random_commands(RANDOM_COMMANDS);
    drain();

    $display("check: reset in mid-traffic");
    random_commands(200);
    wait_cycles(300);
    reset_unit(5);
    commands_seen = 0;
    entries_added = 0;
    set_up();
    cmd_ready_percent = 100;
    done_delay_max = 0;
    directed();
    random_commands(200);
    drain();

    check_true(commands_seen > 0, "no command seen after reset");

    $display("check: region disables around entry, no backpressure");
    disable_at_entry();

    $display("check: region disables around entry with backpressure and slow completion");
    cmd_ready_percent = 30;
    done_delay_max = 12;
    disable_at_entry();

    $display("check: wide commands and EXTENSION entries, no backpressure");
    index_span = 32;
    set_up_wide();
    cmd_ready_percent = 100;
    done_delay_max = 0;
    wide_directed();
    drain();

    $display("check: wide commands with backpressure and slow completion");
    cmd_ready_percent = 30;
    done_delay_max = 12;
    wide_directed();
    drain();

    $display("check: wide commands waiting for their EXTENSION");
    wide_waits();
    set_up_wide();

    $display("check: room for a pair");
    wide_room();

    $display("check: region type changed between the syntax check and entry");
    wide_reread();

    $display("check: random wide streams");
    cmd_ready_percent = 60;
    done_delay_max = 6;
    random_wide(2000);

    // Close the stream, since a wide command at its end would wait for an EXTENSION forever
    add("FENCE after the random wide streams", blank() | OPC_FENCE, RSN_OK);
    drain();
    check_true(commands_seen > 0, "no command seen in the wide streams");

    $display("check: SWAP reasons in check order, no backpressure");
    index_span = 1 << CMD_INDEX_W;
    reset_unit(1);
    set_up_swap();
    cmd_ready_percent = 100;
    done_delay_max = 0;
    swap_directed();

    $display("check: SWAP reasons with backpressure and slow completion");
    cmd_ready_percent = 30;
    done_delay_max = 12;
    swap_directed();

    $display("check: SWAP checks against the state at entry");
    cmd_ready_percent = 100;
    done_delay_max = 0;
    swap_entry_timing();

    $display("check: batch_named of every opcode");
    batch_named_cases();

    $display("check: random SWAPs with the map and batch flags changing");
    cmd_ready_percent = 60;
    done_delay_max = 6;
    churn = 1'b1;
    random_swaps(3000);
    drain();
    churn = 1'b0;

    $display("check: a SWAP first after a reset");
    reset_unit(2);
    set_up_swap();
    add("SWAP first after a reset", swap(
        exchanged(TABLE_MAP_IDENTITY, 0, 4), tables(0, 4), TABLE_MAP_IDENTITY), RSN_OK);
    drain();

    // Report the pair outcomes, and require every one that a pair can have
    foreach (pairs_seen[reason])
    $display("check: pairs with %s: %0d", reason.name(), pairs_seen[reason]);
    foreach (singles_seen[reason]) begin
      $display("check: single entries with %s: %0d", reason.name(), singles_seen[reason]);
    end
    foreach (PAIR_REASONS[k]) begin
      check_true(pairs_seen.exists(PAIR_REASONS[k]), $sformatf(
                 "no pair with %s", PAIR_REASONS[k].name()));
    end
    check_true(singles_seen.exists(RSN_MISSING_EXTENSION) && singles_seen.exists(
               RSN_ORPHAN_EXTENSION), "no missing or orphan EXTENSION");

    // Require every SWAP outcome, a marked execute period, and both batch_named values
    foreach (swap_reasons_seen[reason]) begin
      $display("check: SWAPs with %s: %0d", reason.name(), swap_reasons_seen[reason]);
    end
    foreach (SWAP_REASONS[k]) begin
      check_true(swap_reasons_seen.exists(SWAP_REASONS[k]), $sformatf(
                 "no SWAP with %s", SWAP_REASONS[k].name()));
    end
    check_true(swap_periods > 0, "exec.swap never rose");
    foreach (NAMED_CASES[k]) begin
      check_true(named_seen.exists(NAMED_CASES[k]), $sformatf(
                 "no command with batch_named %s", NAMED_CASES[k]));
    end
    foreach (named_seen[key]) $display("check: batch_named %s: %0d", key, named_seen[key]);
    $display("check: SWAP execute periods: %0d", swap_periods);
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
