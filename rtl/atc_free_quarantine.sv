// Freed-slot quarantine FIFO

module atc_free_quarantine #(
    parameter  int SLOT_W   = 12,
    parameter  int CYCLES   = 4,
    parameter  int DEPTH    = 8,
    localparam int PTR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W  = $clog2(DEPTH + 1),
    localparam int REMAIN_W = (CYCLES > 1) ? $clog2(CYCLES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic              push,
    input logic [SLOT_W-1:0] push_slot,

    input  logic [SLOT_W-1:0] query_a,
    input  logic              pair_a,
    output logic              busy_a,
    input  logic [SLOT_W-1:0] query_b,
    input  logic              pair_b,
    output logic              busy_b,

    output logic               full,
    output logic               pop,
    output logic [ SLOT_W-1:0] pop_slot,
    output logic [COUNT_W-1:0] count
);

  logic [DEPTH-1:0]               entry_valid;
  logic [DEPTH-1:0][  SLOT_W-1:0] entry_slot;
  logic [DEPTH-1:0][REMAIN_W-1:0] entry_remaining;
  logic [PTR_W-1:0]               write_ptr;
  logic [PTR_W-1:0]               read_ptr;

  // Advance a pointer around the ring
  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Release the oldest entry once its hold time has run out
  assign pop = entry_valid[read_ptr] && (entry_remaining[read_ptr] == '0);
  assign pop_slot = entry_slot[read_ptr];
  assign full = (count == COUNT_W'(DEPTH));

  // Match the queried slots against every held entry, a pair query on both slots of the pair
  function automatic logic held_match(logic [SLOT_W-1:0] held, logic [SLOT_W-1:0] query,
                                      logic pair);
    return (held[SLOT_W-1:1] == query[SLOT_W-1:1]) && (pair || (held[0] == query[0]));
  endfunction

  always_comb begin
    busy_a = 1'b0;
    busy_b = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      busy_a = busy_a | (entry_valid[entry] && held_match(entry_slot[entry], query_a, pair_a));
      busy_b = busy_b | (entry_valid[entry] && held_match(entry_slot[entry], query_b, pair_b));
    end
  end

  // Age, push and pop the entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_slot <= '0;
      entry_remaining <= '0;
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (entry_valid[entry] && (entry_remaining[entry] != '0)) begin
          entry_remaining[entry] <= entry_remaining[entry] - 1'b1;
        end
      end
      if (pop) begin
        entry_valid[read_ptr] <= 1'b0;
        read_ptr <= next_ptr(read_ptr);
      end
      if (push && !full) begin
        entry_valid[write_ptr] <= 1'b1;
        entry_slot[write_ptr] <= push_slot;
        entry_remaining[write_ptr] <= REMAIN_W'(CYCLES - 1);
        write_ptr <= next_ptr(write_ptr);
      end
      case ({
        push && !full, pop
      })
        2'b10:   count <= count + 1'b1;
        2'b01:   count <= count - 1'b1;
        default: count <= count;
      endcase
    end
  end

endmodule
