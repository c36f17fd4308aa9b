// Trie walk and update engine

module atc_trie_engine
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT   = atc_pkg::SLOT_COUNT,
    parameter  int KEY_WIDTH    = atc_pkg::KEY_WIDTH,
    parameter  int NODE_COUNT   = atc_pkg::NODE_COUNT,
    localparam int SLOT_W       = $clog2(SLOT_COUNT),
    localparam int PREFIX_W     = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX,
    localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1),
    localparam int NODE_ID_W    = $clog2(NODE_COUNT)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    output logic                            start_ready,
    input  logic                            start,
    input  atc_trie_op_e                    start_op,
    input  logic         [    REGION_W-1:0] start_region,
    input  logic         [    PREFIX_W-1:0] start_prefix,
    input  logic         [PREFIX_LEN_W-1:0] start_len,
    input  logic         [      SLOT_W-1:0] start_slot,
    input  logic         [   NODE_ID_W-1:0] start_node,
    output logic                            done,
    output logic                            chain_valid,
    output logic         [      SLOT_W-1:0] chain_slot,
    output logic         [   NODE_ID_W-1:0] chain_node,
    output logic                            rsp_duplicate,
    output logic                            rsp_lo_valid,
    output logic         [      SLOT_W-1:0] rsp_lo,
    output logic                            rsp_hi_valid,
    output logic         [      SLOT_W-1:0] rsp_hi,
    output logic         [   NODE_ID_W-1:0] rsp_node,
    output logic                            rsp_full,
    output logic                            rsp_uncorrectable,
    output logic         [        NODE_W:0] free_nodes,
    output logic                            trie_done,
    output logic                            fault_valid,
    output logic         [    REGION_W-1:0] fault_region,
    output logic         [   NODE_ID_W-1:0] fault_node
);

  localparam int COUNT_W = NODE_W + 1;
  localparam int CHILD_COUNT = 2;
  localparam int STACK_DEPTH = PREFIX_W + 1;
  localparam int STACK_PTR_W = $clog2(STACK_DEPTH + 1);
  localparam int POP_MAX = 2;

  // Node word, also the free-list link (child 0) while the node is free
  typedef struct packed {
    logic [REGION_W-1:0]                   region;
    logic                                  is_prefix;
    logic [PREFIX_LEN_W-1:0]               len;
    logic [SLOT_W-1:0]                     slot;
    logic [CHILD_COUNT-1:0]                child_valid;
    logic [CHILD_COUNT-1:0][NODE_ID_W-1:0] child;
    logic [CHILD_COUNT-1:0]                max_valid;
    logic [CHILD_COUNT-1:0][SLOT_W-1:0]    child_max;
    logic [PREFIX_W-1:0]                   prefix;
  } node_t;

  localparam int NODE_DATA_W = $bits(node_t);

  // Slot with a valid bit
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
  } slot_max_t;

  typedef enum logic [4:0] {
    ST_INIT,
    ST_IDLE,
    ST_FETCH,
    ST_FETCH_LOAD,
    ST_READ,
    ST_LOAD,
    ST_COMPARE,
    ST_STEP,
    ST_TERM,
    ST_POP_READ,
    ST_POP_LOAD,
    ST_WRITE_NEW,
    ST_WRITE_BRANCH,
    ST_WRITE_TERM,
    ST_FREE_TERM,
    ST_UP_READ,
    ST_UP_LOAD,
    ST_UP_WRITE,
    ST_RESPOND
  } state_e;

  // Where the walk stopped relative to the key
  typedef enum logic [2:0] {
    END_EMPTY,
    END_EXACT,
    END_ADD_LEAF,
    END_ABOVE,
    END_DIVERGE
  } end_e;

  // Path update, either a new subtree maximum or a child to remove
  typedef enum logic {
    UPD_SET,
    UPD_REMOVE
  } update_e;

  state_e                                         state_q;
  end_e                                           end_q;
  logic                                           trie_done_q;
  logic         [   NODE_ID_W-1:0]                init_index_q;

  // Roots and free list
  logic         [REGION_COUNT-1:0]                root_valid_q;
  logic         [REGION_COUNT-1:0][NODE_ID_W-1:0] root_id_q;
  logic                                           free_head_valid_q;
  logic         [   NODE_ID_W-1:0]                free_head_q;
  logic         [     COUNT_W-1:0]                free_count_q;

  // Request
  atc_trie_op_e                                   op_q;
  logic         [    REGION_W-1:0]                region_q;
  logic         [    PREFIX_W-1:0]                key_q;
  logic         [PREFIX_LEN_W-1:0]                len_q;
  logic         [      SLOT_W-1:0]                slot_q;
  logic         [   NODE_ID_W-1:0]                target_q;

  // Walk
  logic         [   NODE_ID_W-1:0]                cur_q;
  node_t                                          node_q;
  logic                                           cmp_match_q;
  logic         [PREFIX_LEN_W-1:0]                cmp_first_q;
  logic                                           cmp_shorter_q;
  logic                                           cmp_equal_q;
  logic                                           cmp_key_bit_q;
  logic                                           cmp_node_bit_q;
  logic                                           branch_bit_q;
  logic         [ STACK_DEPTH-1:0][NODE_ID_W-1:0] stack_id_q;
  logic         [ STACK_DEPTH-1:0]                stack_dir_q;
  logic         [ STACK_PTR_W-1:0]                stack_ptr_q;
  logic                                           hi_valid_q;
  logic         [      SLOT_W-1:0]                hi_slot_q;
  logic         [   NODE_ID_W-1:0]                hi_node_q;

  // Allocation and path update
  logic         [     POP_MAX-1:0][NODE_ID_W-1:0] alloc_q;
  logic                                           pop_last_q;
  logic                                           pop_second_q;
  logic         [   NODE_ID_W-1:0]                pop_next_q;
  update_e                                        update_q;
  logic                                           replace_q;
  logic         [   NODE_ID_W-1:0]                replace_id_q;
  slot_max_t                                      update_max_q;

  // Response and chain
  logic                                           chain_valid_q;
  logic         [      SLOT_W-1:0]                chain_slot_q;
  logic         [   NODE_ID_W-1:0]                chain_node_q;
  logic                                           rsp_duplicate_q;
  logic                                           rsp_lo_valid_q;
  logic         [      SLOT_W-1:0]                rsp_lo_q;
  logic                                           rsp_hi_valid_q;
  logic         [      SLOT_W-1:0]                rsp_hi_q;
  logic         [   NODE_ID_W-1:0]                rsp_node_q;
  logic                                           rsp_full_q;
  logic                                           rsp_uncorrectable_q;

  // Node store port
  logic                                           ram_req;
  logic                                           ram_write;
  logic         [   NODE_ID_W-1:0]                ram_addr;
  node_t                                          ram_wnode;
  logic         [ NODE_DATA_W-1:0]                ram_rdata;
  logic         [   NODE_ID_W-1:0]                ram_addr_q;
  node_t                                          read_node;
  logic                                           read_uncorrectable;

  // Compare results
  logic                                           cmp_match;
  logic         [PREFIX_LEN_W-1:0]                cmp_first;
  logic                                           cmp_shorter;
  logic                                           cmp_equal;
  logic                                           cmp_key_bit;
  logic                                           cmp_node_bit;
  logic                                           probe_key_bit;
  logic         [    PREFIX_W-1:0]                probe_key_prefix;


  // Derived node values
  logic                                           step_descend;
  logic                                           step_child_valid;
  logic         [   NODE_ID_W-1:0]                step_child;
  logic         [ STACK_PTR_W-1:0]                stack_top;
  logic         [   NODE_ID_W-1:0]                stack_top_id;
  logic                                           stack_top_dir;
  node_t                                          leaf_node;
  node_t                                          branch_node;
  node_t                                          term_node;
  node_t                                          up_node;
  node_t                                          free_node;
  node_t                                          init_node;
  slot_max_t                                      node_max;
  slot_max_t                                      node_children_max;
  slot_max_t                                      term_max;
  slot_max_t                                      up_max;
  slot_max_t                                      above_max;
  logic                                           target_found;
  logic                                           fault_raise;

  // Larger of two optional slots
  function automatic slot_max_t max_of(slot_max_t first, slot_max_t second);
    if (!first.valid) return second;
    if (second.valid && (second.slot > first.slot)) return second;
    return first;
  endfunction

  // Highest slot in a node's subtree, optionally with its own slot
  function automatic slot_max_t subtree_max(logic own_valid, logic [SLOT_W-1:0] own_slot,
                                            logic [CHILD_COUNT-1:0] child_valid,
                                            logic [CHILD_COUNT-1:0][SLOT_W-1:0] child_slot);
    slot_max_t best;
    best.valid = own_valid;
    best.slot  = own_slot;
    for (int child = 0; child < CHILD_COUNT; child++) begin
      best = max_of(best, '{valid: child_valid[child], slot: child_slot[child]});
    end
    return best;
  endfunction

  // Free-list word linking to the next free node
  function automatic node_t free_word(logic next_valid, logic [NODE_ID_W-1:0] next);
    node_t word;
    word = '0;
    word.child_valid[0] = next_valid;
    word.child[0] = next;
    return word;
  endfunction

  // Store nodes with SECDED
  atc_trie_nodes #(
      .NODE_COUNT(NODE_COUNT),
      .DATA_W    (NODE_DATA_W)
  ) u_nodes (
      .clk          (clk),
      .req          (ram_req),
      .write        (ram_write),
      .addr         (ram_addr),
      .wdata        (ram_wnode),
      .rdata        (ram_rdata),
      .uncorrectable(read_uncorrectable)
  );

  assign read_node = node_t'(ram_rdata);

  // Compare the loaded node with the key
  atc_trie_compare #(
      .PREFIX_W(PREFIX_W)
  ) u_compare (
      .node_prefix        (node_q.prefix),
      .node_len           (node_q.len),
      .key_prefix         (key_q),
      .key_len            (len_q),
      .probe_position     (cmp_first_q),
      .match              (cmp_match),
      .first_diff         (cmp_first),
      .node_shorter       (cmp_shorter),
      .node_equal         (cmp_equal),
      .key_bit_at_node_len(cmp_key_bit),
      .node_bit_at_key_len(cmp_node_bit),
      .key_bit_at_probe   (probe_key_bit),
      .key_prefix_at_probe(probe_key_prefix)
  );

  assign start_ready = state_q == ST_IDLE;

  // Decode the walk step
  assign step_descend = cmp_match_q && cmp_shorter_q;
  assign step_child_valid = node_q.child_valid[cmp_key_bit_q];
  assign step_child = node_q.child[cmp_key_bit_q];
  assign stack_top = stack_ptr_q - 1'b1;
  // Read the top of the path stack, an empty stack reads entry 0
  always_comb begin
    stack_top_id  = stack_id_q[0];
    stack_top_dir = stack_dir_q[0];
    for (int entry = 1; entry < STACK_DEPTH; entry++) begin
      if (stack_top == STACK_PTR_W'(entry)) begin
        stack_top_id  = stack_id_q[entry];
        stack_top_dir = stack_dir_q[entry];
      end
    end
  end

  assign target_found = (end_q == END_EXACT) && (cur_q == target_q) && node_q.is_prefix;
  assign node_max = subtree_max(node_q.is_prefix, node_q.slot, node_q.max_valid, node_q.child_max);
  assign node_children_max = subtree_max(1'b0, node_q.slot, node_q.max_valid, node_q.child_max);
  assign above_max = max_of(node_max, '{valid: 1'b1, slot: slot_q});

  // Build the new prefix node
  always_comb begin
    leaf_node = '0;
    leaf_node.region = region_q;
    leaf_node.is_prefix = 1'b1;
    leaf_node.len = len_q;
    leaf_node.slot = slot_q;
    leaf_node.prefix = key_q;
    if (end_q == END_ABOVE) begin
      leaf_node.child_valid[cmp_node_bit_q] = 1'b1;
      leaf_node.child[cmp_node_bit_q] = cur_q;
      leaf_node.max_valid[cmp_node_bit_q] = node_max.valid;
      leaf_node.child_max[cmp_node_bit_q] = node_max.slot;
    end
  end

  // Build the branch node over the new leaf and the walked node
  always_comb begin
    branch_node = '0;
    branch_node.region = region_q;
    branch_node.len = cmp_first_q;
    branch_node.prefix = probe_key_prefix;
    branch_node.child_valid = '1;
    branch_node.child[branch_bit_q] = alloc_q[0];
    branch_node.max_valid[branch_bit_q] = 1'b1;
    branch_node.child_max[branch_bit_q] = slot_q;
    branch_node.child[!branch_bit_q] = cur_q;
    branch_node.max_valid[!branch_bit_q] = node_max.valid;
    branch_node.child_max[!branch_bit_q] = node_max.slot;
  end

  // Change the node where the walk stopped
  always_comb begin
    term_node = node_q;
    unique case (op_q)
      TRIE_INSERT: begin
        if (end_q == END_ADD_LEAF) begin
          term_node.child_valid[cmp_key_bit_q] = 1'b1;
          term_node.child[cmp_key_bit_q] = alloc_q[0];
          term_node.max_valid[cmp_key_bit_q] = 1'b1;
          term_node.child_max[cmp_key_bit_q] = slot_q;
        end else begin
          term_node.is_prefix = 1'b1;
          term_node.slot = slot_q;
        end
      end
      TRIE_SET_SLOT: begin
        term_node.slot = slot_q;
      end
      default: begin
        term_node.is_prefix = 1'b0;
        term_node.slot = '0;
      end
    endcase
    term_max =
        subtree_max(term_node.is_prefix, term_node.slot, term_node.max_valid, term_node.child_max);
  end

  // Update one ancestor on the way back to the root
  always_comb begin
    up_node = node_q;
    if (update_q == UPD_REMOVE) begin
      up_node.child_valid[stack_top_dir] = 1'b0;
      up_node.child[stack_top_dir] = '0;
      up_node.max_valid[stack_top_dir] = 1'b0;
      up_node.child_max[stack_top_dir] = '0;
    end else begin
      if (replace_q) begin
        up_node.child_valid[stack_top_dir] = 1'b1;
        up_node.child[stack_top_dir] = replace_id_q;
      end
      up_node.max_valid[stack_top_dir] = update_max_q.valid;
      up_node.child_max[stack_top_dir] = update_max_q.slot;
    end
    up_max = subtree_max(up_node.is_prefix, up_node.slot, up_node.max_valid, up_node.child_max);
  end

  assign free_node = free_word(free_head_valid_q, free_head_q);
  assign init_node = free_word(init_index_q != NODE_ID_W'(NODE_COUNT - 1), init_index_q + 1'b1);

  // Drive the node store
  always_comb begin
    ram_req   = 1'b0;
    ram_write = 1'b0;
    ram_addr  = cur_q;
    ram_wnode = free_node;
    unique case (state_q)
      ST_INIT: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
        ram_addr  = init_index_q;
        ram_wnode = init_node;
      end
      ST_FETCH: begin
        ram_req  = 1'b1;
        ram_addr = target_q;
      end
      ST_READ: begin
        ram_req = 1'b1;
      end
      ST_STEP: begin
        ram_req  = step_descend && step_child_valid;
        ram_addr = step_child;
      end
      ST_POP_READ: begin
        ram_req  = 1'b1;
        ram_addr = pop_second_q ? pop_next_q : free_head_q;
      end
      ST_WRITE_NEW: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
        ram_addr  = alloc_q[0];
        ram_wnode = leaf_node;
      end
      ST_WRITE_BRANCH: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
        ram_addr  = alloc_q[1];
        ram_wnode = branch_node;
      end
      ST_WRITE_TERM: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
        ram_wnode = term_node;
      end
      ST_FREE_TERM: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
      end
      ST_UP_READ: begin
        ram_req  = stack_ptr_q != '0;
        ram_addr = stack_top_id;
      end
      ST_UP_WRITE: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
        ram_addr  = stack_top_id;
        if ((update_q == UPD_SET) || node_q.is_prefix) begin
          ram_wnode = up_node;
        end
      end
      default: begin
      end
    endcase
  end

  // Report uncorrectable node words read by the engine
  assign fault_raise = read_uncorrectable &&
      ((state_q == ST_FETCH_LOAD) || (state_q == ST_LOAD) ||
       (state_q == ST_POP_LOAD) || (state_q == ST_UP_LOAD));

  // Engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_INIT;
      end_q <= END_EMPTY;
      trie_done_q <= 1'b0;
      init_index_q <= '0;
      root_valid_q <= '0;
      root_id_q <= '0;
      free_head_valid_q <= 1'b0;
      free_head_q <= '0;
      free_count_q <= '0;
      op_q <= TRIE_WALK;
      stack_ptr_q <= '0;
      hi_valid_q <= 1'b0;
      pop_last_q <= 1'b0;
      pop_second_q <= 1'b0;
      update_q <= UPD_SET;
      replace_q <= 1'b0;
      chain_valid_q <= 1'b0;
      rsp_duplicate_q <= 1'b0;
      rsp_lo_valid_q <= 1'b0;
      rsp_hi_valid_q <= 1'b0;
      rsp_full_q <= 1'b0;
      rsp_uncorrectable_q <= 1'b0;
    end else begin
      chain_valid_q <= 1'b0;

      unique case (state_q)
        // Thread every node onto the free list
        ST_INIT: begin
          init_index_q <= init_index_q + 1'b1;
          if (init_index_q == NODE_ID_W'(NODE_COUNT - 1)) begin
            trie_done_q <= 1'b1;
            free_head_valid_q <= 1'b1;
            free_head_q <= '0;
            free_count_q <= COUNT_W'(NODE_COUNT);
            state_q <= ST_IDLE;
          end
        end

        // Take a request
        ST_IDLE: begin
          if (start) begin
            op_q <= start_op;
            region_q <= start_region;
            key_q <= start_prefix;
            len_q <= start_len;
            slot_q <= start_slot;
            target_q <= start_node;
            stack_ptr_q <= '0;
            hi_valid_q <= 1'b0;
            rsp_duplicate_q <= 1'b0;
            rsp_lo_valid_q <= 1'b0;
            rsp_lo_q <= '0;
            rsp_hi_valid_q <= 1'b0;
            rsp_hi_q <= '0;
            rsp_node_q <= '0;
            rsp_full_q <= 1'b0;
            rsp_uncorrectable_q <= 1'b0;
            unique case (start_op)
              TRIE_WALK, TRIE_INSERT: begin
                if ((start_op == TRIE_INSERT) && (free_count_q < COUNT_W'(POP_MAX))) begin
                  rsp_full_q <= 1'b1;
                  state_q <= ST_RESPOND;
                end else if (root_valid_q[start_region]) begin
                  cur_q   <= root_id_q[start_region];
                  state_q <= ST_READ;
                end else begin
                  end_q   <= END_EMPTY;
                  state_q <= ST_TERM;
                end
              end
              TRIE_DELETE, TRIE_SET_SLOT: begin
                state_q <= ST_FETCH;
              end
              default: begin
                state_q <= ST_RESPOND;
              end
            endcase
          end
        end

        // Read the node to delete or renumber
        ST_FETCH: begin
          state_q <= ST_FETCH_LOAD;
        end

        ST_FETCH_LOAD: begin
          rsp_node_q <= target_q;
          key_q <= read_node.prefix;
          len_q <= read_node.len;
          if (!read_node.is_prefix || (read_node.region != region_q)) begin
            state_q <= ST_RESPOND;
          end else if (root_valid_q[region_q]) begin
            cur_q   <= root_id_q[region_q];
            state_q <= ST_READ;
          end else begin
            end_q   <= END_EMPTY;
            state_q <= ST_TERM;
          end
        end

        // Walk one level
        ST_READ: begin
          state_q <= ST_LOAD;
        end

        ST_LOAD: begin
          node_q  <= read_node;
          state_q <= ST_COMPARE;
        end

        ST_COMPARE: begin
          cmp_match_q <= cmp_match;
          cmp_first_q <= cmp_first;
          cmp_shorter_q <= cmp_shorter;
          cmp_equal_q <= cmp_equal;
          cmp_key_bit_q <= cmp_key_bit;
          cmp_node_bit_q <= cmp_node_bit;
          state_q <= ST_STEP;
        end

        ST_STEP: begin
          if (step_descend) begin
            if (node_q.is_prefix && (op_q == TRIE_WALK)) begin
              chain_valid_q <= 1'b1;
              chain_slot_q <= node_q.slot;
              chain_node_q <= cur_q;
              hi_valid_q <= 1'b1;
              hi_slot_q <= node_q.slot;
              hi_node_q <= cur_q;
            end
            if (!step_child_valid) begin
              end_q   <= END_ADD_LEAF;
              state_q <= ST_TERM;
            end else if (stack_ptr_q == STACK_PTR_W'(STACK_DEPTH)) begin
              // A path longer than the prefix width means a broken node link
              rsp_uncorrectable_q <= 1'b1;
              state_q <= ST_RESPOND;
            end else begin
              stack_id_q[stack_ptr_q] <= cur_q;
              stack_dir_q[stack_ptr_q] <= cmp_key_bit_q;
              stack_ptr_q <= stack_ptr_q + 1'b1;
              cur_q <= step_child;
              state_q <= ST_LOAD;
            end
          end else begin
            if (!cmp_match_q) begin
              end_q <= END_DIVERGE;
            end else if (cmp_equal_q) begin
              end_q <= END_EXACT;
            end else begin
              end_q <= END_ABOVE;
            end
            state_q <= ST_TERM;
          end
        end

        // Act on where the walk stopped
        ST_TERM: begin
          branch_bit_q <= probe_key_bit;
          unique case (op_q)
            TRIE_WALK: begin
              rsp_hi_valid_q <= hi_valid_q;
              rsp_hi_q <= hi_slot_q;
              rsp_duplicate_q <= (end_q == END_EXACT) && node_q.is_prefix;
              if (end_q == END_EXACT) begin
                rsp_lo_valid_q <= node_children_max.valid;
                rsp_lo_q <= node_children_max.slot;
              end else if (end_q == END_ABOVE) begin
                rsp_lo_valid_q <= node_max.valid;
                rsp_lo_q <= node_max.slot;
              end
              if (((end_q == END_EXACT) && node_q.is_prefix) || !hi_valid_q) begin
                rsp_node_q <= (end_q == END_EMPTY) ? '0 : cur_q;
              end else begin
                rsp_node_q <= hi_node_q;
              end
              state_q <= ST_RESPOND;
            end
            TRIE_INSERT: begin
              update_q <= UPD_SET;
              replace_q <= 1'b1;
              update_max_q <= (end_q == END_EMPTY) ? '{valid: 1'b1, slot: slot_q} : above_max;
              pop_second_q <= 1'b0;
              pop_last_q <= end_q != END_DIVERGE;
              if (end_q == END_EXACT) begin
                rsp_node_q <= cur_q;
                if (node_q.is_prefix) begin
                  rsp_duplicate_q <= 1'b1;
                  state_q <= ST_RESPOND;
                end else begin
                  state_q <= ST_WRITE_TERM;
                end
              end else begin
                state_q <= ST_POP_READ;
              end
            end
            default: begin
              if (!target_found) begin
                state_q <= ST_RESPOND;
              end else if ((op_q == TRIE_SET_SLOT) || (&node_q.child_valid)) begin
                state_q <= ST_WRITE_TERM;
              end else begin
                state_q <= ST_FREE_TERM;
              end
            end
          endcase
        end

        // Take nodes off the free list
        ST_POP_READ: begin
          alloc_q[pop_second_q] <= pop_second_q ? pop_next_q : free_head_q;
          state_q <= ST_POP_LOAD;
        end

        ST_POP_LOAD: begin
          pop_next_q <= read_node.child[0];
          if (!pop_last_q) begin
            pop_last_q <= 1'b1;
            pop_second_q <= 1'b1;
            state_q <= ST_POP_READ;
          end else begin
            free_head_q <= read_node.child[0];
            free_head_valid_q <= read_node.child_valid[0];
            free_count_q <= free_count_q - (pop_second_q ? COUNT_W'(2) : COUNT_W'(1));
            state_q <= ST_WRITE_NEW;
          end
        end

        // Write the new nodes
        ST_WRITE_NEW: begin
          rsp_node_q   <= alloc_q[0];
          replace_id_q <= alloc_q[0];
          if (end_q == END_DIVERGE) begin
            state_q <= ST_WRITE_BRANCH;
          end else if (end_q == END_ADD_LEAF) begin
            state_q <= ST_WRITE_TERM;
          end else begin
            state_q <= ST_UP_READ;
          end
        end

        ST_WRITE_BRANCH: begin
          replace_id_q <= alloc_q[1];
          state_q <= ST_UP_READ;
        end

        ST_WRITE_TERM: begin
          update_q <= UPD_SET;
          replace_q <= 1'b0;
          update_max_q <= term_max;
          state_q <= ST_UP_READ;
        end

        // Return the deleted node, splicing its only child up
        ST_FREE_TERM: begin
          free_head_valid_q <= 1'b1;
          free_head_q <= cur_q;
          free_count_q <= free_count_q + 1'b1;
          if (|node_q.child_valid) begin
            update_q <= UPD_SET;
            replace_q <= 1'b1;
            replace_id_q <= node_q.child[node_q.child_valid[1]];
            update_max_q <= '{
                valid: node_q.max_valid[node_q.child_valid[1]],
                slot: node_q.child_max[node_q.child_valid[1]]
            };
          end else begin
            update_q  <= UPD_REMOVE;
            replace_q <= 1'b0;
          end
          state_q <= ST_UP_READ;
        end

        // Update the path back to the root
        ST_UP_READ: begin
          if (stack_ptr_q == '0) begin
            if (update_q == UPD_REMOVE) begin
              root_valid_q[region_q] <= 1'b0;
            end else if (replace_q) begin
              root_valid_q[region_q] <= 1'b1;
              root_id_q[region_q] <= replace_id_q;
            end
            state_q <= ST_RESPOND;
          end else begin
            state_q <= ST_UP_LOAD;
          end
        end

        ST_UP_LOAD: begin
          node_q  <= read_node;
          state_q <= ST_UP_WRITE;
        end

        ST_UP_WRITE: begin
          stack_ptr_q <= stack_top;
          update_q <= UPD_SET;
          if ((update_q == UPD_REMOVE) && !node_q.is_prefix) begin
            // A branch left with one child is spliced out and freed
            free_head_valid_q <= 1'b1;
            free_head_q <= stack_top_id;
            free_count_q <= free_count_q + 1'b1;
            replace_q <= 1'b1;
            replace_id_q <= node_q.child[!stack_top_dir];
            update_max_q <= '{
                valid: node_q.max_valid[!stack_top_dir],
                slot: node_q.child_max[!stack_top_dir]
            };
          end else begin
            replace_q <= 1'b0;
            update_max_q <= up_max;
          end
          state_q <= ST_UP_READ;
        end

        ST_RESPOND: begin
          state_q <= ST_IDLE;
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase

      // Abort on an uncorrectable node word
      if (fault_raise) begin
        rsp_uncorrectable_q <= 1'b1;
        state_q <= ST_RESPOND;
      end
    end
  end

  // Remember the address of the last read for the fault record
  always_ff @(posedge clk) begin
    if (ram_req) begin
      ram_addr_q <= ram_addr;
    end
  end

  // Report the result, occupancy and faults
  assign done = state_q == ST_RESPOND;
  assign chain_valid = chain_valid_q;
  assign chain_slot = chain_slot_q;
  assign chain_node = chain_node_q;
  assign rsp_duplicate = rsp_duplicate_q;
  assign rsp_lo_valid = rsp_lo_valid_q;
  assign rsp_lo = rsp_lo_q;
  assign rsp_hi_valid = rsp_hi_valid_q;
  assign rsp_hi = rsp_hi_q;
  assign rsp_node = rsp_node_q;
  assign rsp_full = rsp_full_q;
  assign rsp_uncorrectable = rsp_uncorrectable_q;
  assign free_nodes = free_count_q;
  assign trie_done = trie_done_q;
  assign fault_valid = fault_raise;
  assign fault_region = region_q;
  assign fault_node = ram_addr_q;

endmodule
