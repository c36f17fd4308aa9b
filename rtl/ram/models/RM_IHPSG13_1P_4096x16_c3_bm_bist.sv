// Single-port SG13G2 SRAM macro, 4096 words of 16 bits

module RM_IHPSG13_1P_4096x16_c3_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [11:0] A_ADDR,
    input  logic [15:0] A_DIN,
    input  logic [15:0] A_BM,
    input  logic        A_DLY,
    output logic [15:0] A_DOUT,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [11:0] A_BIST_ADDR,
    input  logic [15:0] A_BIST_DIN,
    input  logic [15:0] A_BIST_BM
);

  localparam int WORDS = 4096;
  localparam int BITS = 16;

  /* verilator lint_off UNUSEDSIGNAL */
  // The BIST port is never driven: the model checks that BIST stays off
  logic unused_bist;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BITS-1:0] unused_dout;

  assign unused_bist = ^{A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN,
                         A_BIST_BM, unused_dout};

  atc_sram_model #(
      .WORDS(WORDS),
      .BITS (BITS)
  ) u_array (
      .a_clk    (A_CLK),
      .a_men    (A_MEN),
      .a_wen    (A_WEN),
      .a_ren    (A_REN),
      .a_addr   (A_ADDR),
      .a_din    (A_DIN),
      .a_bm     (A_BM),
      .a_dly    (A_DLY),
      .a_bist_en(A_BIST_EN),
      .a_dout   (A_DOUT),
      .b_clk    (A_CLK),
      .b_men    (1'b0),
      .b_wen    (1'b0),
      .b_ren    (1'b0),
      .b_addr   ('0),
      .b_din    ('0),
      .b_bm     ('0),
      .b_dly    (1'b1),
      .b_bist_en(1'b0),
      .b_dout   (unused_dout)
  );

endmodule
