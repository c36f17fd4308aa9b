// SWAP timing monitor binding

bind atc_top atc_tb_swap_timing u_tb_swap_timing (
    .clk        (clk),
    .rst_n      (rst_n),
    .exec_busy  (exec.busy),
    .exec_swap  (exec.swap),
    .swap_commit(swap.commit),
    .cpl_valid  (cpl.valid),
    .cpl_ready  (cpl.ready),
    .cpl_opcode (cpl.cpl.opcode)
);
