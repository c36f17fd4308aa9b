// Formal start from reset

module atc_formal_start (
    input  logic clk,
    input  logic rst_n,
    output logic first_cycle
);

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign first_cycle = first_q;

  // Hold reset in the first cycle
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

endmodule
