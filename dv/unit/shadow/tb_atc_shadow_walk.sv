// Shadow ECC walk at a reduced slot count

module tb_atc_shadow_walk
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = 2048,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH
) (
    input logic clk
);

  localparam int SWEEP_CYCLES = (SLOT_COUNT > HANDLE_COUNT) ? SLOT_COUNT : HANDLE_COUNT;
  localparam int ROW_CYCLES_MAX = 200;
  localparam int WORD_BITS_MAX = 512;

  typedef logic [WORD_BITS_MAX-1:0] word_t;

  logic rst_n;
  longint cycle;
  int checks;
  int errors;
  bit done;
  int corrected_seen;
  int uncorrectable_seen;
  int dropped_seen;
  int records_seen;
  logic [REGION_COUNT-1:0] degrade_seen;

  atc_shadow_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) check_port ();
  atc_shadow_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) shuf_port ();
  atc_shadow_if #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) scrub_port ();
  atc_action_if #(.SLOT_COUNT(SLOT_COUNT)) action ();
  atc_region_if region ();
  atc_init_if init ();
  atc_fault_if fault ();
  atc_walk_if walk ();

  atc_shadow #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .check_port(check_port),
      .shuf_port (shuf_port),
      .scrub_port(scrub_port),
      .walk      (walk),
      .action    (action),
      .region    (region),
      .init      (init),
      .fault     (fault)
  );

  // Hold every port but the walk idle
  assign init.arb_done = 1'b1;
  assign init.arb_error = 1'b0;
  assign init.trie_done = 1'b1;
  assign init.free_done = 1'b1;
  assign region.cfg = '0;
  assign region.global_fail_action = '0;
  assign region.device_latency = '0;
  assign region.started = 1'b0;
  assign region.scrub_enable = 1'b0;
  assign region.degraded = '0;
  assign region.fail_closed = '0;
  assign region.batch_error = '0;
  assign region.table_map = TABLE_MAP_IDENTITY;
  assign action.wr_valid = 1'b0;
  assign action.wr_slot = '0;
  assign action.wr_action = '0;
  assign action.rd_valid = 1'b0;
  assign action.rd_slot = '0;
  assign fault.rec_ready = 1'b1;

  `define ATC_TB_IDLE_PORT(port) \
    assign port.entry_req_valid = 1'b0; \
    assign port.entry_req_write = 1'b0; \
    assign port.entry_req_slot = '0; \
    assign port.entry_wr_valid = 1'b0; \
    assign port.entry_wr_region = '0; \
    assign port.entry_wr_key = '0; \
    assign port.entry_wr_mask = '0; \
    assign port.entry_wr_action = '0; \
    assign port.entry_wr_handle = '0; \
    assign port.entry_wr_priority = '0; \
    assign port.entry_wr_node = '0; \
    assign port.entry_wr_tail = 1'b0; \
    assign port.handle_req_valid = 1'b0; \
    assign port.handle_req_write = 1'b0; \
    assign port.handle_req_handle = '0; \
    assign port.handle_wr_mapped = 1'b0; \
    assign port.handle_wr_slot = '0; \
    assign port.flush_req_valid = 1'b0; \
    assign port.flush_req_region = '0;

  `ATC_TB_IDLE_PORT(check_port)
  `ATC_TB_IDLE_PORT(shuf_port)
  `ATC_TB_IDLE_PORT(scrub_port)

  `undef ATC_TB_IDLE_PORT

  task automatic check_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("walk at %0d slots, cycle %0d: %s", SLOT_COUNT, cycle, what);
    end
  endtask

  // Count the fault channel every cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      corrected_seen += int'(fault.event_strobe[EV_ECC_CORRECTED]);
      uncorrectable_seen += int'(fault.event_strobe[EV_ECC_UNCORRECTABLE]);
      dropped_seen += int'(fault.rec_drop);
      records_seen += int'(fault.rec_valid);
      degrade_seen |= fault.degrade;
    end
  end

  // Run one walk request and return its outcome
  task automatic walk_row(atc_walk_ram_e ram, int row, output bit corrected,
                          output bit uncorrectable, output bit dropped);
    longint start;
    @(posedge clk);
    #1;
    walk.req_valid = 1'b1;
    walk.req_ram = ram;
    walk.req_row = WALK_ROW_W'(row);
    start = cycle;
    do @(posedge clk); while (!(walk.req_valid && walk.req_ready));
    #1 walk.req_valid = 1'b0;
    do begin
      @(posedge clk);
      if (cycle - start > ROW_CYCLES_MAX) begin
        $fatal(1, "walk at %0d slots: %s row %0d never answered", SLOT_COUNT, ram.name(), row);
      end
    end while (!walk.rsp_valid);
    corrected = walk.rsp_corrected;
    uncorrectable = walk.rsp_uncorrectable;
    dropped = walk.rsp_dropped;
  endtask

  // Walk every row of one RAM, expecting a correction exactly at the flipped rows
  task automatic walk_ram(atc_walk_ram_e ram, int rows, int flipped[$]);
    bit corrected;
    bit uncorrectable;
    bit dropped;
    int wrong;
    int found[$];
    wrong = 0;
    for (int row = 0; row < rows; row++) begin
      walk_row(ram, row, corrected, uncorrectable, dropped);
      found = flipped.find_first_index(x) with (x == row);
      if (corrected != (found.size() != 0) || uncorrectable || dropped) begin
        wrong++;
        if (wrong <= 4) begin
          $display("walk at %0d slots: %s row %0d corrected %0b uncorrectable %0b dropped %0b",
                   SLOT_COUNT, ram.name(), row, corrected, uncorrectable, dropped);
        end
      end
    end
    check_true(wrong == 0, $sformatf(
               "%s walk of %0d rows: %0d wrong outcomes", ram.name(), rows, wrong));
  endtask

  initial begin
    word_t saved_map[$];
    word_t saved_action[$];
    word_t saved_entry[$];
    int handle_rows[$];
    int slot_rows[$];
    int flips;
    longint start;
    cycle = 0;
    checks = 0;
    errors = 0;
    done = 1'b0;
    corrected_seen = 0;
    uncorrectable_seen = 0;
    dropped_seen = 0;
    records_seen = 0;
    degrade_seen = '0;
    walk.req_valid = 1'b0;
    walk.req_ram = WALK_SHADOW;
    walk.req_row = '0;

    // Reset and the start-up sweep
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    start = cycle;
    while (!init.shadow_done) begin
      @(posedge clk);
      if (cycle - start > SWEEP_CYCLES + 8)
        $fatal(1, "walk at %0d slots: no sweep end", SLOT_COUNT);
    end
    #1;

    // Flip one bit in rows on both sides of the slot count
    $display("shadow: ECC walk of every row at %0d slots", SLOT_COUNT);
    handle_rows = '{0, SLOT_COUNT - 1, SLOT_COUNT, SLOT_COUNT + 1, HANDLE_COUNT - 1};
    slot_rows   = '{0, SLOT_COUNT / 2, SLOT_COUNT - 1};
    foreach (handle_rows[i]) begin
      saved_map.push_back(word_t'(dut.u_handle.u_ram.backdoor.peek(handle_rows[i])));
      dut.u_handle.u_ram.backdoor.flip(handle_rows[i],
                                       (3 * i + 1) % dut.u_handle.u_ram.backdoor.width());
    end
    foreach (slot_rows[i]) begin
      saved_entry.push_back(word_t'(dut.u_entry.u_ram.backdoor.peek(slot_rows[i])));
      saved_action.push_back(word_t'(dut.u_action.u_ram.backdoor.peek(slot_rows[i])));
      dut.u_entry.u_ram.backdoor.flip(slot_rows[i],
                                      (97 * i + 5) % dut.u_entry.u_ram.backdoor.width());
      dut.u_action.u_ram.backdoor.flip(slot_rows[i],
                                       (7 * i + 2) % dut.u_action.u_ram.backdoor.width());
    end

    // Walk the entries and the action bank over the slots, the handle map over every handle
    walk_ram(WALK_SHADOW, SLOT_COUNT, slot_rows);
    walk_ram(WALK_ACTION, SLOT_COUNT, slot_rows);
    walk_ram(WALK_HANDLE, HANDLE_COUNT, handle_rows);
    repeat (8) @(posedge clk);
    #1;

    // Every flipped word written back, counted once and never recorded
    foreach (handle_rows[i]) begin
      check_true(word_t'(dut.u_handle.u_ram.backdoor.peek(handle_rows[i])) == saved_map[i],
                 $sformatf("handle row %0d written back", handle_rows[i]));
    end
    foreach (slot_rows[i]) begin
      check_true(word_t'(dut.u_entry.u_ram.backdoor.peek(slot_rows[i])) == saved_entry[i],
                 $sformatf("entry row %0d written back", slot_rows[i]));
      check_true(word_t'(dut.u_action.u_ram.backdoor.peek(slot_rows[i])) == saved_action[i],
                 $sformatf("action row %0d written back", slot_rows[i]));
    end
    flips = handle_rows.size() + 2 * slot_rows.size();
    check_true(corrected_seen == flips, $sformatf(
               "corrected count %0d, expected %0d", corrected_seen, flips));
    check_true(
        uncorrectable_seen == 0 && dropped_seen == 0 && records_seen == 0 && degrade_seen == '0,
        "walk of single-bit errors raised a fault");
    $display("shadow: walk at %0d slots done, %0d corrected", SLOT_COUNT, corrected_seen);
    done = 1'b1;
  end

endmodule
