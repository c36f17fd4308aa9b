// Testbench backdoor to the words of a RAM wrapper

// Index arguments are ints wider than any row or bit number
/* verilator lint_off UNUSEDSIGNAL */

module atc_ram_backdoor #(
    parameter int DEPTH = 4096,
    parameter int WIDTH = 72
) ();

  localparam int FLOP_BITS_MAX = 4096;

  // Reach the flop array or the macro tile behind the wrapper
  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_store
    function automatic logic [WIDTH-1:0] peek(int row);
      return g_flops.u_flops.mem[row];
    endfunction

    task automatic poke(int row, logic [WIDTH-1:0] value);
      g_flops.u_flops.mem[row] = value;
    endtask
  end else begin : g_store
    function automatic logic [WIDTH-1:0] peek(int row);
      return g_macros.u_macros.backdoor.peek(row);
    endfunction

    task automatic poke(int row, logic [WIDTH-1:0] value);
      g_macros.u_macros.backdoor.poke(row, value);
    endtask
  end

  // Report the word width and count
  function automatic int width();
    return WIDTH;
  endfunction

  function automatic int depth();
    return DEPTH;
  endfunction

  // Read a logical word
  function automatic logic [WIDTH-1:0] peek(int row);
    return g_store.peek(row);
  endfunction

  // Write a logical word
  task automatic poke(int row, logic [WIDTH-1:0] value);
    g_store.poke(row, value);
  endtask

  // Invert one bit of a logical word
  task automatic flip(int row, int index);
    logic [WIDTH-1:0] value;
    value = g_store.peek(row);
    value[index] = !value[index];
    g_store.poke(row, value);
  endtask

endmodule

/* verilator lint_on UNUSEDSIGNAL */
