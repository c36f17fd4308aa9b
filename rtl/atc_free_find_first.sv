// Find-first bit

module atc_free_find_first #(
    parameter  int WIDTH   = 64,
    localparam int INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] bits,
    input  logic               lowest,
    output logic               found,
    output logic [INDEX_W-1:0] index,
    output logic [  WIDTH-1:0] onehot
);

  logic [WIDTH-1:0] ordered;
  logic [WIDTH-1:0] seen_before;
  logic [WIDTH-1:0] first_hot;

  // Reverse the vector to search from the top
  always_comb begin
    for (int position = 0; position < WIDTH; position++) begin
      ordered[position] = lowest ? bits[position] : bits[WIDTH-1-position];
    end
  end

  // Mark every position with a set bit below it, as a log-depth prefix OR
  always_comb begin
    seen_before = ordered << 1;
    for (int span = 1; span < WIDTH; span = span * 2) begin
      seen_before = seen_before | (seen_before << span);
    end
    first_hot = ordered & ~seen_before;
  end

  // Restore the original order
  always_comb begin
    for (int position = 0; position < WIDTH; position++) begin
      onehot[position] = lowest ? first_hot[position] : first_hot[WIDTH-1-position];
    end
  end

  // Encode the one-hot position
  always_comb begin
    index = '0;
    for (int position = 0; position < WIDTH; position++) begin
      if (onehot[position]) begin
        index = index | INDEX_W'(position);
      end
    end
  end

  assign found = |bits;

endmodule
