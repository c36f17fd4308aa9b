// Protected RAM backdoor, absent on the netlist

// The netlist keeps no RAM wrapper to reach into, so this stands in for the
// testbench's backdoor. Fail every request, so that a test which needs a soft
// error or a dump cannot pass on the netlist.
module atc_tb_ram_access #(
    parameter string DUMP_FILE = "ram_dump.hex"
) (
    input logic clk,

    // Request, taken when seq changes
    input  logic [31:0] seq,
    input  logic [ 1:0] kind,
    input  logic [ 2:0] ram,
    input  logic [15:0] row,
    input  logic [15:0] bit_a,
    input  logic [15:0] bit_b,
    output logic [31:0] done_seq,
    output logic [31:0] width,
    output logic [31:0] depth
);

  initial begin
    done_seq = '0;
    width = '0;
    depth = '0;
  end

  // Refuse each request, then answer it so that the test ends
  always @(negedge clk) begin
    if (seq !== done_seq) begin
      $error("ram access: no backdoor on the netlist (kind %0d, RAM %0d, row %0d)", kind, ram, row);
      done_seq = seq;
    end
  end

endmodule
