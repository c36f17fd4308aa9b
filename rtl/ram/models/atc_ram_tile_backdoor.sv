// Testbench backdoor to the words of a macro tile

// Index arguments are ints wider than any row or bit number, and the first
// macro's accessor needs no macro number
/* verilator lint_off UNUSEDSIGNAL */

module atc_ram_tile_backdoor #(
    parameter int WIDTH       = 432,
    parameter int ROWS        = 2,
    parameter int COLUMNS     = 7,
    parameter int MACRO_DEPTH = 2048,
    parameter int MACRO_WIDTH = 64
) ();

  localparam int TILES = ROWS * COLUMNS;
  localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

  // Chain one accessor per macro, since a generate index must be a constant
  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    localparam int ROW = tile / COLUMNS;
    localparam int COLUMN = tile % COLUMNS;

    if (tile == 0) begin : g_link
      function automatic logic [MACRO_WIDTH-1:0] peek(int which, int address);
        return g_row[ROW].g_column[COLUMN].g_macro.u_macro.u_array.memory[address];
      endfunction

      task automatic poke(int which, int address, logic [MACRO_WIDTH-1:0] value);
        g_row[ROW].g_column[COLUMN].g_macro.u_macro.u_array.memory[address] = value;
      endtask
    end else begin : g_link
      function automatic logic [MACRO_WIDTH-1:0] peek(int which, int address);
        if (which == tile) begin
          return g_row[ROW].g_column[COLUMN].g_macro.u_macro.u_array.memory[address];
        end
        return g_tile[tile-1].g_link.peek(which, address);
      endfunction

      task automatic poke(int which, int address, logic [MACRO_WIDTH-1:0] value);
        if (which == tile) begin
          g_row[ROW].g_column[COLUMN].g_macro.u_macro.u_array.memory[address] = value;
        end else begin
          g_tile[tile-1].g_link.poke(which, address, value);
        end
      endtask
    end
  end

  // Read a logical word from its row of macros
  function automatic logic [WIDTH-1:0] peek(int row);
    logic [PADDED_W-1:0] value;
    for (int column = 0; column < COLUMNS; column++) begin
      value[column*MACRO_WIDTH+:MACRO_WIDTH] =
          g_tile[TILES-1].g_link.peek((row / MACRO_DEPTH) * COLUMNS + column, row % MACRO_DEPTH);
    end
    return value[WIDTH-1:0];
  endfunction

  // Write a logical word across its row of macros, padding with zero
  task automatic poke(int row, logic [WIDTH-1:0] value);
    logic [PADDED_W-1:0] padded;
    padded = PADDED_W'(value);
    for (int column = 0; column < COLUMNS; column++) begin
      g_tile[TILES-1].g_link.poke((row / MACRO_DEPTH) * COLUMNS + column, row % MACRO_DEPTH,
                                  padded[column*MACRO_WIDTH+:MACRO_WIDTH]);
    end
  endtask

endmodule

/* verilator lint_on UNUSEDSIGNAL */
