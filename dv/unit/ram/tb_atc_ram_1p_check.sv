// Random traffic check of one single-port RAM wrapper

module tb_atc_ram_1p_check #(
    parameter int DEPTH  = 4096,
    parameter int WIDTH  = 432,
    parameter int SEED   = 1,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output int   checks,
    output int   failures,
    output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              req;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model        [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expect_valid;

  atc_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .req  (req),
      .write(write),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Draw a word of random bits
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int part = 0; part < WIDTH; part += 32) begin
      word[part+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  // Draw an address, often from the first and last words of each macro row
  function automatic logic [ADDR_W-1:0] random_address();
    case ($urandom_range(
        3
    ))
      0: return ADDR_W'($urandom_range(3));
      1: return ADDR_W'(DEPTH - 1 - $urandom_range(3));
      default: return ADDR_W'($urandom_range(DEPTH - 1));
    endcase
  endfunction

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $error("%m: %s", message);
    end
  endtask

  initial begin
    void'($urandom(SEED));
    checks = 0;
    failures = 0;
    done = 1'b0;
    req = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
    expect_valid = 1'b0;

    // Fill the array through the backdoor, then check it reads back the same way
    for (int row = 0; row < DEPTH; row++) begin
      model[row] = random_word();
      u_ram.backdoor.poke(row, model[row]);
    end
    for (int row = 0; row < DEPTH; row += 1 + $urandom_range(7)) begin
      check(u_ram.backdoor.peek(row) === model[row], $sformatf("backdoor row %0d", row));
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Read data holds from one read to the next
      if (expect_valid) begin
        check(rdata === expected, $sformatf(
              "cycle %0d: read data %h, expected %h", cycle, rdata, expected));
      end

      // Flip a stored bit now and then, as a soft error
      if ($urandom_range(63) == 0) begin
        int row;
        int position;
        row = int'(random_address());
        position = $urandom_range(WIDTH - 1);
        u_ram.backdoor.flip(row, position);
        model[row][position] = !model[row][position];
      end

      // Offer the next access
      req   = ($urandom_range(9) < 7);
      write = $urandom_range(1);
      addr  = random_address();
      wdata = random_word();
      @(posedge clk);
      if (req && write) begin
        model[addr] = wdata;
      end else if (req) begin
        expected = model[addr];
        expect_valid = 1'b1;
      end
    end
    @(negedge clk);
    req  = 1'b0;
    done = 1'b1;
  end

endmodule
