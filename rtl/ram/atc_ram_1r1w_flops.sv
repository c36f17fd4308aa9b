// One-read one-write RAM of flops

module atc_ram_1r1w_flops #(
    parameter  int DEPTH  = 16,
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

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (write) begin
      mem[waddr] <= wdata;
    end
  end

  // Forward a same-cycle write so the read sees the new value
  always_ff @(posedge clk) begin
    if (read) begin
      if (write && (waddr == raddr)) begin
        rdata <= wdata;
      end else begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
