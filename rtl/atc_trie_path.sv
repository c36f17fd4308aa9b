// Trie node allocation and path update

module atc_trie_path
  import atc_pkg::*;
#(
    parameter  int  SLOT_COUNT   = atc_pkg::SLOT_COUNT,
    parameter  int  PREFIX_W     = ROUTE_KEY_MAX,
    parameter  int  NODE_COUNT   = atc_pkg::NODE_COUNT,
    parameter  type node_t       = logic,
    localparam int  SLOT_W       = $clog2(SLOT_COUNT),
    localparam int  PREFIX_LEN_W = $clog2(PREFIX_W + 1),
    localparam int  NODE_ID_W    = $clog2(NODE_COUNT)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Path stack, filled by the walk
    input  logic                            clear,
    input  logic                            push,
    input  logic         [   NODE_ID_W-1:0] push_id,
    input  logic                            push_direction,
    // Change to make where the walk stopped
    input  logic                            start,
    input  atc_trie_op_e                    op,
    input  logic                            end_empty,
    input  logic                            end_exact,
    input  logic                            end_above,
    input  logic                            end_add_leaf,
    input  logic                            end_diverge,
    input  logic         [    REGION_W-1:0] region,
    input  logic         [    PREFIX_W-1:0] key,
    input  logic         [PREFIX_LEN_W-1:0] key_len,
    input  logic         [      SLOT_W-1:0] slot,
    input  node_t                           node,
    input  logic         [   NODE_ID_W-1:0] node_id,
    input  logic                            key_bit,
    input  logic                            node_bit,
    input  logic                            branch_bit,
    input  logic         [PREFIX_LEN_W-1:0] branch_len,
    input  logic         [    PREFIX_W-1:0] branch_prefix,
    output logic                            done,
    output logic                            failed,
    output logic         [   NODE_ID_W-1:0] new_node,
    // Root of the region
    output logic                            root_write,
    output logic                            root_valid,
    output logic         [   NODE_ID_W-1:0] root_id,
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
    output logic                            pop,
    output logic                            pop_second,
    output logic                            pop_next_valid,
    output logic         [   NODE_ID_W-1:0] pop_next,
    output logic                            push_free,
    output logic         [   NODE_ID_W-1:0] push_free_node,
    output logic                            drop_list,
    // Faults
    output logic                            fault_valid,
    output logic                            fault_region_valid,
    output logic         [   NODE_ID_W-1:0] fault_node
);

  localparam int STACK_DEPTH = PREFIX_W + 1;
  localparam int STACK_PTR_W = $clog2(STACK_DEPTH + 1);
  localparam int POP_MAX = 2;

  typedef enum logic [3:0] {
    PS_IDLE,
    PS_POP_READ,
    PS_POP_WAIT,
    PS_POP_LOAD,
    PS_POP_CHECK,
    PS_POP_DROP,
    PS_WRITE_NEW,
    PS_WRITE_BRANCH,
    PS_WRITE_TERM,
    PS_FREE_TERM,
    PS_UP_READ,
    PS_UP_WAIT,
    PS_UP_LOAD,
    PS_UP_WRITE,
    PS_DONE
  } path_state_e;

  // Path update, either a new subtree maximum or a child to remove
  typedef enum logic {
    UPD_SET,
    UPD_REMOVE
  } update_e;

  path_state_e                                  state_q;
  logic        [STACK_DEPTH-1:0][NODE_ID_W-1:0] stack_id_q;
  logic        [STACK_DEPTH-1:0]                stack_dir_q;
  logic        [STACK_PTR_W-1:0]                stack_ptr_q;
  logic        [STACK_PTR_W-1:0]                stack_top;
  logic        [STACK_PTR_W-1:0]                stack_below;
  logic        [  NODE_ID_W-1:0]                stack_below_id;
  logic                                         stack_below_dir;
  logic        [  NODE_ID_W-1:0]                stack_top_id;
  logic                                         stack_top_dir;
  logic        [    POP_MAX-1:0][NODE_ID_W-1:0] alloc_q;
  logic                                         pop_last_q;
  logic                                         pop_second_q;
  logic        [  NODE_ID_W-1:0]                pop_next_q;
  logic                                         pop_next_valid_q;
  logic                                         pop_live_q;
  logic                                         pop_uncorrectable_q;
  logic        [  NODE_ID_W-1:0]                read_addr_q;
  update_e                                      update_q;
  logic                                         replace_q;
  logic        [  NODE_ID_W-1:0]                replace_id_q;
  logic                                         update_max_valid_q;
  logic        [     SLOT_W-1:0]                update_max_q;
  node_t                                        climb_q;
  logic                                         climb_uncorrectable_q;
  logic                                         failed_q;

  node_t                                        leaf_node;
  node_t                                        branch_node;
  node_t                                        term_node;
  node_t                                        up_node;
  node_t                                        free_node;
  node_t                                        drop_node;
  logic                                         term_max_valid;
  logic        [     SLOT_W-1:0]                term_max;
  logic                                         up_max_valid;
  logic        [     SLOT_W-1:0]                up_max;
  logic                                         up_unchanged;
  logic        [     SLOT_W-1:0]                above_max;
  logic                                         climb_live;
  logic                                         climb_broken;
  logic                                         pop_broken;

  // Free-list word linking to the next free node
  function automatic node_t free_word(logic next_valid, logic [NODE_ID_W-1:0] next);
    node_t word;
    word = '0;
    word.child_valid[0] = next_valid;
    word.child[0] = next;
    return word;
  endfunction

  // New node words and subtree maxima
  atc_trie_update #(
      .SLOT_COUNT(SLOT_COUNT),
      .PREFIX_W  (PREFIX_W),
      .NODE_COUNT(NODE_COUNT),
      .node_t    (node_t)
  ) u_update (
      .op              (op),
      .end_above       (end_above),
      .end_add_leaf    (end_add_leaf),
      .region          (region),
      .key             (key),
      .key_len         (key_len),
      .slot            (slot),
      .node            (node),
      .node_id         (node_id),
      .key_bit         (key_bit),
      .node_bit        (node_bit),
      .branch_bit      (branch_bit),
      .branch_len      (branch_len),
      .branch_prefix   (branch_prefix),
      .leaf_id         (alloc_q[0]),
      .remove          (update_q == UPD_REMOVE),
      .replace         (replace_q),
      .replace_id      (replace_id_q),
      .update_max_valid(update_max_valid_q),
      .update_max      (update_max_q),
      .direction       (stack_top_dir),
      .climb_node      (climb_q),
      .leaf_node       (leaf_node),
      .branch_node     (branch_node),
      .term_node       (term_node),
      .term_max_valid  (term_max_valid),
      .term_max        (term_max),
      .up_node         (up_node),
      .up_max_valid    (up_max_valid),
      .up_max          (up_max),
      .up_unchanged    (up_unchanged),
      .above_max       (above_max)
  );

  // Select the entry under the top of the path stack, entry 0 when there is none
  assign stack_top   = stack_ptr_q - 1'b1;
  assign stack_below = stack_ptr_q - STACK_PTR_W'(2);

  // Index the stack rather than compare every entry, so that synthesis builds a
  // select tree and not a chain of compares
  always_comb begin
    if (stack_below < STACK_PTR_W'(STACK_DEPTH)) begin
      stack_below_id  = stack_id_q[stack_below];
      stack_below_dir = stack_dir_q[stack_below];
    end else begin
      stack_below_id  = stack_id_q[0];
      stack_below_dir = stack_dir_q[0];
    end
  end

  // Keep the top of the stack in its own register. The path update reads it
  // straight into the node RAM address and the subtree maxima, which have no
  // time left for a select over the whole stack.
  always_ff @(posedge clk) begin
    if (!clear && push) begin
      stack_top_id  <= push_id;
      stack_top_dir <= push_direction;
    end else if (state_q == PS_UP_WRITE) begin
      stack_top_id  <= stack_below_id;
      stack_top_dir <= stack_below_dir;
    end
  end

  assign free_node = free_word(free_head_valid, free_head);
  assign drop_node = free_word(1'b0, '0);

  // Drive the node store
  always_comb begin
    read_req   = 1'b0;
    read_addr  = stack_top_id;
    write_req  = 1'b0;
    write_addr = node_id;
    write_node = free_node;
    unique case (state_q)
      PS_POP_READ: begin
        read_req  = 1'b1;
        read_addr = pop_second_q ? pop_next_q : free_head;
      end
      PS_POP_CHECK: begin
        read_req  = !pop_broken && !pop_last_q;
        read_addr = pop_next_q;
      end
      PS_POP_DROP: begin
        write_req  = 1'b1;
        write_addr = read_addr_q;
        write_node = drop_node;
      end
      PS_WRITE_NEW: begin
        write_req  = 1'b1;
        write_addr = alloc_q[0];
        write_node = leaf_node;
      end
      PS_WRITE_BRANCH: begin
        write_req  = 1'b1;
        write_addr = alloc_q[1];
        write_node = branch_node;
      end
      PS_WRITE_TERM: begin
        write_req  = 1'b1;
        write_node = term_node;
      end
      PS_FREE_TERM: begin
        write_req = 1'b1;
      end
      PS_UP_READ: begin
        read_req = stack_ptr_q != '0;
      end
      PS_UP_WRITE: begin
        write_req  = !up_unchanged && !climb_broken;
        write_addr = stack_top_id;
        if ((update_q == UPD_SET) || climb_q.is_prefix) begin
          write_node = up_node;
        end
      end
      default: begin
      end
    endcase
  end

  // Check the words read a cycle after their load, since the RAM's decoded output leaves no
  // time for it: an ancestor must be a live node of the region, a free-list word must be free
  assign climb_live = climb_q.is_prefix || (&climb_q.child_valid);
  assign climb_broken = (state_q == PS_UP_WRITE) &&
      (climb_uncorrectable_q || !climb_live || (climb_q.region != region));
  assign pop_broken = (state_q == PS_POP_CHECK) && (pop_uncorrectable_q || pop_live_q);

  // Allocate, write and update the path back to the root
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PS_IDLE;
      stack_ptr_q <= '0;
      pop_last_q <= 1'b0;
      pop_second_q <= 1'b0;
      update_q <= UPD_SET;
      replace_q <= 1'b0;
      failed_q <= 1'b0;
      pop_live_q <= 1'b0;
      pop_uncorrectable_q <= 1'b0;
      climb_uncorrectable_q <= 1'b0;
    end else begin
      if (clear) begin
        stack_ptr_q <= '0;
      end else if (push) begin
        stack_id_q[stack_ptr_q] <= push_id;
        stack_dir_q[stack_ptr_q] <= push_direction;
        stack_ptr_q <= stack_ptr_q + 1'b1;
      end

      unique case (state_q)
        // Start where the walk stopped
        PS_IDLE: begin
          if (start) begin
            failed_q <= 1'b0;
            update_q <= UPD_SET;
            replace_q <= 1'b1;
            update_max_valid_q <= 1'b1;
            update_max_q <= end_empty ? slot : above_max;
            pop_second_q <= 1'b0;
            pop_last_q <= !end_diverge;
            if (op == TRIE_INSERT) begin
              state_q <= end_exact ? PS_WRITE_TERM : PS_POP_READ;
            end else if ((op == TRIE_SET_SLOT) || (&node.child_valid)) begin
              state_q <= PS_WRITE_TERM;
            end else begin
              state_q <= PS_FREE_TERM;
            end
          end
        end

        // Take nodes off the free list, reading the second while the first is checked
        PS_POP_READ: begin
          alloc_q[pop_second_q] <= pop_second_q ? pop_next_q : free_head;
          state_q <= PS_POP_WAIT;
        end

        PS_POP_WAIT: begin
          state_q <= PS_POP_LOAD;
        end

        PS_POP_LOAD: begin
          pop_next_q <= read_node.child[0];
          pop_next_valid_q <= read_node.child_valid[0];
          pop_live_q <= read_node.is_prefix || (&read_node.child_valid);
          pop_uncorrectable_q <= read_uncorrectable;
          state_q <= PS_POP_CHECK;
        end

        PS_POP_CHECK: begin
          if (pop_broken) begin
            // Rewrite an unreadable free-list word so later reads see a valid codeword
            failed_q <= 1'b1;
            state_q  <= pop_uncorrectable_q ? PS_POP_DROP : PS_DONE;
          end else if (!pop_last_q) begin
            alloc_q[1] <= pop_next_q;
            pop_last_q <= 1'b1;
            pop_second_q <= 1'b1;
            state_q <= PS_POP_WAIT;
          end else begin
            state_q <= PS_WRITE_NEW;
          end
        end

        PS_POP_DROP: begin
          state_q <= PS_DONE;
        end

        // Write the new nodes
        PS_WRITE_NEW: begin
          replace_id_q <= alloc_q[0];
          if (end_diverge) begin
            state_q <= PS_WRITE_BRANCH;
          end else if (end_add_leaf) begin
            state_q <= PS_WRITE_TERM;
          end else begin
            state_q <= PS_UP_READ;
          end
        end

        PS_WRITE_BRANCH: begin
          replace_id_q <= alloc_q[1];
          state_q <= PS_UP_READ;
        end

        PS_WRITE_TERM: begin
          update_q <= UPD_SET;
          replace_q <= 1'b0;
          update_max_valid_q <= term_max_valid;
          update_max_q <= term_max;
          state_q <= PS_UP_READ;
        end

        // Return the deleted node, splicing its only child up
        PS_FREE_TERM: begin
          if (|node.child_valid) begin
            update_q <= UPD_SET;
            replace_q <= 1'b1;
            replace_id_q <= node.child[node.child_valid[1]];
            update_max_valid_q <= node.max_valid[node.child_valid[1]];
            update_max_q <= node.child_max[node.child_valid[1]];
          end else begin
            update_q  <= UPD_REMOVE;
            replace_q <= 1'b0;
          end
          state_q <= PS_UP_READ;
        end

        // Update the path back to the root
        PS_UP_READ: begin
          state_q <= (stack_ptr_q == '0) ? PS_DONE : PS_UP_WAIT;
        end

        PS_UP_WAIT: begin
          state_q <= PS_UP_LOAD;
        end

        PS_UP_LOAD: begin
          climb_q <= read_node;
          climb_uncorrectable_q <= read_uncorrectable;
          state_q <= PS_UP_WRITE;
        end

        PS_UP_WRITE: begin
          stack_ptr_q <= stack_top;
          update_q <= UPD_SET;
          if (climb_broken) begin
            failed_q <= 1'b1;
            state_q  <= PS_DONE;
          end else if ((update_q == UPD_REMOVE) && !climb_q.is_prefix) begin
            // A branch left with one child is spliced out and freed
            replace_q <= 1'b1;
            replace_id_q <= climb_q.child[!stack_top_dir];
            update_max_valid_q <= climb_q.max_valid[!stack_top_dir];
            update_max_q <= climb_q.child_max[!stack_top_dir];
            state_q <= PS_UP_READ;
          end else if (up_unchanged) begin
            state_q <= PS_DONE;
          end else begin
            replace_q <= 1'b0;
            update_max_valid_q <= up_max_valid;
            update_max_q <= up_max;
            state_q <= PS_UP_READ;
          end
        end

        default: begin
          state_q <= PS_IDLE;
        end
      endcase
    end
  end

  // Remember the address of the last read for the fault record and the rewrite
  always_ff @(posedge clk) begin
    if (read_req) begin
      read_addr_q <= read_addr;
    end
  end

  // Set the root once the path update reaches the top
  assign root_write = (state_q == PS_UP_READ) && (stack_ptr_q == '0) &&
      ((update_q == UPD_REMOVE) || replace_q);
  assign root_valid = update_q != UPD_REMOVE;
  assign root_id = replace_id_q;

  // Move the free list
  assign pop = (state_q == PS_POP_CHECK) && pop_last_q && !pop_broken;
  assign pop_second = pop_second_q;
  assign pop_next_valid = pop_next_valid_q;
  assign pop_next = pop_next_q;
  assign push_free = (state_q == PS_FREE_TERM) ||
      ((state_q == PS_UP_WRITE) && !climb_broken && (update_q == UPD_REMOVE) &&
       !climb_q.is_prefix);
  assign push_free_node = (state_q == PS_FREE_TERM) ? node_id : stack_top_id;
  assign drop_list = pop_broken;

  // Report the end and faults
  assign done = state_q == PS_DONE;
  assign failed = failed_q;
  assign new_node = alloc_q[0];
  assign fault_valid = climb_broken || pop_broken;
  assign fault_region_valid = !pop_broken;
  assign fault_node = read_addr_q;

endmodule
