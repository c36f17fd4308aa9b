// Single-port RAM of flops

module atc_ram_1p_flops #(
    parameter  int DEPTH  = 16,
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

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data one cycle after the request
  always_ff @(posedge clk) begin
    if (req) begin
      if (write) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
