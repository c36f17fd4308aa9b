// Random traffic check of one one-read one-write RAM wrapper

module tb_atc_ram_1r1w_check #(
    parameter int DEPTH  = 4096,
    parameter int WIDTH  = 39,
    parameter int SEED   = 1,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output int   checks,
    output int   failures,
    output logic done
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              write;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              read;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model        [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expect_valid;
  int                forwards;

  atc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .write(write),
      .waddr(waddr),
      .wdata(wdata),
      .read (read),
      .raddr(raddr),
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
    forwards = 0;
    done = 1'b0;
    write = 1'b0;
    read = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    expect_valid = 1'b0;

    // Fill the array through the backdoor
    for (int row = 0; row < DEPTH; row++) begin
      model[row] = random_word();
      u_ram.backdoor.poke(row, model[row]);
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
        row = $urandom_range(DEPTH - 1);
        position = $urandom_range(WIDTH - 1);
        u_ram.backdoor.flip(row, position);
        model[row][position] = !model[row][position];
      end

      // Offer a write and a read, often of the same address
      write = $urandom_range(1);
      read  = ($urandom_range(9) < 7);
      waddr = ADDR_W'($urandom_range(DEPTH - 1));
      raddr = ($urandom_range(3) == 0) ? waddr : ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      @(posedge clk);

      // A read meeting a write of its address returns the new word
      if (read) begin
        if (write && waddr == raddr) begin
          expected = wdata;
          forwards++;
        end else begin
          expected = model[raddr];
        end
        expect_valid = 1'b1;
      end
      if (write) begin
        model[waddr] = wdata;
      end
    end
    @(negedge clk);
    check(forwards > CYCLES / 20, $sformatf("only %0d forwarded reads", forwards));
    write = 1'b0;
    read  = 1'b0;
    done  = 1'b1;
  end

endmodule
