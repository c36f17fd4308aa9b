// Shadow checker binding

bind atc_shadow atc_shadow_chk #(
    .SLOT_COUNT(SLOT_COUNT),
    .KEY_WIDTH (KEY_WIDTH)
) u_shadow_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .check_port           (check_port),
    .shuf_port            (shuf_port),
    .scrub_port           (scrub_port),
    .walk                 (walk),
    .action               (action),
    .init                 (init),
    .fault                (fault),
    .corrected_pending    (u_report.corrected_pending_q),
    .uncorrectable_pending(u_report.uncorrectable_pending_q),
    .drop_pending         (u_report.drop_pending_q),
    .flush_busy           (flush_busy),
    .walk_busy            (walk_busy),
    .flush_action_write   (flush_action_write),
    .entry_ram_write      (u_entry.ram_req && u_entry.ram_write),
    .entry_ram_addr       (u_entry.ram_addr),
    .entry_ram_wdata      (u_entry.ram_wdata),
    .entry_walk_write     (walk_entry_req && walk_entry_write && !flush_busy && !sweep_entry),
    .handle_ram_write     (u_handle.ram_req && u_handle.ram_write),
    .handle_ram_addr      (u_handle.ram_addr),
    .handle_ram_wdata     (u_handle.ram_wdata),
    .handle_walk_write    (walk_handle_req && walk_handle_write && !flush_busy && !sweep_handle),
    .action_ram_write     (u_action.ram_write),
    .action_ram_addr      (u_action.ram_waddr),
    .action_ram_wdata     (u_action.ram_wdata),
    .action_walk_write    (walk_action_write && !sweep_entry && !flush_action_write),
    .entry_ram_read       (u_entry.ram_req && !u_entry.ram_write),
    .entry_outcome_valid  (entry_ecc_valid),
    .entry_outcome_lost   (entry_ecc_uncorrectable != '0),
    .entry_outcome_slot   (entry_ecc_slot),
    .entry_record         (u_report.push[0])
);
