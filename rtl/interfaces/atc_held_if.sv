// Kept-slot read port of the free map

interface atc_held_if #(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);

  // rd_held answers one cycle after rd_valid: the slot is counted as used after a failed
  // INVALIDATE (a kept slot, stray or in a region) and holds no rule, or it is the marked slot
  logic              rd_valid;
  logic [SLOT_W-1:0] rd_slot;
  logic              rd_held;

  // An INSERT's head WRITE_MASK_VALID is out or failed, and the slot may hold words that no
  // table holds. The update engine marks the head slot until the outcome is settled.
  logic              mark_valid;
  logic [SLOT_W-1:0] mark_slot;

  modport reader(output rd_valid, output rd_slot, input rd_held);
  modport marker(output mark_valid, output mark_slot);
  modport map(input rd_valid, input rd_slot, output rd_held, input mark_valid, input mark_slot);

endinterface
