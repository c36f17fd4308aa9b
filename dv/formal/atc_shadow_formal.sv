// Shadow ECC walk formal harness

module atc_shadow_formal
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = 16,
    parameter int KEY_WIDTH = 4,
    parameter int FLIP_MAX = 2,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int ENTRY_W       = 1 + REGION_W + HANDLE_W + PRIORITY_W + NODE_W + ACTION_W +
        2 * KEY_WIDTH + 1,
    localparam int WORD_COUNT = (ENTRY_W + 63) / 64,
    localparam int MAP_W = 1 + SLOT_W,
    localparam int MAP_CODE_W = MAP_W + atc_pkg::atc_secded_check_w(MAP_W) + 1,
    localparam int REQUEST_W     = 2 + SLOT_W + 1 + REGION_W + 2 * KEY_WIDTH + ACTION_W +
        HANDLE_W + PRIORITY_W + NODE_W + 1 + 2 + HANDLE_W + 1 + SLOT_W + 1 + REGION_W
) (
    input logic clk,
    input logic rst_n,

    input logic [REQUEST_W-1:0] check_request_bits,
    input logic [REQUEST_W-1:0] shuf_request_bits,
    input logic [REQUEST_W-1:0] scrub_request_bits,

    input logic                               action_wr_valid,
    input logic            [      SLOT_W-1:0] action_wr_slot,
    input logic            [    ACTION_W-1:0] action_wr_action,
    input logic                               action_rd_valid,
    input logic            [      SLOT_W-1:0] action_rd_slot,
    input atc_region_cfg_t [REGION_COUNT-1:0] region_cfg,
    input logic                               walk_req_valid,
    input atc_walk_ram_e                      walk_req_ram,
    input logic            [  WALK_ROW_W-1:0] walk_req_row,
    input logic                               fault_rec_ready,
    input logic            [  MAP_CODE_W-1:0] handle_flip
);

  // Requests on a shadow port
  typedef struct packed {
    logic                  entry_req_valid;
    logic                  entry_req_write;
    logic [SLOT_W-1:0]     entry_req_slot;
    logic                  entry_wr_valid;
    logic [REGION_W-1:0]   entry_wr_region;
    logic [KEY_WIDTH-1:0]  entry_wr_key;
    logic [KEY_WIDTH-1:0]  entry_wr_mask;
    logic [ACTION_W-1:0]   entry_wr_action;
    logic [HANDLE_W-1:0]   entry_wr_handle;
    logic [PRIORITY_W-1:0] entry_wr_priority;
    logic [NODE_W-1:0]     entry_wr_node;
    logic                  entry_wr_tail;
    logic                  handle_req_valid;
    logic                  handle_req_write;
    logic [HANDLE_W-1:0]   handle_req_handle;
    logic                  handle_wr_mapped;
    logic [SLOT_W-1:0]     handle_wr_slot;
    logic                  flush_req_valid;
    logic [REGION_W-1:0]   flush_req_region;
  } shadow_request_t;

  shadow_request_t check_request;
  shadow_request_t shuf_request;
  shadow_request_t scrub_request;

  assign check_request = check_request_bits;
  assign shuf_request  = shuf_request_bits;
  assign scrub_request = scrub_request_bits;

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
  atc_walk_if walk ();
  atc_fault_if fault ();

  // Drive every port input from free inputs
  `define ATC_DRIVE_SHADOW_PORT(port, request) \
  assign port.entry_req_valid = request.entry_req_valid; \
  assign port.entry_req_write = request.entry_req_write; \
  assign port.entry_req_slot = request.entry_req_slot; \
  assign port.entry_wr_valid = request.entry_wr_valid; \
  assign port.entry_wr_region = request.entry_wr_region; \
  assign port.entry_wr_key = request.entry_wr_key; \
  assign port.entry_wr_mask = request.entry_wr_mask; \
  assign port.entry_wr_action = request.entry_wr_action; \
  assign port.entry_wr_handle = request.entry_wr_handle; \
  assign port.entry_wr_priority = request.entry_wr_priority; \
  assign port.entry_wr_node = request.entry_wr_node; \
  assign port.entry_wr_tail = request.entry_wr_tail; \
  assign port.handle_req_valid = request.handle_req_valid; \
  assign port.handle_req_write = request.handle_req_write; \
  assign port.handle_req_handle = request.handle_req_handle; \
  assign port.handle_wr_mapped = request.handle_wr_mapped; \
  assign port.handle_wr_slot = request.handle_wr_slot; \
  assign port.flush_req_valid = request.flush_req_valid; \
  assign port.flush_req_region = request.flush_req_region;

  `ATC_DRIVE_SHADOW_PORT(check_port, check_request)
  `ATC_DRIVE_SHADOW_PORT(shuf_port, shuf_request)
  `ATC_DRIVE_SHADOW_PORT(scrub_port, scrub_request)
  `undef ATC_DRIVE_SHADOW_PORT

  assign action.wr_valid  = action_wr_valid;
  assign action.wr_slot   = action_wr_slot;
  assign action.wr_action = action_wr_action;
  assign action.rd_valid  = action_rd_valid;
  assign action.rd_slot   = action_rd_slot;

  // Drive the region, walk and fault ports
  atc_formal_ctrl u_ctrl (
      .region_cfg     (region_cfg),
      .walk_req_valid (walk_req_valid),
      .walk_req_ram   (walk_req_ram),
      .walk_req_row   (walk_req_row),
      .fault_rec_ready(fault_rec_ready),
      .region         (region.csr),
      .walk           (walk.walker),
      .fault          (fault.sink)
  );

  atc_shadow #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .check_port(check_port.server),
      .shuf_port (shuf_port.server),
      .scrub_port(scrub_port.server),
      .walk      (walk.owner),
      .action    (action.bank),
      .region    (region.unit),
      .init      (init.shadow),
      .fault     (fault.source)
  );

  // Start from reset
  logic first_cycle;

  atc_formal_start u_start (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle(first_cycle)
  );

  // Codes of the walk's and the flush's idle states, which the proof tool cannot name across the
  // hierarchy
  localparam logic [2:0] WALK_IDLE = 3'd0;
  localparam logic [2:0] WALK_DATA = 3'd2;
  localparam logic [2:0] WALK_WRITE = 3'd3;
  localparam logic [1:0] FLUSH_IDLE = 2'd0;

  // Pick one entry row, one handle row and one action row to watch, constant over the run
  logic [  SLOT_W-1:0] watch_slot;
  logic [HANDLE_W-1:0] watch_handle;

  always_ff @(posedge clk) begin
    watch_slot   <= watch_slot;
    watch_handle <= watch_handle;
  end

  // Allow soft errors of at most FLIP_MAX bits in a read of the handle map
  logic [MAP_CODE_W-1:0] flip_rest;

  assign flip_rest = handle_flip & (handle_flip - 1'b1);

  always_comb begin
    if (FLIP_MAX < 2) begin
      assume (flip_rest == '0);
    end else begin
      assume ((flip_rest & (flip_rest - 1'b1)) == '0);
    end
  end

  // Keep the newest data written to the watched entry row, where the start-up sweep writes zero
  localparam int ROW_W = WORD_COUNT * 64;

  logic             entry_write;
  logic             entry_read;
  logic [ROW_W-1:0] entry_data_q;
  logic             entry_read_q;

  assign entry_write = u_dut.u_entry.ram_req && u_dut.u_entry.ram_write &&
      (u_dut.u_entry.ram_addr == watch_slot);
  assign entry_read = u_dut.u_entry.ram_req && !u_dut.u_entry.ram_write &&
      (u_dut.u_entry.ram_addr == watch_slot);

  always_ff @(posedge clk) begin
    if (entry_write) begin
      entry_data_q <= u_dut.u_entry.sweep_write ? '0 : u_dut.u_entry.write_data;
    end
    entry_read_q <= entry_read;
  end

  // Keep the newest codeword written to the watched handle row
  logic                  handle_write;
  logic                  handle_read;
  logic [MAP_CODE_W-1:0] handle_code_q;
  logic                  handle_read_q;
  logic                  handle_written_q;

  assign handle_write = u_dut.u_handle.ram_req && u_dut.u_handle.ram_write &&
      (u_dut.u_handle.ram_addr == watch_handle);
  assign handle_read = u_dut.u_handle.ram_req && !u_dut.u_handle.ram_write &&
      (u_dut.u_handle.ram_addr == watch_handle);

  always_ff @(posedge clk) begin
    if (handle_write) begin
      handle_code_q <= u_dut.u_handle.ram_wdata;
      handle_written_q <= 1'b1;
    end
    handle_read_q <= handle_read;
  end

  // Keep the newest data written to the watched action row, where the sweep and a flush write
  // zero. A read in the cycle of a write to the same row returns the new data, as the bank's
  // bypass does.
  logic                action_write;
  logic                action_read;
  logic [ACTION_W-1:0] action_write_data;
  logic [ACTION_W-1:0] action_data_q;
  logic [ACTION_W-1:0] action_read_data_q;
  logic                action_read_q;

  assign action_write = u_dut.u_action.ram_write && (u_dut.u_action.ram_waddr == watch_slot);
  assign action_read = u_dut.u_action.ram_read && (u_dut.u_action.ram_raddr == watch_slot);
  assign action_write_data = (u_dut.u_action.sweep_write ||
      (!action.wr_valid && u_dut.u_action.flush_write)) ? '0 : u_dut.u_action.write_action;

  always_ff @(posedge clk) begin
    if (action_write) begin
      action_data_q <= action_write_data;
    end
    action_read_q <= action_read;
    action_read_data_q <= action_write ? action_write_data : action_data_q;
  end

  // The RAMs power up with any contents
  initial begin
    handle_written_q = 1'b0;
  end

  // Decode the stored handle word, for the helpers below
  logic             handle_code_corrected;
  logic             handle_code_uncorrectable;
  logic [MAP_W-1:0] handle_code_data;

  atc_secded_dec #(
      .DATA_W(MAP_W)
  ) u_handle_dec (
      .code         (handle_code_q),
      .data         (handle_code_data),
      .corrected    (handle_code_corrected),
      .uncorrectable(handle_code_uncorrectable)
  );

  // Reads of the watched handle row return the stored word with soft errors. The walk sees the
  // entry and action rows as decoded, either as written or marked uncorrectable.
  always_comb begin
    for (int word = 0; word < WORD_COUNT; word++) begin
      if (entry_read_q && !u_dut.u_walk.entry_uncorrectable[word]) begin
        assume (u_dut.u_walk.entry_rdata[word*64+:64] == entry_data_q[word*64+:64]);
      end
    end
    if (handle_read_q) begin
      assume (u_dut.u_handle.ram_rdata == (handle_code_q ^ handle_flip));
    end
    if (action_read_q && !u_dut.u_walk.action_uncorrectable) begin
      assume (u_dut.u_walk.action_rdata == action_read_data_q);
    end
  end

  // Write-backs of the walk as they reach each RAM
  logic entry_walk_write;
  logic handle_walk_write;
  logic action_walk_write;

  assign entry_walk_write = entry_write && u_dut.walk_entry_req && u_dut.walk_entry_write &&
      !u_dut.flush_busy && !u_dut.sweep_entry;
  assign handle_walk_write = handle_write && u_dut.walk_handle_req && u_dut.walk_handle_write &&
      !u_dut.flush_busy && !u_dut.sweep_handle;
  assign action_walk_write = action_write && u_dut.walk_action_write &&
      !u_dut.u_action.sweep_write && !action.wr_valid &&
      !u_dut.u_action.flush_write;

  // Helper for induction, in reset too: every write stores a whole codeword
  always_comb begin
    if (handle_written_q) begin
      assert (!handle_code_corrected && !handle_code_uncorrectable);
    end
  end

  // The walk is on a watched row
  logic walk_on_row;

  always_comb begin
    case (u_dut.u_walk.ram_q)
      WALK_SHADOW, WALK_ACTION: walk_on_row = u_dut.u_walk.slot_q == watch_slot;
      WALK_HANDLE: walk_on_row = u_dut.u_walk.handle_q == watch_handle;
      default: walk_on_row = 1'b0;
    endcase
  end

  // Properties
  always_comb begin
    if (!first_cycle && rst_n) begin
      // A write-back of the walk writes the newest codeword of its row, so it never undoes a
      // newer write
      if (entry_walk_write) begin
        a_entry_walk_newest : assert (u_dut.u_entry.write_data == entry_data_q);
      end
      if (handle_walk_write) begin
        a_handle_walk_newest : assert (u_dut.u_handle.ram_wdata == handle_code_q);
      end
      if (action_walk_write) begin
        a_action_walk_newest : assert (u_dut.u_action.write_action == action_data_q);
      end

      // Helper for induction: the start-up sweep writes every row before the walk runs
      if (u_dut.init_done_q || (32'(u_dut.sweep_index_q) > 32'(watch_handle))) begin
        assert (handle_written_q);
      end

      // Helpers for induction: the walk runs only after the start-up sweep
      assert (u_dut.init_done_q == !u_dut.sweep_active_q);
      if (u_dut.u_walk.state != WALK_IDLE) begin
        assert (u_dut.init_done_q && !u_dut.sweep_active_q);
      end

      // Helpers for induction: the walk reads its row in the cycle before it takes the data,
      // and holds the newest data of the row until its write-back
      if (walk_on_row && (u_dut.u_walk.state == WALK_DATA)) begin
        case (u_dut.u_walk.ram_q)
          WALK_SHADOW: assert (entry_read_q);
          WALK_HANDLE: assert (handle_read_q);
          WALK_ACTION: assert (action_read_q);
          default: begin
          end
        endcase
      end
      if (walk_on_row && (u_dut.u_walk.state == WALK_WRITE) && u_dut.u_walk.corrected_q &&
          !u_dut.u_walk.dropped_q) begin
        case (u_dut.u_walk.ram_q)
          WALK_SHADOW: assert (u_dut.u_walk.row_data_q == entry_data_q);
          WALK_HANDLE: assert (u_dut.u_walk.map_data_q == handle_code_data);
          WALK_ACTION: assert (u_dut.u_walk.action_data_q == action_data_q);
          default: begin
          end
        endcase
      end

      // Helper for induction: a flush and the walk never run together
      if (u_dut.u_walk.state != WALK_IDLE) begin
        assert (u_dut.u_flush.state == FLUSH_IDLE);
      end
    end
  end

endmodule
