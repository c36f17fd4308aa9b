// Ring entry address

module atc_cmdq_addr
  import atc_pkg::*;
#(
    localparam int LOG2_W = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [  AXI_ADDR_W-1:0] base,
    input  logic [      LOG2_W-1:0] log2_size,
    input  logic [RING_INDEX_W-1:0] index,
    output logic [  AXI_ADDR_W-1:0] addr
);

  localparam int ENTRY_SHIFT = $clog2(DESC_W / 8);
  localparam int LOW_W = RING_INDEX_W + ENTRY_SHIFT;
  localparam int MID_W = (AXI_ADDR_W - LOW_W) / 2;
  localparam int TOP_W = AXI_ADDR_W - LOW_W - MID_W;
  localparam int TOP_LSB = LOW_W + MID_W;

  // Ring copies, with the upper base in two incremented halves
  logic [RING_INDEX_W-1:0] entry_mask_q;
  logic [       LOW_W-1:0] base_low_q;
  logic [       MID_W-1:0] base_mid_q;
  logic [       MID_W-1:0] base_mid_next_q;
  logic                    base_mid_ones_q;
  logic [       TOP_W-1:0] base_top_q;
  logic [       TOP_W-1:0] base_top_next_q;

  // Entry offset and the low sum
  logic [RING_INDEX_W-1:0] entry;
  logic [         LOW_W:0] low_sum;
  logic                    top_carry;

  // Copy the base and size a cycle ahead, with the upper base already incremented.
  // Both only change while the ring is disabled, and enabling it takes a later
  // register write, so the copies are current whenever the ring runs. The upper
  // base is split because one long increment missed the clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_mask_q <= '0;
      base_low_q <= '0;
      base_mid_q <= '0;
      base_mid_next_q <= '0;
      base_mid_ones_q <= 1'b0;
      base_top_q <= '0;
      base_top_next_q <= '0;
    end else begin
      entry_mask_q <= (RING_INDEX_W'(1) << log2_size) - RING_INDEX_W'(1);
      base_low_q <= base[LOW_W-1:0];
      base_mid_q <= base[TOP_LSB-1:LOW_W];
      base_mid_next_q <= base[TOP_LSB-1:LOW_W] + MID_W'(1);
      base_mid_ones_q <= &base[TOP_LSB-1:LOW_W];
      base_top_q <= base[AXI_ADDR_W-1:TOP_LSB];
      base_top_next_q <= base[AXI_ADDR_W-1:TOP_LSB] + TOP_W'(1);
    end
  end

  // Add the entry offset to the low base and pick each upper half by its carry
  assign entry = index & entry_mask_q;
  assign low_sum = (LOW_W + 1)'(base_low_q) + ((LOW_W + 1)'(entry) << ENTRY_SHIFT);
  assign top_carry = low_sum[LOW_W] && base_mid_ones_q;
  assign addr = {
    top_carry ? base_top_next_q : base_top_q,
    low_sum[LOW_W] ? base_mid_next_q : base_mid_q,
    low_sum[LOW_W-1:0]
  };

endmodule
