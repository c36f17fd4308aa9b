// Trie checker binding

bind atc_trie atc_trie_chk #(
    .NODE_COUNT(NODE_COUNT),
    .PREFIX_W  (PREFIX_W)
) u_atc_trie_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  ({shuf_port.req_valid, plan_port.req_valid}),
    .req_ready  ({shuf_port.req_ready, plan_port.req_ready}),
    .req_op     ({shuf_port.req_op, plan_port.req_op}),
    .req_region ({shuf_port.req_region, plan_port.req_region}),
    .req_prefix ({shuf_port.req_prefix, plan_port.req_prefix}),
    .req_len    ({shuf_port.req_len, plan_port.req_len}),
    .req_node   ({shuf_port.req_node, plan_port.req_node}),
    .chain_valid({shuf_port.chain_valid, plan_port.chain_valid}),
    .rsp_valid  ({shuf_port.rsp_valid, plan_port.rsp_valid}),
    .free_nodes (usage.free_nodes),
    .ram_req    (u_engine.ram_req),
    .trie_done  (init.trie_done),
    .fault_valid(fault.rec_valid),
    .fault_ready(fault.rec_ready),
    .fault_rec  (fault.rec)
);
