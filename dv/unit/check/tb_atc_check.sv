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
  assign walk_shadow.req_ram = atc_pkg::WALK_SHADOW;
  assign walk_shadow.req_row = '0;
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
      .walk(walk_shadow),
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
  assign region.cfg = cfg;
  assign region.degraded = degraded;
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
    uses_action = d.opcode inside {OPC_INSERT, OPC_MODIFY_ACTION};
    uses_rule = d.opcode == OPC_INSERT;
    if (d.word0_reserved != 0 || d.action_reserved != 0 || d.key_reserved != 0 ||
        d.mask_reserved != 0) begin
      return 1'b1;
    end
    if (!uses_table && d.table_id != 0) return 1'b1;
    if (!uses_handle && d.handle != 0) return 1'b1;
    if (!uses_action && d.action != 0) return 1'b1;
    if (!uses_rule && (d.rule_priority != 0 || d.key != 0 || d.mask != 0)) return 1'b1;
    return 1'b0;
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
    if (!(d.opcode inside {[OPC_INSERT : OPC_FENCE]})) begin
      result.reason = RSN_UNKNOWN_OPCODE;
      return result;
    end
    if (reserved_broken(d)) begin
      result.reason = RSN_RESERVED_BITS;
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
    if (!config_now.enable) begin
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
    if (!config_now.enable || !(config_now.acl && config_now.wide)) begin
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
    item_t   item;
    item_t   next;
    bit      paired;
    expect_t expected;
    if (rst_n && cmd.valid && cmd.ready) begin
      check_true(sent_q.size() != 0, "command with no descriptor sent");
      if (sent_q.size() != 0) begin
        item = sent_q.pop_front();
        paired = 1'b0;
        if (item.wide) begin
          check_true(sent_q.size() != 0, $sformatf(
                     "%s: wide command handed on before the entry behind it", item.name));
          if (sent_q.size() != 0) begin
            next = sent_q[0];
            paired = next.fetch_error || next.desc.opcode == OPC_EXTENSION;
          end
        end
        if (paired) begin
          void'(sent_q.pop_front());
          expected = reference_pair(item, next);
          last_fetch_error = next.fetch_error;
        end else begin
          expected = reference(item, last_fetch_error);
          last_fetch_error = item.fetch_error;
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
                     "%s: EXTENSION index %0d, expected %0d", item.name, cmd.ext_index, next.index));
          if (next.has_reason) begin
            check_true(expected.reason == next.reason, $sformatf(
                       "%s: reference gives %s, table says %s for the EXTENSION",
                       next.name,
                       expected.reason.name(),
                       next.reason.name()
                       ));
          end
          if (!next.fetch_error) begin
            check_true(cmd.tail_key == next.desc.key && cmd.tail_mask == next.desc.mask,
                       $sformatf("%s: tail key or mask", item.name));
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
        check_true(
            cmd.region == item.desc.table_id[2:0] &&
                       cmd.acl == cfg[item.desc.table_id[2:0]].acl &&
                       cmd.handle_field == item.desc.handle &&
                       cmd.handle == item.desc.handle[HANDLE_W-1:0],
            $sformatf("%s: region, acl or handle fields", item.name));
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
        $fatal(1, "no command for 2000 cycles: pending %0d sent %0d busy %b", pending_q.size(),
               sent_q.size(), exec.busy);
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
    check_true(!cmd.valid && !exec.busy, "command or busy left in reset");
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
    d.opcode = 8'h08;
    add("opcode 8", d, RSN_UNKNOWN_OPCODE);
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
    add("INSERT decoded under key width 32, entered under 16",
        insert(3, 72, 140'hAB00, top_mask(16, 8)), RSN_OK);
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
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
