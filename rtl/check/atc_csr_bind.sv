// Register file checker binding

bind atc_csr atc_csr_chk u_atc_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq_completion(irq_completion),
    .irq_fault(irq_fault),
    .cmd_enable(ring.cmd_enable),
    .cmd_log2_size(ring.cmd_log2_size),
    .cmd_prod(ring.cmd_prod),
    .cmd_cons(ring.cmd_cons),
    .cpl_enable(ring.cpl_enable),
    .cpl_log2_size(ring.cpl_log2_size),
    .cpl_prod(ring.cpl_prod),
    .cpl_cons(ring.cpl_cons),
    .unit_events   (fault_arb.event_strobe | fault_lkp.event_strobe | fault_shadow.event_strobe |
                    fault_trie.event_strobe | fault_free.event_strobe | fault_shuf.event_strobe |
                    fault_cmdq.event_strobe),
    .index_illegal(u_ctrl.index_illegal),
    .counter_value(u_fault.counter_q),
    .counter_clear(u_fault.counter_clear),
    .source_ready(u_fault.source_ready),
    .record_push(u_fault.push),
    .record_pop(u_fault.pop),
    .fault_count(u_fault.count),
    .irq_status(u_ctrl.irq_status)
);
