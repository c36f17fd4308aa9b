// Move list storage

module atc_plan_list #(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W     = $clog2(SLOT_COUNT),
    localparam int INDEX_W    = $clog2(atc_pkg::MOVE_MAX)
) (
    input logic clk,

    input logic               write_valid,
    input logic [INDEX_W-1:0] write_index,
    input logic [ SLOT_W-1:0] write_slot,

    input  logic [INDEX_W-1:0] read_index,
    output logic [ SLOT_W-1:0] read_slot
);

  // Entries are written before they are read, so they need no reset
  logic [SLOT_W-1:0] entries[atc_pkg::MOVE_MAX];

  // Store one source slot
  always_ff @(posedge clk) begin
    if (write_valid) begin
      entries[write_index] <= write_slot;
    end
  end

  assign read_slot = entries[read_index];

endmodule
