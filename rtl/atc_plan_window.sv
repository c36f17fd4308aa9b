// Placement window and free slot searches

module atc_plan_window
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter  int BOUND_W    = 14,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    // Planner steps
    input logic clear,
    input logic cancel,
    input logic walk_wait,
    input logic clip_step,
    input logic split_step,
    input logic find_step,
    input logic pair,

    // Region, spread target and the exclusive window of the command
    input logic [BOUND_W-1:0] region_first,
    input logic [BOUND_W-1:0] region_end,
    input logic               target_ready,
    input logic [BOUND_W-1:0] target_slot,
    input logic               window_lo_valid,
    input logic [ SLOT_W-1:0] window_lo,
    input logic               window_hi_valid,
    input logic [ SLOT_W-1:0] window_hi,

    // Free map search requests and their responses
    output logic              req_valid,
    input  logic              req_ready,
    output logic [SLOT_W-1:0] req_lo,
    output logic [SLOT_W-1:0] req_hi,
    output logic              req_first,
    input  logic              rsp_valid,
    input  logic              rsp_found,
    input  logic [SLOT_W-1:0] rsp_slot,
    input  logic              rsp_uncorrectable,

    // Nearest free slots on both sides of the split, and whether they lie in the window
    output logic              busy,
    output logic              done,
    output logic              usable,
    output logic              uncorrectable,
    output logic              up_found,
    output logic [SLOT_W-1:0] up_slot,
    output logic              up_placed,
    output logic              down_found,
    output logic [SLOT_W-1:0] down_slot,
    output logic              down_placed
);

  // Window clipped to the region, and the split between the two searches
  logic [BOUND_W-1:0] clip_lo;
  logic [BOUND_W-1:0] clip_end;
  logic [BOUND_W-1:0] split;
  logic [BOUND_W-1:0] clip_lo_q;
  logic [BOUND_W-1:0] clip_end_q;
  logic [BOUND_W-1:0] split_q;

  // Search control
  logic               find_start;
  logic [BOUND_W-1:0] find_start_base;
  logic [BOUND_W-1:0] find_base;

  // Clip the exclusive window to the region, as a first slot and an end. A pair search
  // answers head slots, so the end is taken down to even and a head below it has its tail
  // inside the window too.
  always_comb begin
    logic [BOUND_W-1:0] window_first;
    logic [BOUND_W-1:0] window_end;
    window_first = window_lo_valid ? BOUND_W'(window_lo) + 1'b1 : region_first;
    window_end = window_hi_valid ? BOUND_W'(window_hi) : region_end;
    clip_lo = (window_first > region_first) ? window_first : region_first;
    clip_end = (window_end < region_end) ? window_end : region_end;
    if (pair) begin
      clip_end[0] = 1'b0;
    end
    if (clip_end < clip_lo) begin
      clip_end = clip_lo;
    end
  end

  // Split the window at the clamped target, searching up from it and down below it. The
  // split is taken from the registered clip a cycle later, because the clip and the
  // split together missed the clock.
  always_comb begin
    if (target_slot < clip_lo_q) begin
      split = clip_lo_q;
    end else if (target_slot > clip_end_q) begin
      split = clip_end_q;
    end else begin
      split = target_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_lo_q <= '0;
      clip_end_q <= '0;
      split_q <= '0;
    end else begin
      if (clip_step) begin
        clip_lo_q  <= clip_lo;
        clip_end_q <= clip_end;
      end
      if (split_step && target_ready) begin
        split_q <= split;
      end
    end
  end

  // Search from the target while the trie walks, and again from the split if a free slot
  // lies between the two, where it could change either answer
  assign find_start = (walk_wait && target_ready && !busy && !done &&
                       (target_slot >= region_first) && (target_slot < region_end)) ||
      (find_step && ((!busy && !done) || (done && !uncorrectable && !usable)));
  assign find_start_base = find_step ? split_q : target_slot;

  always_comb begin
    if (find_base < split_q) begin
      usable = !up_found || (BOUND_W'(up_slot) >= split_q);
    end else if (find_base > split_q) begin
      usable = !down_found || (BOUND_W'(down_slot) < split_q);
    end else begin
      usable = 1'b1;
    end
  end

  assign up_placed   = up_found && (BOUND_W'(up_slot) < clip_end_q);
  assign down_placed = down_found && (BOUND_W'(down_slot) >= clip_lo_q);

  atc_plan_find #(
      .SLOT_COUNT(SLOT_COUNT),
      .BOUND_W   (BOUND_W)
  ) u_find (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .cancel           (cancel),
      .start            (find_start),
      .start_base       (find_start_base),
      .region_first     (region_first),
      .region_end       (region_end),
      .req_valid        (req_valid),
      .req_ready        (req_ready),
      .req_lo           (req_lo),
      .req_hi           (req_hi),
      .req_first        (req_first),
      .rsp_valid        (rsp_valid),
      .rsp_found        (rsp_found),
      .rsp_slot         (rsp_slot),
      .rsp_uncorrectable(rsp_uncorrectable),
      .busy             (busy),
      .done             (done),
      .base             (find_base),
      .up_found         (up_found),
      .up_slot          (up_slot),
      .down_found       (down_found),
      .down_slot        (down_slot),
      .uncorrectable    (uncorrectable)
  );

endmodule
