// Single-port RAM built from SG13G2 SRAM macros

module atc_ram_1p_macros #(
    parameter  int DEPTH  = 4096,
    parameter  int WIDTH  = 432,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              req,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Macro kinds, with words, bits and area in square um from the kit datasheets
  localparam int KIND_COUNT = 5;
  localparam int KIND_4096X16 = 0;
  localparam int KIND_4096X8 = 1;
  localparam int KIND_2048X64 = 2;
  localparam int KIND_1024X64 = 3;
  localparam int KIND_1024X16 = 4;

  function automatic int kind_depth(int kind);
    case (kind)
      KIND_4096X16, KIND_4096X8: return 4096;
      KIND_2048X64: return 2048;
      default: return 1024;
    endcase
  endfunction

  function automatic int kind_width(int kind);
    case (kind)
      KIND_4096X8: return 8;
      KIND_2048X64, KIND_1024X64: return 64;
      default: return 16;
    endcase
  endfunction

  function automatic int kind_area(int kind);
    case (kind)
      KIND_4096X16: return 257609;
      KIND_4096X8: return 146413;
      KIND_2048X64: return 491634;
      KIND_1024X64: return 263946;
      default: return 79674;
    endcase
  endfunction

  // Pick the kind that tiles the array in the least area
  function automatic int pick_kind();
    int best;
    int best_area;
    int area;
    best = 0;
    best_area = 0;
    for (int kind = 0; kind < KIND_COUNT; kind++) begin
      area = ((DEPTH + kind_depth(kind) - 1) / kind_depth(kind)) *
          ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
      if (kind == 0 || area < best_area) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int KIND = pick_kind();
  localparam int MACRO_DEPTH = kind_depth(KIND);
  localparam int MACRO_WIDTH = kind_width(KIND);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [MACRO_ADDR_W-1:0]               macro_addr;
  logic [       ROW_W-1:0]               addr_row;
  logic [        ROWS-1:0]               row_req;
  logic [    PADDED_W-1:0]               padded_wdata;
  logic [        ROWS-1:0][PADDED_W-1:0] row_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // Columns past WIDTH in the last macro are written as zero and never read
  logic [    PADDED_W-1:0]               padded_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Split the address into macro row and word
  assign macro_addr = MACRO_ADDR_W'(addr);
  if (ROWS > 1) begin : g_rows
    assign addr_row = ROW_W'(addr >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign addr_row = '0;
  end

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      row_req[row] = req && (int'(addr_row) == row);
    end
  end

  assign padded_wdata = PADDED_W'(wdata);

  // Macro tiles, rows by address and columns by bit
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (KIND == KIND_4096X16) begin : g_macro
        RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (row_req[row]),
            .A_WEN      (write),
            .A_REN      (!write),
            .A_ADDR     (macro_addr),
            .A_DIN      (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_DLY      (1'b1),
            .A_DOUT     (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (KIND == KIND_4096X8) begin : g_macro
        RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (row_req[row]),
            .A_WEN      (write),
            .A_REN      (!write),
            .A_ADDR     (macro_addr),
            .A_DIN      (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_DLY      (1'b1),
            .A_DOUT     (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (KIND == KIND_2048X64) begin : g_macro
        RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (row_req[row]),
            .A_WEN      (write),
            .A_REN      (!write),
            .A_ADDR     (macro_addr),
            .A_DIN      (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_DLY      (1'b1),
            .A_DOUT     (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (KIND == KIND_1024X64) begin : g_macro
        RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (row_req[row]),
            .A_WEN      (write),
            .A_REN      (!write),
            .A_ADDR     (macro_addr),
            .A_DIN      (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_DLY      (1'b1),
            .A_DOUT     (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (KIND == KIND_1024X16) begin : g_macro
        RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (row_req[row]),
            .A_WEN      (write),
            .A_REN      (!write),
            .A_ADDR     (macro_addr),
            .A_DIN      (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_DLY      (1'b1),
            .A_DOUT     (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end
    end
  end

  // Select the row that was read
  if (ROWS > 1) begin : g_read_rows
    logic [ROW_W-1:0] read_row_q;

    // Hold the row of the last read, which selects the read data until the next read
    always_ff @(posedge clk) begin
      if (req && !write) begin
        read_row_q <= addr_row;
      end
    end

    assign padded_rdata = row_rdata[read_row_q];
  end else begin : g_read_one_row
    assign padded_rdata = row_rdata[0];
  end
  assign rdata = padded_rdata[WIDTH-1:0];

endmodule
