// One-read one-write RAM wrapper

module atc_ram_1r1w #(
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

  localparam int FLOP_BITS_MAX = 4096;

  // Small arrays stay as flops
  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops
    atc_ram_1r1w_flops #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_flops (
        .clk  (clk),
        .write(write),
        .waddr(waddr),
        .wdata(wdata),
        .read (read),
        .raddr(raddr),
        .rdata(rdata)
    );
  end else begin : g_macros
    atc_ram_1r1w_macros #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .clk  (clk),
        .write(write),
        .waddr(waddr),
        .wdata(wdata),
        .read (read),
        .raddr(raddr),
        .rdata(rdata)
    );
  end

endmodule
