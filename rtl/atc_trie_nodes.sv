// Trie node store

module atc_trie_nodes
  import atc_pkg::*;
#(
    parameter  int NODE_COUNT = atc_pkg::NODE_COUNT,
    parameter  int DATA_W     = 256,
    localparam int ADDR_W     = $clog2(NODE_COUNT),
    localparam int WORD_COUNT = (DATA_W + 63) / 64
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  read_req,
    input  logic [    ADDR_W-1:0] read_addr,
    input  logic                  write_req,
    input  logic [    ADDR_W-1:0] write_addr,
    input  logic [    DATA_W-1:0] write_data,
    output logic                  read_valid,
    output logic [    DATA_W-1:0] read_data,
    output logic                  read_corrected,
    output logic                  read_uncorrectable,
    output logic [WORD_COUNT-1:0] word_corrected,
    output logic [WORD_COUNT-1:0] word_uncorrectable
);

  localparam int BANK_COUNT = 2;
  localparam int BANK_DEPTH = NODE_COUNT / BANK_COUNT;
  localparam int ROW_W = ADDR_W - 1;
  localparam int WORD_DATA_W = 64;
  localparam int WORD_CODE_W = WORD_DATA_W + atc_secded_check_w(WORD_DATA_W) + 1;
  localparam int PAD_W = WORD_COUNT * WORD_DATA_W;
  localparam int RAM_W = WORD_COUNT * WORD_CODE_W;

  // Even nodes sit in bank 0 and odd nodes in bank 1, so the flush sweep can
  // read one node and write back another in the same cycle
  logic                             read_bank;
  logic                             write_bank;
  logic                             read_bank_q;
  logic                             data_bank_q;
  logic                             read_macro_q;
  logic                             read_valid_q;
  logic [BANK_COUNT-1:0]            bank_req;
  logic [BANK_COUNT-1:0]            bank_write;
  logic [BANK_COUNT-1:0][ROW_W-1:0] bank_row;
  logic [BANK_COUNT-1:0]            bank_req_q;
  logic [BANK_COUNT-1:0]            bank_write_q;
  logic [BANK_COUNT-1:0][ROW_W-1:0] bank_row_q;
  logic [     RAM_W-1:0]            ram_wdata_q;
  logic [BANK_COUNT-1:0][RAM_W-1:0] bank_rdata;
  logic [     PAD_W-1:0]            write_padded;
  /* verilator lint_off UNUSEDSIGNAL */
  // Pad bits above the node are written as zero and carry no field
  logic [     PAD_W-1:0]            read_padded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     RAM_W-1:0]            ram_wdata;
  logic [     RAM_W-1:0]            ram_rdata;

  // Pad the node to whole 64-bit words
  assign write_padded = PAD_W'(write_data);

  // Encode each word on the way in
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

  // Steer each access to its bank
  assign read_bank  = read_addr[0];
  assign write_bank = write_addr[0];

  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      bank_write[bank] = write_req && (int'(write_bank) == bank);
      bank_req[bank]   = bank_write[bank] || (read_req && (int'(read_bank) == bank));
      bank_row[bank]   = bank_write[bank] ? write_addr[ADDR_W-1:1] : read_addr[ADDR_W-1:1];
    end
  end

  // Register every access next to its bank. A bank's address and request fan
  // out to all of its macros, so no logic may sit between these flops and the pins.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_req_q   <= '0;
      bank_write_q <= '0;
      read_macro_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      bank_req_q   <= bank_req;
      bank_write_q <= bank_write;
      read_macro_q <= read_req;
      read_valid_q <= read_macro_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      if (bank_req[bank]) begin
        bank_row_q[bank] <= bank_row[bank];
      end
    end
    if (write_req) begin
      ram_wdata_q <= ram_wdata;
    end
  end

  // Node RAM banks
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank
    atc_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(RAM_W)
    ) u_ram (
        .clk  (clk),
        .req  (bank_req_q[bank]),
        .write(bank_write_q[bank]),
        .addr (bank_row_q[bank]),
        .wdata(ram_wdata_q),
        .rdata(bank_rdata[bank])
    );
  end

  // Follow the bank of each read to its data
  always_ff @(posedge clk) begin
    if (read_req) begin
      read_bank_q <= read_bank;
    end
    if (read_macro_q) begin
      data_bank_q <= read_bank_q;
    end
  end

  // Decode the bank that was read
  assign ram_rdata = bank_rdata[data_bank_q];
  assign read_valid = read_valid_q;
  assign read_data = read_padded[DATA_W-1:0];
  assign read_corrected = |word_corrected && !(|word_uncorrectable);
  assign read_uncorrectable = |word_uncorrectable;

endmodule
