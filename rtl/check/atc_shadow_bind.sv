// Shadow checker binding

bind atc_shadow atc_shadow_chk #(
    .SLOT_COUNT(SLOT_COUNT)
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
    .flush_action_write   (flush_action_write)
);
