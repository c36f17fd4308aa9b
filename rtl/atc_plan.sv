// Insert placement

module atc_plan
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH
) (
    input logic clk,
    input logic rst_n,

    atc_cmd_if.sink    cmd,
    atc_plan_if.source plan,
    atc_region_if.unit region,
    atc_trie_if.client trie,
    atc_free_if.client free
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int PREFIX_W = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);
  localparam int MOVE_INDEX_W = $clog2(MOVE_MAX);
  localparam int CHAIN_COUNT_W = $clog2(MOVE_MAX + 1);
  localparam int BASE_W = 12;
  localparam int SIZE_W = 13;
  localparam int BOUND_W = SIZE_W + 1;
  localparam int WEIGHT_W = (KEY_WIDTH_W > PRIORITY_W) ? KEY_WIDTH_W : PRIORITY_W;
  localparam int SHIFT_W = $clog2(WEIGHT_W + 1);
  localparam int PRODUCT_W = SIZE_W + WEIGHT_W;
  localparam int TARGET_STAGES = 3;
  localparam int TARGET_AGE_W = $clog2(TARGET_STAGES + 1);
  localparam logic [BOUND_W-1:0] LAST_SLOT = BOUND_W'(SLOT_COUNT - 1);

  typedef enum logic [3:0] {
    P_IDLE,
    P_WALK_REQ,
    P_WALK_WAIT,
    P_BAND_REQ,
    P_BAND_WAIT,
    P_CLIP,
    P_RANGES,
    P_FIND_UP_REQ,
    P_FIND_UP_WAIT,
    P_FIND_DOWN_REQ,
    P_FIND_DOWN_WAIT,
    P_OUTPUT
  } plan_state_e;

  plan_state_e                     state;

  // Command held for the whole placement
  logic        [  CMD_INDEX_W-1:0] index_q;
  atc_opcode_e                     opcode_q;
  atc_reason_e                     reason_q;
  logic        [     REGION_W-1:0] region_q;
  logic                            acl_q;
  logic        [             15:0] handle_field_q;
  logic        [     HANDLE_W-1:0] handle_q;
  logic        [   PRIORITY_W-1:0] priority_q;
  logic        [     ACTION_W-1:0] action_q;
  logic        [    KEY_WIDTH-1:0] key_q;
  logic        [    KEY_WIDTH-1:0] mask_q;
  logic        [     PREFIX_W-1:0] prefix_q;
  logic        [ PREFIX_LEN_W-1:0] prefix_len_q;
  logic        [       SLOT_W-1:0] slot_q;
  logic        [       BASE_W-1:0] base_q;
  logic        [       SIZE_W-1:0] size_q;
  logic        [  KEY_WIDTH_W-1:0] key_width_q;

  // Target pipeline
  logic        [       SIZE_W-1:0] span_q;
  logic        [     WEIGHT_W-1:0] weight_q;
  logic        [      SHIFT_W-1:0] shift_q;
  logic        [    PRODUCT_W-1:0] product_q;
  logic        [      BOUND_W-1:0] target_q;
  logic        [ TARGET_AGE_W-1:0] target_age;
  logic        [      SHIFT_W-1:0] ceil_log2_width;

  // Window and search ranges
  logic                            window_lo_valid_q;
  logic        [       SLOT_W-1:0] window_lo_q;
  logic                            window_hi_valid_q;
  logic        [       SLOT_W-1:0] window_hi_q;
  logic        [      BOUND_W-1:0] clip_lo;
  logic        [      BOUND_W-1:0] clip_hi;
  logic                            clip_empty;
  logic        [      BOUND_W-1:0] lo_q;
  logic        [      BOUND_W-1:0] hi_q;
  logic                            empty_q;
  logic        [       SLOT_W-1:0] up_lo_q;
  logic                            up_ok_q;
  logic        [       SLOT_W-1:0] down_hi_q;
  logic                            down_ok_q;

  // Result
  logic        [       SLOT_W-1:0] placed_q;

  // Ancestor chain
  logic        [CHAIN_COUNT_W-1:0] chain_count;
  logic        [       SLOT_W-1:0] chain_slot        [MOVE_MAX];

  // Take a command only when idle
  assign cmd.ready = rst_n && (state == P_IDLE);

  // Round the key width up to a power of two, as a shift
  always_comb begin
    ceil_log2_width = '0;
    for (int bit_index = 0; bit_index < KEY_WIDTH_W; bit_index++) begin
      if (((key_width_q - 1'b1) >> bit_index) != '0) begin
        ceil_log2_width = SHIFT_W'(bit_index + 1);
      end
    end
  end

  // Compute the target one step a cycle
  // Route weight (width-len) over 2^ceil(log2(width)), ACL weight priority over 2^PRIORITY_W
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_q <= '0;
      weight_q <= '0;
      shift_q <= '0;
      product_q <= '0;
      target_q <= '0;
      target_age <= '0;
    end else begin
      span_q <= size_q - 1'b1;
      if (acl_q) begin
        weight_q <= WEIGHT_W'(priority_q);
        shift_q  <= SHIFT_W'(PRIORITY_W);
      end else begin
        weight_q <= (KEY_WIDTH_W'(prefix_len_q) > key_width_q) ? '0 :
            WEIGHT_W'(key_width_q - KEY_WIDTH_W'(prefix_len_q));
        shift_q <= ceil_log2_width;
      end
      product_q <= span_q * weight_q;
      target_q  <= BOUND_W'(base_q) + BOUND_W'(product_q >> shift_q);
      if (cmd.valid && cmd.ready) begin
        target_age <= '0;
      end else if (target_age != TARGET_AGE_W'(TARGET_STAGES)) begin
        target_age <= target_age + 1'b1;
      end
    end
  end

  // Clip the exclusive window to the region, inclusive bounds
  always_comb begin
    logic [BOUND_W-1:0] region_first;
    logic [BOUND_W-1:0] region_last;
    logic [BOUND_W-1:0] window_first;
    logic [BOUND_W-1:0] window_last;
    logic               below_zero;
    region_first = BOUND_W'(base_q);
    region_last  = BOUND_W'(base_q) + BOUND_W'(size_q) - 1'b1;
    if (region_last > LAST_SLOT) begin
      region_last = LAST_SLOT;
    end
    window_first = window_lo_valid_q ? BOUND_W'(window_lo_q) + 1'b1 : region_first;
    below_zero = window_hi_valid_q && (window_hi_q == '0);
    window_last = window_hi_valid_q ? BOUND_W'(window_hi_q) - 1'b1 : region_last;
    clip_lo = (window_first > region_first) ? window_first : region_first;
    clip_hi = (window_last < region_last) ? window_last : region_last;
    clip_empty = (size_q == '0) || below_zero || (clip_lo > clip_hi);
  end

  // Collect the ancestor chain streamed by the walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_count <= '0;
    end else if (cmd.valid && cmd.ready) begin
      chain_count <= '0;
    end else if ((state == P_WALK_WAIT) && trie.chain_valid &&
                 (chain_count != CHAIN_COUNT_W'(MOVE_MAX))) begin
      chain_count <= chain_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if ((state == P_WALK_WAIT) && trie.chain_valid && (chain_count != CHAIN_COUNT_W'(MOVE_MAX))) begin
      chain_slot[MOVE_INDEX_W'(chain_count)] <= trie.chain_slot;
    end
  end

  // Sequence one command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= P_IDLE;
      index_q <= '0;
      opcode_q <= OPC_NONE;
      reason_q <= RSN_OK;
      region_q <= '0;
      acl_q <= 1'b0;
      handle_field_q <= '0;
      handle_q <= '0;
      priority_q <= '0;
      action_q <= '0;
      key_q <= '0;
      mask_q <= '0;
      prefix_q <= '0;
      prefix_len_q <= '0;
      slot_q <= '0;
      base_q <= '0;
      size_q <= '0;
      key_width_q <= '0;
      window_lo_valid_q <= 1'b0;
      window_lo_q <= '0;
      window_hi_valid_q <= 1'b0;
      window_hi_q <= '0;
      lo_q <= '0;
      hi_q <= '0;
      empty_q <= 1'b1;
      up_lo_q <= '0;
      up_ok_q <= 1'b0;
      down_hi_q <= '0;
      down_ok_q <= 1'b0;
      placed_q <= '0;
    end else begin
      case (state)
        P_IDLE: begin
          if (cmd.valid) begin
            index_q <= cmd.index;
            opcode_q <= cmd.opcode;
            reason_q <= cmd.reason;
            region_q <= cmd.region;
            acl_q <= cmd.acl;
            handle_field_q <= cmd.handle_field;
            handle_q <= cmd.handle;
            priority_q <= cmd.rule_priority;
            action_q <= cmd.action;
            key_q <= cmd.key;
            mask_q <= cmd.mask;
            prefix_q <= cmd.prefix;
            prefix_len_q <= cmd.prefix_len;
            slot_q <= cmd.slot;
            placed_q <= cmd.slot;
            base_q <= region.cfg[cmd.region].base;
            size_q <= region.cfg[cmd.region].size;
            key_width_q <= region.cfg[cmd.region].key_width;
            if ((cmd.opcode != OPC_INSERT) || (cmd.reason != RSN_OK)) begin
              state <= P_OUTPUT;
            end else if (cmd.acl) begin
              state <= P_BAND_REQ;
            end else begin
              state <= P_WALK_REQ;
            end
          end
        end

        P_WALK_REQ: begin
          if (trie.req_ready) begin
            state <= P_WALK_WAIT;
          end
        end

        P_WALK_WAIT: begin
          if (trie.rsp_valid) begin
            window_lo_valid_q <= trie.rsp_lo_valid;
            window_lo_q <= trie.rsp_lo;
            window_hi_valid_q <= trie.rsp_hi_valid;
            window_hi_q <= trie.rsp_hi;
            if (trie.rsp_uncorrectable) begin
              reason_q <= RSN_ECC_ERROR;
              state <= P_OUTPUT;
            end else if (trie.rsp_duplicate) begin
              reason_q <= RSN_DUPLICATE_PREFIX;
              state <= P_OUTPUT;
            end else begin
              state <= P_CLIP;
            end
          end
        end

        P_BAND_REQ: begin
          if (free.req_ready) begin
            state <= P_BAND_WAIT;
          end
        end

        P_BAND_WAIT: begin
          if (free.rsp_valid) begin
            window_lo_valid_q <= free.rsp_lo_valid;
            window_lo_q <= free.rsp_lo;
            window_hi_valid_q <= free.rsp_hi_valid;
            window_hi_q <= free.rsp_hi;
            if (free.rsp_uncorrectable) begin
              reason_q <= RSN_ECC_ERROR;
              state <= P_OUTPUT;
            end else begin
              state <= P_CLIP;
            end
          end
        end

        P_CLIP: begin
          lo_q <= clip_lo;
          hi_q <= clip_hi;
          empty_q <= clip_empty;
          state <= P_RANGES;
        end

        // Split the window at the target once it is ready
        P_RANGES: begin
          if (target_age == TARGET_AGE_W'(TARGET_STAGES)) begin
            up_lo_q <= SLOT_W'((target_q > lo_q) ? target_q : lo_q);
            up_ok_q <= !empty_q && (target_q <= hi_q);
            down_hi_q <= SLOT_W'(((target_q - 1'b1) < hi_q) ? target_q - 1'b1 : hi_q);
            down_ok_q <= !empty_q && (target_q > lo_q);
            state <= P_FIND_UP_REQ;
          end
        end

        P_FIND_UP_REQ: begin
          if (!up_ok_q) begin
            state <= P_FIND_DOWN_REQ;
          end else if (free.req_ready) begin
            state <= P_FIND_UP_WAIT;
          end
        end

        P_FIND_UP_WAIT: begin
          if (free.rsp_valid) begin
            if (free.rsp_found) begin
              placed_q <= free.rsp_slot;
              state <= P_OUTPUT;
            end else begin
              state <= P_FIND_DOWN_REQ;
            end
          end
        end

        P_FIND_DOWN_REQ: begin
          if (!down_ok_q) begin
            reason_q <= RSN_NO_PLACEMENT;
            state <= P_OUTPUT;
          end else if (free.req_ready) begin
            state <= P_FIND_DOWN_WAIT;
          end
        end

        P_FIND_DOWN_WAIT: begin
          if (free.rsp_valid) begin
            if (free.rsp_found) begin
              placed_q <= free.rsp_slot;
            end else begin
              reason_q <= RSN_NO_PLACEMENT;
            end
            state <= P_OUTPUT;
          end
        end

        P_OUTPUT: begin
          if (plan.ready) begin
            state <= P_IDLE;
          end
        end

        default: begin
          state <= P_IDLE;
        end
      endcase
    end
  end

  // Trie walk request
  assign trie.req_valid = rst_n && (state == P_WALK_REQ);
  assign trie.req_op = TRIE_WALK;
  assign trie.req_region = region_q;
  assign trie.req_prefix = prefix_q;
  assign trie.req_len = prefix_len_q;
  assign trie.req_slot = '0;
  assign trie.req_node = '0;
  assign trie.req_count = '0;
  logic unused_new_fields;
  assign unused_new_fields = ^{trie.rsp_capped, free.rsp_priority};

  // Free map requests
  always_comb begin
    free.req_valid = 1'b0;
    free.req_op = FREE_FIND;
    free.req_lo = up_lo_q;
    free.req_hi = SLOT_W'(hi_q);
    free.req_first = 1'b1;
    free.req_used = 1'b0;
    free.req_slot = '0;
    free.req_region = region_q;
    free.req_priority = priority_q;
    case (state)
      P_BAND_REQ: begin
        free.req_valid = rst_n;
        free.req_op = FREE_BAND_WINDOW;
      end
      P_FIND_UP_REQ: begin
        free.req_valid = rst_n && up_ok_q;
      end
      P_FIND_DOWN_REQ: begin
        free.req_valid = rst_n && down_ok_q;
        free.req_lo = SLOT_W'(lo_q);
        free.req_hi = down_hi_q;
        free.req_first = 1'b0;
      end
      default: begin
        free.req_valid = 1'b0;
      end
    endcase
  end

  // Quarantine state is not needed for planning
  assign free.q_slot = '0;

  // Plan output
  assign plan.valid = rst_n && (state == P_OUTPUT);
  assign plan.index = index_q;
  assign plan.opcode = opcode_q;
  assign plan.reason = reason_q;
  assign plan.region = region_q;
  assign plan.acl = acl_q;
  assign plan.handle_field = handle_field_q;
  assign plan.handle = handle_q;
  assign plan.rule_priority = priority_q;
  assign plan.action = action_q;
  assign plan.key = key_q;
  assign plan.mask = mask_q;
  assign plan.prefix = prefix_q;
  assign plan.prefix_len = prefix_len_q;
  assign plan.slot = slot_q;
  assign plan.target = placed_q;
  assign plan.move_count = '0;
  assign plan.first_dst = placed_q;

  // Read the chain buffer for the move list
  assign plan.move_src = (CHAIN_COUNT_W'(plan.move_index) < chain_count) ?
      chain_slot[plan.move_index] : '0;

endmodule
