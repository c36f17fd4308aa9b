// Trie checker

module atc_trie_chk
  import atc_pkg::*;
#(
    parameter  int NODE_COUNT   = atc_pkg::NODE_COUNT,
    parameter  int PREFIX_W     = ROUTE_KEY_MAX,
    localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1),
    localparam int PORT_COUNT   = 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic       [PORT_COUNT-1:0]                   req_valid,
    input logic       [PORT_COUNT-1:0]                   req_ready,
    input logic       [PORT_COUNT-1:0][             2:0] req_op,
    input logic       [PORT_COUNT-1:0][    REGION_W-1:0] req_region,
    input logic       [PORT_COUNT-1:0][    PREFIX_W-1:0] req_prefix,
    input logic       [PORT_COUNT-1:0][PREFIX_LEN_W-1:0] req_len,
    input logic       [PORT_COUNT-1:0][      NODE_W-1:0] req_node,
    input logic       [PORT_COUNT-1:0]                   chain_valid,
    input logic       [PORT_COUNT-1:0]                   rsp_valid,
    input logic       [      NODE_W:0]                   free_nodes,
    input logic                                          ram_req,
    input logic                                          trie_done,
    input logic                                          fault_valid,
    input logic                                          fault_ready,
    input atc_fault_t                                    fault_rec
);

  // Longest legal request: a walk and a path update over the deepest path
  localparam int RESPONSE_MAX = 6 * (PREFIX_W + 2) + 16;
  localparam int WAIT_W = $clog2(RESPONSE_MAX + 2);

  logic [PORT_COUNT-1:0] accept;
  logic [PORT_COUNT-1:0] outstanding_q;
  logic [PORT_COUNT-1:0] walk_q;
  logic [WAIT_W-1:0] wait_q;

  assign accept = req_valid & req_ready;

  // Track the request in flight per port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      walk_q <= '0;
      wait_q <= '0;
    end else begin
      for (int port = 0; port < PORT_COUNT; port++) begin
        if (accept[port]) begin
          outstanding_q[port] <= 1'b1;
          walk_q[port] <= req_op[port] == TRIE_WALK;
        end else if (rsp_valid[port]) begin
          outstanding_q[port] <= 1'b0;
        end
      end
      if (|accept || |rsp_valid) begin
        wait_q <= '0;
      end else if (|outstanding_q) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // Keep the two ports apart
  a_ports_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_valid[0] && req_valid[1]));

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !(outstanding_q[0] && outstanding_q[1]));

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !trie_done |-> (req_ready == '0));

  // Bound the response time
  a_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_W'(RESPONSE_MAX));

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
        accept[port] && (req_op[port] inside {TRIE_WALK, TRIE_INSERT}) |->
        req_len[port] <= PREFIX_LEN_W'(PREFIX_W));

    a_req_prefix_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept[port] && (req_op[port] inside {TRIE_WALK, TRIE_INSERT}) |->
        (req_prefix[port] & ~({PREFIX_W{1'b1}} << (PREFIX_W - int'(req_len[port])))) == '0);

    // Answer each request exactly once
    a_rsp_once :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[port] |-> outstanding_q[port]);

    a_no_accept_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) accept[port] |-> !outstanding_q[port]);

    // Stream the chain of a walk before its response
    a_chain_in_walk :
    assert property (@(posedge clk) disable iff (!rst_n)
        chain_valid[port] |-> outstanding_q[port] && walk_q[port] && !rsp_valid[port]);
  end

endmodule
