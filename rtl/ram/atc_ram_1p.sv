// Single-port RAM wrapper

module atc_ram_1p #(
    parameter  int DEPTH  = 4096,
    parameter  int WIDTH  = 72,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              req,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int FLOP_BITS_MAX = 4096;

  // Small arrays stay as flops
  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops
    atc_ram_1p_flops #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_flops (
        .clk  (clk),
        .req  (req),
        .write(write),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_macros
    atc_ram_1p_macros #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .clk  (clk),
        .req  (req),
        .write(write),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

endmodule
