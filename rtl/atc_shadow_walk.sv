// Shadow ECC walk owner

module atc_shadow_walk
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
    input logic flush_busy,
    input logic flush_request,

           atc_walk_if.owner                    walk,
    output logic                                busy,
    output logic                                active,
    input  atc_region_cfg_t  [REGION_COUNT-1:0] region_cfg,

    output logic                  entry_req,
    output logic                  entry_write,
    output logic [    SLOT_W-1:0] entry_slot,
    output logic [     ROW_W-1:0] entry_wdata,
    input  logic [     ROW_W-1:0] entry_rdata,
    input  logic [WORD_COUNT-1:0] entry_corrected,
    input  logic [WORD_COUNT-1:0] entry_uncorrectable,

    output logic                handle_req,
    output logic                handle_write,
    output logic [HANDLE_W-1:0] handle_index,
    output logic [   MAP_W-1:0] handle_wdata,
    input  logic [   MAP_W-1:0] handle_rdata,
    input  logic                handle_corrected,
    input  logic                handle_uncorrectable,

    input  logic                lookup_read,
    input  logic                action_write,
    input  logic [  SLOT_W-1:0] action_write_slot,
    output logic                action_walk_read,
    output logic                action_walk_write,
    output logic [  SLOT_W-1:0] action_walk_slot,
    output logic [ACTION_W-1:0] action_walk_data,
    input  logic [ACTION_W-1:0] action_rdata,
    input  logic                action_corrected,
    input  logic                action_uncorrectable,

    output logic                action_fault,
    output logic [  SLOT_W-1:0] action_fault_slot,
    output logic                action_fault_region_known,
    output logic [REGION_W-1:0] action_fault_region
);

  typedef enum logic [2:0] {
    W_IDLE,
    W_READ,
    W_DATA,
    W_WRITE,
    W_DONE
  } walk_state_e;

  walk_state_e                  state;
  atc_walk_ram_e                ram_q;
  logic          [  SLOT_W-1:0] slot_q;
  logic          [HANDLE_W-1:0] handle_q;
  logic          [   ROW_W-1:0] row_data_q;
  logic          [   MAP_W-1:0] map_data_q;
  logic          [ACTION_W-1:0] action_data_q;
  logic                         corrected_q;
  logic                         uncorrectable_q;
  logic                         dropped_q;
  logic                         read_corrected;
  logic                         read_uncorrectable;
  logic                         action_read_now;
  logic                         action_write_now;
  logic                         action_overwritten;
  logic                         region_known;
  logic          [REGION_W-1:0] region_id;

  // Let a flush request go first
  assign walk.req_ready = (state == W_IDLE) && init_done && !flush_busy && !flush_request &&
      !pause && rst_n;

  // Lock the entry and handle ports for the whole read, correct and write
  assign busy = (state != W_IDLE) && (ram_q != WALK_ACTION);

  // An action row in flight still holds off a flush, which writes the same bank
  assign active = (state != W_IDLE);

  // Read the bank in a cycle with no lookup read, and write it back in one with no action write
  assign action_read_now = (state == W_READ) && (ram_q == WALK_ACTION) && !lookup_read;
  assign action_write_now = (state == W_WRITE) && (ram_q == WALK_ACTION) && !action_write &&
      corrected_q && !dropped_q;
  assign action_overwritten = action_write && (action_write_slot == slot_q);

  assign entry_req = ((state == W_READ) || ((state == W_WRITE) && corrected_q)) &&
      (ram_q == WALK_SHADOW);
  assign entry_write = (state == W_WRITE);
  assign entry_slot = slot_q;
  assign entry_wdata = row_data_q;

  assign handle_req = ((state == W_READ) || ((state == W_WRITE) && corrected_q)) &&
      (ram_q == WALK_HANDLE);
  assign handle_write = (state == W_WRITE);
  assign handle_index = handle_q;
  assign handle_wdata = map_data_q;

  assign action_walk_read = action_read_now;
  assign action_walk_write = action_write_now;
  assign action_walk_slot = slot_q;
  assign action_walk_data = action_data_q;

  // Pick the outcome of the RAM read
  always_comb begin
    case (ram_q)
      WALK_SHADOW: begin
        read_corrected = entry_corrected != '0;
        read_uncorrectable = entry_uncorrectable != '0;
      end
      WALK_HANDLE: begin
        read_corrected = handle_corrected;
        read_uncorrectable = handle_uncorrectable;
      end
      default: begin
        read_corrected = action_corrected;
        read_uncorrectable = action_uncorrectable;
      end
    endcase
  end

  // Find the enabled region that owns an action slot
  always_comb begin
    region_known = 1'b0;
    region_id = '0;
    for (int index = REGION_COUNT - 1; index >= 0; index--) begin
      if (region_cfg[index].enable && (13'(slot_q) >= 13'(region_cfg[index].base)) &&
          (14'(slot_q) < 14'(region_cfg[index].base) + 14'(region_cfg[index].size))) begin
        region_known = 1'b1;
        region_id = REGION_W'(index);
      end
    end
  end

  assign action_fault = (state == W_DATA) && (ram_q == WALK_ACTION) && action_uncorrectable;
  assign action_fault_slot = slot_q;
  assign action_fault_region_known = region_known;
  assign action_fault_region = region_id;

  // Sequence one row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= W_IDLE;
      ram_q <= WALK_SHADOW;
      slot_q <= '0;
      handle_q <= '0;
      row_data_q <= '0;
      map_data_q <= '0;
      action_data_q <= '0;
      corrected_q <= 1'b0;
      uncorrectable_q <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      case (state)
        W_IDLE: begin
          if (walk.req_valid && walk.req_ready) begin
            ram_q <= walk.req_ram;
            slot_q <= SLOT_W'(walk.req_row);
            handle_q <= HANDLE_W'(walk.req_row);
            corrected_q <= 1'b0;
            uncorrectable_q <= 1'b0;
            dropped_q <= 1'b0;
            state <= W_READ;
          end
        end

        // A write in the read cycle reaches the read through the bank's bypass
        W_READ: begin
          if ((ram_q != WALK_ACTION) || !lookup_read) begin
            state <= W_DATA;
          end
        end

        W_DATA: begin
          row_data_q <= entry_rdata;
          map_data_q <= handle_rdata;
          action_data_q <= action_rdata;
          corrected_q <= read_corrected && !read_uncorrectable;
          uncorrectable_q <= read_uncorrectable;
          dropped_q <= (ram_q == WALK_ACTION) && action_overwritten;
          state <= W_WRITE;
        end

        // Drop the write-back once the shuffler has written the action since the read
        W_WRITE: begin
          if (ram_q != WALK_ACTION) begin
            state <= W_DONE;
          end else if (!corrected_q || dropped_q || action_overwritten) begin
            dropped_q <= corrected_q && (dropped_q || action_overwritten);
            state <= W_DONE;
          end else if (!action_write) begin
            state <= W_DONE;
          end
        end

        default: begin
          state <= W_IDLE;
        end
      endcase
    end
  end

  assign walk.rsp_valid = (state == W_DONE);
  assign walk.rsp_corrected = corrected_q && !dropped_q;
  assign walk.rsp_uncorrectable = uncorrectable_q;
  assign walk.rsp_dropped = dropped_q;

endmodule
