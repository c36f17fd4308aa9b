// TCAM device model self-test

module tb_atc_tcam_model;

  import atc_pkg::*;

  localparam int SLOTS = 64;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int DEVICE_TAG_W = TCAM_TAG_W;
  localparam int TIMEOUT_CYCLES = 20000;

  localparam logic [2:0] KIND_FLIP = 3'd0;
  localparam logic [2:0] KIND_FORCE_PARITY = 3'd1;
  localparam logic [2:0] KIND_DROP = 3'd2;
  localparam logic [2:0] KIND_EXTRA = 3'd3;
  localparam logic [2:0] KIND_TAG = 3'd4;
  localparam logic [2:0] KIND_CLEAR = 3'd5;
  localparam logic [2:0] KIND_SCRAMBLE = 3'd6;
  localparam logic [1:0] FIELD_DATA = 2'd0;
  localparam logic [1:0] FIELD_MASK = 2'd1;
  localparam logic [1:0] FIELD_VALID = 2'd2;
  localparam logic [1:0] FIELD_PARITY = 2'd3;

  typedef struct packed {
    logic [63:0]             due;
    logic                    valid;
    logic [DEVICE_TAG_W-1:0] tag;
    logic                    hit;
    logic [SLOT_W-1:0]       index;
    logic [WORD_W-1:0]       data;
    logic                    entry_valid;
    logic                    parity_error;
  } expect_t;

  logic clk;
  logic [63:0] cycle;
  logic [3:0] latency;

  logic cmd_valid;
  logic [2:0] cmd_op;
  logic [SLOT_W-1:0] cmd_index;
  logic [DEVICE_TAG_W-1:0] cmd_tag;
  logic [WORD_W-1:0] cmd_data;
  logic cmd_word_sel;
  logic cmd_parity;
  logic rsp_valid;
  logic [DEVICE_TAG_W-1:0] rsp_tag;
  logic rsp_hit;
  logic [SLOT_W-1:0] rsp_index;
  logic [WORD_W-1:0] rsp_data;
  logic rsp_entry_valid;
  logic rsp_parity_error;

  logic [31:0] fault_seq;
  logic [2:0] fault_kind;
  logic [SLOT_W-1:0] fault_slot;
  logic [1:0] fault_field;
  logic [7:0] fault_bit;
  logic [2:0] fault_op;
  logic fault_any_op;
  logic fault_index_only;
  logic fault_perform;
  logic [DEVICE_TAG_W-1:0] fault_tag;
  logic [7:0] fault_count;
  logic [3:0] fault_pending;
  logic [63:0] fault_fired_cycle;
  logic [SLOT_W-1:0] peek_slot;
  logic [WORD_W-1:0] peek_data;
  logic [WORD_W-1:0] peek_mask;
  logic peek_valid;
  logic peek_parity_ok;
  logic [31:0] search_count;
  logic [31:0] write_data_count;
  logic [31:0] write_mask_valid_count;
  logic [31:0] read_count;
  logic [31:0] invalidate_count;
  logic [31:0] load_key_count;
  logic [31:0] search_wide_count;
  logic [31:0] parity_discard_count;
  logic [31:0] fault_fired_count;

  int checks;
  int errors;
  logic [DEVICE_TAG_W-1:0] tag_next;
  expect_t expected[$];

  atc_tcam_model #(
      .SLOT_COUNT(SLOTS)
  ) device (
      .clk                   (clk),
      .latency               (latency),
      .cmd_valid             (cmd_valid),
      .cmd_op                (cmd_op),
      .cmd_index             (cmd_index),
      .cmd_tag               (cmd_tag),
      .cmd_data              (cmd_data),
      .cmd_word_sel          (cmd_word_sel),
      .cmd_parity            (cmd_parity),
      .rsp_valid             (rsp_valid),
      .rsp_tag               (rsp_tag),
      .rsp_hit               (rsp_hit),
      .rsp_index             (rsp_index),
      .rsp_data              (rsp_data),
      .rsp_entry_valid       (rsp_entry_valid),
      .rsp_parity_error      (rsp_parity_error),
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
      .search_count          (search_count),
      .write_data_count      (write_data_count),
      .write_mask_valid_count(write_mask_valid_count),
      .read_count            (read_count),
      .invalidate_count      (invalidate_count),
      .load_key_count        (load_key_count),
      .search_wide_count     (search_wide_count),
      .parity_discard_count  (parity_discard_count),
      .fault_fired_count     (fault_fired_count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count cycles and stop a hung run
  initial cycle = '0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(TIMEOUT_CYCLES)) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Compare every response with the one expected in its cycle
  always @(posedge clk) begin
    expect_t head;
    if (expected.size() != 0 && expected[0].due == cycle) begin
      head = expected.pop_front();
      checks++;
      if (rsp_valid !== head.valid || (head.valid && (rsp_tag !== head.tag ||
          rsp_hit !== head.hit || rsp_index !== head.index || rsp_data !== head.data ||
          rsp_entry_valid !== head.entry_valid || rsp_parity_error !== head.parity_error))) begin
        errors++;
        $error(
            "cycle %0d: response valid %0b tag %0d hit %0b index %0d valid %0b perr %0b, expected valid %0b tag %0d hit %0b index %0d valid %0b perr %0b",
            cycle, rsp_valid, rsp_tag, rsp_hit, rsp_index, rsp_entry_valid, rsp_parity_error,
            head.valid, head.tag, head.hit, head.index, head.entry_valid, head.parity_error);
      end else if (head.valid && rsp_data !== head.data) begin
        errors++;
        $error("cycle %0d: response data %h, expected %h", cycle, rsp_data, head.data);
      end
    end else if (rsp_valid !== 1'b0) begin
      errors++;
      $error("cycle %0d: response with none due (tag %0d)", cycle, rsp_tag);
    end
  end

  function automatic logic [WORD_W-1:0] word(int table_id, logic [KEY_WIDTH-1:0] key);
    return {1'b0, 3'(table_id), key};
  endfunction

  function automatic logic [WORD_W-1:0] rule_mask(logic [KEY_WIDTH-1:0] mask);
    return {4'b1111, mask};
  endfunction

  // Drive one command in the next cycle and expect its response L cycles later
  task automatic issue(input logic [2:0] op, input int index, input logic [WORD_W-1:0] data,
                       input logic word_sel, input bit bad_parity, input expect_t response);
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd_op <= op;
    cmd_index <= SLOT_W'(index);
    cmd_tag <= tag_next;
    cmd_data <= data;
    cmd_word_sel <= word_sel;
    cmd_parity <= ^{op, SLOT_W'(index), data} ^ bad_parity;
    response.due = cycle + 1 + 64'(latency);
    response.tag = response.tag ^ tag_next;
    expected.push_back(response);
    tag_next = tag_next + 1;
    @(posedge clk);
    cmd_valid <= 1'b0;
  endtask

  function automatic expect_t plain(bit valid = 1);
    expect_t response;
    response = '0;
    response.valid = valid;
    return response;
  endfunction

  function automatic expect_t search_hit(int slot, bit parity_error = 0);
    expect_t response;
    response = plain();
    response.hit = 1'b1;
    response.index = SLOT_W'(slot);
    response.parity_error = parity_error;
    return response;
  endfunction

  function automatic expect_t at_index(int slot, bit parity_error = 0);
    expect_t response;
    response = plain();
    response.index = SLOT_W'(slot);
    response.parity_error = parity_error;
    return response;
  endfunction

  function automatic expect_t read_back(int slot, logic [WORD_W-1:0] data, bit valid,
                                        bit parity_error = 0);
    expect_t response;
    response = at_index(slot, parity_error);
    response.data = data;
    response.entry_valid = valid;
    return response;
  endfunction

  task automatic write_rule(int slot, int table_id, logic [KEY_WIDTH-1:0] key,
                            logic [KEY_WIDTH-1:0] mask);
    issue(TCAM_WRITE_DATA, slot, word(table_id, key), 1'b0, 0, at_index(slot));
    issue(TCAM_WRITE_MASK_VALID, slot, rule_mask(mask), 1'b0, 0, at_index(slot));
  endtask

  task automatic search(int table_id, logic [KEY_WIDTH-1:0] key, expect_t response);
    issue(TCAM_SEARCH, 0, word(table_id, key), 1'b0, 0, response);
  endtask

  function automatic logic [WORD_W-1:0] half_word(logic tail, int table_id,
                                                   logic [KEY_WIDTH-1:0] key);
    return {tail, 3'(table_id), key};
  endfunction

  // Wide rule at head slot 2i: tail slot written and validated first
  task automatic write_pair(int head, int table_id, logic [KEY_WIDTH-1:0] head_key,
                            logic [KEY_WIDTH-1:0] tail_key, logic [KEY_WIDTH-1:0] head_mask,
                            logic [KEY_WIDTH-1:0] tail_mask);
    issue(TCAM_WRITE_DATA, head + 1, half_word(WORD_TAIL, table_id, tail_key), 1'b0, 0,
          at_index(head + 1));
    issue(TCAM_WRITE_MASK_VALID, head + 1, rule_mask(tail_mask), 1'b0, 0, at_index(head + 1));
    issue(TCAM_WRITE_DATA, head, half_word(WORD_HEAD, table_id, head_key), 1'b0, 0,
          at_index(head));
    issue(TCAM_WRITE_MASK_VALID, head, rule_mask(head_mask), 1'b0, 0, at_index(head));
  endtask

  task automatic load_key(int table_id, logic [KEY_WIDTH-1:0] key, bit bad_parity = 0,
                          bit flagged = 0);
    issue(TCAM_LOAD_KEY, 0, half_word(WORD_HEAD, table_id, key), 1'b0, bad_parity,
          at_index(0, bad_parity || flagged));
  endtask

  task automatic search_wide(int table_id, logic [KEY_WIDTH-1:0] key, expect_t response,
                             bit bad_parity = 0);
    issue(TCAM_SEARCH_WIDE, 0, half_word(WORD_TAIL, table_id, key), 1'b0, bad_parity, response);
  endtask

  task automatic settle();
    repeat (int'(latency) + 3) @(posedge clk);
    if (expected.size() != 0) begin
      errors++;
      $error("%0d responses still expected", expected.size());
    end
  endtask

  task automatic fault(input logic [2:0] kind, input int slot = 0, input logic [1:0] field = 0,
                       input int bit_index = 0, input logic [2:0] op = 0, input bit any_op = 0,
                       input bit perform = 1, input logic [DEVICE_TAG_W-1:0] tag = 0,
                       input int count = 1, input bit index_only = 0);
    @(posedge clk);
    fault_index_only <= index_only;
    fault_kind <= kind;
    fault_slot <= SLOT_W'(slot);
    fault_field <= field;
    fault_bit <= 8'(bit_index);
    fault_op <= op;
    fault_any_op <= any_op;
    fault_perform <= perform;
    fault_tag <= tag;
    fault_count <= 8'(count);
    fault_seq <= fault_seq + 1;
    @(posedge clk);
  endtask

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Empty every slot so that searches start from a known table
  task automatic clear_all();
    for (int slot = 0; slot < SLOTS; slot++)
      issue(TCAM_INVALIDATE, slot, '0, 1'b0, 0, at_index(slot));
    settle();
  endtask

  task automatic run_scenarios();
    logic [KEY_WIDTH-1:0] key;
    logic [KEY_WIDTH-1:0] other;
    logic [KEY_WIDTH-1:0] prefix_mask;
    int fired_before;
    expect_t response;

    key = KEY_WIDTH'(140'h0ABC_DEF0_1234);
    other = KEY_WIDTH'(140'h0ABC_DEF0_9999);
    prefix_mask = {{(KEY_WIDTH - 16) {1'b1}}, 16'h0000};
    clear_all();

    // Search order: lowest matching valid slot of the table
    $display("latency %0d: search order", latency);
    search(2, key, plain());
    write_rule(40, 2, key, '1);
    write_rule(10, 2, key & prefix_mask, prefix_mask);
    write_rule(30, 2, key, '1);
    write_rule(5, 3, key, '1);
    search(2, key, search_hit(10));
    search(2, other, search_hit(10));
    search(3, key, search_hit(5));
    search(4, key, plain());
    issue(TCAM_INVALIDATE, 10, '0, 1'b0, 0, at_index(10));
    search(2, key, search_hit(30));
    search(2, other, plain());

    // An entry that ignores the table bits matches every table
    issue(TCAM_WRITE_DATA, 20, word(0, key), 1'b0, 0, at_index(20));
    issue(TCAM_WRITE_MASK_VALID, 20, {4'b1000, {KEY_WIDTH{1'b1}}}, 1'b0, 0, at_index(20));
    search(2, key, search_hit(20));
    search(6, key, search_hit(20));
    search(3, key, search_hit(5));
    issue(TCAM_INVALIDATE, 20, '0, 1'b0, 0, at_index(20));

    // Reserved bit 143 is compared
    issue(TCAM_SEARCH, 0, word(2, key) | {1'b1, {(WORD_W - 1) {1'b0}}}, 1'b0, 0, plain());

    // Reads return the selected word and the valid bit
    issue(TCAM_READ, 30, '0, WORD_SEL_DATA, 0, read_back(30, word(2, key), 1'b1));
    issue(TCAM_READ, 30, '0, WORD_SEL_MASK, 0, read_back(30, rule_mask('1), 1'b1));
    issue(TCAM_READ, 10, '0, WORD_SEL_MASK, 0, read_back(10, rule_mask(prefix_mask), 1'b0));
    settle();

    // A command with bad parity changes nothing and is flagged
    $display("latency %0d: command parity", latency);
    issue(TCAM_WRITE_DATA, 30, word(2, other), 1'b0, 1, at_index(30, 1));
    issue(TCAM_INVALIDATE, 30, '0, 1'b0, 1, at_index(30, 1));
    issue(TCAM_SEARCH, 0, word(2, key), 1'b0, 1, at_index(0, 1));
    search(2, key, search_hit(30));
    issue(TCAM_READ, 30, '0, WORD_SEL_DATA, 0, read_back(30, word(2, key), 1'b1));
    settle();
    check(parity_discard_count >= 3, "parity discards counted");

    // Stored bit flips give array parity errors on SEARCH and READ only
    $display("latency %0d: stored bit flips", latency);
    fault(KIND_FLIP, 30, FIELD_PARITY);
    search(2, key, search_hit(30, 1));
    issue(TCAM_READ, 30, '0, WORD_SEL_DATA, 0, read_back(30, word(2, key), 1'b1, 1));
    issue(TCAM_READ, 40, '0, WORD_SEL_DATA, 0, read_back(40, word(2, key), 1'b1, 0));
    fault(KIND_FLIP, 30, FIELD_PARITY);
    search(2, key, search_hit(30));
    fault(KIND_FLIP, 30, FIELD_DATA, 3);
    search(2, key, search_hit(40));
    search(2, key ^ KEY_WIDTH'(8), search_hit(30, 1));
    fault(KIND_FLIP, 30, FIELD_DATA, 3);
    fault(KIND_FLIP, 30, FIELD_MASK, 0);
    search(2, key ^ KEY_WIDTH'(1), search_hit(30, 1));
    fault(KIND_FLIP, 30, FIELD_MASK, 0);
    fault(KIND_FLIP, 30, FIELD_VALID);
    search(2, key, search_hit(40));
    issue(TCAM_READ, 30, '0, WORD_SEL_DATA, 0, read_back(30, word(2, key), 1'b0, 1));
    fault(KIND_FLIP, 30, FIELD_VALID);
    search(2, key, search_hit(30));
    peek_slot <= SLOT_W'(30);
    repeat (2) @(posedge clk);
    check(peek_data == word(2, key) && peek_mask == rule_mask('1) && peek_valid && peek_parity_ok,
          "backdoor read of slot 30");
    settle();

    // Forced parity flag, with the op performed or discarded
    $display("latency %0d: forced parity flags", latency);
    fault(KIND_FORCE_PARITY, 0, 0, 0, TCAM_SEARCH, 0, 1);
    issue(TCAM_READ, 30, '0, WORD_SEL_DATA, 0, read_back(30, word(2, key), 1'b1));
    search(2, key, search_hit(30, 1));
    search(2, key, search_hit(30));
    fault(KIND_FORCE_PARITY, 0, 0, 0, TCAM_INVALIDATE, 0, 0);
    issue(TCAM_INVALIDATE, 30, '0, 1'b0, 0, at_index(30, 1));
    search(2, key, search_hit(30));
    fault(KIND_FORCE_PARITY, 0, 0, 0, TCAM_INVALIDATE, 0, 1);
    issue(TCAM_INVALIDATE, 30, '0, 1'b0, 0, at_index(30, 1));
    search(2, key, search_hit(40));
    fault(KIND_FORCE_PARITY, 0, 0, 0, TCAM_SEARCH, 1, 0, 0, 2);
    issue(TCAM_WRITE_DATA, 30, word(2, other), 1'b0, 0, at_index(30, 1));
    search(2, key, at_index(0, 1));
    search(2, key, search_hit(40));
    issue(TCAM_READ, 30, '0, WORD_SEL_DATA, 0, read_back(30, word(2, key), 1'b0));

    // A fault limited to one slot skips ops at other slots
    write_rule(12, 5, key, '1);
    fault(KIND_FORCE_PARITY, 12, 0, 0, TCAM_INVALIDATE, 0, 0, 0, 2, 1);
    issue(TCAM_INVALIDATE, 11, '0, 1'b0, 0, at_index(11));
    issue(TCAM_INVALIDATE, 12, '0, 1'b0, 0, at_index(12, 1));
    issue(TCAM_INVALIDATE, 12, '0, 1'b0, 0, at_index(12, 1));
    search(5, key, search_hit(12));
    issue(TCAM_INVALIDATE, 12, '0, 1'b0, 0, at_index(12));
    search(5, key, plain());
    settle();
    check(fault_pending == 0, "forced faults all fired");

    // Dropped response, corrupted tag and an extra response
    $display("latency %0d: response faults", latency);
    fault(KIND_DROP, 0, 0, 0, TCAM_SEARCH, 0);
    issue(TCAM_READ, 40, '0, WORD_SEL_DATA, 0, read_back(40, word(2, key), 1'b1));
    fired_before = fault_fired_count;
    search(2, key, plain(0));
    search(2, key, search_hit(40));
    settle();
    check(fault_fired_count == fired_before + 1, "drop fired once");
    check(fault_fired_cycle == expected_cycle_of_last_drop(), "drop fired in its command cycle");

    fault(KIND_TAG, 0, 0, 0, TCAM_SEARCH, 0, 1, 5'h11);
    response = search_hit(40);
    response.tag = 5'h11;
    search(2, key, response);
    search(2, key, search_hit(40));
    settle();

    fault(KIND_EXTRA, 0, 0, 0, 0, 0, 1, 5'h0C);
    response = plain();
    response.due = cycle + 1;
    response.tag = 5'h0C;
    expected.push_back(response);
    settle();
    check(fault_pending == 0, "response faults all fired");

    // Faults armed and cleared never fire
    fault(KIND_DROP, 0, 0, 0, 0, 1);
    fault(KIND_CLEAR);
    search(2, key, search_hit(40));
    settle();

    // Back-to-back ops keep their order and latency
    $display("latency %0d: back-to-back ops", latency);
    fork
      begin
        for (int slot = 0; slot < 8; slot++) begin
          cmd_valid <= 1'b1;
          cmd_op <= TCAM_SEARCH;
          cmd_index <= '0;
          cmd_tag <= tag_next;
          cmd_data <= word(2, key);
          cmd_word_sel <= 1'b0;
          cmd_parity <= ^{TCAM_SEARCH, SLOT_W'(0), word(2, key)};
          response = search_hit(40);
          response.due = cycle + 1 + 64'(latency);
          response.tag = tag_next;
          expected.push_back(response);
          tag_next = tag_next + 1;
          @(posedge clk);
        end
        cmd_valid <= 1'b0;
      end
    join
    settle();
  endtask

  // LOAD_KEY and SEARCH_WIDE over aligned slot pairs
  task automatic run_wide_scenarios();
    logic [KEY_WIDTH-1:0] high;
    logic [KEY_WIDTH-1:0] low;
    logic [KEY_WIDTH-1:0] low_mask;
    int fired_before;
    expect_t response;

    high = KEY_WIDTH'(140'h0F00_0000_2001_0DB8);
    low = KEY_WIDTH'(140'h0000_1234_5678_9ABC);
    low_mask = {{(KEY_WIDTH - 32) {1'b1}}, 32'h0000_0000};
    clear_all();

    // Lowest matching pair, both slots valid, each half under its own mask
    $display("latency %0d: pair search order", latency);
    load_key(4, high);
    search_wide(4, low, plain());
    write_pair(40, 4, high, low, '1, '1);
    write_pair(20, 4, high, low & low_mask, '1, low_mask);
    write_pair(30, 4, high, low, '1, '1);
    write_pair(10, 5, high, low, '1, '1);
    load_key(4, high);
    search_wide(4, low, search_hit(20));
    load_key(4, high);
    search_wide(4, low ^ KEY_WIDTH'(16'hFFFF), search_hit(20));
    load_key(5, high);
    search_wide(5, low, search_hit(10));
    load_key(4, high ^ KEY_WIDTH'(1));
    search_wide(4, low, plain());
    load_key(4, high);
    search_wide(4, low ^ {1'b1, {(KEY_WIDTH - 1) {1'b0}}}, plain());

    // A tail invalid or a head invalid takes the pair out
    issue(TCAM_INVALIDATE, 21, '0, 1'b0, 0, at_index(21));
    load_key(4, high);
    search_wide(4, low, search_hit(30));
    issue(TCAM_INVALIDATE, 30, '0, 1'b0, 0, at_index(30));
    load_key(4, high);
    search_wide(4, low, search_hit(40));

    // A narrow SEARCH never matches a tail, a pair never takes a narrow tail
    search(4, low, plain());
    search(4, high, search_hit(20));
    issue(TCAM_WRITE_DATA, 31, word(4, low), 1'b0, 0, at_index(31));
    issue(TCAM_WRITE_MASK_VALID, 31, rule_mask('1), 1'b0, 0, at_index(31));
    issue(TCAM_WRITE_MASK_VALID, 30, rule_mask('1), 1'b0, 0, at_index(30));
    load_key(4, high);
    search_wide(4, low, search_hit(40));
    search(4, low, search_hit(31));

    // An odd slot never heads a pair
    write_rule(11, 4, high, '1);
    issue(TCAM_WRITE_DATA, 12, half_word(WORD_TAIL, 4, low), 1'b0, 0, at_index(12));
    issue(TCAM_WRITE_MASK_VALID, 12, rule_mask('1), 1'b0, 0, at_index(12));
    load_key(4, high);
    search_wide(4, low, search_hit(40));
    settle();

    // The register is consumed by every SEARCH_WIDE; other ops leave it alone
    $display("latency %0d: wide-key register", latency);
    search_wide(4, low, at_index(0, 1));
    load_key(4, high);
    search_wide(4, low, search_hit(40));
    search_wide(4, low, at_index(0, 1));
    load_key(4, high);
    search(4, high, search_hit(11));
    issue(TCAM_READ, 40, '0, WORD_SEL_DATA, 0, read_back(40, half_word(WORD_HEAD, 4, high), 1'b1));
    issue(TCAM_WRITE_DATA, 50, word(6, low), 1'b0, 0, at_index(50));
    issue(TCAM_INVALIDATE, 50, '0, 1'b0, 0, at_index(50));
    search_wide(4, low, search_hit(40));
    load_key(4, high ^ KEY_WIDTH'(1));
    load_key(4, high);
    search_wide(4, low, search_hit(40));

    // Bad command parity: LOAD_KEY empties the register, SEARCH_WIDE consumes it
    load_key(4, high);
    load_key(4, high, 1);
    search_wide(4, low, at_index(0, 1));
    load_key(4, high);
    search_wide(4, low, at_index(0, 1), 1);
    search_wide(4, low, at_index(0, 1));
    settle();

    // SEARCH_WIDE gives the region of both halves; LOAD_KEY keeps only its key
    $display("latency %0d: region from SEARCH_WIDE", latency);
    write_pair(60, 5, high, low, '1, '1);
    load_key(4, high);
    search_wide(5, low, search_hit(60));
    load_key(5, high);
    search_wide(4, low, search_hit(40));
    issue(TCAM_LOAD_KEY, 0, {1'b1, 3'd7, high}, 1'b0, 0, at_index(0));
    search_wide(4, low, search_hit(40));
    issue(TCAM_LOAD_KEY, 0, {1'b1, 3'd5, high}, 1'b0, 0, at_index(0));
    search_wide(5, low, search_hit(60));
    load_key(4, high);
    search_wide(6, low, plain());
    load_key(5, high ^ KEY_WIDTH'(1));
    search_wide(4, low, plain());
    settle();

    // Array parity error in either slot of the returned pair, not in a lower miss
    $display("latency %0d: pair array parity", latency);
    fault(KIND_FLIP, 41, FIELD_PARITY);
    load_key(4, high);
    search_wide(4, low, search_hit(40, 1));
    fault(KIND_FLIP, 41, FIELD_PARITY);
    fault(KIND_FLIP, 40, FIELD_PARITY);
    load_key(4, high);
    search_wide(4, low, search_hit(40, 1));
    fault(KIND_FLIP, 40, FIELD_PARITY);
    load_key(4, high);
    search_wide(4, low, search_hit(40));
    fault(KIND_FLIP, 30, FIELD_PARITY);
    load_key(4, high);
    search_wide(4, low, search_hit(40));
    fault(KIND_FLIP, 30, FIELD_PARITY);
    settle();

    // Forced parity flags on both ops, performed or discarded
    $display("latency %0d: faults on LOAD_KEY and SEARCH_WIDE", latency);
    fired_before = fault_fired_count;
    fault(KIND_FORCE_PARITY, 0, 0, 0, TCAM_LOAD_KEY, 0, 1);
    load_key(4, high, 0, 1);
    search_wide(4, low, search_hit(40));
    fault(KIND_FORCE_PARITY, 0, 0, 0, TCAM_LOAD_KEY, 0, 0);
    load_key(4, high, 0, 1);
    search_wide(4, low, at_index(0, 1));
    fault(KIND_FORCE_PARITY, 0, 0, 0, TCAM_SEARCH_WIDE, 0, 1);
    load_key(4, high);
    search_wide(4, low, search_hit(40, 1));
    search_wide(4, low, at_index(0, 1));
    fault(KIND_FORCE_PARITY, 0, 0, 0, TCAM_SEARCH_WIDE, 0, 0);
    load_key(4, high);
    search_wide(4, low, at_index(0, 1));
    search_wide(4, low, at_index(0, 1));

    // Dropped responses and corrupted tags of both ops
    fault(KIND_DROP, 0, 0, 0, TCAM_LOAD_KEY, 0);
    issue(TCAM_LOAD_KEY, 0, half_word(WORD_HEAD, 4, high), 1'b0, 0, plain(0));
    search_wide(4, low, search_hit(40));
    fault(KIND_DROP, 0, 0, 0, TCAM_SEARCH_WIDE, 0);
    load_key(4, high);
    search_wide(4, low, plain(0));
    search_wide(4, low, at_index(0, 1));
    fault(KIND_TAG, 0, 0, 0, TCAM_LOAD_KEY, 0, 1, 5'h03);
    response = at_index(0);
    response.tag = 5'h03;
    issue(TCAM_LOAD_KEY, 0, half_word(WORD_HEAD, 4, high), 1'b0, 0, response);
    fault(KIND_TAG, 0, 0, 0, TCAM_SEARCH_WIDE, 0, 1, 5'h14);
    response = search_hit(40);
    response.tag = 5'h14;
    search_wide(4, low, response);
    settle();
    check(fault_fired_count == fired_before + 8, "wide op faults fired once each");
    check(fault_pending == 0, "wide op faults all fired");

    // A search fault never fires on the wide ops, nor theirs on a SEARCH
    fault(KIND_FORCE_PARITY, 0, 0, 0, TCAM_SEARCH, 0, 1);
    load_key(4, high);
    search_wide(4, low, search_hit(40));
    search(4, high, search_hit(11, 1));
    fault(KIND_DROP, 0, 0, 0, TCAM_SEARCH_WIDE, 0);
    search(4, high, search_hit(11));
    issue(TCAM_LOAD_KEY, 0, half_word(WORD_HEAD, 4, high), 1'b0, 0, at_index(0));
    search_wide(4, low, plain(0));
    settle();

    // Wide ops back to back with narrow searches between the halves
    $display("latency %0d: wide ops back to back", latency);
    fork
      begin
        for (int step = 0; step < 12; step++) begin
          logic [2:0] op;
          logic [WORD_W-1:0] data;
          op = (step % 3 == 0) ? TCAM_LOAD_KEY : (step % 3 == 1) ? TCAM_SEARCH : TCAM_SEARCH_WIDE;
          data = (op == TCAM_LOAD_KEY) ? half_word(WORD_HEAD, 4, high) :
              (op == TCAM_SEARCH) ? word(4, high) : half_word(WORD_TAIL, 4, low);
          cmd_valid <= 1'b1;
          cmd_op <= op;
          cmd_index <= '0;
          cmd_tag <= tag_next;
          cmd_data <= data;
          cmd_word_sel <= 1'b0;
          cmd_parity <= ^{op, SLOT_W'(0), data};
          response = (op == TCAM_LOAD_KEY) ? at_index(0) : (op == TCAM_SEARCH) ? search_hit(11) :
              search_hit(40);
          response.due = cycle + 1 + 64'(latency);
          response.tag = tag_next;
          expected.push_back(response);
          tag_next = tag_next + 1;
          @(posedge clk);
        end
        cmd_valid <= 1'b0;
      end
    join
    settle();
  endtask

  logic [63:0] last_drop_cycle;
  function automatic logic [63:0] expected_cycle_of_last_drop();
    return last_drop_cycle;
  endfunction

  // Remember the cycle in which a dropped op was sampled
  always @(posedge clk) begin
    if (cmd_valid && device.drop_armed && cmd_op == TCAM_SEARCH) last_drop_cycle = cycle;
  end

  initial begin
    int latencies[3];
    latencies = '{2, 7, 12};
    checks = 0;
    errors = 0;
    tag_next = '0;
    cmd_valid = 1'b0;
    {cmd_op, cmd_index, cmd_tag, cmd_data, cmd_word_sel, cmd_parity} = '0;
    {fault_seq, fault_kind, fault_slot, fault_field, fault_bit, fault_op} = '0;
    {fault_any_op, fault_index_only, fault_perform, fault_tag, fault_count, peek_slot} = '0;
    last_drop_cycle = '0;
    latency = 4'd2;
    repeat (4) @(posedge clk);
    foreach (latencies[i]) begin
      latency = 4'(latencies[i]);
      run_scenarios();
      run_wide_scenarios();
    end
    check(
        search_count > 0 && write_data_count > 0 && write_mask_valid_count > 0 &&
              read_count > 0 && invalidate_count > 0 && load_key_count > 0 && search_wide_count > 0,
        "op counts");
    if (errors != 0) $fatal(1, "%0d of %0d checks failed", errors, checks);
    $display("PASS: %0d checks", checks);
    $finish;
  end

endmodule
