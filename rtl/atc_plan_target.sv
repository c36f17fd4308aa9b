// Spread placement target

module atc_plan_target
  import atc_pkg::*;
#(
    parameter  int PREFIX_LEN_W = 8,
    parameter  int BASE_W       = 12,
    parameter  int SIZE_W       = 13,
    localparam int BOUND_W      = SIZE_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input logic                    acl,
    input logic [  PRIORITY_W-1:0] rule_priority,
    input logic [PREFIX_LEN_W-1:0] prefix_len,
    input logic [      BASE_W-1:0] base,
    input logic [      SIZE_W-1:0] size,
    input logic [ KEY_WIDTH_W-1:0] key_width,

    output logic               ready,
    output logic [BOUND_W-1:0] target
);

  localparam int WEIGHT_W = (KEY_WIDTH_W > PRIORITY_W) ? KEY_WIDTH_W : PRIORITY_W;
  localparam int SHIFT_W = $clog2(WEIGHT_W + 1);
  localparam int PRODUCT_W = SIZE_W + WEIGHT_W;
  localparam int STAGES = 3;
  localparam int AGE_W = $clog2(STAGES + 1);

  logic [   SIZE_W-1:0] span_q;
  logic [ WEIGHT_W-1:0] weight_q;
  logic [  SHIFT_W-1:0] shift_q;
  logic [PRODUCT_W-1:0] product_q;
  logic [  BOUND_W-1:0] target_q;
  logic [    AGE_W-1:0] age_q;
  logic [  SHIFT_W-1:0] ceil_log2_width;

  // Round the key width up to a power of two, as a shift
  always_comb begin
    ceil_log2_width = '0;
    for (int bit_index = 0; bit_index < KEY_WIDTH_W; bit_index++) begin
      if (((key_width - 1'b1) >> bit_index) != '0) begin
        ceil_log2_width = SHIFT_W'(bit_index + 1);
      end
    end
  end

  // Compute the target one step a cycle
  // Route weight (width-len) over 2^ceil(log2(width)), ACL weight priority over 2^PRIORITY_W
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_q <= '0;
      weight_q <= '0;
      shift_q <= '0;
      product_q <= '0;
      target_q <= '0;
      age_q <= '0;
    end else begin
      span_q <= size - 1'b1;
      if (acl) begin
        weight_q <= WEIGHT_W'(rule_priority);
        shift_q  <= SHIFT_W'(PRIORITY_W);
      end else begin
        weight_q <= (KEY_WIDTH_W'(prefix_len) > key_width) ? '0 :
            WEIGHT_W'(key_width - KEY_WIDTH_W'(prefix_len));
        shift_q <= ceil_log2_width;
      end
      product_q <= span_q * weight_q;
      target_q  <= BOUND_W'(base) + BOUND_W'(product_q >> shift_q);
      if (start) begin
        age_q <= '0;
      end else if (age_q != AGE_W'(STAGES)) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  assign ready  = (age_q == AGE_W'(STAGES));
  assign target = target_q;

endmodule
