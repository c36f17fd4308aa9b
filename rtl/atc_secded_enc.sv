// SECDED encoder

module atc_secded_enc
  import atc_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = atc_secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  // Place data bits at the non-power-of-two positions, then fill check bits and overall parity
  always_comb begin
    logic [CODE_W-1:0] word;
    logic              check;
    int                data_index;
    word = '0;
    data_index = 0;
    for (int position = 1; position < CODE_W; position++) begin
      if ((position & (position - 1)) != 0) begin
        word[position] = data[data_index];
        data_index++;
      end
    end
    for (int bit_index = 0; bit_index < CHECK_W; bit_index++) begin
      check = 1'b0;
      for (int position = 1; position < CODE_W; position++) begin
        if ((position & (1 << bit_index)) != 0) begin
          check ^= word[position];
        end
      end
      word[1<<bit_index] = check;
    end
    word[0] = ^word[CODE_W-1:1];
    code = word;
  end

endmodule
