// SRAM macro array model

module atc_sram_model #(
    parameter  int WORDS     = 1024,
    parameter  int BITS      = 16,
    parameter  bit TWO_PORTS = 1'b0,
    localparam int ADDR_W    = $clog2(WORDS)
) (
    // Port A
    input  logic              a_clk,
    input  logic              a_men,
    input  logic              a_wen,
    input  logic              a_ren,
    input  logic [ADDR_W-1:0] a_addr,
    input  logic [  BITS-1:0] a_din,
    input  logic [  BITS-1:0] a_bm,
    input  logic              a_dly,
    input  logic              a_bist_en,
    output logic [  BITS-1:0] a_dout,

    // Port B, tied off on single-port macros
    input  logic              b_clk,
    input  logic              b_men,
    input  logic              b_wen,
    input  logic              b_ren,
    input  logic [ADDR_W-1:0] b_addr,
    input  logic [  BITS-1:0] b_din,
    input  logic [  BITS-1:0] b_bm,
    input  logic              b_dly,
    input  logic              b_bist_en,
    output logic [  BITS-1:0] b_dout
);

  logic [BITS-1:0] memory[WORDS];

  // The macro has no collision logic: a write meeting a read or write of the
  // other port at the same row in the same edge leaves unknown data. Each
  // port decodes its operation only on an access, to keep simulation fast.
  function automatic logic known(logic men, logic wen, logic ren, logic [ADDR_W-1:0] addr);
    return !$isunknown({men, wen, ren, addr});
  endfunction

  // Port A
  always @(posedge a_clk) begin
    if (a_men !== 1'b0) begin
      if (a_dly !== 1'b1 || a_bist_en !== 1'b0) begin
        $error("%m: port A accessed with DLY not tied high or BIST enabled");
      end
      if (!known(a_men, a_wen, a_ren, a_addr)) begin
        a_dout <= 'x;
      end else begin
        if (a_wen) begin
          if (TWO_PORTS && b_men === 1'b1 && b_wen === 1'b1 && b_addr == a_addr) begin
            memory[a_addr] <= 'x;
          end else begin
            memory[a_addr] <= (memory[a_addr] & ~a_bm) | (a_din & a_bm);
          end
        end
        if (a_ren) begin
          if (a_wen) begin
            a_dout <= (memory[a_addr] & ~a_bm) | (a_din & a_bm);
          end else if (TWO_PORTS && b_men === 1'b1 && b_wen === 1'b1 && b_addr == a_addr) begin
            a_dout <= 'x;
          end else begin
            a_dout <= memory[a_addr];
          end
        end
      end
    end
  end

  // Port B, only on two-port macros
  if (TWO_PORTS) begin : g_port_b
    always @(posedge b_clk) begin
      if (b_men !== 1'b0) begin
        if (b_dly !== 1'b1 || b_bist_en !== 1'b0) begin
          $error("%m: port B accessed with DLY not tied high or BIST enabled");
        end
        if (!known(b_men, b_wen, b_ren, b_addr)) begin
          b_dout <= 'x;
        end else begin
          if (b_wen) begin
            if (a_men === 1'b1 && a_wen === 1'b1 && a_addr == b_addr) begin
              memory[b_addr] <= 'x;
            end else begin
              memory[b_addr] <= (memory[b_addr] & ~b_bm) | (b_din & b_bm);
            end
          end
          if (b_ren) begin
            if (b_wen) begin
              b_dout <= (memory[b_addr] & ~b_bm) | (b_din & b_bm);
            end else if (a_men === 1'b1 && a_wen === 1'b1 && a_addr == b_addr) begin
              b_dout <= 'x;
            end else begin
              b_dout <= memory[b_addr];
            end
          end
        end
      end
    end
  end else begin : g_one_port
    // Port B of a single-port macro is tied off and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_port_b;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_port_b = ^{b_clk, b_men, b_wen, b_ren, b_addr, b_din, b_bm, b_dly, b_bist_en};
    assign b_dout = '0;
  end

endmodule
