// Scrub reported-slot memory

module atc_scrub_note
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    input atc_region_cfg_t [REGION_COUNT-1:0] cfg,
    input logic            [REGION_COUNT-1:0] degraded,

    // Slot at the head of the compare, and its update at retire
    input  logic              query_slot_valid,
    input  logic [SLOT_W-1:0] query_slot,
    output logic              noted,
    input  logic              update,
    input  logic              update_noted,

    // A clear is pending or running
    output logic clear_busy
);

  localparam int ROW_BITS = (SLOT_COUNT < 64) ? SLOT_COUNT : 64;
  localparam int ROW_COUNT = SLOT_COUNT / ROW_BITS;
  localparam int ROW_W = (ROW_COUNT > 1) ? $clog2(ROW_COUNT) : 1;
  localparam int END_W = 14;

  logic [  SLOT_COUNT-1:0]               noted_q;
  logic [REGION_COUNT-1:0]               degraded_q;
  logic [REGION_COUNT-1:0]               recovered;
  logic [REGION_COUNT-1:0]               pending_q;
  logic                                  walking_q;
  logic [    REGION_W-1:0]               walk_region_q;
  logic [       ROW_W-1:0]               walk_row_q;
  logic                                  walk_last;
  logic                                  pick_valid;
  logic [    REGION_W-1:0]               pick_region;
  logic [    ROW_BITS-1:0]               row_clear;
  logic [   ROW_COUNT-1:0][ROW_BITS-1:0] noted_rows;

  // Find regions that just left degraded
  assign recovered = degraded_q & ~degraded;

  always_comb begin
    pick_valid  = 1'b0;
    pick_region = '0;
    for (int r = REGION_COUNT - 1; r >= 0; r--) begin
      if (pending_q[r]) begin
        pick_valid  = 1'b1;
        pick_region = REGION_W'(r);
      end
    end
  end

  // Mark the bits of the row under the walk that fall in the region's range
  always_comb begin
    for (int b = 0; b < ROW_BITS; b++) begin
      row_clear[b] = (END_W'(walk_row_q) * END_W'(ROW_BITS) + END_W'(b) >=
                      END_W'(cfg[walk_region_q].base)) &&
          (END_W'(walk_row_q) * END_W'(ROW_BITS) + END_W'(b) <
           END_W'(cfg[walk_region_q].base) + END_W'(cfg[walk_region_q].size));
    end
  end

  assign walk_last = walk_row_q == ROW_W'(ROW_COUNT - 1);

  // Clear a recovered region's slots one row per cycle, one region at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      degraded_q <= '0;
      pending_q <= '0;
      walking_q <= 1'b0;
      walk_region_q <= '0;
      walk_row_q <= '0;
    end else begin
      degraded_q <= degraded;
      if (walking_q) begin
        walk_row_q <= walk_last ? '0 : walk_row_q + 1'b1;
        if (walk_last) begin
          walking_q <= 1'b0;
        end
      end else if (pick_valid) begin
        walking_q <= 1'b1;
        walk_region_q <= pick_region;
        walk_row_q <= '0;
      end
      pending_q <= (pending_q & ~((!walking_q && pick_valid) ?
          (REGION_COUNT'(1) << pick_region) : '0)) | recovered;
    end
  end

  // Reported bits, set or cleared as each slot retires
  assign noted_rows = noted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noted_q <= '0;
    end else begin
      if (walking_q) begin
        noted_q[walk_row_q*ROW_BITS+:ROW_BITS] <= noted_rows[walk_row_q] & ~row_clear;
      end
      if (update) begin
        noted_q[query_slot] <= update_noted;
      end
    end
  end

  assign noted = query_slot_valid && noted_q[query_slot];
  assign clear_busy = walking_q || (pending_q != '0) || (recovered != '0);

endmodule
