// Trie walk and request engine

module atc_trie_engine
  import atc_pkg::*;
#(
    parameter  int  SLOT_COUNT   = atc_pkg::SLOT_COUNT,
    parameter  int  KEY_WIDTH    = atc_pkg::KEY_WIDTH,
    parameter  int  NODE_COUNT   = atc_pkg::NODE_COUNT,
    parameter  type node_t       = logic,
    localparam int  SLOT_W       = $clog2(SLOT_COUNT),
    localparam int  PREFIX_W     = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX,
    localparam int  PREFIX_LEN_W = $clog2(PREFIX_W + 1),
    localparam int  NODE_ID_W    = $clog2(NODE_COUNT),
    localparam int  COUNT_W      = NODE_W + 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    output logic                            idle,
    input  logic                            start,
    input  atc_trie_op_e                    start_op,
    input  logic         [    REGION_W-1:0] start_region,
    input  logic         [    PREFIX_W-1:0] start_prefix,
    input  logic         [PREFIX_LEN_W-1:0] start_len,
    input  logic         [      SLOT_W-1:0] start_slot,
    input  logic         [   NODE_ID_W-1:0] start_node,
    input  logic         [MOVE_COUNT_W-1:0] start_count,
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
    output logic                            rsp_capped,
    // Node store
    output logic                            read_req,
    output logic         [   NODE_ID_W-1:0] read_addr,
    output logic                            write_req,
    output logic         [   NODE_ID_W-1:0] write_addr,
    output node_t                           write_node,
    input  node_t                           read_node,
    input  logic                            read_uncorrectable,
    // Free list
    input  logic                            free_head_valid,
    input  logic         [   NODE_ID_W-1:0] free_head,
    input  logic         [     COUNT_W-1:0] free_count,
    output logic                            pop,
    output logic                            pop_second,
    output logic                            pop_next_valid,
    output logic         [   NODE_ID_W-1:0] pop_next,
    output logic                            push,
    output logic         [   NODE_ID_W-1:0] push_node,
    output logic                            drop_list,
    // Flush sweep
    output logic                            flush_start,
    output logic         [    REGION_W-1:0] flush_region,
    input  logic                            flush_done,
    input  logic                            flush_uncorrectable,
    // Faults
    output logic                            fault_valid,
    output logic                            fault_region_valid,
    output logic         [    REGION_W-1:0] fault_region,
    output logic         [   NODE_ID_W-1:0] fault_node
);

  localparam int DEPTH_MAX = PREFIX_W + 1;
  localparam int DEPTH_W = $clog2(DEPTH_MAX + 1);
  localparam int POP_MAX = 2;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_FETCH,
    ST_FETCH_LOAD,
    ST_FETCH_CHECK,
    ST_READ,
    ST_LOAD,
    ST_COMPARE,
    ST_STEP,
    ST_TERM,
    ST_DESC_READ,
    ST_DESC_LOAD,
    ST_DESC_CHECK,
    ST_DESC_DONE,
    ST_PATH,
    ST_FLUSH,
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

  state_e                                         state_q;
  end_e                                           end_q;

  // Roots
  logic         [REGION_COUNT-1:0]                root_valid_q;
  logic         [REGION_COUNT-1:0][NODE_ID_W-1:0] root_id_q;

  // Request
  atc_trie_op_e                                   op_q;
  logic         [    REGION_W-1:0]                region_q;
  logic         [    PREFIX_W-1:0]                key_q;
  logic         [PREFIX_LEN_W-1:0]                len_q;
  logic         [      SLOT_W-1:0]                slot_q;
  logic         [   NODE_ID_W-1:0]                target_q;
  logic         [MOVE_COUNT_W-1:0]                count_q;

  // Walk
  logic         [   NODE_ID_W-1:0]                cur_q;
  node_t                                          node_q;
  logic         [     DEPTH_W-1:0]                depth_q;
  logic                                           cmp_match_q;
  logic         [PREFIX_LEN_W-1:0]                cmp_first_q;
  logic                                           cmp_shorter_q;
  logic                                           cmp_equal_q;
  logic                                           cmp_key_bit_q;
  logic                                           cmp_node_bit_q;
  logic                                           branch_bit_q;
  logic                                           hi_valid_q;
  logic         [      SLOT_W-1:0]                hi_slot_q;
  logic         [   NODE_ID_W-1:0]                hi_node_q;
  logic                                           load_uncorrectable_q;
  logic                                           node_max_valid_q;
  logic         [      SLOT_W-1:0]                node_max_q;
  logic                                           below_max_valid_q;
  logic         [      SLOT_W-1:0]                below_max_q;

  // Max-descendant chain
  logic         [      SLOT_W-1:0]                desc_target_q;
  logic                                           desc_skip_q;
  logic         [MOVE_COUNT_W-1:0]                desc_count_q;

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
  logic                                           rsp_capped_q;

  // Compare results
  logic                                           cmp_match;
  logic         [PREFIX_LEN_W-1:0]                cmp_first;
  logic                                           cmp_shorter;
  logic                                           cmp_equal;
  logic                                           cmp_key_bit;
  logic                                           cmp_node_bit;
  logic                                           probe_key_bit;
  logic         [    PREFIX_W-1:0]                probe_key_prefix;

  // Walk step and chain values
  logic                                           start_read;
  logic                                           depth_full;
  logic                                           next_read;
  logic                                           step_descend;
  logic                                           step_child_valid;
  logic         [   NODE_ID_W-1:0]                step_child;
  logic                                           target_found;
  logic                                           node_max_valid;
  logic         [      SLOT_W-1:0]                node_max;
  logic                                           below_max_valid;
  logic         [      SLOT_W-1:0]                below_max;
  logic                                           first_valid;
  logic         [      SLOT_W-1:0]                first_slot;
  logic                                           desc_found;
  logic                                           desc_goal_valid;
  logic         [      SLOT_W-1:0]                desc_goal;
  logic                                           desc_pick;
  logic                                           desc_child_valid;
  logic                                           desc_more;
  logic                                           desc_continue;

  // Faults
  logic         [   NODE_ID_W-1:0]                read_addr_q;
  logic                                           node_live;
  logic                                           node_broken;
  logic                                           fetch_keep;
  logic                                           walk_fault;
  logic                                           walk_broken;

  // Path update
  logic                                           path_start;
  logic                                           path_done;
  logic                                           path_failed;
  logic         [   NODE_ID_W-1:0]                path_new_node;
  logic                                           path_root_write;
  logic                                           path_root_valid;
  logic         [   NODE_ID_W-1:0]                path_root_id;
  logic                                           path_read_req;
  logic         [   NODE_ID_W-1:0]                path_read_addr;
  logic                                           path_write_req;
  logic         [   NODE_ID_W-1:0]                path_write_addr;
  node_t                                          path_write_node;
  logic                                           path_fault;
  logic                                           path_fault_region_valid;
  logic         [   NODE_ID_W-1:0]                path_fault_node;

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

  // Subtree maxima of the loaded node
  atc_trie_maxima #(
      .SLOT_COUNT(SLOT_COUNT),
      .node_t    (node_t)
  ) u_maxima (
      .node         (node_q),
      .subtree_valid(node_max_valid),
      .subtree      (node_max),
      .below_valid  (below_max_valid),
      .below        (below_max)
  );

  // Node allocation, writes and the path update back to the root
  atc_trie_path #(
      .SLOT_COUNT(SLOT_COUNT),
      .PREFIX_W  (PREFIX_W),
      .NODE_COUNT(NODE_COUNT),
      .node_t    (node_t)
  ) u_path (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear             (start),
      .push              ((state_q == ST_STEP) && step_descend && step_child_valid && !depth_full),
      .push_id           (cur_q),
      .push_direction    (cmp_key_bit_q),
      .start             (path_start),
      .op                (op_q),
      .end_empty         (end_q == END_EMPTY),
      .end_exact         (end_q == END_EXACT),
      .end_above         (end_q == END_ABOVE),
      .end_add_leaf      (end_q == END_ADD_LEAF),
      .end_diverge       (end_q == END_DIVERGE),
      .region            (region_q),
      .key               (key_q),
      .key_len           (len_q),
      .slot              (slot_q),
      .node              (node_q),
      .node_id           (cur_q),
      .key_bit           (cmp_key_bit_q),
      .node_bit          (cmp_node_bit_q),
      .branch_bit        (branch_bit_q),
      .branch_len        (cmp_first_q),
      .branch_prefix     (probe_key_prefix),
      .done              (path_done),
      .failed            (path_failed),
      .new_node          (path_new_node),
      .root_write        (path_root_write),
      .root_valid        (path_root_valid),
      .root_id           (path_root_id),
      .read_req          (path_read_req),
      .read_addr         (path_read_addr),
      .write_req         (path_write_req),
      .write_addr        (path_write_addr),
      .write_node        (path_write_node),
      .read_node         (read_node),
      .read_uncorrectable(read_uncorrectable),
      .free_head_valid   (free_head_valid),
      .free_head         (free_head),
      .pop               (pop),
      .pop_second        (pop_second),
      .pop_next_valid    (pop_next_valid),
      .pop_next          (pop_next),
      .push_free         (push),
      .push_free_node    (push_node),
      .drop_list         (drop_list),
      .fault_valid       (path_fault),
      .fault_region_valid(path_fault_region_valid),
      .fault_node        (path_fault_node)
  );

  assign idle = state_q == ST_IDLE;

  // Read the root or the node named by a new request
  assign start_read = (start_op == TRIE_DELETE) || (start_op == TRIE_SET_SLOT) ||
      (((start_op == TRIE_WALK) || (start_op == TRIE_MAX_DESC) ||
        ((start_op == TRIE_INSERT) && (free_count >= COUNT_W'(POP_MAX)))) &&
       root_valid_q[start_region]);

  // Decode the walk step, and the child read that it will need a cycle ahead
  assign depth_full = depth_q == DEPTH_W'(DEPTH_MAX);
  assign next_read = cmp_match && cmp_shorter && node_q.child_valid[cmp_key_bit] && !depth_full;
  assign step_descend = cmp_match_q && cmp_shorter_q;
  assign step_child_valid = node_q.child_valid[cmp_key_bit_q];
  assign step_child = node_q.child[cmp_key_bit_q];
  assign target_found = (end_q == END_EXACT) && (cur_q == target_q) && node_q.is_prefix;

  // Take the first entry of the max-descendant chain where the walk stopped
  assign first_valid = (end_q == END_ABOVE) ? node_max_valid_q :
      (end_q == END_EXACT) && below_max_valid_q;
  assign first_slot = (end_q == END_ABOVE) ? node_max_q : below_max_q;

  // Find the node holding the target slot, or after it the next lower maximum
  assign desc_found = node_q.is_prefix && (node_q.slot == desc_target_q) && !desc_skip_q;
  assign desc_goal_valid = !desc_found || below_max_valid;
  assign desc_goal = desc_found ? below_max : desc_target_q;
  assign desc_pick = node_q.child_valid[1] && node_q.max_valid[1] &&
      (node_q.child_max[1] == desc_goal);
  assign desc_child_valid = desc_goal_valid && node_q.child_valid[desc_pick] &&
      node_q.max_valid[desc_pick] && (node_q.child_max[desc_pick] == desc_goal);

  // Go on down the chain while entries stay above the bound and the count allows
  assign desc_more = below_max_valid && (below_max > slot_q);
  assign desc_continue = !desc_found || (desc_more && (desc_count_q + 1'b1 != count_q));

  // Drive the node store, or hand it to the path update; the store registers
  // each access, so a read is issued two cycles before its data is loaded
  always_comb begin
    read_req   = 1'b0;
    read_addr  = cur_q;
    write_req  = path_write_req;
    write_addr = path_write_addr;
    write_node = path_write_node;
    unique case (state_q)
      ST_IDLE: begin
        read_req = start && start_read;
        read_addr = ((start_op == TRIE_DELETE) || (start_op == TRIE_SET_SLOT)) ?
            start_node : root_id_q[start_region];
      end
      ST_FETCH_CHECK: begin
        read_req  = !load_uncorrectable_q && fetch_keep && root_valid_q[region_q];
        read_addr = root_id_q[region_q];
      end
      ST_COMPARE: begin
        read_req  = next_read && !node_broken;
        read_addr = node_q.child[cmp_key_bit];
      end
      ST_DESC_CHECK: begin
        read_req  = desc_continue && desc_child_valid && !depth_full && !node_broken;
        read_addr = node_q.child[desc_pick];
      end
      ST_PATH: begin
        read_req  = path_read_req;
        read_addr = path_read_addr;
      end
      default: begin
      end
    endcase
  end

  // Check every node reached from a root a cycle after its load: it must be live and of the
  // walked region. The check waits for the node register because the RAM's decoded output
  // leaves no time for it.
  assign node_live = node_q.is_prefix || (&node_q.child_valid);
  assign node_broken = load_uncorrectable_q || !node_live || (node_q.region != region_q);
  assign walk_fault = (((state_q == ST_COMPARE) || (state_q == ST_DESC_CHECK)) && node_broken) ||
      ((state_q == ST_FETCH_CHECK) && load_uncorrectable_q);

  // Keep a node to delete or renumber only while it holds a prefix of the region
  assign fetch_keep = node_q.is_prefix && (node_q.region == region_q);

  // A link that leads too deep or nowhere is reported as a broken node word
  assign walk_broken =
      ((state_q == ST_STEP) && step_descend && step_child_valid && depth_full) ||
      ((state_q == ST_DESC_CHECK) && !node_broken && desc_continue &&
       (!desc_child_valid || depth_full));

  assign path_start = (state_q == ST_TERM) && (op_q != TRIE_WALK) && (op_q != TRIE_MAX_DESC) &&
      ((op_q == TRIE_INSERT) ? !((end_q == END_EXACT) && node_q.is_prefix) : target_found);

  // Engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      end_q <= END_EMPTY;
      root_valid_q <= '0;
      root_id_q <= '0;
      op_q <= TRIE_WALK;
      region_q <= '0;
      depth_q <= '0;
      hi_valid_q <= 1'b0;
      desc_skip_q <= 1'b0;
      desc_count_q <= '0;
      chain_valid_q <= 1'b0;
      rsp_duplicate_q <= 1'b0;
      rsp_lo_valid_q <= 1'b0;
      rsp_hi_valid_q <= 1'b0;
      rsp_full_q <= 1'b0;
      rsp_uncorrectable_q <= 1'b0;
      rsp_capped_q <= 1'b0;
      load_uncorrectable_q <= 1'b0;
    end else begin
      chain_valid_q <= 1'b0;
      load_uncorrectable_q <= ((state_q == ST_LOAD) || (state_q == ST_DESC_LOAD) ||
          (state_q == ST_FETCH_LOAD)) && read_uncorrectable;

      unique case (state_q)
        // Take a request
        ST_IDLE: begin
          if (start) begin
            op_q <= start_op;
            region_q <= start_region;
            key_q <= start_prefix;
            len_q <= start_len;
            slot_q <= start_slot;
            target_q <= start_node;
            count_q <= start_count;
            depth_q <= '0;
            hi_valid_q <= 1'b0;
            desc_count_q <= '0;
            rsp_duplicate_q <= 1'b0;
            rsp_lo_valid_q <= 1'b0;
            rsp_lo_q <= '0;
            rsp_hi_valid_q <= 1'b0;
            rsp_hi_q <= '0;
            rsp_node_q <= '0;
            rsp_full_q <= 1'b0;
            rsp_uncorrectable_q <= 1'b0;
            rsp_capped_q <= 1'b0;
            unique case (start_op)
              TRIE_WALK, TRIE_INSERT, TRIE_MAX_DESC: begin
                if ((start_op == TRIE_INSERT) && (free_count < COUNT_W'(POP_MAX))) begin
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
              TRIE_FLUSH: begin
                root_valid_q[start_region] <= 1'b0;
                state_q <= ST_FLUSH;
              end
              default: begin
                state_q <= ST_RESPOND;
              end
            endcase
          end
        end

        // Wait for the node to delete or renumber
        ST_FETCH: begin
          state_q <= ST_FETCH_LOAD;
        end

        ST_FETCH_LOAD: begin
          node_q  <= read_node;
          state_q <= ST_FETCH_CHECK;
        end

        // Check the node, then read the root
        ST_FETCH_CHECK: begin
          rsp_node_q <= target_q;
          key_q <= node_q.prefix;
          len_q <= node_q.len;
          if (!fetch_keep) begin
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
          node_max_valid_q <= node_max_valid;
          node_max_q <= node_max;
          below_max_valid_q <= below_max_valid;
          below_max_q <= below_max;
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
            if (node_q.is_prefix) begin
              chain_valid_q <= op_q == TRIE_WALK;
              chain_slot_q <= node_q.slot;
              chain_node_q <= cur_q;
              hi_valid_q <= 1'b1;
              hi_slot_q <= node_q.slot;
              hi_node_q <= cur_q;
            end
            if (!step_child_valid) begin
              end_q   <= END_ADD_LEAF;
              state_q <= ST_TERM;
            end else if (!depth_full) begin
              depth_q <= depth_q + 1'b1;
              cur_q   <= step_child;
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

        // Answer a walk or start the chain, the change or nothing where the walk stopped
        ST_TERM: begin
          branch_bit_q <= probe_key_bit;
          state_q <= path_start ? ST_PATH : ST_RESPOND;
          if ((op_q == TRIE_WALK) || (op_q == TRIE_MAX_DESC)) begin
            rsp_hi_valid_q <= hi_valid_q;
            rsp_hi_q <= hi_slot_q;
            rsp_duplicate_q <= (end_q == END_EXACT) && node_q.is_prefix;
            rsp_lo_valid_q <= first_valid;
            rsp_lo_q <= first_valid ? first_slot : '0;
            if (((end_q == END_EXACT) && node_q.is_prefix) || !hi_valid_q) begin
              rsp_node_q <= (end_q == END_EMPTY) ? '0 : cur_q;
            end else begin
              rsp_node_q <= hi_node_q;
            end
            if ((op_q == TRIE_MAX_DESC) && first_valid && (first_slot > slot_q)) begin
              if (count_q == '0) begin
                rsp_capped_q <= 1'b1;
              end else begin
                desc_target_q <= first_slot;
                desc_skip_q <= end_q == END_EXACT;
                state_q <= ST_DESC_CHECK;
              end
            end
          end else if ((op_q == TRIE_INSERT) && (end_q == END_EXACT)) begin
            rsp_node_q <= cur_q;
            rsp_duplicate_q <= node_q.is_prefix;
          end
        end

        // Stream the max-descendant chain, one node read per step
        ST_DESC_CHECK: begin
          desc_skip_q <= 1'b0;
          if (desc_found && !node_broken) begin
            chain_valid_q <= 1'b1;
            chain_slot_q  <= node_q.slot;
            chain_node_q  <= cur_q;
            desc_count_q  <= desc_count_q + 1'b1;
            desc_target_q <= below_max;
            rsp_capped_q  <= desc_more;
          end
          if (desc_continue) begin
            depth_q <= depth_q + 1'b1;
            cur_q   <= node_q.child[desc_pick];
            state_q <= ST_DESC_READ;
          end else begin
            state_q <= ST_DESC_DONE;
          end
        end

        ST_DESC_READ: begin
          state_q <= ST_DESC_LOAD;
        end

        ST_DESC_LOAD: begin
          node_q  <= read_node;
          state_q <= ST_DESC_CHECK;
        end

        // Let the last chain entry go out ahead of the response
        ST_DESC_DONE: begin
          state_q <= ST_RESPOND;
        end

        // Wait for the path update
        ST_PATH: begin
          if (path_root_write) begin
            root_valid_q[region_q] <= path_root_valid;
            root_id_q[region_q] <= path_root_id;
          end
          if (path_done) begin
            rsp_uncorrectable_q <= path_failed;
            if ((op_q == TRIE_INSERT) && (end_q != END_EXACT)) begin
              rsp_node_q <= path_new_node;
            end
            state_q <= ST_RESPOND;
          end
        end

        // Sweep the node RAM for a flush
        ST_FLUSH: begin
          if (flush_done) begin
            rsp_uncorrectable_q <= flush_uncorrectable;
            state_q <= ST_RESPOND;
          end
        end

        ST_RESPOND: begin
          state_q <= ST_IDLE;
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase

      // Abort on an unreadable or broken node word
      if (walk_fault || walk_broken) begin
        rsp_uncorrectable_q <= 1'b1;
        state_q <= ST_RESPOND;
      end
    end
  end

  // Remember the address of the last read for the fault record
  always_ff @(posedge clk) begin
    if (read_req) begin
      read_addr_q <= read_addr;
    end
  end

  assign flush_start = start && (start_op == TRIE_FLUSH);
  assign flush_region = start_region;

  // Report the result and faults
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
  assign rsp_capped = rsp_capped_q;
  assign fault_valid = walk_fault || walk_broken || path_fault;
  assign fault_region_valid = !path_fault || path_fault_region_valid;
  assign fault_region = region_q;
  assign fault_node = path_fault ? path_fault_node : walk_broken ? cur_q : read_addr_q;

endmodule
