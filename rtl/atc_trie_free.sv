// Trie node free list and sweeps

module atc_trie_free
  import atc_pkg::*;
#(
    parameter  int  NODE_COUNT = atc_pkg::NODE_COUNT,
    parameter  type node_t     = logic,
    localparam int  NODE_ID_W  = $clog2(NODE_COUNT),
    localparam int  COUNT_W    = NODE_W + 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    output logic                     init_done,
    input  logic                     pop,
    input  logic                     pop_second,
    input  logic                     pop_next_valid,
    input  logic  [   NODE_ID_W-1:0] pop_next,
    input  logic                     push,
    input  logic  [   NODE_ID_W-1:0] push_node,
    input  logic                     drop_list,
    output logic                     head_valid,
    output logic  [   NODE_ID_W-1:0] head,
    output logic  [     COUNT_W-1:0] count,
    input  logic                     flush_start,
    input  logic  [    REGION_W-1:0] flush_region,
    output logic                     flush_busy,
    output logic                     flush_done,
    output logic                     flush_uncorrectable,
    output logic                     read_req,
    output logic  [   NODE_ID_W-1:0] read_addr,
    output logic                     write_req,
    output logic  [   NODE_ID_W-1:0] write_addr,
    output node_t                    write_node,
    input  node_t                    read_node,
    input  logic                     read_corrected,
    input  logic                     read_uncorrectable,
    input  logic                     read_owner_bad,
    input  logic  [REGION_COUNT-1:0] route_regions,
    output logic  [REGION_COUNT-1:0] degrade,
    output logic                     fault_valid,
    output logic                     fault_region_valid,
    output logic  [    REGION_W-1:0] fault_region,
    output logic  [   NODE_ID_W-1:0] fault_node
);

  localparam int LAST_NODE = NODE_COUNT - 1;
  localparam int ORPHAN_COUNT = 8;

  typedef enum logic [1:0] {
    FS_INIT,
    FS_IDLE,
    FS_SWEEP,
    FS_DRAIN
  } free_state_e;

  free_state_e                                              state_q;
  logic                                                     init_done_q;
  logic        [           NODE_ID_W-1:0]                   index_q;

  // Sweep pipeline: read, data, decode, write back
  logic                                                     read_valid_q;
  logic        [           NODE_ID_W-1:0]                   read_node_q;
  logic                                                     data_valid_q;
  logic        [           NODE_ID_W-1:0]                   data_node_q;
  logic                                                     decode_valid_q;
  logic        [           NODE_ID_W-1:0]                   decode_node_q;
  node_t                                                    decode_word_q;
  logic                                                     decode_corrected_q;
  logic                                                     decode_uncorrectable_q;
  logic                                                     decode_owner_bad_q;
  logic        [            REGION_W-1:0]                   region_q;
  logic                                                     bad_seen_q;

  // Nodes whose owner could not be read, left allocated until every region that may own them
  // has been flushed
  logic        [        ORPHAN_COUNT-1:0]                   orphan_valid_q;
  logic        [        ORPHAN_COUNT-1:0][   NODE_ID_W-1:0] orphan_node_q;
  logic        [        ORPHAN_COUNT-1:0][REGION_COUNT-1:0] orphan_owners_q;
  logic                                                     orphan;
  logic                                                     orphan_hit;
  logic        [        ORPHAN_COUNT-1:0]                   orphan_match;
  logic        [        REGION_COUNT-1:0]                   orphan_left;
  logic                                                     orphan_room;
  logic        [$clog2(ORPHAN_COUNT)-1:0]                   orphan_slot;
  logic        [        REGION_COUNT-1:0]                   orphan_suspects;
  logic                                                     orphan_hold;
  logic                                                     orphan_add;
  logic        [        REGION_COUNT-1:0]                   region_bit;
  logic                                                     owner_other;

  logic                                                     sweep_live;
  logic                                                     sweep_keep;
  logic                                                     sweep_free;
  logic                                                     sweep_write;
  node_t                                                    init_word;
  node_t                                                    link_word;
  logic                                                     sweep_last;

  // Free-list word linking to the next free node
  function automatic node_t free_word(logic next_valid, logic [NODE_ID_W-1:0] next);
    node_t word;
    word = '0;
    word.child_valid[0] = next_valid;
    word.child[0] = next;
    return word;
  endfunction

  // Visit the nodes in order, so that each write-back, three cycles after its
  // read, lands in the bank that the current read leaves idle
  assign sweep_last = index_q == NODE_ID_W'(LAST_NODE);

  // Classify the decoded word by its owner fields, which sit in one SECDED word and can be read
  // even when another word of the node cannot
  assign region_bit = REGION_COUNT'(1) << region_q;
  assign sweep_live = decode_word_q.is_prefix || (&decode_word_q.child_valid);
  assign owner_other = !decode_owner_bad_q && sweep_live && (decode_word_q.region != region_q);
  assign orphan = decode_owner_bad_q;

  // Look the orphan up, and find room for a new one
  always_comb begin
    orphan_match = '0;
    orphan_left  = '0;
    orphan_room  = 1'b0;
    orphan_slot  = '0;
    for (int e = 0; e < ORPHAN_COUNT; e++) begin
      orphan_match[e] = orphan_valid_q[e] && (orphan_node_q[e] == decode_node_q);
      if (orphan_match[e]) begin
        orphan_left = orphan_owners_q[e] & ~region_bit & route_regions;
      end
    end
    for (int e = ORPHAN_COUNT - 1; e >= 0; e--) begin
      if (!orphan_valid_q[e]) begin
        orphan_room = 1'b1;
        orphan_slot = e[$clog2(ORPHAN_COUNT)-1:0];
      end
    end
  end

  assign orphan_hit = orphan_match != '0;
  assign orphan_suspects = route_regions & ~region_bit;

  // Keep an orphan that another region may still own. One met while the table is full is kept
  // without an entry and degrades nothing, because it is never freed until a flush tracks it.
  assign orphan_hold = orphan && (orphan_hit ? (orphan_left != '0) : (orphan_suspects != '0));
  assign orphan_add = decode_valid_q && orphan && !orphan_hit && (orphan_suspects != '0) &&
      orphan_room;

  assign sweep_keep = owner_other || orphan_hold;
  assign sweep_free = decode_valid_q && !sweep_keep;
  assign sweep_write = sweep_free ||
      (decode_valid_q && decode_corrected_q && !decode_uncorrectable_q);

  assign init_word = free_word(index_q != NODE_ID_W'(LAST_NODE), index_q + 1'b1);
  assign link_word = free_word(head_valid, head);

  // Drive the node store
  always_comb begin
    read_req   = 1'b0;
    read_addr  = index_q;
    write_req  = 1'b0;
    write_addr = decode_node_q;
    write_node = link_word;
    if (state_q == FS_INIT) begin
      write_req  = 1'b1;
      write_addr = index_q;
      write_node = init_word;
    end else begin
      read_req  = state_q == FS_SWEEP;
      write_req = sweep_write;
      if (sweep_keep) begin
        write_node = decode_word_q;
      end
    end
  end

  // Thread the list at start-up, then serve the engine and the flush sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FS_INIT;
      init_done_q <= 1'b0;
      index_q <= '0;
      head_valid <= 1'b0;
      head <= '0;
      count <= '0;
      region_q <= '0;
      read_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
      decode_valid_q <= 1'b0;
      bad_seen_q <= 1'b0;
      flush_done <= 1'b0;
    end else begin
      flush_done <= 1'b0;
      read_valid_q <= (state_q == FS_SWEEP);
      read_node_q <= index_q;
      data_valid_q <= read_valid_q;
      data_node_q <= read_node_q;
      decode_valid_q <= data_valid_q;
      decode_node_q <= data_node_q;
      decode_word_q <= read_node;
      decode_corrected_q <= read_corrected;
      decode_uncorrectable_q <= read_uncorrectable;
      decode_owner_bad_q <= read_owner_bad;

      unique case (state_q)
        FS_INIT: begin
          index_q <= index_q + 1'b1;
          if (sweep_last) begin
            head_valid <= 1'b1;
            head <= '0;
            count <= COUNT_W'(NODE_COUNT);
            init_done_q <= 1'b1;
            state_q <= FS_IDLE;
          end
        end

        FS_IDLE: begin
          if (flush_start) begin
            index_q <= '0;
            region_q <= flush_region;
            head_valid <= 1'b0;
            head <= '0;
            count <= '0;
            bad_seen_q <= 1'b0;
            state_q <= FS_SWEEP;
          end else if (drop_list) begin
            head_valid <= 1'b0;
            head <= '0;
            count <= '0;
          end else if (pop) begin
            head_valid <= pop_next_valid;
            head <= pop_next;
            count <= count - (pop_second ? COUNT_W'(2) : COUNT_W'(1));
          end else if (push) begin
            head_valid <= 1'b1;
            head <= push_node;
            count <= count + 1'b1;
          end
        end

        FS_SWEEP: begin
          index_q <= index_q + 1'b1;
          if (sweep_last) begin
            state_q <= FS_DRAIN;
          end
        end

        FS_DRAIN: begin
          if (!read_valid_q && !data_valid_q && !decode_valid_q) begin
            flush_done <= 1'b1;
            state_q <= FS_IDLE;
          end
        end

        default: begin
          state_q <= FS_IDLE;
        end
      endcase

      // Push every node that is not live in another region
      if (sweep_free) begin
        head_valid <= 1'b1;
        head <= decode_node_q;
        count <= count + 1'b1;
      end
      if (decode_valid_q && decode_uncorrectable_q) begin
        bad_seen_q <= 1'b1;
      end
    end
  end

  // Track orphans across flushes, degrading every route region that may own a new one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphan_valid_q <= '0;
      orphan_node_q <= '0;
      orphan_owners_q <= '0;
      degrade <= '0;
    end else begin
      degrade <= '0;
      if (decode_valid_q && orphan) begin
        for (int e = 0; e < ORPHAN_COUNT; e++) begin
          if (orphan_match[e]) begin
            orphan_owners_q[e] <= orphan_left;
            orphan_valid_q[e]  <= orphan_left != '0;
          end
        end
      end
      if (orphan_add) begin
        orphan_valid_q[orphan_slot] <= 1'b1;
        orphan_node_q[orphan_slot] <= decode_node_q;
        orphan_owners_q[orphan_slot] <= orphan_suspects;
        degrade <= orphan_suspects;
      end
    end
  end

  // Keep start-up done in a register of its own, so that lookup_ready never
  // depends on the state that flushes follow
  assign init_done = init_done_q;
  assign flush_busy = (state_q == FS_SWEEP) || (state_q == FS_DRAIN);
  assign flush_uncorrectable = bad_seen_q;
  assign fault_valid = decode_valid_q && decode_uncorrectable_q;
  assign fault_region_valid = owner_other;
  assign fault_region = decode_word_q.region;
  assign fault_node = decode_node_q;

endmodule
