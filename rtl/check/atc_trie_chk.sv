// Trie checker

module atc_trie_chk
  import atc_pkg::*;
#(
    parameter  int NODE_COUNT   = atc_pkg::NODE_COUNT,
    parameter  int PREFIX_W     = ROUTE_KEY_MAX,
    parameter  int SLOT_W       = $clog2(atc_pkg::SLOT_COUNT),
    parameter  int NODE_DATA_W  = 64,
    localparam int NODE_ID_W    = $clog2(NODE_COUNT),
    localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1),
    localparam int PORT_COUNT   = 2
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic          [PORT_COUNT-1:0]                   req_valid,
    input logic          [PORT_COUNT-1:0]                   req_ready,
    input logic          [PORT_COUNT-1:0][             2:0] req_op,
    input logic          [PORT_COUNT-1:0][    REGION_W-1:0] req_region,
    input logic          [PORT_COUNT-1:0][    PREFIX_W-1:0] req_prefix,
    input logic          [PORT_COUNT-1:0][PREFIX_LEN_W-1:0] req_len,
    input logic          [PORT_COUNT-1:0][      NODE_W-1:0] req_node,
    input logic          [PORT_COUNT-1:0][      SLOT_W-1:0] req_slot,
    input logic          [PORT_COUNT-1:0][MOVE_COUNT_W-1:0] req_count,
    input logic          [PORT_COUNT-1:0]                   chain_valid,
    input logic          [PORT_COUNT-1:0][      SLOT_W-1:0] chain_slot,
    input logic          [PORT_COUNT-1:0]                   rsp_valid,
    input logic          [PORT_COUNT-1:0]                   rsp_capped,
    input logic          [      NODE_W:0]                   free_nodes,
    input logic                                             ram_req,
    input logic                                             sweep_ram_req,
    input logic                                             walk_ram_req,
    input logic                                             store_read_req,
    input logic                                             store_read_bank,
    input logic                                             store_write_req,
    input logic                                             store_write_bank,
    input logic                                             walk_req_valid,
    input logic                                             walk_req_ready,
    input atc_walk_ram_e                                    walk_req_ram,
    input logic          [WALK_ROW_W-1:0]                   walk_req_row,
    input logic                                             walk_rsp_valid,
    input logic                                             walk_rsp_corrected,
    input logic                                             walk_rsp_uncorrectable,
    input logic                                             walk_rsp_dropped,
    input logic          [           2:0]                   fault_sources,
    input logic                                             trie_done,
    input logic                                             fault_valid,
    input logic                                             fault_ready,
    input atc_fault_t                                       fault_rec,
    input logic                                             tally_high,
    input logic                                             sweep_decode_valid,
    input logic                                             sweep_keep,
    input logic                                             sweep_push,
    input logic                                             sweep_write,
    input logic                                             sweep_uncorrectable,
    input logic                                             sweep_owner_bad,
    input logic                                             sweep_write_same,

    // Node store writes, and the ECC walk write-backs among them
    input logic [  NODE_ID_W-1:0] store_write_addr,
    input logic [NODE_DATA_W-1:0] store_write_data,
    input logic                   walk_write
);

  // Longest legal request: a walk and a path update over the deepest path, or a flush sweep
  localparam int RESPONSE_MAX = 7 * (PREFIX_W + 2) + 16;
  localparam int FLUSH_MAX = NODE_COUNT + 16;
  localparam int WAIT_W = $clog2(((RESPONSE_MAX > FLUSH_MAX) ? RESPONSE_MAX : FLUSH_MAX) + 2);
  localparam int WALK_RSP_MAX = 3;

  logic [PORT_COUNT-1:0] accept;
  logic [PORT_COUNT-1:0] outstanding_q;
  logic [PORT_COUNT-1:0] walk_q;
  logic [PORT_COUNT-1:0] desc_q;
  logic [PORT_COUNT-1:0] flush_q;
  logic [PORT_COUNT-1:0][SLOT_W-1:0] bound_q;
  logic [PORT_COUNT-1:0][MOVE_COUNT_W-1:0] count_q;
  logic [PORT_COUNT-1:0][MOVE_COUNT_W-1:0] beats_q;
  logic [PORT_COUNT-1:0] last_valid_q;
  logic [PORT_COUNT-1:0][SLOT_W-1:0] last_slot_q;
  logic [WAIT_W-1:0] wait_q;
  logic walk_outstanding_q;
  logic [1:0] walk_wait_q;
  logic walk_grant;

  assign accept = req_valid & req_ready;
  assign walk_grant = walk_req_valid && walk_req_ready;

  // Track the request in flight per port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      walk_q <= '0;
      desc_q <= '0;
      flush_q <= '0;
      beats_q <= '0;
      last_valid_q <= '0;
      wait_q <= '0;
    end else begin
      for (int port = 0; port < PORT_COUNT; port++) begin
        if (accept[port]) begin
          outstanding_q[port] <= 1'b1;
          walk_q[port] <= req_op[port] == TRIE_WALK;
          desc_q[port] <= req_op[port] == TRIE_MAX_DESC;
          flush_q[port] <= req_op[port] == TRIE_FLUSH;
          bound_q[port] <= req_slot[port];
          count_q[port] <= req_count[port];
          beats_q[port] <= '0;
          last_valid_q[port] <= 1'b0;
        end else if (rsp_valid[port]) begin
          outstanding_q[port] <= 1'b0;
        end
        if (chain_valid[port]) begin
          beats_q[port] <= beats_q[port] + 1'b1;
          last_valid_q[port] <= 1'b1;
          last_slot_q[port] <= chain_slot[port];
        end
      end
      if (|accept || |rsp_valid) begin
        wait_q <= '0;
      end else if (|outstanding_q) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // Track the one ECC walk request in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_outstanding_q <= 1'b0;
      walk_wait_q <= '0;
    end else begin
      if (walk_grant) begin
        walk_outstanding_q <= 1'b1;
        walk_wait_q <= '0;
      end else if (walk_rsp_valid) begin
        walk_outstanding_q <= 1'b0;
      end else if (walk_outstanding_q) begin
        walk_wait_q <= walk_wait_q + 1'b1;
      end
    end
  end

  // Take no request and no ECC walk read while 128 or more ECC events wait
  a_hold_requests :
  assert property (@(posedge clk) disable iff (!rst_n) tally_high |-> (accept == '0) && !walk_grant);

  // A flush never frees a node another region may own, and rewrites a kept node only with its
  // own corrected contents
  a_flush_keeps_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_decode_valid && sweep_keep |-> !sweep_push &&
      (!sweep_write || (!sweep_uncorrectable && sweep_write_same)));

  a_flush_no_rewrite_unknown_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_decode_valid && sweep_owner_bad && sweep_write |-> sweep_push);

  // Keep the two ports apart
  a_ports_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_valid[0] && req_valid[1]));

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !(outstanding_q[0] && outstanding_q[1]));

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !trie_done |-> (req_ready == '0));

  // Bound the response time
  a_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_q <= WAIT_W'((flush_q & outstanding_q) != '0 ? FLUSH_MAX : RESPONSE_MAX));

  // Keep the free-node count in range and still between requests
  a_free_nodes_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_nodes <= (NODE_W + 1)'(NODE_COUNT));

  // Hold the checks off for two edges after a reset, since the disable condition
  // can be judged after the edge that ends a one-cycle reset
  logic [1:0] reset_history_q;

  always_ff @(posedge clk) begin
    reset_history_q <= {reset_history_q[0], rst_n};
  end

  a_free_nodes_idle :
  assert property (@(posedge clk) disable iff (!rst_n || (reset_history_q != 2'b11)) $past(
      trie_done
  ) && (outstanding_q == '0) && $past(
      outstanding_q == '0
  ) |-> $stable(
      free_nodes
  ));

  // Leave the node RAM alone while the trie is idle
  a_ram_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      trie_done && (outstanding_q == '0) && !(|req_valid) |-> !ram_req);

  // Give the node RAM to one user at a time, and the ECC walk none while a request runs
  a_store_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ram_req, sweep_ram_req, walk_ram_req}
  ));

  // Never read and write one node bank in the same cycle, since the write would win
  a_store_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_read_req && store_write_req |-> store_read_bank != store_write_bank);

  a_walk_locked_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_ram_req |-> (outstanding_q == '0) && !(|accept));

  a_sweep_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_ram_req && trie_done |-> (flush_q & outstanding_q) != '0);

  // Hold an ECC walk request until it is taken, and keep one outstanding
  a_walk_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_req_valid && !walk_req_ready |=> walk_req_valid && $stable(
      walk_req_ram
  ) && $stable(
      walk_req_row
  ));

  a_walk_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) walk_grant |-> !walk_outstanding_q);

  a_walk_rsp_once :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid |-> walk_outstanding_q);

  a_walk_rsp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid |=> !walk_rsp_valid);

  a_walk_rsp_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_outstanding_q |-> walk_wait_q < 2'(WALK_RSP_MAX));

  a_walk_rsp_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_rsp_corrected || walk_rsp_uncorrectable || walk_rsp_dropped) |->
      walk_rsp_valid && !(walk_rsp_corrected && walk_rsp_uncorrectable));

  // Raise at most one node fault at a time, since they share one record
  a_fault_sources_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fault_sources));

  a_walk_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !walk_req_ready && !walk_rsp_valid);

  // Hold a fault record until it is taken
  a_fault_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid && !fault_ready |=> fault_valid && $stable(
      fault_rec
  ));

  for (genvar port = 0; port < PORT_COUNT; port++) begin : g_port
    // Hold a request until it is taken
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && !req_ready[port] |=> req_valid[port] &&
        $stable(
        req_op[port]
    ) && $stable(
        req_region[port]
    ) && $stable(
        req_prefix[port]
    ) && $stable(
        req_len[port]
    ) && $stable(
        req_node[port]
    ));

    // Accept legal prefixes only
    a_req_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept[port] && (req_op[port] inside {TRIE_WALK, TRIE_INSERT, TRIE_MAX_DESC}) |->
        req_len[port] <= PREFIX_LEN_W'(PREFIX_W));

    a_req_prefix_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept[port] && (req_op[port] inside {TRIE_WALK, TRIE_INSERT, TRIE_MAX_DESC}) |->
        (req_prefix[port] & ~({PREFIX_W{1'b1}} << (PREFIX_W - int'(req_len[port])))) == '0);

    // Answer each request exactly once
    a_rsp_once :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[port] |-> outstanding_q[port]);

    a_no_accept_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) accept[port] |-> !outstanding_q[port]);

    // Stream the chain of a walk or max-descendant request before its response
    a_chain_in_walk :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_valid[port] |-> outstanding_q[port] && (walk_q[port] || desc_q[port]) &&
        !rsp_valid[port]);

    // Keep the max-descendant chain above the bound, falling, and within the count
    a_desc_above_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_valid[port] && desc_q[port] |-> chain_slot[port] > bound_q[port]);

    a_desc_falling :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_valid[port] && desc_q[port] && last_valid_q[port] |->
        chain_slot[port] < last_slot_q[port]);

    a_desc_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_valid[port] && desc_q[port] |-> beats_q[port] < count_q[port]);

    a_capped_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[port] && rsp_capped[port] |-> desc_q[port] && (beats_q[port] == count_q[port]));
  end

  // Newest node written to each row of the store, which passes writes and reads to the RAM in
  // order. The array takes blocking writes after every read of the cycle, because the simulator
  // does not schedule nonblocking writes to its elements.
  logic [NODE_DATA_W-1:0] node_newest  [int unsigned];
  logic                   walk_check_q;
  logic                   walk_same_q;

  always_ff @(posedge clk) begin
    // Compare each walk write-back with the newest node of its row
    walk_check_q <= rst_n && walk_write;
    walk_same_q <= !node_newest.exists(
        int'(store_write_addr)
    ) || (node_newest[int'(store_write_addr)] == store_write_data);

    // Record every write
    if (store_write_req) begin
      node_newest[int'(store_write_addr)] = store_write_data;
    end
  end

  // A write-back of the ECC walk writes the newest node of its row, so it never undoes a newer
  // write
  a_walk_newest :
  assert property (@(posedge clk) disable iff (!rst_n) walk_check_q |-> walk_same_q)
  else $error("trie: walk write-back differs from the newest node of its row");

endmodule
