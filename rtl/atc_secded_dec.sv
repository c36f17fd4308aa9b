// SECDED decoder

module atc_secded_dec
  import atc_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = atc_secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W + 1
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              uncorrectable
);

  logic [CHECK_W-1:0] syndrome;
  logic               parity_odd;

  // Compute the syndrome and overall parity
  always_comb begin
    for (int bit_index = 0; bit_index < CHECK_W; bit_index++) begin
      syndrome[bit_index] = 1'b0;
      for (int position = 1; position < CODE_W; position++) begin
        if ((position & (1 << bit_index)) != 0) begin
          syndrome[bit_index] ^= code[position];
        end
      end
    end
    parity_odd = ^code;
  end

  // Flip the single bit that the syndrome points at
  always_comb begin
    int data_index;
    data_index = 0;
    data = '0;
    for (int position = 1; position < CODE_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        data[data_index] = code[position] ^ (parity_odd && (int'(syndrome) == position));
        data_index++;
      end
    end
  end

  assign corrected = parity_odd;
  assign uncorrectable = !parity_odd && (syndrome != '0);

endmodule
