// Find-first formal harness

module atc_free_find_first_formal #(
    parameter  int WIDTH   = 256,
    localparam int INDEX_W = $clog2(WIDTH)
) (
    input logic [  WIDTH-1:0] bits,
    input logic               lowest,
    input logic [INDEX_W-1:0] position
);

  logic               found;
  logic [INDEX_W-1:0] index;
  logic [  WIDTH-1:0] onehot;

  atc_free_find_first #(
      .WIDTH(WIDTH)
  ) u_dut (
      .bits  (bits),
      .lowest(lowest),
      .found (found),
      .index (index),
      .onehot(onehot)
  );

  // Mark the positions past the asked one in the search direction
  logic [WIDTH-1:0] past_high;
  logic [WIDTH-1:0] past_low;
  logic             nearest;

  always_comb begin
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      past_high[bit_index] = bit_index > 32'(position);
      past_low[bit_index]  = bit_index < 32'(position);
    end
  end

  assign nearest = bits[position] && ((bits & (lowest ? past_low : past_high)) == '0);

  // Found is set for any set bit, and the index names the lowest or highest one as asked
  always_comb begin
    a_found : assert (found == (bits != '0));
    if (found) begin
      a_index : assert ((index == position) == nearest);
      a_onehot : assert (onehot == (WIDTH'(1) << index));
    end
  end

endmodule
