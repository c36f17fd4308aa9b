// Region owners and stray slots

module atc_free_stray
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter  int DEPTH      = atc_pkg::STRAY_MAX,
    localparam int SLOT_W     = $clog2(SLOT_COUNT),
    localparam int MERGE_W    = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input atc_region_cfg_t [REGION_COUNT-1:0] cfg,

    input  logic [SLOT_W-2:0]                   stage_pair,
    input  logic [       1:0]                   stage_hold,
    input  logic [       1:0]                   stage_flush,
    output logic [       1:0][REGION_COUNT-1:0] stage_owner,

    output logic [REGION_COUNT-1:0][MERGE_W-1:0] merge_count,

    input  logic [SLOT_W-1:0] query_a,
    output logic              stray_a,
    input  logic [SLOT_W-1:0] query_b,
    output logic              stray_b,
    output logic              full,
    output logic              overflow
);

  localparam int BASE_W = $bits(cfg[0].base);
  localparam int SIZE_W = $bits(cfg[0].size);
  localparam int END_W = ((BASE_W > SIZE_W) ? BASE_W : SIZE_W) + 1;

  logic [REGION_COUNT-1:0][ END_W-1:0] region_end_q;

  logic [       DEPTH-1:0]             entry_valid;
  logic [       DEPTH-1:0][SLOT_W-1:0] entry_slot;
  logic [       DEPTH-1:0]             entry_merge;
  logic [       DEPTH-1:0]             entry_drop;
  logic [       DEPTH-1:0]             entry_free;
  logic [       DEPTH-1:0]             free_first;
  logic [       DEPTH-1:0]             free_second;
  logic [       DEPTH-1:0]             put_even;
  logic [       DEPTH-1:0]             put_odd;
  logic [             1:0]             stage_owned;
  logic [             1:0]             stage_listed;
  logic [             1:0]             stage_add;
  logic [             1:0][SLOT_W-1:0] stage_slot;
  logic [             1:0]             stage_unplaced;

  // Test a slot against a region's range
  function automatic logic in_range(logic [SLOT_W-1:0] slot, logic [BASE_W-1:0] base,
                                    logic [END_W-1:0] range_end);
    return (END_W'(slot) >= END_W'(base)) && (END_W'(slot) < range_end);
  endfunction

  // Keep each region's end a cycle behind its registers. The range of an enabled region is
  // fixed, and it is written at least a cycle before the enable, so the copy is current
  // whenever the region is enabled.
  always_ff @(posedge clk) begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      region_end_q[r] <= END_W'(cfg[r].base) + END_W'(cfg[r].size);
    end
  end

  // Resolve the owner of each slot of the staged pair
  assign stage_slot[0] = {stage_pair, 1'b0};
  assign stage_slot[1] = {stage_pair, 1'b1};

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int r = 0; r < REGION_COUNT; r++) begin
        stage_owner[half][r] = cfg[r].enable &&
            in_range(stage_slot[half], cfg[r].base, region_end_q[r]);
      end
      stage_owned[half] = |stage_owner[half];
    end
  end

  // Look the staged slots up in the list
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      stage_listed[half] = 1'b0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        stage_listed[half] |= entry_valid[entry] && (entry_slot[entry] == stage_slot[half]);
      end
    end
  end

  // Count the listed slots inside each enabled region. A slot is listed only while no enabled
  // region holds it, so this finds the slots of a region in the cycle its enable rises.
  always_comb begin
    entry_merge = '0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      merge_count[r] = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (entry_valid[entry] && cfg[r].enable && in_range(
                entry_slot[entry], cfg[r].base, region_end_q[r]
            )) begin
          merge_count[r] = merge_count[r] + 1'b1;
          entry_merge[entry] = 1'b1;
        end
      end
    end
  end

  // Drop a listed slot that FLUSH_SLOT frees outside every enabled region
  always_comb begin
    entry_drop = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int half = 0; half < 2; half++) begin
        if (stage_flush[half] && !stage_owned[half] && entry_valid[entry] &&
            (entry_slot[entry] == stage_slot[half])) begin
          entry_drop[entry] = 1'b1;
        end
      end
    end
  end

  // Place each newly held stray slot in the lowest free entry, the odd slot of a pair next
  assign stage_add = stage_hold & ~stage_owned & ~stage_listed;
  assign entry_free = ~entry_valid;
  assign free_first = entry_free & (~entry_free + 1'b1);
  assign free_second = (entry_free & ~free_first) & (~(entry_free & ~free_first) + 1'b1);
  assign put_even = stage_add[0] ? free_first : '0;
  assign put_odd = !stage_add[1] ? '0 : (stage_add[0] ? free_second : free_first);

  // Flag a new stray slot that finds no free entry. It stays used in the map but counts in no
  // region.
  assign stage_unplaced = stage_add & {put_odd == '0, put_even == '0};
  assign overflow = stage_unplaced != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_slot  <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (put_even[entry]) begin
          entry_valid[entry] <= 1'b1;
          entry_slot[entry]  <= stage_slot[0];
        end else if (put_odd[entry]) begin
          entry_valid[entry] <= 1'b1;
          entry_slot[entry]  <= stage_slot[1];
        end else if (entry_merge[entry] || entry_drop[entry]) begin
          entry_valid[entry] <= 1'b0;
        end
      end
    end
  end

  // Answer the quarantine queries
  always_comb begin
    stray_a = 1'b0;
    stray_b = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      stray_a |= entry_valid[entry] && (entry_slot[entry] == query_a);
      stray_b |= entry_valid[entry] && (entry_slot[entry] == query_b);
    end
  end

  assign full = &entry_valid;

endmodule
