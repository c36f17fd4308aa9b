// Shadow checker binding

bind atc_shadow atc_shadow_chk u_shadow_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .check_port(check_port),
    .shuf_port (shuf_port),
    .action    (action),
    .init      (init),
    .fault     (fault)
);
