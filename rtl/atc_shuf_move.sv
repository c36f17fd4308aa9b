// Update engine move loop

module atc_shuf_move
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT   = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH    = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W       = $clog2(SLOT_COUNT),
    localparam int PREFIX_W     = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX,
    localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1),
    localparam int MOVE_INDEX_W = $clog2(MOVE_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Move list of the plan, read by index
    input  logic                    start,
    input  logic [MOVE_COUNT_W-1:0] move_count,
    input  logic [      SLOT_W-1:0] first_dst,
    output logic [MOVE_INDEX_W-1:0] move_index,
    input  logic [      SLOT_W-1:0] move_src,
    input  logic [ KEY_WIDTH_W-1:0] key_width,

    // Shared sequencers
    output logic fetch_start,
    input  logic fetch_capture,
    input  logic fetch_done,
    input  logic fetch_uncorrectable,
    output logic ops_start,
    input  logic ops_done,
    input  logic ops_succeeded,
    input  logic ops_invalidate_failed,
    input  logic ops_failed_on_source,
    output logic commit_move_start,
    output logic commit_copy_start,
    input  logic commit_done,

    // Shadow entry of the rule at the source
    input logic [ KEY_WIDTH-1:0] entry_key,
    input logic [ KEY_WIDTH-1:0] entry_mask,
    input logic [  ACTION_W-1:0] entry_action,
    input logic [  HANDLE_W-1:0] entry_handle,
    input logic [PRIORITY_W-1:0] entry_priority,
    input logic [    NODE_W-1:0] entry_node,

    // Move under work
    output logic                    active,
    output logic                    busy,
    output logic [      SLOT_W-1:0] target,
    output logic [      SLOT_W-1:0] source,
    output logic [   KEY_WIDTH-1:0] rule_key,
    output logic [   KEY_WIDTH-1:0] rule_mask,
    output logic [    ACTION_W-1:0] rule_action,
    output logic [    HANDLE_W-1:0] rule_handle,
    output logic [  PRIORITY_W-1:0] rule_priority,
    output logic [      NODE_W-1:0] rule_node,
    output logic [    PREFIX_W-1:0] rule_prefix,
    output logic [PREFIX_LEN_W-1:0] rule_prefix_len,

    // Loop outcome, one cycle; moves_done holds until the next start
    output logic                    done,
    output logic                    device_error,
    output logic                    stuck,
    output logic                    ecc_error,
    output logic                    moved,
    output logic [MOVE_COUNT_W-1:0] moves_done
);

  localparam int SHIFT_W = $clog2(PREFIX_W + 1);
  localparam int SHIFT_LOW_W = 3;

  typedef enum logic [2:0] {
    MOVE_IDLE,
    MOVE_SOURCE,
    MOVE_FETCH,
    MOVE_OPS,
    MOVE_COMMIT,
    MOVE_COPY
  } move_state_e;

  move_state_e state_q;
  logic [MOVE_COUNT_W-1:0] count_q;
  logic [MOVE_COUNT_W-1:0] index_q;
  logic busy_q;
  logic [SHIFT_W-1:0] shift;
  logic [PREFIX_W-1:0] prefix_low_q;
  logic [SHIFT_W-1:SHIFT_LOW_W] shift_high_q;

  assign move_index = MOVE_INDEX_W'(index_q);
  assign active = (state_q != MOVE_IDLE);
  assign busy = busy_q;

  assign fetch_start = (state_q == MOVE_SOURCE);
  assign ops_start = (state_q == MOVE_FETCH) && fetch_done && !fetch_uncorrectable;

  // Step through the list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= MOVE_IDLE;
      count_q <= '0;
      index_q <= '0;
      busy_q <= 1'b0;
      target <= '0;
      source <= '0;
      commit_move_start <= 1'b0;
      commit_copy_start <= 1'b0;
      done <= 1'b0;
      device_error <= 1'b0;
      stuck <= 1'b0;
      ecc_error <= 1'b0;
      moved <= 1'b0;
      moves_done <= '0;
    end else begin
      commit_move_start <= 1'b0;
      commit_copy_start <= 1'b0;
      done <= 1'b0;
      device_error <= 1'b0;
      stuck <= 1'b0;
      ecc_error <= 1'b0;
      moved <= 1'b0;
      unique case (state_q)
        MOVE_IDLE: begin
          if (start) begin
            count_q <= move_count;
            index_q <= '0;
            moves_done <= '0;
            target <= first_dst;
            state_q <= MOVE_SOURCE;
          end
        end

        // Each move fills the slot that the one before it left
        MOVE_SOURCE: begin
          source  <= move_src;
          state_q <= MOVE_FETCH;
          if (index_q != '0) begin
            target <= source;
          end
        end

        MOVE_FETCH: begin
          if (fetch_done) begin
            if (fetch_uncorrectable) begin
              done <= 1'b1;
              ecc_error <= 1'b1;
              state_q <= MOVE_IDLE;
            end else begin
              busy_q  <= 1'b1;
              state_q <= MOVE_OPS;
            end
          end
        end

        // Keep a copy that could not be taken back: both slots hold the rule
        MOVE_OPS: begin
          if (ops_done) begin
            if (ops_succeeded) begin
              commit_move_start <= 1'b1;
              state_q <= MOVE_COMMIT;
            end else if (ops_invalidate_failed && ops_failed_on_source) begin
              commit_copy_start <= 1'b1;
              state_q <= MOVE_COPY;
            end else begin
              busy_q <= 1'b0;
              done <= 1'b1;
              device_error <= !ops_invalidate_failed;
              stuck <= ops_invalidate_failed;
              state_q <= MOVE_IDLE;
            end
          end
        end

        MOVE_COMMIT: begin
          if (commit_done) begin
            busy_q <= 1'b0;
            moved <= 1'b1;
            moves_done <= moves_done + 1'b1;
            index_q <= index_q + 1'b1;
            if (index_q + 1'b1 == count_q) begin
              done <= 1'b1;
              state_q <= MOVE_IDLE;
            end else begin
              state_q <= MOVE_SOURCE;
            end
          end
        end

        MOVE_COPY: begin
          if (commit_done) begin
            busy_q <= 1'b0;
            done <= 1'b1;
            stuck <= 1'b1;
            state_q <= MOVE_IDLE;
          end
        end

        default: begin
          state_q <= MOVE_IDLE;
        end
      endcase
    end
  end

  // Rule at the source
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rule_key <= '0;
      rule_mask <= '0;
      rule_action <= '0;
      rule_handle <= '0;
      rule_priority <= '0;
      rule_node <= '0;
    end else if (fetch_capture && (state_q == MOVE_FETCH)) begin
      rule_key <= entry_key;
      rule_mask <= entry_mask;
      rule_action <= entry_action;
      rule_handle <= entry_handle;
      rule_priority <= entry_priority;
      rule_node <= entry_node;
    end
  end

  // Derive the trie prefix from the stored key, in two shift steps
  assign shift = (32'(key_width) <= PREFIX_W) ? SHIFT_W'(PREFIX_W - 32'(key_width)) : '0;

  // The prefix settles two cycles after the fetch, long before the first device response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefix_low_q <= '0;
      shift_high_q <= '0;
      rule_prefix <= '0;
      rule_prefix_len <= '0;
    end else begin
      prefix_low_q <= (rule_key[PREFIX_W-1:0] & rule_mask[PREFIX_W-1:0]) << shift[SHIFT_LOW_W-1:0];
      shift_high_q <= shift[SHIFT_W-1:SHIFT_LOW_W];
      rule_prefix <= prefix_low_q << {shift_high_q, {SHIFT_LOW_W{1'b0}}};
      rule_prefix_len <= PREFIX_LEN_W'($countones(rule_mask[PREFIX_W-1:0]));
    end
  end

endmodule
