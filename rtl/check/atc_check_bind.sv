// Check unit checker binding

bind atc_check atc_check_chk u_check_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .desc     (desc),
    .cmd      (cmd),
    .shadow   (shadow),
    .exec     (exec),
    .held_take(held_valid && held_ready)
);
