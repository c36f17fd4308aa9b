// One-read one-write RAM built from SG13G2 two-port SRAM macros

module atc_ram_1r1w_macros #(
    parameter  int DEPTH  = 4096,
    parameter  int WIDTH  = 39,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              read,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // Macro kinds, with words, bits and area in square um from the kit datasheets
  localparam int MACRO_DEPTH = 1024;
  localparam int KIND_COUNT = 2;
  localparam int KIND_1024X32 = 0;
  localparam int KIND_1024X16 = 1;

  function automatic int kind_width(int kind);
    return (kind == KIND_1024X32) ? 32 : 16;
  endfunction

  function automatic int kind_area(int kind);
    return (kind == KIND_1024X32) ? 264167 : 155154;
  endfunction

  // Pick the kind that tiles the array in the least area
  function automatic int pick_kind();
    int best;
    int best_area;
    int area;
    best = 0;
    best_area = 0;
    for (int kind = 0; kind < KIND_COUNT; kind++) begin
      area = ((DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH) *
          ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) * kind_area(kind);
      if (kind == 0 || area < best_area) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int KIND = pick_kind();
  localparam int MACRO_WIDTH = kind_width(KIND);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [MACRO_ADDR_W-1:0]               macro_waddr;
  logic [MACRO_ADDR_W-1:0]               macro_raddr;
  logic [       ROW_W-1:0]               write_row;
  logic [       ROW_W-1:0]               read_row;
  logic [        ROWS-1:0]               row_write;
  logic [        ROWS-1:0]               row_read;
  logic                                  forward_q;
  logic [       WIDTH-1:0]               forward_data_q;
  logic [    PADDED_W-1:0]               padded_wdata;
  logic [        ROWS-1:0][PADDED_W-1:0] row_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // The write port never reads, and columns past WIDTH are written as zero
  logic [        ROWS-1:0][PADDED_W-1:0] write_port_dout;
  logic [    PADDED_W-1:0]               padded_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Split each address into macro row and word
  assign macro_waddr = MACRO_ADDR_W'(waddr);
  assign macro_raddr = MACRO_ADDR_W'(raddr);
  if (ROWS > 1) begin : g_rows
    assign write_row = ROW_W'(waddr >> MACRO_ADDR_W);
    assign read_row  = ROW_W'(raddr >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign write_row = '0;
    assign read_row  = '0;
  end

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      row_write[row] = write && (int'(write_row) == row);
      row_read[row]  = read && (int'(read_row) == row);
    end
  end

  // Hold the written word when a read meets a write of the same address,
  // because the macro's two ports have no collision logic
  always_ff @(posedge clk) begin
    if (read) begin
      forward_q <= write && (waddr == raddr);
    end
    if (read && write && (waddr == raddr)) begin
      forward_data_q <= wdata;
    end
  end

  assign padded_wdata = PADDED_W'(wdata);

  // Macro tiles, rows by address and columns by bit, written on port A and read on port B
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (KIND == KIND_1024X32) begin : g_macro
        RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (row_write[row]),
            .A_WEN      (1'b1),
            .A_REN      (1'b0),
            .A_ADDR     (macro_waddr),
            .A_DIN      (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_DLY      (1'b1),
            .A_DOUT     (write_port_dout[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk),
            .B_MEN      (row_read[row]),
            .B_WEN      (1'b0),
            .B_REN      (1'b1),
            .B_ADDR     (macro_raddr),
            .B_DIN      ('0),
            .B_BM       ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end else if (KIND == KIND_1024X16) begin : g_macro
        RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (row_write[row]),
            .A_WEN      (1'b1),
            .A_REN      (1'b0),
            .A_ADDR     (macro_waddr),
            .A_DIN      (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_DLY      (1'b1),
            .A_DOUT     (write_port_dout[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (clk),
            .B_MEN      (row_read[row]),
            .B_WEN      (1'b0),
            .B_REN      (1'b1),
            .B_ADDR     (macro_raddr),
            .B_DIN      ('0),
            .B_BM       ('0),
            .B_DLY      (1'b1),
            .B_DOUT     (row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end
    end
  end

  // Select the row that was read, or the forwarded write
  if (ROWS > 1) begin : g_read_rows
    logic [ROW_W-1:0] read_row_q;

    // Hold the row of the last read, which selects the read data until the next read
    always_ff @(posedge clk) begin
      if (read) begin
        read_row_q <= read_row;
      end
    end

    assign padded_rdata = row_rdata[read_row_q];
  end else begin : g_read_one_row
    assign padded_rdata = row_rdata[0];
  end
  assign rdata = forward_q ? forward_data_q : padded_rdata[WIDTH-1:0];

endmodule
