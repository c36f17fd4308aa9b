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
    // Move whole aligned pairs, each source read as its head and tail entries
    input  logic                    pair,

    // Shared sequencers
    output logic fetch_start,
    input  logic fetch_capture,
    input  logic fetch_uncorrectable,
    output logic ops_start,
    input  logic ops_done,
    input  logic ops_succeeded,
    input  logic ops_invalidate_failed,
    input  logic ops_failed_on_source,
    input  logic ops_failed_on_tail,
    output logic ops_source_allow,
    output logic commit_move_start,
    output logic commit_copy_start,
    output logic commit_hold_start,
    output logic commit_keep_tail,
    input  logic commit_released,
    input  logic commit_done,

    // Shadow entry of the rule at the source
    input logic [ KEY_WIDTH-1:0] entry_key,
    input logic [ KEY_WIDTH-1:0] entry_mask,
    input logic [  ACTION_W-1:0] entry_action,
    input logic [  HANDLE_W-1:0] entry_handle,
    input logic [PRIORITY_W-1:0] entry_priority,
    input logic [    NODE_W-1:0] entry_node,

    // Loop running, and a move in the op sequencer
    output logic                 running,
    output logic                 active,
    output logic [   SLOT_W-1:0] target,
    output logic [   SLOT_W-1:0] source,
    output logic [KEY_WIDTH-1:0] rule_key,
    output logic [KEY_WIDTH-1:0] rule_mask,
    output logic [KEY_WIDTH-1:0] rule_tail_key,
    output logic [KEY_WIDTH-1:0] rule_tail_mask,
    output logic [ ACTION_W-1:0] rule_action,

    // Move in the commit sequencer, or the slot a fetch reads
    output logic [      SLOT_W-1:0] commit_target,
    output logic [      SLOT_W-1:0] commit_source,
    output logic [   KEY_WIDTH-1:0] commit_key,
    output logic [   KEY_WIDTH-1:0] commit_mask,
    output logic [   KEY_WIDTH-1:0] commit_tail_key,
    output logic [   KEY_WIDTH-1:0] commit_tail_mask,
    output logic [    ACTION_W-1:0] commit_action,
    output logic [    HANDLE_W-1:0] commit_handle,
    output logic [  PRIORITY_W-1:0] commit_priority,
    output logic [      NODE_W-1:0] commit_node,
    output logic [    PREFIX_W-1:0] commit_prefix,
    output logic [PREFIX_LEN_W-1:0] commit_prefix_len,

    // Slots with ops in flight or state not yet committed
    output logic [1:0]             busy,
    output logic [1:0][SLOT_W-1:0] busy_slot,

    // Loop outcome, one cycle; moves_done holds until the next start
    output logic                    done,
    output logic                    device_error,
    output logic                    stuck,
    output logic                    ecc_error,
    output logic                    moved,
    output logic [MOVE_COUNT_W-1:0] moves_done
);

  localparam int SHIFT_W = $clog2(PREFIX_W + 1);
  localparam int SHIFT_STEP_W = (SHIFT_W > 3) ? 3 : SHIFT_W;
  localparam logic [SHIFT_W-1:0] SHIFT_LOW_MASK = SHIFT_W'((1 << SHIFT_STEP_W) - 1);

  // Commit sequencer jobs of the loop
  typedef enum logic [1:0] {
    JOB_NONE,
    JOB_FETCH,
    JOB_COMMIT,
    JOB_END
  } job_e;

  // A move's rule as the loop carries it
  typedef struct packed {
    logic [SLOT_W-1:0]     target;
    logic [SLOT_W-1:0]     source;
    logic [KEY_WIDTH-1:0]  key;
    logic [KEY_WIDTH-1:0]  mask;
    logic [KEY_WIDTH-1:0]  tail_key;
    logic [KEY_WIDTH-1:0]  tail_mask;
    logic [ACTION_W-1:0]   action;
    logic [HANDLE_W-1:0]   handle;
    logic [PRIORITY_W-1:0] rule_priority;
    logic [NODE_W-1:0]     node;
  } move_t;

  logic running_q;
  logic [MOVE_COUNT_W-1:0] count_q;
  logic [MOVE_COUNT_W-1:0] fetch_index_q;
  logic [SLOT_W-1:0] source_q;
  logic source_ready_q;
  logic [SLOT_W-1:0] last_source_q;
  logic fetch_tail_q;
  job_e job_q;

  // Fetched move, move in the op sequencer, move being committed
  move_t next_q;
  logic next_valid_q;
  logic next_bad_q;
  move_t ops_q;
  logic ops_valid_q;
  logic ops_finished_q;
  logic ops_clean_q;
  logic ops_stuck_q;
  logic ops_on_source_q;
  logic ops_on_tail_q;
  logic keep_tail_q;
  logic tail_stuck;
  move_t commit_q;
  logic commit_pending_q;
  logic commit_released_q;

  // Loop control
  move_t commit_view;
  logic failed;
  logic fetch_go;
  logic ops_go;
  logic commit_go;
  logic end_go;
  logic settle;
  logic [SHIFT_W-1:0] shift;
  logic [SHIFT_W-1:0] shift_high_q;
  logic [PREFIX_W-1:0] prefix_low_q;

  assign move_index = MOVE_INDEX_W'(fetch_index_q);
  assign running = running_q;
  assign active = ops_valid_q;
  assign target = ops_q.target;
  assign source = ops_q.source;
  assign rule_key = ops_q.key;
  assign rule_mask = ops_q.mask;
  assign rule_tail_key = ops_q.tail_key;
  assign rule_tail_mask = ops_q.tail_mask;
  assign rule_action = ops_q.action;

  // The commit sequencer samples the node as its job starts, before commit_q is loaded
  assign commit_view = (commit_go || end_go) ? ops_q : commit_q;
  assign commit_target = commit_view.target;
  assign commit_source = (job_q == JOB_FETCH) ? (source_q | SLOT_W'(fetch_tail_q)) :
      commit_view.source;
  assign commit_key = commit_view.key;
  assign commit_mask = commit_view.mask;
  assign commit_tail_key = commit_view.tail_key;
  assign commit_tail_mask = commit_view.tail_mask;
  assign commit_action = commit_view.action;
  assign commit_handle = commit_view.handle;
  assign commit_priority = commit_view.rule_priority;
  assign commit_node = commit_view.node;

  // Hold the source INVALIDATE while the move before is uncommitted, since only two busy slots
  // are published
  assign ops_source_allow = !commit_pending_q;

  // A failed move, an unreadable source or the last commit ends the loop. Once the op sequencer
  // has failed, no further fetch or op starts.
  assign failed = ops_finished_q && !ops_clean_q;
  assign settle = (job_q == JOB_NONE) && !commit_pending_q;

  // Move the finished move into the commit sequencer first, then fetch ahead
  assign commit_go = running_q && ops_finished_q && ops_clean_q && (job_q == JOB_NONE)
      && !commit_pending_q;
  assign fetch_go = running_q && !failed && (job_q == JOB_NONE) && !commit_go
      && !next_valid_q && source_ready_q && (fetch_index_q != count_q);
  assign ops_go = running_q && !ops_valid_q && next_valid_q && !next_bad_q
      && (!commit_pending_q || commit_released_q || commit_released);
  assign end_go = running_q && failed && settle;

  assign fetch_start = fetch_go;
  assign ops_start = ops_go;
  // A source tail that stays valid after a clean head INVALIDATE still lets the pair move, with
  // the tail kept out of the free map
  assign tail_stuck = ops_stuck_q && ops_on_source_q && ops_on_tail_q;
  assign commit_move_start = commit_go || (end_go && tail_stuck);
  assign commit_copy_start = end_go && ops_stuck_q && ops_on_source_q && !ops_on_tail_q;
  assign commit_hold_start = end_go && ops_stuck_q && !ops_on_source_q;
  assign commit_keep_tail = keep_tail_q;

  // Publish the committing move's slots while it is pending, else the op sequencer's
  always_comb begin
    busy = {commit_pending_q || ops_valid_q, commit_pending_q || ops_valid_q};
    busy_slot[1] = commit_pending_q ? commit_q.target : ops_q.source;
    busy_slot[0] = ops_valid_q ? ops_q.target : commit_q.source;
  end

  // Step through the list
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      count_q <= '0;
      fetch_index_q <= '0;
      source_q <= '0;
      source_ready_q <= 1'b0;
      last_source_q <= '0;
      fetch_tail_q <= 1'b0;
      job_q <= JOB_NONE;
      next_q <= '0;
      next_valid_q <= 1'b0;
      next_bad_q <= 1'b0;
      ops_q <= '0;
      ops_valid_q <= 1'b0;
      ops_finished_q <= 1'b0;
      ops_clean_q <= 1'b0;
      ops_stuck_q <= 1'b0;
      ops_on_source_q <= 1'b0;
      ops_on_tail_q <= 1'b0;
      keep_tail_q <= 1'b0;
      commit_q <= '0;
      commit_pending_q <= 1'b0;
      commit_released_q <= 1'b0;
      done <= 1'b0;
      device_error <= 1'b0;
      stuck <= 1'b0;
      ecc_error <= 1'b0;
      moved <= 1'b0;
      moves_done <= '0;
    end else begin
      done <= 1'b0;
      device_error <= 1'b0;
      stuck <= 1'b0;
      ecc_error <= 1'b0;
      moved <= 1'b0;

      // Read the source of the next move from the list a cycle ahead of its fetch
      source_q <= move_src;
      source_ready_q <= running_q && !fetch_capture && !start;

      if (start) begin
        running_q <= 1'b1;
        count_q <= move_count;
        fetch_index_q <= '0;
        last_source_q <= first_dst;
        fetch_tail_q <= 1'b0;
        next_valid_q <= 1'b0;
        next_bad_q <= 1'b0;
        ops_valid_q <= 1'b0;
        ops_finished_q <= 1'b0;
        commit_pending_q <= 1'b0;
        moves_done <= '0;
      end

      // Fetch the rule at the next source; each move fills the slot that the one before left.
      // A pair's head entry is read first and its tail entry by a second fetch.
      if (fetch_go) begin
        job_q <= JOB_FETCH;
      end
      if ((job_q == JOB_FETCH) && fetch_capture && fetch_tail_q) begin
        job_q <= JOB_NONE;
        fetch_tail_q <= 1'b0;
        next_valid_q <= 1'b1;
        next_bad_q <= next_bad_q || fetch_uncorrectable;
        next_q.tail_key <= entry_key;
        next_q.tail_mask <= entry_mask;
        last_source_q <= source_q;
        fetch_index_q <= fetch_index_q + 1'b1;
      end
      if ((job_q == JOB_FETCH) && fetch_capture && !fetch_tail_q) begin
        job_q <= JOB_NONE;
        fetch_tail_q <= pair;
        next_valid_q <= !pair;
        next_bad_q <= fetch_uncorrectable;
        next_q.target <= last_source_q;
        next_q.source <= source_q;
        next_q.key <= entry_key;
        next_q.mask <= entry_mask;
        next_q.tail_key <= '0;
        next_q.tail_mask <= '0;
        next_q.action <= entry_action;
        next_q.handle <= entry_handle;
        next_q.rule_priority <= entry_priority;
        next_q.node <= entry_node;
        if (!pair) begin
          last_source_q <= source_q;
          fetch_index_q <= fetch_index_q + 1'b1;
        end
      end

      // Hand the fetched move to the op sequencer
      if (ops_go) begin
        ops_q <= next_q;
        ops_valid_q <= 1'b1;
        ops_finished_q <= 1'b0;
        next_valid_q <= 1'b0;
      end

      // Keep the outcome until the commit sequencer can take the move
      if (ops_valid_q && ops_done) begin
        ops_finished_q <= 1'b1;
        ops_clean_q <= ops_succeeded;
        ops_stuck_q <= ops_invalidate_failed;
        ops_on_source_q <= ops_failed_on_source;
        ops_on_tail_q <= ops_failed_on_tail;
      end

      // Commit the move beside the next one's ops
      if (commit_go) begin
        job_q <= JOB_COMMIT;
        commit_q <= ops_q;
        commit_pending_q <= 1'b1;
        commit_released_q <= 1'b0;
        ops_valid_q <= 1'b0;
        ops_finished_q <= 1'b0;
      end
      if (commit_released) begin
        commit_released_q <= 1'b1;
      end
      if ((job_q == JOB_COMMIT) && commit_done) begin
        job_q <= JOB_NONE;
        commit_pending_q <= 1'b0;
        moved <= 1'b1;
        moves_done <= moves_done + 1'b1;
      end

      // Stop after the last move, or after the move before an unreadable source
      if (running_q && !failed && settle && !ops_valid_q && !start && (
          (moves_done == count_q) || (next_valid_q && next_bad_q))) begin
        running_q <= 1'b0;
        done <= 1'b1;
        ecc_error <= (moves_done != count_q);
      end

      // Keep a copy or target that could not be taken back: the slot stays counted used
      if (end_go) begin
        if (ops_stuck_q) begin
          job_q <= JOB_END;
        end else begin
          running_q <= 1'b0;
          ops_valid_q <= 1'b0;
          ops_finished_q <= 1'b0;
          done <= 1'b1;
          device_error <= 1'b1;
        end
      end
      if (end_go && ops_stuck_q) begin
        commit_q <= ops_q;
        commit_pending_q <= 1'b1;
        keep_tail_q <= tail_stuck;
      end
      if ((job_q == JOB_END) && commit_done) begin
        job_q <= JOB_NONE;
        keep_tail_q <= 1'b0;
        moved <= keep_tail_q;
        moves_done <= moves_done + MOVE_COUNT_W'(keep_tail_q);
        commit_pending_q <= 1'b0;
        running_q <= 1'b0;
        ops_valid_q <= 1'b0;
        ops_finished_q <= 1'b0;
        done <= 1'b1;
        stuck <= 1'b1;
      end
    end
  end

  // Derive the trie prefix of the committing move from its key, in two shift steps
  assign shift = (32'(key_width) <= PREFIX_W) ? SHIFT_W'(PREFIX_W - 32'(key_width)) : '0;

  // The prefix settles two cycles after the commit starts, ahead of its trie request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefix_low_q <= '0;
      shift_high_q <= '0;
      commit_prefix <= '0;
      commit_prefix_len <= '0;
    end else begin
      prefix_low_q <= (commit_q.key[PREFIX_W-1:0] & commit_q.mask[PREFIX_W-1:0])
          << (shift & SHIFT_LOW_MASK);
      shift_high_q <= shift & ~SHIFT_LOW_MASK;
      commit_prefix <= prefix_low_q << shift_high_q;
      commit_prefix_len <= PREFIX_LEN_W'($countones(commit_q.mask[PREFIX_W-1:0]));
    end
  end

endmodule
