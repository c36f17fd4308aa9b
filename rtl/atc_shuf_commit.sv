// Update engine state access and commit

module atc_shuf_commit
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT   = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH    = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W       = $clog2(SLOT_COUNT),
    localparam int PREFIX_W     = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX,
    localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1)
) (
    input logic clk,
    input logic rst_n,

    // Jobs, one at a time
    input logic fetch_start,
    input logic trie_insert_start,
    input logic insert_start,
    input logic rollback_start,
    input logic delete_start,
    input logic modify_start,
    input logic move_start,
    input logic copy_start,
    input logic hold_start,
    // A move whose source tail could not be invalidated leaves that tail counted used
    input logic keep_source_tail,
    input logic flush_slot_start,
    input logic flush_tables_start,

    // New route rule's trie insert, taken at trie_insert_start
    input logic [REGION_W-1:0] insert_region,
    input logic [PREFIX_W-1:0] insert_prefix,
    input logic [PREFIX_LEN_W-1:0] insert_len,
    input logic [SLOT_W-1:0] insert_slot,

    // Rule under work, stable during a job; a move goes from source to slot
    input logic [SLOT_W-1:0] slot,
    input logic [SLOT_W-1:0] source,
    input logic [REGION_W-1:0] region,
    input logic acl,
    input logic [HANDLE_W-1:0] handle,
    input logic [PRIORITY_W-1:0] rule_priority,
    input logic [ACTION_W-1:0] rule_action,
    input logic [KEY_WIDTH-1:0] key,
    input logic [KEY_WIDTH-1:0] mask,
    // A pair rule also keeps its tail entry at slot + 1 (source + 1)
    input logic pair,
    input logic [KEY_WIDTH-1:0] tail_key,
    input logic [KEY_WIDTH-1:0] tail_mask,
    input logic [PREFIX_W-1:0] prefix,
    input logic [PREFIX_LEN_W-1:0] prefix_len,
    input logic [NODE_W-1:0] node,

    // Job outcome, one cycle; released follows a move's source release
    output logic done,
    output logic released,
    output logic trie_answer,
    output logic trie_uncorrectable,
    output logic uncorrectable,
    output logic trie_full,

    // Fetched shadow entry, valid in the response cycle
    output logic fetch_capture,

    atc_shadow_if.client shadow,
    atc_trie_if.client   trie,
    atc_free_if.client   free
);

  typedef enum logic [4:0] {
    COMMIT_IDLE,
    COMMIT_FETCH_REQ,
    COMMIT_FETCH_RSP,
    COMMIT_ENTRY_WRITE,
    COMMIT_SOURCE_CLEAR,
    COMMIT_HANDLE_WRITE,
    COMMIT_TRIE_SET_REQ,
    COMMIT_ALLOC,
    COMMIT_SOURCE_RELEASE,
    COMMIT_SOURCE_BAND_REMOVE,
    COMMIT_BAND_ADD,
    COMMIT_RELEASE,
    COMMIT_HANDLE_CLEAR,
    COMMIT_TRIE_DELETE_REQ,
    COMMIT_TRIE_DELETE_RSP,
    COMMIT_BAND_REMOVE,
    COMMIT_ENTRY_CLEAR,
    COMMIT_FLUSH_SLOT,
    COMMIT_TRIE_FLUSH_REQ,
    COMMIT_TRIE_FLUSH_RSP,
    COMMIT_BAND_FLUSH,
    COMMIT_SHADOW_FLUSH_REQ,
    COMMIT_SHADOW_FLUSH_RSP
  } commit_state_e;

  typedef enum logic [2:0] {
    JOB_INSERT,
    JOB_MODIFY,
    JOB_MOVE,
    JOB_COPY,
    JOB_DELETE,
    JOB_ROLLBACK,
    JOB_HOLD
  } job_e;

  commit_state_e state_q;
  commit_state_e state_d;
  job_e job_q;
  job_e job_d;
  logic [NODE_W-1:0] node_q;
  logic [NODE_W-1:0] node_d;
  logic done_d;
  logic uncorrectable_d;
  logic entry_taken;
  logic handle_taken;
  logic trie_taken;
  logic free_taken;
  logic flush_taken;
  logic on_source;
  logic tail_q;
  logic tail_d;
  logic tail_next;
  logic [SLOT_W-1:0] tail_bit;
  logic trie_owed_q;
  logic trie_request;

  // Trie insert of the new route rule, answered while other jobs run
  logic insert_want_q;
  logic insert_owed_q;
  logic [REGION_W-1:0] insert_region_q;
  logic [PREFIX_W-1:0] insert_prefix_q;
  logic [PREFIX_LEN_W-1:0] insert_len_q;
  logic [SLOT_W-1:0] insert_slot_q;
  logic [NODE_W-1:0] insert_node_q;
  logic insert_taken;

  assign entry_taken = shadow.entry_req_valid && shadow.entry_req_ready;
  assign handle_taken = shadow.handle_req_valid && shadow.handle_req_ready;
  assign trie_taken = trie.req_valid && trie.req_ready && !insert_want_q;
  assign free_taken = free.req_valid && free.req_ready;
  assign flush_taken = shadow.flush_req_valid && shadow.flush_req_ready;
  assign fetch_capture = (state_q == COMMIT_FETCH_RSP) && shadow.entry_rsp_valid;

  // Steps that act on the slot a move leaves; a fetch reads the rule about to move
  assign on_source = (state_q == COMMIT_FETCH_REQ) || (state_q == COMMIT_SOURCE_CLEAR)
      || (state_q == COMMIT_SOURCE_RELEASE) || (state_q == COMMIT_SOURCE_BAND_REMOVE);

  // A pair's entry steps run twice, head then tail; a modify writes the head entry alone
  assign tail_next = pair && !tail_q && (job_q != JOB_MODIFY)
      && !(keep_source_tail && (state_q == COMMIT_SOURCE_RELEASE));
  assign tail_bit = SLOT_W'(tail_q);

  // Shadow entry request
  always_comb begin
    shadow.entry_req_valid = 1'b0;
    shadow.entry_req_write = 1'b0;
    shadow.entry_wr_valid = 1'b0;
    shadow.entry_wr_region = '0;
    shadow.entry_wr_key = '0;
    shadow.entry_wr_mask = '0;
    shadow.entry_wr_action = '0;
    shadow.entry_wr_handle = '0;
    shadow.entry_wr_priority = '0;
    shadow.entry_wr_node = '0;
    shadow.entry_wr_tail = 1'b0;
    unique case (state_q)
      COMMIT_FETCH_REQ: begin
        shadow.entry_req_valid = rst_n;
      end
      COMMIT_ENTRY_WRITE: begin
        shadow.entry_req_valid = rst_n;
        shadow.entry_req_write = 1'b1;
        shadow.entry_wr_valid = 1'b1;
        shadow.entry_wr_region = region;
        shadow.entry_wr_key = tail_q ? tail_key : key;
        shadow.entry_wr_mask = tail_q ? tail_mask : mask;
        shadow.entry_wr_action = tail_q ? '0 : rule_action;
        shadow.entry_wr_handle = handle;
        shadow.entry_wr_priority = rule_priority;
        shadow.entry_wr_node = tail_q ? '0 : node_q;
        shadow.entry_wr_tail = tail_q;
      end
      COMMIT_ENTRY_CLEAR, COMMIT_SOURCE_CLEAR: begin
        shadow.entry_req_valid = rst_n;
        shadow.entry_req_write = 1'b1;
      end
      default: begin
        shadow.entry_req_valid = 1'b0;
      end
    endcase
  end

  assign shadow.entry_req_slot = (on_source ? source : slot) | tail_bit;

  // Handle map request
  assign shadow.handle_req_valid = rst_n
      && ((state_q == COMMIT_HANDLE_WRITE) || (state_q == COMMIT_HANDLE_CLEAR));
  assign shadow.handle_req_write = 1'b1;
  assign shadow.handle_req_handle = handle;
  assign shadow.handle_wr_mapped = (state_q == COMMIT_HANDLE_WRITE);
  assign shadow.handle_wr_slot = (state_q == COMMIT_HANDLE_WRITE) ? slot : '0;

  // Region flush of the shadow entries and handle map
  assign shadow.flush_req_valid = (state_q == COMMIT_SHADOW_FLUSH_REQ) && rst_n;
  assign shadow.flush_req_region = region;

  // A move's slot update and the new rule's insert run in the trie while other jobs go on;
  // a later trie request waits for the response
  assign insert_taken = insert_want_q && trie.req_valid && trie.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trie_owed_q <= 1'b0;
    end else if (((state_q == COMMIT_TRIE_SET_REQ) && trie_taken) || insert_taken) begin
      trie_owed_q <= 1'b1;
    end else if (trie.rsp_valid) begin
      trie_owed_q <= 1'b0;
    end
  end

  // Send the insert ahead of any job's trie request, and keep its node
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      insert_want_q <= 1'b0;
      insert_owed_q <= 1'b0;
      insert_node_q <= '0;
    end else begin
      if (trie_insert_start) begin
        insert_want_q <= 1'b1;
      end else if (insert_taken) begin
        insert_want_q <= 1'b0;
        insert_owed_q <= 1'b1;
      end
      if (insert_owed_q && trie.rsp_valid) begin
        insert_owed_q <= 1'b0;
        insert_node_q <= trie.rsp_node;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trie_insert_start) begin
      insert_region_q <= insert_region;
      insert_prefix_q <= insert_prefix;
      insert_len_q <= insert_len;
      insert_slot_q <= insert_slot;
    end
  end

  // Trie request
  always_comb begin
    trie_request = 1'b0;
    trie.req_op = TRIE_INSERT;
    trie.req_prefix = '0;
    trie.req_len = '0;
    trie.req_slot = '0;
    trie.req_node = '0;
    unique case (state_q)
      COMMIT_TRIE_SET_REQ: begin
        trie_request = 1'b1;
        trie.req_op = TRIE_SET_SLOT;
        trie.req_prefix = prefix;
        trie.req_len = prefix_len;
        trie.req_slot = slot;
        trie.req_node = node_q;
      end
      COMMIT_TRIE_DELETE_REQ: begin
        trie_request  = 1'b1;
        trie.req_op   = TRIE_DELETE;
        trie.req_node = node_q;
      end
      COMMIT_TRIE_FLUSH_REQ: begin
        trie_request = 1'b1;
        trie.req_op  = TRIE_FLUSH;
      end
      default: begin
        trie_request = 1'b0;
      end
    endcase
    if (insert_want_q) begin
      trie.req_op = TRIE_INSERT;
      trie.req_prefix = insert_prefix_q;
      trie.req_len = insert_len_q;
      trie.req_slot = insert_slot_q;
      trie.req_node = '0;
    end
  end

  assign trie.req_valid  = (trie_request || insert_want_q) && !trie_owed_q && rst_n;
  assign trie.req_region = insert_want_q ? insert_region_q : region;
  assign trie.req_count  = '0;

  // Free map and band table request
  always_comb begin
    free.req_valid = 1'b0;
    free.req_op = FREE_ALLOC;
    free.req_priority = '0;
    free.req_pair = 1'b0;
    unique case (state_q)
      // A hold keeps a slot that may still be valid in the device out of placement
      COMMIT_ALLOC: begin
        free.req_valid = rst_n;
        free.req_op = (job_q == JOB_HOLD) ? FREE_HOLD : FREE_ALLOC;
        free.req_pair = pair;
      end
      COMMIT_BAND_ADD: begin
        free.req_valid = rst_n;
        free.req_op = FREE_BAND_ADD;
        free.req_priority = rule_priority;
      end
      COMMIT_RELEASE, COMMIT_SOURCE_RELEASE: begin
        free.req_valid = rst_n;
        free.req_op = FREE_RELEASE;
      end
      COMMIT_BAND_REMOVE, COMMIT_SOURCE_BAND_REMOVE: begin
        free.req_valid = rst_n;
        free.req_op = FREE_BAND_REMOVE;
        free.req_priority = rule_priority;
      end
      COMMIT_FLUSH_SLOT: begin
        free.req_valid = rst_n;
        free.req_op = FREE_FLUSH_SLOT;
      end
      COMMIT_BAND_FLUSH: begin
        free.req_valid = rst_n;
        free.req_op = FREE_FLUSH_BANDS;
      end
      default: begin
        free.req_valid = 1'b0;
      end
    endcase
  end

  assign free.req_lo = '0;
  assign free.req_hi = '0;
  assign free.req_first = 1'b0;
  assign free.req_used = 1'b0;
  assign free.req_slot = (on_source ? source : slot) | tail_bit;
  assign free.req_region = region;

  // Step through the job
  always_comb begin
    state_d = state_q;
    job_d = job_q;
    node_d = node_q;
    tail_d = tail_q;
    done_d = 1'b0;
    uncorrectable_d = 1'b0;
    unique case (state_q)
      COMMIT_IDLE: begin
        node_d = node;
        if (fetch_start) begin
          state_d = COMMIT_FETCH_REQ;
        end else if (insert_start) begin
          job_d   = JOB_INSERT;
          node_d  = acl ? '0 : insert_node_q;
          state_d = COMMIT_ENTRY_WRITE;
        end else if (rollback_start) begin
          job_d   = JOB_ROLLBACK;
          node_d  = insert_node_q;
          state_d = COMMIT_TRIE_DELETE_REQ;
        end else if (delete_start) begin
          job_d   = JOB_DELETE;
          state_d = COMMIT_RELEASE;
        end else if (modify_start) begin
          job_d   = JOB_MODIFY;
          state_d = COMMIT_ENTRY_WRITE;
        end else if (move_start) begin
          job_d   = JOB_MOVE;
          state_d = COMMIT_SOURCE_RELEASE;
        end else if (copy_start) begin
          job_d   = JOB_COPY;
          state_d = COMMIT_ENTRY_WRITE;
        end else if (hold_start) begin
          job_d   = JOB_HOLD;
          state_d = COMMIT_ALLOC;
        end else if (flush_slot_start) begin
          state_d = COMMIT_FLUSH_SLOT;
        end else if (flush_tables_start) begin
          state_d = acl ? COMMIT_BAND_FLUSH : COMMIT_TRIE_FLUSH_REQ;
        end
      end

      COMMIT_FETCH_REQ: begin
        if (entry_taken) begin
          state_d = COMMIT_FETCH_RSP;
        end
      end

      COMMIT_FETCH_RSP: begin
        if (shadow.entry_rsp_valid) begin
          state_d = COMMIT_IDLE;
          done_d = 1'b1;
          uncorrectable_d = shadow.entry_rsp_uncorrectable;
        end
      end

      COMMIT_ENTRY_WRITE: begin
        if (entry_taken) begin
          tail_d = tail_next;
        end
        if (entry_taken && !tail_next) begin
          unique case (job_q)
            JOB_INSERT: state_d = COMMIT_HANDLE_WRITE;
            JOB_MOVE:   state_d = COMMIT_SOURCE_CLEAR;
            JOB_COPY:   state_d = COMMIT_ALLOC;
            default: begin
              state_d = COMMIT_IDLE;
              done_d  = 1'b1;
            end
          endcase
        end
      end

      COMMIT_SOURCE_CLEAR: begin
        if (entry_taken) begin
          tail_d = tail_next;
        end
        if (entry_taken && !tail_next) begin
          state_d = COMMIT_HANDLE_WRITE;
        end
      end

      COMMIT_HANDLE_WRITE: begin
        if (handle_taken) begin
          state_d = ((job_q == JOB_MOVE) && !acl) ? COMMIT_TRIE_SET_REQ : COMMIT_ALLOC;
        end
      end

      // A trie ECC error here is reported by the trie, and the move stays done
      COMMIT_TRIE_SET_REQ: begin
        if (trie_taken) begin
          state_d = COMMIT_ALLOC;
        end
      end

      COMMIT_ALLOC: begin
        if (free_taken) begin
          if (acl && (job_q == JOB_MOVE)) begin
            state_d = COMMIT_SOURCE_BAND_REMOVE;
          end else if (acl && (job_q == JOB_INSERT)) begin
            state_d = COMMIT_BAND_ADD;
          end else begin
            state_d = COMMIT_IDLE;
            done_d  = 1'b1;
          end
        end
      end

      // Release the source first: the next move's write into it waits only for this
      COMMIT_SOURCE_RELEASE: begin
        if (free_taken) begin
          tail_d = tail_next;
        end
        if (free_taken && !tail_next) begin
          state_d = COMMIT_ENTRY_WRITE;
        end
      end

      COMMIT_SOURCE_BAND_REMOVE: begin
        if (free_taken) begin
          state_d = COMMIT_BAND_ADD;
        end
      end

      COMMIT_BAND_ADD: begin
        if (free_taken) begin
          state_d = COMMIT_IDLE;
          done_d  = 1'b1;
        end
      end

      // Quarantine the invalidated slot before its state is cleared
      COMMIT_RELEASE: begin
        if (free_taken) begin
          tail_d = tail_next;
        end
        if (free_taken && !tail_next) begin
          state_d = COMMIT_HANDLE_CLEAR;
        end
      end

      COMMIT_HANDLE_CLEAR: begin
        if (handle_taken) begin
          state_d = acl ? COMMIT_BAND_REMOVE : COMMIT_TRIE_DELETE_REQ;
        end
      end

      COMMIT_TRIE_DELETE_REQ: begin
        if (trie_taken) begin
          state_d = COMMIT_TRIE_DELETE_RSP;
        end
      end

      // A trie ECC error here is reported by the trie, and the delete goes on
      COMMIT_TRIE_DELETE_RSP: begin
        if (trie.rsp_valid) begin
          if (job_q == JOB_ROLLBACK) begin
            state_d = COMMIT_IDLE;
            done_d  = 1'b1;
          end else begin
            state_d = COMMIT_ENTRY_CLEAR;
          end
        end
      end

      COMMIT_BAND_REMOVE: begin
        if (free_taken) begin
          state_d = COMMIT_ENTRY_CLEAR;
        end
      end

      COMMIT_ENTRY_CLEAR: begin
        if (entry_taken) begin
          tail_d = tail_next;
        end
        if (entry_taken && !tail_next) begin
          state_d = COMMIT_IDLE;
          done_d  = 1'b1;
        end
      end

      COMMIT_FLUSH_SLOT: begin
        if (free_taken) begin
          state_d = COMMIT_IDLE;
          done_d  = 1'b1;
        end
      end

      // Clear the region's trie or band rows, then its shadow entries and handles
      COMMIT_TRIE_FLUSH_REQ: begin
        if (trie_taken) begin
          state_d = COMMIT_TRIE_FLUSH_RSP;
        end
      end

      COMMIT_TRIE_FLUSH_RSP: begin
        if (trie.rsp_valid) begin
          state_d = COMMIT_SHADOW_FLUSH_REQ;
        end
      end

      COMMIT_BAND_FLUSH: begin
        if (free_taken) begin
          state_d = COMMIT_SHADOW_FLUSH_REQ;
        end
      end

      COMMIT_SHADOW_FLUSH_REQ: begin
        if (flush_taken) begin
          state_d = COMMIT_SHADOW_FLUSH_RSP;
        end
      end

      COMMIT_SHADOW_FLUSH_RSP: begin
        if (shadow.flush_rsp_valid) begin
          state_d = COMMIT_IDLE;
          done_d  = 1'b1;
        end
      end

      default: begin
        state_d = COMMIT_IDLE;
      end
    endcase
  end

  // State registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= COMMIT_IDLE;
      job_q <= JOB_INSERT;
      node_q <= '0;
      tail_q <= 1'b0;
      done <= 1'b0;
      released <= 1'b0;
      trie_answer <= 1'b0;
      trie_uncorrectable <= 1'b0;
      uncorrectable <= 1'b0;
      trie_full <= 1'b0;
    end else begin
      state_q <= state_d;
      job_q <= job_d;
      node_q <= node_d;
      tail_q <= tail_d;
      done <= done_d;
      released <= (state_q == COMMIT_SOURCE_RELEASE) && free_taken && !tail_next;
      trie_answer <= insert_owed_q && trie.rsp_valid;
      uncorrectable <= uncorrectable_d;
      trie_uncorrectable <= insert_owed_q && trie.rsp_valid && trie.rsp_uncorrectable;
      trie_full <= insert_owed_q && trie.rsp_valid && trie.rsp_full;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    trie.chain_valid,
    trie.chain_slot,
    trie.chain_node,
    trie.rsp_duplicate,
    trie.rsp_lo_valid,
    trie.rsp_lo,
    trie.rsp_hi_valid,
    trie.rsp_hi,
    trie.rsp_capped,
    free.rsp_valid,
    free.rsp_found,
    free.rsp_slot,
    free.rsp_lo_valid,
    free.rsp_lo,
    free.rsp_hi_valid,
    free.rsp_hi,
    free.rsp_uncorrectable,
    free.rsp_priority,
    shadow.handle_rsp_valid,
    shadow.handle_rsp_uncorrectable,
    shadow.handle_rsp_mapped,
    shadow.handle_rsp_slot,
    shadow.flush_rsp_rebuilt
  };

endmodule
