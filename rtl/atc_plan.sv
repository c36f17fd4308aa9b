// Insert placement and move planning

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
  localparam int BASE_W = 12;
  localparam int SIZE_W = 13;
  localparam int BOUND_W = SIZE_W + 1;
  localparam logic [BOUND_W-1:0] SLOT_END = BOUND_W'(SLOT_COUNT);
  localparam logic [MOVE_COUNT_W-1:0] LIST_SIZE = MOVE_COUNT_W'(MOVE_MAX);

  typedef enum logic [4:0] {
    P_IDLE,
    P_WALK_REQ,
    P_WALK_WAIT,
    P_BAND_REQ,
    P_BAND_WAIT,
    P_CLIP,
    P_SPLIT,
    P_FIND,
    P_COST,
    P_SCAN,
    P_DESC_REQ,
    P_DESC_WAIT,
    P_NEXT_REQ,
    P_NEXT_WAIT,
    P_RULE_REQ,
    P_RULE_WAIT,
    P_DECIDE,
    P_OUTPUT
  } plan_state_e;

  plan_state_e                       state;

  // Command held for the whole placement
  logic           [ CMD_INDEX_W-1:0] index_q;
  atc_opcode_e                       opcode_q;
  atc_reason_e                       reason_q;
  logic           [    REGION_W-1:0] region_q;
  logic                              acl_q;
  logic           [            15:0] handle_field_q;
  logic           [    HANDLE_W-1:0] handle_q;
  logic           [  PRIORITY_W-1:0] priority_q;
  logic           [    ACTION_W-1:0] action_q;
  logic           [   KEY_WIDTH-1:0] key_q;
  logic           [   KEY_WIDTH-1:0] mask_q;
  logic                              wide_q;
  logic                              extended_q;
  logic           [ CMD_INDEX_W-1:0] ext_index_q;
  logic           [   KEY_WIDTH-1:0] tail_key_q;
  logic           [   KEY_WIDTH-1:0] tail_mask_q;
  atc_table_map_t                    table_map_q;
  logic                              batch_named_q;
  logic           [    PREFIX_W-1:0] prefix_q;
  logic           [PREFIX_LEN_W-1:0] prefix_len_q;
  logic           [      SLOT_W-1:0] slot_q;
  logic           [      BASE_W-1:0] base_q;
  logic           [      SIZE_W-1:0] size_q;
  logic           [ KEY_WIDTH_W-1:0] key_width_q;

  // A wide ACL rule is placed by aligned pairs, named by their head slots
  logic                              pair_q;

  // Spread target
  logic                              target_ready;
  logic           [     BOUND_W-1:0] target_slot;

  // Exclusive window and the region's bounds
  logic                              window_lo_valid_q;
  logic           [      SLOT_W-1:0] window_lo_q;
  logic                              window_hi_valid_q;
  logic           [      SLOT_W-1:0] window_hi_q;
  logic           [     BOUND_W-1:0] region_end_q;
  logic           [     BOUND_W-1:0] command_end;

  // Free slot searches on both sides of a base, first from the target during the walk
  logic                              find_req_valid;
  logic           [      SLOT_W-1:0] find_req_lo;
  logic           [      SLOT_W-1:0] find_req_hi;
  logic                              find_req_first;
  logic                              find_busy;
  logic                              find_done;
  logic                              find_up_found;
  logic           [      SLOT_W-1:0] find_up_slot;
  logic                              find_down_found;
  logic           [      SLOT_W-1:0] find_down_slot;
  logic                              find_uncorrectable;
  logic                              find_usable;
  logic                              find_up_placed;
  logic                              find_down_placed;

  // Nearest free slots and the cost of each direction
  logic                              up_found_q;
  logic           [      SLOT_W-1:0] up_slot_q;
  logic                              down_found_q;
  logic           [      SLOT_W-1:0] down_slot_q;
  logic           [MOVE_COUNT_W-1:0] chain_count;
  logic           [MOVE_COUNT_W-1:0] up_count_q;
  logic           [MOVE_COUNT_W-1:0] down_count_q;
  logic                              down_capped_q;
  logic           [      SLOT_W-1:0] up_target_q;
  logic           [      SLOT_W-1:0] down_target_q;
  logic           [MOVE_COUNT_W-1:0] desc_room;
  logic                              choose_up;

  // ACL band walk
  logic                              walk_up_q;
  logic           [  PRIORITY_W-1:0] band_q;
  logic           [      SLOT_W-1:0] band_lo_q;
  logic           [      SLOT_W-1:0] band_hi_q;
  logic                              band_beyond;
  logic                              down_full;
  plan_state_e                       walk_end_state;

  // Result
  logic           [      SLOT_W-1:0] placed_q;
  logic           [      SLOT_W-1:0] first_dst_q;
  logic           [MOVE_COUNT_W-1:0] move_count_q;
  logic           [MOVE_INDEX_W-1:0] list_base_q;
  logic           [MOVE_INDEX_W-1:0] scan_index_q;
  logic                              list_descending_q;

  // Move list port
  logic                              list_write;
  logic           [MOVE_INDEX_W-1:0] list_write_index;
  logic           [      SLOT_W-1:0] list_write_slot;
  logic           [MOVE_INDEX_W-1:0] list_read_index;
  logic           [      SLOT_W-1:0] list_read_slot;
  logic           [      SLOT_W-1:0] scan_slot;

  // Take a command only when idle, and once the searches of the last one have answered
  assign cmd.ready = rst_n && (state == P_IDLE) && !find_busy;

  atc_plan_target #(
      .PREFIX_LEN_W(PREFIX_LEN_W),
      .BASE_W      (BASE_W),
      .SIZE_W      (SIZE_W)
  ) u_target (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (cmd.valid && cmd.ready),
      .acl          (acl_q),
      .rule_priority(priority_q),
      .prefix_len   (prefix_len_q),
      .base         (base_q),
      .size         (size_q),
      .key_width    (key_width_q),
      .ready        (target_ready),
      .target       (target_slot)
  );

  // Sum the region's end when the command is taken, so the clip and split fit in one cycle
  always_comb begin
    command_end = BOUND_W'(region.cfg[cmd.region].base) + BOUND_W'(region.cfg[cmd.region].size);
    if (command_end > SLOT_END) begin
      command_end = SLOT_END;
    end
  end

  // Clip the window, and search for free slots on both sides of the target
  atc_plan_window #(
      .SLOT_COUNT(SLOT_COUNT),
      .BOUND_W   (BOUND_W)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (cmd.valid && cmd.ready),
      .cancel           (state == P_OUTPUT),
      .walk_wait        (state == P_WALK_WAIT),
      .pair             (pair_q),
      .clip_step        (state == P_CLIP),
      .split_step       (state == P_SPLIT),
      .find_step        (state == P_FIND),
      .region_first     (BOUND_W'(base_q)),
      .region_end       (region_end_q),
      .target_ready     (target_ready),
      .target_slot      (target_slot),
      .window_lo_valid  (window_lo_valid_q),
      .window_lo        (window_lo_q),
      .window_hi_valid  (window_hi_valid_q),
      .window_hi        (window_hi_q),
      .req_valid        (find_req_valid),
      .req_ready        (free.req_ready),
      .req_lo           (find_req_lo),
      .req_hi           (find_req_hi),
      .req_first        (find_req_first),
      .rsp_valid        (free.rsp_valid),
      .rsp_found        (free.rsp_found),
      .rsp_slot         (free.rsp_slot),
      .rsp_uncorrectable(free.rsp_uncorrectable),
      .busy             (find_busy),
      .done             (find_done),
      .usable           (find_usable),
      .uncorrectable    (find_uncorrectable),
      .up_found         (find_up_found),
      .up_slot          (find_up_slot),
      .up_placed        (find_up_placed),
      .down_found       (find_down_found),
      .down_slot        (find_down_slot),
      .down_placed      (find_down_placed)
  );

  // Route descendants share the list with the ancestors, from the top down
  assign desc_room = LIST_SIZE - chain_count;

  // Chain entry checked by the up cost scan, nearest ancestor first
  assign scan_slot = list_read_slot;

  // Up wins ties
  assign choose_up = up_found_q && (!down_found_q || down_capped_q || (up_count_q <= down_count_q));

  // Walk only beyond the last band, and end the down walk once it ties the up cost
  assign band_beyond = walk_up_q ? (free.rsp_priority > band_q) : (free.rsp_priority < band_q);
  assign down_full = !walk_up_q && up_found_q && (down_count_q == up_count_q);
  assign walk_end_state = (walk_up_q && down_found_q) ? P_NEXT_REQ : P_DECIDE;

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
      wide_q <= 1'b0;
      extended_q <= 1'b0;
      ext_index_q <= '0;
      tail_key_q <= '0;
      tail_mask_q <= '0;
      table_map_q <= TABLE_MAP_IDENTITY;
      batch_named_q <= 1'b0;
      pair_q <= 1'b0;
      prefix_q <= '0;
      prefix_len_q <= '0;
      slot_q <= '0;
      base_q <= '0;
      size_q <= '0;
      region_end_q <= '0;
      key_width_q <= '0;
      window_lo_valid_q <= 1'b0;
      window_lo_q <= '0;
      window_hi_valid_q <= 1'b0;
      window_hi_q <= '0;
      up_found_q <= 1'b0;
      up_slot_q <= '0;
      down_found_q <= 1'b0;
      down_slot_q <= '0;
      chain_count <= '0;
      up_count_q <= '0;
      down_count_q <= '0;
      down_capped_q <= 1'b0;
      up_target_q <= '0;
      down_target_q <= '0;
      walk_up_q <= 1'b0;
      band_q <= '0;
      band_lo_q <= '0;
      band_hi_q <= '0;
      placed_q <= '0;
      first_dst_q <= '0;
      move_count_q <= '0;
      list_base_q <= '0;
      list_descending_q <= 1'b0;
      scan_index_q <= '0;
    end else begin
      case (state)
        P_IDLE: begin
          if (cmd.valid && cmd.ready) begin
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
            wide_q <= cmd.wide;
            extended_q <= cmd.extended;
            ext_index_q <= cmd.ext_index;
            tail_key_q <= cmd.tail_key;
            tail_mask_q <= cmd.tail_mask;
            table_map_q <= cmd.table_map;
            batch_named_q <= cmd.batch_named;
            pair_q <= cmd.wide && cmd.acl;
            prefix_q <= cmd.prefix;
            prefix_len_q <= cmd.prefix_len;
            slot_q <= cmd.slot;
            placed_q <= cmd.slot;
            first_dst_q <= cmd.slot;
            move_count_q <= '0;
            base_q <= region.cfg[cmd.region].base;
            size_q <= region.cfg[cmd.region].size;
            region_end_q <= command_end;
            key_width_q <= region.cfg[cmd.region].key_width;
            up_found_q <= 1'b0;
            down_found_q <= 1'b0;
            chain_count <= '0;
            up_count_q <= '0;
            down_count_q <= '0;
            down_capped_q <= 1'b0;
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

        // Collect the ancestor chain, root first, and then the window
        P_WALK_WAIT: begin
          if (trie.chain_valid && (chain_count != LIST_SIZE)) begin
            chain_count <= chain_count + 1'b1;
            up_target_q <= trie.chain_slot;
          end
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
          state <= P_SPLIT;
        end

        P_SPLIT: begin
          if (target_ready) begin
            state <= P_FIND;
          end
        end

        // Place in the window from the upward search first, else from the downward one
        P_FIND: begin
          if (find_done && (find_uncorrectable || find_usable)) begin
            up_found_q <= find_up_found;
            up_slot_q <= find_up_slot;
            down_found_q <= find_down_found;
            down_slot_q <= find_down_slot;
            if (find_uncorrectable) begin
              reason_q <= RSN_ECC_ERROR;
              state <= P_OUTPUT;
            end else if (find_up_placed) begin
              placed_q <= find_up_slot;
              first_dst_q <= find_up_slot;
              state <= P_OUTPUT;
            end else if (find_down_placed) begin
              placed_q <= find_down_slot;
              first_dst_q <= find_down_slot;
              state <= P_OUTPUT;
            end else begin
              state <= P_COST;
            end
          end
        end

        // Cost each direction that has a free slot
        P_COST: begin
          walk_up_q <= up_found_q;
          band_q <= priority_q;
          scan_index_q <= MOVE_INDEX_W'(chain_count - 1'b1);
          if (!up_found_q && !down_found_q) begin
            reason_q <= RSN_REGION_FULL;
            state <= P_OUTPUT;
          end else if (acl_q) begin
            state <= P_NEXT_REQ;
          end else if (up_found_q) begin
            state <= P_SCAN;
          end else begin
            state <= P_DESC_REQ;
          end
        end

        // Count the ancestors below the free slot, nearest first
        P_SCAN: begin
          if ((up_count_q != chain_count) && (scan_slot < up_slot_q)) begin
            up_count_q   <= up_count_q + 1'b1;
            scan_index_q <= scan_index_q - 1'b1;
          end else begin
            state <= down_found_q ? P_DESC_REQ : P_DECIDE;
          end
        end

        P_DESC_REQ: begin
          if (trie.req_ready) begin
            state <= P_DESC_WAIT;
          end
        end

        // Collect the max-descendant chain, nearest the window first
        P_DESC_WAIT: begin
          if (trie.chain_valid && (down_count_q != desc_room)) begin
            down_count_q <= down_count_q + 1'b1;
            if (down_count_q == '0) begin
              down_target_q <= trie.chain_slot;
            end
          end
          if (trie.rsp_valid) begin
            down_capped_q <= trie.rsp_capped;
            if (trie.rsp_uncorrectable) begin
              reason_q <= RSN_ECC_ERROR;
              state <= P_OUTPUT;
            end else begin
              state <= P_DECIDE;
            end
          end
        end

        // Find the next non-empty band in the walk's direction
        P_NEXT_REQ: begin
          if (down_full) begin
            down_capped_q <= 1'b1;
            state <= P_DECIDE;
          end else if (free.req_ready) begin
            state <= P_NEXT_WAIT;
          end
        end

        // Stop at the first band that lies past the free slot
        P_NEXT_WAIT: begin
          if (free.rsp_valid) begin
            band_q <= free.rsp_priority;
            band_lo_q <= free.rsp_lo;
            band_hi_q <= free.rsp_hi;
            if (free.rsp_uncorrectable) begin
              reason_q <= RSN_ECC_ERROR;
              state <= P_OUTPUT;
            end else if (!free.rsp_found || !band_beyond || (free.rsp_lo > free.rsp_hi) ||
                         (walk_up_q && (free.rsp_lo > up_slot_q)) ||
                         (!walk_up_q && (free.rsp_hi < down_slot_q))) begin
              walk_up_q <= 1'b0;
              band_q <= priority_q;
              state <= walk_end_state;
            end else begin
              state <= P_RULE_REQ;
            end
          end
        end

        P_RULE_REQ: begin
          if (free.req_ready) begin
            state <= P_RULE_WAIT;
          end
        end

        // Take the band's first rule going up, its last going down
        P_RULE_WAIT: begin
          if (free.rsp_valid) begin
            if (free.rsp_uncorrectable) begin
              reason_q <= RSN_ECC_ERROR;
              state <= P_OUTPUT;
            end else if (!free.rsp_found) begin
              state <= P_NEXT_REQ;
            end else if (walk_up_q && (free.rsp_slot < up_slot_q)) begin
              up_count_q <= up_count_q + 1'b1;
              if (up_count_q == '0) begin
                up_target_q <= free.rsp_slot;
              end
              state <= P_NEXT_REQ;
            end else if (!walk_up_q && (free.rsp_slot > down_slot_q)) begin
              down_count_q <= down_count_q + 1'b1;
              if (down_count_q == '0) begin
                down_target_q <= free.rsp_slot;
              end
              state <= P_NEXT_REQ;
            end else begin
              walk_up_q <= 1'b0;
              band_q <= priority_q;
              state <= walk_end_state;
            end
          end
        end

        // Take the cheaper direction and lay out the list read
        P_DECIDE: begin
          if (choose_up) begin
            move_count_q <= up_count_q;
            first_dst_q <= up_slot_q;
            placed_q <= (up_count_q == '0) ? up_slot_q : up_target_q;
            list_base_q <= acl_q ? MOVE_INDEX_W'(up_count_q - 1'b1) :
                MOVE_INDEX_W'(chain_count - up_count_q);
            list_descending_q <= acl_q;
          end else if (down_capped_q) begin
            // Only a corrupt trie gives a chain longer than the key width, and the list
            // cannot hold it, so the insert is refused as an unreadable table.
            reason_q <= RSN_ECC_ERROR;
          end else begin
            move_count_q <= down_count_q;
            first_dst_q <= down_slot_q;
            placed_q <= (down_count_q == '0) ? down_slot_q : down_target_q;
            list_base_q <= MOVE_INDEX_W'(LIST_SIZE - down_count_q);
            list_descending_q <= 1'b0;
          end
          state <= P_OUTPUT;
        end

        P_OUTPUT: begin
          if (plan.ready && !find_busy) begin
            state <= P_IDLE;
          end
        end

        default: begin
          state <= P_IDLE;
        end
      endcase
    end
  end

  // Fill the list with ancestors and ACL up sources from the bottom, down sources from the top
  always_comb begin
    list_write = 1'b0;
    list_write_index = MOVE_INDEX_W'(chain_count);
    list_write_slot = trie.chain_slot;
    case (state)
      P_WALK_WAIT: begin
        list_write = trie.chain_valid && (chain_count != LIST_SIZE);
      end
      P_DESC_WAIT: begin
        list_write = trie.chain_valid && (down_count_q != desc_room);
        list_write_index = ~MOVE_INDEX_W'(down_count_q);
      end
      P_RULE_WAIT: begin
        list_write_slot = free.rsp_slot;
        if (walk_up_q) begin
          list_write = free.rsp_valid && free.rsp_found && (free.rsp_slot < up_slot_q);
          list_write_index = MOVE_INDEX_W'(up_count_q);
        end else begin
          list_write = free.rsp_valid && free.rsp_found && (free.rsp_slot > down_slot_q);
          list_write_index = ~MOVE_INDEX_W'(down_count_q);
        end
      end
      default: begin
        list_write = 1'b0;
      end
    endcase
  end

  // Read the list for the scan, or for the update engine by move index. The scan's index is
  // kept in a register of its own, since a subtraction ahead of the list read missed timing.
  always_comb begin
    if (state == P_OUTPUT) begin
      list_read_index = list_descending_q ? list_base_q - plan.move_index :
          list_base_q + plan.move_index;
    end else begin
      list_read_index = scan_index_q;
    end
  end

  atc_plan_list #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_list (
      .clk        (clk),
      .write_valid(list_write),
      .write_index(list_write_index),
      .write_slot (list_write_slot),
      .read_index (list_read_index),
      .read_slot  (list_read_slot)
  );

  // Request the walk, then the max-descendant chain above the free slot below
  assign trie.req_valid = rst_n && ((state == P_WALK_REQ) || (state == P_DESC_REQ));
  assign trie.req_op = (state == P_DESC_REQ) ? TRIE_MAX_DESC : TRIE_WALK;
  assign trie.req_region = region_q;
  assign trie.req_prefix = prefix_q;
  assign trie.req_len = prefix_len_q;
  assign trie.req_slot = down_slot_q;
  assign trie.req_node = '0;
  assign trie.req_count = up_found_q ? up_count_q : desc_room;

  // Free map requests
  always_comb begin
    free.req_valid = 1'b0;
    free.req_op = FREE_FIND;
    free.req_lo = find_req_lo;
    free.req_hi = find_req_hi;
    free.req_first = find_req_first;
    free.req_used = 1'b0;
    free.req_slot = '0;
    free.req_region = region_q;
    free.req_priority = priority_q;
    case (state)
      P_BAND_REQ: begin
        free.req_valid = rst_n;
        free.req_op = FREE_BAND_WINDOW;
      end
      P_WALK_REQ, P_WALK_WAIT, P_CLIP, P_SPLIT, P_FIND, P_OUTPUT, P_IDLE: begin
        free.req_valid = find_req_valid;
      end
      P_NEXT_REQ: begin
        free.req_valid = rst_n && !down_full;
        free.req_op = FREE_BAND_NEXT;
        free.req_first = walk_up_q;
        free.req_priority = band_q;
      end
      P_RULE_REQ: begin
        free.req_valid = rst_n;
        free.req_lo = band_lo_q;
        free.req_hi = band_hi_q;
        free.req_first = walk_up_q;
        free.req_used = 1'b1;
      end
      default: begin
        free.req_valid = 1'b0;
      end
    endcase
  end

  // Every search of a wide insert asks for pairs; quarantine state is not needed for planning
  assign free.req_pair = pair_q;
  assign free.q_slot = '0;
  assign free.q_pair = 1'b0;

  // Offer the plan once the cancelled searches have answered, so that no request of this
  // command reaches the free map after its plan
  assign plan.valid = rst_n && (state == P_OUTPUT) && !find_busy;
  assign plan.index = index_q;
  assign plan.opcode = opcode_q;
  assign plan.reason = reason_q;
  assign plan.region = region_q;
  assign plan.acl = acl_q;
  assign plan.handle_field = handle_field_q;
  assign plan.handle = handle_q;
  assign plan.rule_priority = priority_q;
  assign plan.action = action_q;
  assign plan.wide = wide_q;
  assign plan.extended = extended_q;
  assign plan.ext_index = ext_index_q;
  assign plan.tail_key = tail_key_q;
  assign plan.tail_mask = tail_mask_q;
  assign plan.table_map = table_map_q;
  assign plan.batch_named = batch_named_q;
  assign plan.key = key_q;
  assign plan.mask = mask_q;
  assign plan.prefix = prefix_q;
  assign plan.prefix_len = prefix_len_q;
  assign plan.slot = slot_q;
  assign plan.target = placed_q;
  assign plan.move_count = move_count_q;
  assign plan.first_dst = first_dst_q;
  assign plan.move_src = (MOVE_COUNT_W'(plan.move_index) < move_count_q) ? list_read_slot : '0;

endmodule
