// Check unit checker binding

bind atc_check atc_check_chk #(
    .CMD_KEY_W(KEY_WIDTH)
) u_check_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .desc       (desc),
    .cmd        (cmd),
    .shadow     (shadow),
    .exec       (exec),
    .region     (region),
    .held_take  (held_valid && held_ready),
    .raw_waiting(u_syntax.raw_valid_q && u_syntax.raw_wide_q),
    .raw_move   (u_syntax.raw_move),
    .raw_index  (u_syntax.raw_index_q)
);
