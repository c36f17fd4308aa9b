// ECC walk over the RAMs of one owner

module atc_scrub_walk
  import atc_pkg::*;
#(
    parameter atc_walk_ram_e FIRST_RAM = WALK_SHADOW,
    parameter atc_walk_ram_e LAST_RAM = WALK_SHADOW,
    parameter int SLOT_ROWS = atc_pkg::SLOT_COUNT,
    parameter int HANDLE_ROWS = atc_pkg::HANDLE_COUNT,
    parameter int NODE_ROWS = atc_pkg::NODE_COUNT,
    parameter int BAND_ROWS = atc_pkg::REGION_COUNT * atc_pkg::PRIORITY_COUNT
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    atc_walk_if.walker walk
);

  atc_walk_ram_e                  ram_q;
  logic          [WALK_ROW_W-1:0] row_q;
  logic          [WALK_ROW_W-1:0] row_last;
  logic                           request_q;
  logic                           wait_q;
  logic                           accept;
  logic                           finish;

  // Last row of the RAM being walked
  always_comb begin
    unique case (ram_q)
      WALK_SHADOW, WALK_ACTION: row_last = WALK_ROW_W'(SLOT_ROWS - 1);
      WALK_HANDLE: row_last = WALK_ROW_W'(HANDLE_ROWS - 1);
      WALK_TRIE: row_last = WALK_ROW_W'(NODE_ROWS - 1);
      default: row_last = WALK_ROW_W'(BAND_ROWS - 1);
    endcase
  end

  assign accept = walk.req_valid && walk.req_ready;
  assign finish = (wait_q || accept) && walk.rsp_valid;

  // Send one row at a time, holding it until taken and sending the next after the outcome
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_q     <= FIRST_RAM;
      row_q     <= '0;
      request_q <= 1'b0;
      wait_q    <= 1'b0;
    end else begin
      if (accept) begin
        request_q <= 1'b0;
        wait_q    <= !walk.rsp_valid;
      end else if (finish) begin
        wait_q <= 1'b0;
      end

      if (finish) begin
        if (row_q != row_last) begin
          row_q <= row_q + 1'b1;
        end else begin
          row_q <= '0;
          ram_q <= (ram_q == LAST_RAM) ? FIRST_RAM : atc_walk_ram_e'(ram_q + 1'b1);
        end
      end

      if (run && !request_q && !wait_q && !accept) begin
        request_q <= 1'b1;
      end
    end
  end

  // Keep the request low in reset
  assign walk.req_valid = rst_n && request_q;
  assign walk.req_ram   = ram_q;
  assign walk.req_row   = row_q;

  // The owner counts and reports what it found
  logic unused_outcome;
  assign unused_outcome = ^{walk.rsp_corrected, walk.rsp_uncorrectable, walk.rsp_dropped};

endmodule
