// Trie node store

module atc_trie_nodes
  import atc_pkg::*;
#(
    parameter  int NODE_COUNT = atc_pkg::NODE_COUNT,
    parameter  int DATA_W     = 256,
    localparam int ADDR_W     = $clog2(NODE_COUNT)
) (
    input  logic              clk,
    input  logic              req,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [DATA_W-1:0] wdata,
    output logic [DATA_W-1:0] rdata,
    output logic              uncorrectable
);

  localparam int WORD_DATA_W = 64;
  localparam int WORD_CODE_W = WORD_DATA_W + atc_secded_check_w(WORD_DATA_W) + 1;
  localparam int WORD_COUNT = (DATA_W + WORD_DATA_W - 1) / WORD_DATA_W;
  localparam int PAD_W = WORD_COUNT * WORD_DATA_W;
  localparam int RAM_W = WORD_COUNT * WORD_CODE_W;

  logic [     PAD_W-1:0] write_padded;
  /* verilator lint_off UNUSEDSIGNAL */
  // Pad bits above the node are written as zero and carry no field
  logic [     PAD_W-1:0] read_padded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     RAM_W-1:0] ram_wdata;
  logic [     RAM_W-1:0] ram_rdata;
  logic [WORD_COUNT-1:0] word_uncorrectable;
  /* verilator lint_off UNUSEDSIGNAL */
  // Single-bit errors are corrected on read and need no further action here
  logic [WORD_COUNT-1:0] word_corrected;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pad the node to whole 64-bit words
  assign write_padded = PAD_W'(wdata);

  // Encode and decode each word
  for (genvar word = 0; word < WORD_COUNT; word++) begin : g_word
    atc_secded_enc #(
        .DATA_W(WORD_DATA_W)
    ) u_enc (
        .data(write_padded[word*WORD_DATA_W+:WORD_DATA_W]),
        .code(ram_wdata[word*WORD_CODE_W+:WORD_CODE_W])
    );

    atc_secded_dec #(
        .DATA_W(WORD_DATA_W)
    ) u_dec (
        .code         (ram_rdata[word*WORD_CODE_W+:WORD_CODE_W]),
        .data         (read_padded[word*WORD_DATA_W+:WORD_DATA_W]),
        .corrected    (word_corrected[word]),
        .uncorrectable(word_uncorrectable[word])
    );
  end

  // Node RAM
  atc_ram_1p #(
      .DEPTH(NODE_COUNT),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .req  (req),
      .write(write),
      .addr (addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign rdata = read_padded[DATA_W-1:0];
  assign uncorrectable = |word_uncorrectable;

endmodule
