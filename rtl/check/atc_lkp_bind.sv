// Lookup pipeline checker binding

bind atc_lkp atc_lkp_chk #(
    .SLOT_COUNT        (SLOT_COUNT),
    .KEY_WIDTH         (KEY_WIDTH),
    .DEVICE_LATENCY_MAX(DEVICE_LATENCY_MAX)
) u_lkp_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .lookup_valid           (lookup_valid),
    .lookup_ready           (lookup_ready),
    .lookup_more            (lookup_more),
    .lookup_key             (lookup_key),
    .lookup_table           (lookup_table),
    .lookup_parity          (lookup_parity),
    .lookup_tag             (lookup_tag),
    .result_valid           (result_valid),
    .result_hit             (result_hit),
    .result_slot            (result_slot),
    .result_tag             (result_tag),
    .result_status          (result_status),
    .search_slot_open       (search.slot_open),
    .search_req_valid       (search.req_valid),
    .search_req_op          (search.req_op),
    .search_req_word        (search.req_word),
    .search_rsp_valid       (search.rsp_valid),
    .search_rsp_missing     (search.rsp_missing),
    .search_rsp_parity_error(search.rsp_parity_error),
    .action_rd_valid        (action.rd_valid),
    .init_done              (init.all_done),
    .region_cfg             (region.cfg),
    .fault_rec_valid        (fault.rec_valid),
    .fault_rec_ready        (fault.rec_ready),
    .fault_rec              (fault.rec),
    .event_strobe           (fault.event_strobe),
    .latency                (latency_q)
);
