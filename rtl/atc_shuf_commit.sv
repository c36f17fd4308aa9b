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
    input logic insert_start,
    input logic delete_start,
    input logic modify_start,

    // Rule under work, stable during a job
    input logic [SLOT_W-1:0] slot,
    input logic [REGION_W-1:0] region,
    input logic acl,
    input logic [HANDLE_W-1:0] handle,
    input logic [PRIORITY_W-1:0] rule_priority,
    input logic [ACTION_W-1:0] rule_action,
    input logic [KEY_WIDTH-1:0] key,
    input logic [KEY_WIDTH-1:0] mask,
    input logic [PREFIX_W-1:0] prefix,
    input logic [PREFIX_LEN_W-1:0] prefix_len,
    input logic [NODE_W-1:0] node,

    // Job outcome, one cycle
    output logic done,
    output logic uncorrectable,
    output logic trie_full,

    // Fetched shadow entry, valid in the response cycle
    output logic fetch_capture,

    atc_shadow_if.client shadow,
    atc_trie_if.client   trie,
    atc_free_if.client   free
);

  typedef enum logic [3:0] {
    COMMIT_IDLE,
    COMMIT_FETCH_REQ,
    COMMIT_FETCH_RSP,
    COMMIT_TRIE_INSERT_REQ,
    COMMIT_TRIE_INSERT_RSP,
    COMMIT_ENTRY_WRITE,
    COMMIT_HANDLE_WRITE,
    COMMIT_ALLOC,
    COMMIT_BAND_ADD,
    COMMIT_RELEASE,
    COMMIT_HANDLE_CLEAR,
    COMMIT_TRIE_DELETE_REQ,
    COMMIT_TRIE_DELETE_RSP,
    COMMIT_BAND_REMOVE,
    COMMIT_ENTRY_CLEAR
  } commit_state_e;

  commit_state_e state_q;
  commit_state_e state_d;
  logic insert_q;
  logic insert_d;
  logic [NODE_W-1:0] node_q;
  logic [NODE_W-1:0] node_d;
  logic done_d;
  logic uncorrectable_d;
  logic trie_full_d;
  logic entry_taken;
  logic handle_taken;
  logic trie_taken;
  logic free_taken;

  assign entry_taken = shadow.entry_req_valid && shadow.entry_req_ready;
  assign handle_taken = shadow.handle_req_valid && shadow.handle_req_ready;
  assign trie_taken = trie.req_valid && trie.req_ready;
  assign free_taken = free.req_valid && free.req_ready;
  assign fetch_capture = (state_q == COMMIT_FETCH_RSP) && shadow.entry_rsp_valid;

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
    unique case (state_q)
      COMMIT_FETCH_REQ: begin
        shadow.entry_req_valid = rst_n;
      end
      COMMIT_ENTRY_WRITE: begin
        shadow.entry_req_valid = rst_n;
        shadow.entry_req_write = 1'b1;
        shadow.entry_wr_valid = 1'b1;
        shadow.entry_wr_region = region;
        shadow.entry_wr_key = key;
        shadow.entry_wr_mask = mask;
        shadow.entry_wr_action = rule_action;
        shadow.entry_wr_handle = handle;
        shadow.entry_wr_priority = rule_priority;
        shadow.entry_wr_node = node_q;
      end
      COMMIT_ENTRY_CLEAR: begin
        shadow.entry_req_valid = rst_n;
        shadow.entry_req_write = 1'b1;
      end
      default: begin
        shadow.entry_req_valid = 1'b0;
      end
    endcase
  end

  assign shadow.entry_req_slot = slot;

  // Handle map request
  assign shadow.handle_req_valid = rst_n
      && ((state_q == COMMIT_HANDLE_WRITE) || (state_q == COMMIT_HANDLE_CLEAR));
  assign shadow.handle_req_write = 1'b1;
  assign shadow.handle_req_handle = handle;
  assign shadow.handle_wr_mapped = (state_q == COMMIT_HANDLE_WRITE);
  assign shadow.handle_wr_slot = (state_q == COMMIT_HANDLE_WRITE) ? slot : '0;

  // Trie request
  always_comb begin
    trie.req_valid = 1'b0;
    trie.req_op = TRIE_INSERT;
    trie.req_prefix = '0;
    trie.req_len = '0;
    trie.req_slot = '0;
    trie.req_node = '0;
    unique case (state_q)
      COMMIT_TRIE_INSERT_REQ: begin
        trie.req_valid = rst_n;
        trie.req_op = TRIE_INSERT;
        trie.req_prefix = prefix;
        trie.req_len = prefix_len;
        trie.req_slot = slot;
      end
      COMMIT_TRIE_DELETE_REQ: begin
        trie.req_valid = rst_n;
        trie.req_op = TRIE_DELETE;
        trie.req_node = node_q;
      end
      default: begin
        trie.req_valid = 1'b0;
      end
    endcase
  end

  assign trie.req_region = region;

  // Free map and band table request
  always_comb begin
    free.req_valid = 1'b0;
    free.req_op = FREE_ALLOC;
    free.req_priority = '0;
    unique case (state_q)
      COMMIT_ALLOC: begin
        free.req_valid = rst_n;
        free.req_op = FREE_ALLOC;
      end
      COMMIT_BAND_ADD: begin
        free.req_valid = rst_n;
        free.req_op = FREE_BAND_ADD;
        free.req_priority = rule_priority;
      end
      COMMIT_RELEASE: begin
        free.req_valid = rst_n;
        free.req_op = FREE_RELEASE;
      end
      COMMIT_BAND_REMOVE: begin
        free.req_valid = rst_n;
        free.req_op = FREE_BAND_REMOVE;
        free.req_priority = rule_priority;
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
  assign free.req_slot = slot;
  assign free.req_region = region;

  // Step through the job
  always_comb begin
    state_d = state_q;
    insert_d = insert_q;
    node_d = node_q;
    done_d = 1'b0;
    uncorrectable_d = 1'b0;
    trie_full_d = 1'b0;
    unique case (state_q)
      COMMIT_IDLE: begin
        node_d = node;
        if (fetch_start) begin
          state_d = COMMIT_FETCH_REQ;
        end else if (insert_start) begin
          insert_d = 1'b1;
          node_d   = '0;
          state_d  = acl ? COMMIT_ENTRY_WRITE : COMMIT_TRIE_INSERT_REQ;
        end else if (delete_start) begin
          state_d = COMMIT_RELEASE;
        end else if (modify_start) begin
          insert_d = 1'b0;
          state_d  = COMMIT_ENTRY_WRITE;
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

      // Insert the trie node first, the shadow entry keeps its number
      COMMIT_TRIE_INSERT_REQ: begin
        if (trie_taken) begin
          state_d = COMMIT_TRIE_INSERT_RSP;
        end
      end

      COMMIT_TRIE_INSERT_RSP: begin
        if (trie.rsp_valid) begin
          node_d = trie.rsp_node;
          if (trie.rsp_full || trie.rsp_uncorrectable) begin
            state_d = COMMIT_IDLE;
            done_d = 1'b1;
            trie_full_d = trie.rsp_full;
            uncorrectable_d = trie.rsp_uncorrectable;
          end else begin
            state_d = COMMIT_ENTRY_WRITE;
          end
        end
      end

      COMMIT_ENTRY_WRITE: begin
        if (entry_taken) begin
          if (insert_q) begin
            state_d = COMMIT_HANDLE_WRITE;
          end else begin
            state_d = COMMIT_IDLE;
            done_d  = 1'b1;
          end
        end
      end

      COMMIT_HANDLE_WRITE: begin
        if (handle_taken) begin
          state_d = COMMIT_ALLOC;
        end
      end

      COMMIT_ALLOC: begin
        if (free_taken) begin
          if (acl) begin
            state_d = COMMIT_BAND_ADD;
          end else begin
            state_d = COMMIT_IDLE;
            done_d  = 1'b1;
          end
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
          state_d = COMMIT_ENTRY_CLEAR;
        end
      end

      COMMIT_BAND_REMOVE: begin
        if (free_taken) begin
          state_d = COMMIT_ENTRY_CLEAR;
        end
      end

      COMMIT_ENTRY_CLEAR: begin
        if (entry_taken) begin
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
      insert_q <= 1'b0;
      node_q <= '0;
      done <= 1'b0;
      uncorrectable <= 1'b0;
      trie_full <= 1'b0;
    end else begin
      state_q <= state_d;
      insert_q <= insert_d;
      node_q <= node_d;
      done <= done_d;
      uncorrectable <= uncorrectable_d;
      trie_full <= trie_full_d;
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
    free.rsp_valid,
    free.rsp_found,
    free.rsp_slot,
    free.rsp_lo_valid,
    free.rsp_lo,
    free.rsp_hi_valid,
    free.rsp_hi,
    free.rsp_uncorrectable,
    shadow.handle_rsp_valid,
    shadow.handle_rsp_uncorrectable,
    shadow.handle_rsp_mapped,
    shadow.handle_rsp_slot
  };

endmodule
