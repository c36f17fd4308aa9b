// Placement checker binding

bind atc_plan atc_plan_chk #(
    .SLOT_COUNT(SLOT_COUNT)
) u_atc_plan_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_valid      (cmd.valid),
    .cmd_ready      (cmd.ready),
    .cmd_index      (cmd.index),
    .cmd_opcode     (cmd.opcode),
    .cmd_reason     (cmd.reason),
    .cmd_region     (cmd.region),
    .cmd_slot       (cmd.slot),
    .plan_valid     (plan.valid),
    .plan_ready     (plan.ready),
    .plan_index     (plan.index),
    .plan_opcode    (plan.opcode),
    .plan_reason    (plan.reason),
    .plan_target    (plan.target),
    .plan_move_count(plan.move_count),
    .plan_first_dst (plan.first_dst),
    .trie_req_valid (trie.req_valid),
    .trie_req_ready (trie.req_ready),
    .trie_req_op    (trie.req_op),
    .trie_rsp_valid (trie.rsp_valid),
    .free_req_valid (free.req_valid),
    .free_req_ready (free.req_ready),
    .free_req_op    (free.req_op),
    .free_req_lo    (free.req_lo),
    .free_req_hi    (free.req_hi),
    .free_rsp_valid (free.rsp_valid),
    .region_cfg     (region.cfg)
);
