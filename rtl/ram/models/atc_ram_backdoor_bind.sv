// Testbench backdoors bound into every RAM wrapper

bind atc_ram_1p atc_ram_backdoor #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) backdoor ();

bind atc_ram_1r1w atc_ram_backdoor #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) backdoor ();

bind atc_ram_1p_macros atc_ram_tile_backdoor #(
    .WIDTH      (WIDTH),
    .ROWS       (ROWS),
    .COLUMNS    (COLUMNS),
    .MACRO_DEPTH(MACRO_DEPTH),
    .MACRO_WIDTH(MACRO_WIDTH)
) backdoor ();

bind atc_ram_1r1w_macros atc_ram_tile_backdoor #(
    .WIDTH      (WIDTH),
    .ROWS       (ROWS),
    .COLUMNS    (COLUMNS),
    .MACRO_DEPTH(MACRO_DEPTH),
    .MACRO_WIDTH(MACRO_WIDTH)
) backdoor ();

