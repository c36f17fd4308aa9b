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

  // Behavioral model, read data one cycle after the request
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
