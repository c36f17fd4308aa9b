// Two-level free map search

module atc_free_find #(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOT_COUNT-1:0] used_map,
    input logic [SLOT_COUNT-1:0] held_map,
    input logic [           1:0] map_flip,
    input logic [           1:0] held_flip,
    input logic [    SLOT_W-2:0] map_flip_pair,

    input logic              in_valid,
    input logic [SLOT_W-1:0] in_lo,
    input logic [SLOT_W-1:0] in_hi,
    input logic              in_first,
    input logic              in_used,
    input logic              in_pair,

    output logic              out_valid,
    output logic              out_found,
    output logic [SLOT_W-1:0] out_slot
);

  localparam int INNER_LOG = SLOT_W / 2;
  localparam int GROUP_LOG = SLOT_W - INNER_LOG;
  localparam int INNER_W = 1 << INNER_LOG;
  localparam int GROUP_COUNT = 1 << GROUP_LOG;

  // Summary stage
  logic [GROUP_COUNT-1:0] summary;
  logic                   summary_valid;
  logic [GROUP_COUNT-1:0] summary_bits;
  logic [  GROUP_LOG-1:0] summary_lo_group;
  logic [  GROUP_LOG-1:0] summary_hi_group;
  logic [  INNER_LOG-1:0] summary_lo_inner;
  logic [  INNER_LOG-1:0] summary_hi_inner;
  logic                   summary_first;
  logic                   summary_used;
  logic                   summary_pair;

  // Group stage
  logic                   group_found;
  logic [  GROUP_LOG-1:0] group_index;
  logic [GROUP_COUNT-1:0] group_onehot;
  logic                   pick_valid;
  logic                   pick_found;
  logic [  GROUP_LOG-1:0] pick_index;
  logic [GROUP_COUNT-1:0] pick_onehot;
  logic [  GROUP_LOG-1:0] pick_lo_group;
  logic [  GROUP_LOG-1:0] pick_hi_group;
  logic [  INNER_LOG-1:0] pick_lo_inner;
  logic [  INNER_LOG-1:0] pick_hi_inner;
  logic                   pick_first;
  logic                   pick_used;
  logic                   pick_pair;
  logic [            1:0] pick_flip;
  logic [            1:0] pick_held_flip;
  logic [     SLOT_W-2:0] pick_flip_pair;
  logic [    INNER_W-1:0] group_word;
  logic                   word_valid;
  logic                   word_group_found;
  logic [  GROUP_LOG-1:0] word_group;
  logic [    INNER_W-1:0] word_bits;
  logic                   word_first;

  // Word stage
  logic                   inner_found;
  logic [  INNER_LOG-1:0] inner_index;
  logic [    INNER_W-1:0] unused_inner_onehot;

  // Bits at or above a position within one group
  function automatic logic [INNER_W-1:0] mask_from(logic [INNER_LOG-1:0] position);
    return {INNER_W{1'b1}} << position;
  endfunction

  // Bits at or below a position within one group
  function automatic logic [INNER_W-1:0] mask_upto(logic [INNER_LOG-1:0] position);
    return {INNER_W{1'b1}} >> (INNER_LOG'(INNER_W - 1) - position);
  endfunction

  // Fold a group word for a pair search: a head bit stays set when its tail bit is set too, and
  // tail bits are cleared, so the same find-first answers head slots only
  function automatic logic [INNER_W-1:0] pair_fold(logic [INNER_W-1:0] word, logic pair);
    logic [INNER_W-1:0] folded;
    folded = word;
    if (pair) begin
      for (int head = 0; head < INNER_W; head += 2) begin
        folded[head]   = word[head] & word[head+1];
        folded[head+1] = 1'b0;
      end
    end
    return folded;
  endfunction

  // Summarize every group over the requested range. A search for used slots takes rule slots
  // only, since a kept slot is used but holds no rule.
  always_comb begin
    logic [GROUP_LOG-1:0] lo_group;
    logic [GROUP_LOG-1:0] hi_group;
    logic [  INNER_W-1:0] low_edge;
    logic [  INNER_W-1:0] high_edge;
    logic [  INNER_W-1:0] range_mask;
    logic [  INNER_W-1:0] match_word;
    lo_group = in_lo[SLOT_W-1:INNER_LOG];
    hi_group = in_hi[SLOT_W-1:INNER_LOG];
    for (int group = 0; group < GROUP_COUNT; group++) begin
      if (GROUP_LOG'(group) > lo_group) begin
        low_edge = '1;
      end else if (GROUP_LOG'(group) == lo_group) begin
        low_edge = mask_from(in_lo[INNER_LOG-1:0]);
      end else begin
        low_edge = '0;
      end
      if (GROUP_LOG'(group) < hi_group) begin
        high_edge = '1;
      end else if (GROUP_LOG'(group) == hi_group) begin
        high_edge = mask_upto(in_hi[INNER_LOG-1:0]);
      end else begin
        high_edge = '0;
      end
      range_mask = low_edge & high_edge;
      match_word = in_used ?
          (used_map[group*INNER_W+:INNER_W] & ~held_map[group*INNER_W+:INNER_W]) :
          ~used_map[group*INNER_W+:INNER_W];
      summary[group] = |(pair_fold(match_word, in_pair) & range_mask);
    end
  end

  // Register the summary
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      summary_valid <= 1'b0;
      summary_bits <= '0;
      summary_lo_group <= '0;
      summary_hi_group <= '0;
      summary_lo_inner <= '0;
      summary_hi_inner <= '0;
      summary_first <= 1'b0;
      summary_used <= 1'b0;
      summary_pair <= 1'b0;
    end else begin
      summary_valid <= in_valid;
      summary_bits <= summary;
      summary_lo_group <= in_lo[SLOT_W-1:INNER_LOG];
      summary_hi_group <= in_hi[SLOT_W-1:INNER_LOG];
      summary_lo_inner <= in_lo[INNER_LOG-1:0];
      summary_hi_inner <= in_hi[INNER_LOG-1:0];
      summary_first <= in_first;
      summary_used <= in_used;
      summary_pair <= in_pair;
    end
  end

  // Pick the group
  atc_free_find_first #(
      .WIDTH(GROUP_COUNT)
  ) u_group_first (
      .bits  (summary_bits),
      .lowest(summary_first),
      .found (group_found),
      .index (group_index),
      .onehot(group_onehot)
  );

  // Register the chosen group, and the map change made in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_found <= 1'b0;
      pick_index <= '0;
      pick_onehot <= '0;
      pick_lo_group <= '0;
      pick_hi_group <= '0;
      pick_lo_inner <= '0;
      pick_hi_inner <= '0;
      pick_first <= 1'b0;
      pick_used <= 1'b0;
      pick_pair <= 1'b0;
      pick_flip <= '0;
      pick_held_flip <= '0;
      pick_flip_pair <= '0;
    end else begin
      pick_valid <= summary_valid;
      pick_found <= group_found;
      pick_index <= group_index;
      pick_onehot <= group_onehot;
      pick_lo_group <= summary_lo_group;
      pick_hi_group <= summary_hi_group;
      pick_lo_inner <= summary_lo_inner;
      pick_hi_inner <= summary_hi_inner;
      pick_first <= summary_first;
      pick_used <= summary_used;
      pick_pair <= summary_pair;
      pick_flip <= map_flip;
      pick_held_flip <= held_flip;
      pick_flip_pair <= map_flip_pair;
    end
  end

  // Select the group word as the summary saw it and trim it at the range edges.
  // The operation behind the search has changed up to two bits of one aligned
  // pair since, in the used and the kept bits, so those bits are turned back.
  always_comb begin
    logic [  INNER_W-1:0] raw_word;
    logic [  INNER_W-1:0] raw_held;
    logic [  INNER_W-1:0] match_word;
    logic [INNER_LOG-1:0] flip_head;
    logic [INNER_LOG-1:0] flip_tail;
    raw_word = '0;
    raw_held = '0;
    for (int group = 0; group < GROUP_COUNT; group++) begin
      raw_word = raw_word | ({INNER_W{pick_onehot[group]}} & used_map[group*INNER_W+:INNER_W]);
      raw_held = raw_held | ({INNER_W{pick_onehot[group]}} & held_map[group*INNER_W+:INNER_W]);
    end
    flip_head = {pick_flip_pair[INNER_LOG-2:0], 1'b0};
    flip_tail = {pick_flip_pair[INNER_LOG-2:0], 1'b1};
    if (pick_flip_pair[SLOT_W-2:INNER_LOG-1] == pick_index) begin
      raw_word[flip_head] = raw_word[flip_head] ^ pick_flip[0];
      raw_word[flip_tail] = raw_word[flip_tail] ^ pick_flip[1];
      raw_held[flip_head] = raw_held[flip_head] ^ pick_held_flip[0];
      raw_held[flip_tail] = raw_held[flip_tail] ^ pick_held_flip[1];
    end
    match_word = pair_fold(pick_used ? (raw_word & ~raw_held) : ~raw_word, pick_pair);
    if (pick_index == pick_lo_group) begin
      match_word = match_word & mask_from(pick_lo_inner);
    end
    if (pick_index == pick_hi_group) begin
      match_word = match_word & mask_upto(pick_hi_inner);
    end
    group_word = match_word;
  end

  // Register the group word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_group_found <= 1'b0;
      word_group <= '0;
      word_bits <= '0;
      word_first <= 1'b0;
    end else begin
      word_valid <= pick_valid;
      word_group_found <= pick_found;
      word_group <= pick_index;
      word_bits <= group_word;
      word_first <= pick_first;
    end
  end

  // Pick the slot within the group
  atc_free_find_first #(
      .WIDTH(INNER_W)
  ) u_inner_first (
      .bits  (word_bits),
      .lowest(word_first),
      .found (inner_found),
      .index (inner_index),
      .onehot(unused_inner_onehot)
  );

  assign out_valid = word_valid;
  assign out_found = word_group_found & inner_found;
  assign out_slot  = {word_group, inner_index};

endmodule
