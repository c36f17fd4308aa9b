// Shadow region flush sweeps

module atc_shadow_flush
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter  int WORD_COUNT = 6,
    localparam int SLOT_W     = $clog2(SLOT_COUNT),
    localparam int ROW_W      = WORD_COUNT * 64,
    localparam int MAP_W      = 1 + SLOT_W
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic pause,
    input logic walk_active,

    input  logic                               req_valid,
    output logic                               req_ready,
    input  logic            [    REGION_W-1:0] req_region,
    output logic                               rsp_valid,
    output logic                               rsp_rebuilt,
    input  atc_region_cfg_t [REGION_COUNT-1:0] region_cfg,
    output logic                               busy,

    output logic                  entry_req,
    output logic                  entry_write,
    output logic [    SLOT_W-1:0] entry_slot,
    output logic [     ROW_W-1:0] entry_wdata,
    input  logic [WORD_COUNT-1:0] entry_uncorrectable,
    input  logic                  entry_valid,
    input  logic [  HANDLE_W-1:0] entry_handle,

    output logic                handle_req,
    output logic                handle_write,
    output logic [HANDLE_W-1:0] handle_index,
    output logic [   MAP_W-1:0] handle_wdata,
    input  logic [   MAP_W-1:0] handle_rdata,
    input  logic                handle_uncorrectable,

    input  logic              action_busy,
    output logic              action_write,
    output logic [SLOT_W-1:0] action_slot
);

  localparam int SLOT_END_W = SLOT_W + 2;
  localparam logic [SLOT_END_W-1:0] SLOT_END = SLOT_END_W'(SLOT_COUNT);

  typedef enum logic [1:0] {
    F_IDLE,
    F_HANDLES,
    F_ENTRIES,
    F_DONE
  } flush_state_e;

  typedef struct packed {
    logic              mapped;
    logic [SLOT_W-1:0] slot;
  } map_t;

  flush_state_e                  state;
  logic         [SLOT_END_W-1:0] range_lo_q;
  logic         [SLOT_END_W-1:0] range_hi_q;
  logic                          rebuilt_q;
  logic         [SLOT_END_W-1:0] request_lo;
  logic         [SLOT_END_W-1:0] request_hi;

  // Handle sweep
  logic         [  HANDLE_W-1:0] handle_next_q;
  logic                          handle_issued_q;
  logic                          handle_read;
  logic                          handle_read_q;
  logic         [  HANDLE_W-1:0] handle_read_index_q;
  logic                          check_q;
  logic         [  HANDLE_W-1:0] check_index_q;
  map_t                          check_map_q;
  logic                          check_uncorrectable_q;
  logic                          check_in_range;
  logic                          handle_clear;

  // Entry sweep
  logic         [    SLOT_W-1:0] slot_next_q;
  logic         [    SLOT_W-1:0] slot_last_q;
  logic                          slot_issued_q;
  logic                          slot_in_range;
  logic                          entry_read;
  logic                          entry_issue;
  logic                          entry_read_q;
  logic         [    SLOT_W-1:0] entry_read_slot_q;
  logic                          entry_clear_q;
  logic         [    SLOT_W-1:0] entry_clear_slot_q;
  logic                          rebuild_write;
  logic                          rebuild_q;
  logic         [  HANDLE_W-1:0] rebuild_handle_q;
  logic         [    SLOT_W-1:0] rebuild_slot_q;

  // Take the region's range, clipped to the slots that exist
  always_comb begin
    request_lo = SLOT_END_W'(region_cfg[req_region].base);
    request_hi = request_lo + SLOT_END_W'(region_cfg[req_region].size);
    if (request_lo > SLOT_END) begin
      request_lo = SLOT_END;
    end
    if (request_hi > SLOT_END) begin
      request_hi = SLOT_END;
    end
  end

  assign req_ready = (state == F_IDLE) && init_done && !walk_active && rst_n;
  assign busy = (state != F_IDLE);
  assign rsp_valid = (state == F_DONE);
  assign rsp_rebuilt = rebuilt_q;

  // Check the handle word registered after its read, and clear it in the same cycle.
  // The range check straight after the read missed the clock.
  assign check_in_range = check_map_q.mapped &&
      (SLOT_END_W'(check_map_q.slot) >= range_lo_q) && (SLOT_END_W'(check_map_q.slot) < range_hi_q);
  assign handle_clear = check_q && (check_uncorrectable_q || check_in_range);

  // Read one handle word per cycle, giving way to a clear of the one before
  assign handle_read = (state == F_HANDLES) && !handle_clear && !handle_issued_q && !pause;

  // Visit one slot per cycle, giving way to a rewrite of an unreadable entry, and in the range
  // to a shuffler action write, since the bank has one write port
  assign slot_in_range = (SLOT_END_W'(slot_next_q) >= range_lo_q) &&
      (SLOT_END_W'(slot_next_q) < range_hi_q);
  assign entry_issue = (state == F_ENTRIES) && !entry_clear_q && !slot_issued_q && !pause &&
      !(slot_in_range && action_busy);
  assign entry_read = entry_issue && !slot_in_range;

  // Clear the action word of each slot in the range along with its entry
  assign action_write = entry_issue && slot_in_range;
  assign action_slot = slot_next_q;

  // A valid entry outside the range with clean words names its handle again. Write the
  // handle a cycle after the entry read, since the read, its decode and the handle
  // write missed the clock in one cycle.
  assign rebuild_write = entry_read_q && (entry_uncorrectable == '0) && entry_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rebuild_q <= 1'b0;
      rebuild_handle_q <= '0;
      rebuild_slot_q <= '0;
    end else begin
      rebuild_q <= rebuild_write;
      rebuild_handle_q <= entry_handle;
      rebuild_slot_q <= entry_read_slot_q;
    end
  end

  // Drive the entry RAM
  always_comb begin
    entry_req   = entry_clear_q || entry_issue;
    entry_write = entry_clear_q || (entry_issue && slot_in_range);
    entry_slot  = entry_clear_q ? entry_clear_slot_q : slot_next_q;
    entry_wdata = '0;
  end

  // Drive the handle map RAM
  always_comb begin
    map_t rebuilt;
    rebuilt.mapped = 1'b1;
    rebuilt.slot = rebuild_slot_q;
    handle_req = handle_clear || handle_read || rebuild_q;
    handle_write = handle_clear || rebuild_q;
    handle_index = handle_next_q;
    handle_wdata = '0;
    if (handle_clear) begin
      handle_index = check_index_q;
    end else if (rebuild_q) begin
      handle_index = rebuild_handle_q;
      handle_wdata = rebuilt;
    end
  end

  // Sequence the two sweeps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= F_IDLE;
      range_lo_q <= '0;
      range_hi_q <= '0;
      rebuilt_q <= 1'b0;
      handle_next_q <= '0;
      handle_issued_q <= 1'b0;
      handle_read_q <= 1'b0;
      handle_read_index_q <= '0;
      check_q <= 1'b0;
      check_index_q <= '0;
      check_map_q <= '0;
      check_uncorrectable_q <= 1'b0;
      slot_next_q <= '0;
      slot_last_q <= '0;
      slot_issued_q <= 1'b0;
      entry_read_q <= 1'b0;
      entry_read_slot_q <= '0;
      entry_clear_q <= 1'b0;
      entry_clear_slot_q <= '0;
    end else begin
      handle_read_q <= handle_read;
      handle_read_index_q <= handle_next_q;
      entry_read_q <= entry_read;
      entry_read_slot_q <= slot_next_q;

      // Clear a handle that maps into the range, and rewrite one that cannot be read
      check_q <= handle_read_q;
      check_index_q <= handle_read_index_q;
      check_map_q <= map_t'(handle_rdata);
      check_uncorrectable_q <= handle_uncorrectable;
      if (handle_read_q && handle_uncorrectable) begin
        rebuilt_q <= 1'b1;
      end

      // Rewrite an unreadable entry met outside the range
      entry_clear_q <= entry_read_q && (entry_uncorrectable != '0);
      entry_clear_slot_q <= entry_read_slot_q;
      if (entry_read_q && (entry_uncorrectable != '0)) begin
        rebuilt_q <= 1'b1;
      end

      if (handle_read) begin
        handle_next_q   <= handle_next_q + 1'b1;
        handle_issued_q <= (handle_next_q == HANDLE_W'(HANDLE_COUNT - 1));
      end
      if (entry_issue) begin
        slot_next_q   <= slot_next_q + 1'b1;
        slot_issued_q <= (slot_next_q == slot_last_q);
      end

      case (state)
        F_IDLE: begin
          if (req_valid && req_ready) begin
            range_lo_q <= request_lo;
            range_hi_q <= request_hi;
            rebuilt_q <= 1'b0;
            handle_next_q <= '0;
            handle_issued_q <= 1'b0;
            state <= F_HANDLES;
          end
        end

        // Walk the whole entry RAM only when a handle word has to be rebuilt
        F_HANDLES: begin
          if (handle_issued_q && !handle_read_q && !handle_clear) begin
            if (rebuilt_q) begin
              slot_next_q <= '0;
              slot_last_q <= SLOT_W'(SLOT_COUNT - 1);
              slot_issued_q <= 1'b0;
              state <= F_ENTRIES;
            end else if (range_hi_q > range_lo_q) begin
              slot_next_q <= SLOT_W'(range_lo_q);
              slot_last_q <= SLOT_W'(range_hi_q - 1'b1);
              slot_issued_q <= 1'b0;
              state <= F_ENTRIES;
            end else begin
              state <= F_DONE;
            end
          end
        end

        F_ENTRIES: begin
          if (slot_issued_q && !entry_read_q && !entry_clear_q && !rebuild_q) begin
            state <= F_DONE;
          end
        end

        default: begin
          state <= F_IDLE;
        end
      endcase
    end
  end

endmodule
