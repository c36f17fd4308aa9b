// SECDED code formal harness

module atc_secded_formal
  import atc_pkg::*;
#(
    parameter  int DATA_W  = 13,
    localparam int CHECK_W = atc_secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W + 1,
    localparam int POS_W   = $clog2(CODE_W)
) (
    input logic [DATA_W-1:0] data,
    input logic [ POS_W-1:0] pos_one,
    input logic [ POS_W-1:0] pos_two_low,
    input logic [ POS_W-1:0] pos_two_high,
    input logic [ POS_W-1:0] pos_three_low,
    input logic [ POS_W-1:0] pos_three_mid,
    input logic [ POS_W-1:0] pos_three_high
);

  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] flip_one;
  logic [CODE_W-1:0] flip_two;
  logic [CODE_W-1:0] flip_three;

  atc_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data),
      .code(code)
  );

  // Decode the clean word and the word with one, two and three flipped bits
  logic [DATA_W-1:0] clean_data;
  logic              clean_corrected;
  logic              clean_uncorrectable;
  logic [DATA_W-1:0] one_data;
  logic              one_corrected;
  logic              one_uncorrectable;
  logic [DATA_W-1:0] two_data;
  logic              two_corrected;
  logic              two_uncorrectable;
  logic [DATA_W-1:0] three_data;
  logic              three_corrected;
  logic              three_uncorrectable;

  atc_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_clean (
      .code         (code),
      .data         (clean_data),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  atc_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_one (
      .code         (code ^ flip_one),
      .data         (one_data),
      .corrected    (one_corrected),
      .uncorrectable(one_uncorrectable)
  );

  atc_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_two (
      .code         (code ^ flip_two),
      .data         (two_data),
      .corrected    (two_corrected),
      .uncorrectable(two_uncorrectable)
  );

  atc_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec_three (
      .code         (code ^ flip_three),
      .data         (three_data),
      .corrected    (three_corrected),
      .uncorrectable(three_uncorrectable)
  );

  // Flip one, two and three distinct bits anywhere in the codeword, check and parity bits
  // included
  assign flip_one = CODE_W'(1) << pos_one;
  assign flip_two = (CODE_W'(1) << pos_two_low) | (CODE_W'(1) << pos_two_high);
  assign flip_three = (CODE_W'(1) << pos_three_low) | (CODE_W'(1) << pos_three_mid) |
      (CODE_W'(1) << pos_three_high);

  always_comb begin
    assume (32'(pos_one) < CODE_W);
    assume ((pos_two_low < pos_two_high) && (32'(pos_two_high) < CODE_W));
    assume ((pos_three_low < pos_three_mid) && (pos_three_mid < pos_three_high) &&
            (32'(pos_three_high) < CODE_W));
  end

`ifndef COVER_LIMITS
  // A codeword decodes to its data with no flag
  always_comb begin
    a_clean : assert ((clean_data == data) && !clean_corrected && !clean_uncorrectable);
  end

  // One flipped bit is corrected and flagged correctable
  always_comb begin
    a_single : assert ((one_data == data) && one_corrected && !one_uncorrectable);
  end

  // Two flipped bits are flagged uncorrectable and never as corrected
  always_comb begin
    a_double : assert (two_uncorrectable && !two_corrected);
  end
`else
  // Two flipped bits outside the parity bit can leave a syndrome that names a data bit, so
  // without the parity bit they would be taken for one error there and corrupt the data
  always_comb begin
    c_double_aliases :
    cover ((flip_two[0] == 1'b0) && (int'(u_dec_two.syndrome) < CODE_W) &&
                              ((u_dec_two.syndrome & (u_dec_two.syndrome - 1'b1)) != '0));
  end

  // Three flipped bits can read as one corrected error with wrong data
  always_comb begin
    c_triple_miscorrected : cover (three_corrected && !three_uncorrectable && (three_data != data));
  end
`endif

endmodule
