// RAM wrapper unit testbench

module tb_atc_ram;

  localparam int KINDS = 7;
  localparam int WATCHDOG_CYCLES = 100000;

  logic             clk;
  int               checks  [KINDS];
  int               failures[KINDS];
  logic [KINDS-1:0] done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Every macro tiling of the full-size design, and flop arrays of reduced sizes
  tb_atc_ram_1p_check #(
      .DEPTH(4096),
      .WIDTH(432),
      .SEED (11)
  ) u_shadow_entry (
      .clk     (clk),
      .checks  (checks[0]),
      .failures(failures[0]),
      .done    (done[0])
  );

  tb_atc_ram_1p_check #(
      .DEPTH(4096),
      .WIDTH(19),
      .SEED (12)
  ) u_handle_map (
      .clk     (clk),
      .checks  (checks[1]),
      .failures(failures[1]),
      .done    (done[1])
  );

  tb_atc_ram_1p_check #(
      .DEPTH(4096),
      .WIDTH(288),
      .SEED (13)
  ) u_trie_bank (
      .clk     (clk),
      .checks  (checks[2]),
      .failures(failures[2]),
      .done    (done[2])
  );

  tb_atc_ram_1p_check #(
      .DEPTH(2048),
      .WIDTH(44),
      .SEED (14)
  ) u_band_table (
      .clk     (clk),
      .checks  (checks[3]),
      .failures(failures[3]),
      .done    (done[3])
  );

  tb_atc_ram_1r1w_check #(
      .DEPTH(4096),
      .WIDTH(39),
      .SEED (15)
  ) u_action_bank (
      .clk     (clk),
      .checks  (checks[4]),
      .failures(failures[4]),
      .done    (done[4])
  );

  tb_atc_ram_1p_check #(
      .DEPTH(16),
      .WIDTH(72),
      .SEED (16)
  ) u_small_1p (
      .clk     (clk),
      .checks  (checks[5]),
      .failures(failures[5]),
      .done    (done[5])
  );

  tb_atc_ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(39),
      .SEED (17)
  ) u_small_1r1w (
      .clk     (clk),
      .checks  (checks[6]),
      .failures(failures[6]),
      .done    (done[6])
  );

  // Check the tile shapes that the wrappers chose
  initial begin
    #1;
    if (u_shadow_entry.u_ram.g_macros.u_macros.ROWS != 2 ||
        u_shadow_entry.u_ram.g_macros.u_macros.COLUMNS != 7) begin
      $error("shadow entry tiles are not 2 x 7");
    end
    if (u_action_bank.u_ram.g_macros.u_macros.ROWS != 4 ||
        u_action_bank.u_ram.g_macros.u_macros.COLUMNS != 3) begin
      $error("action bank tiles are not 4 x 3");
    end
  end

  // Sum the checks once every instance is done
  initial begin
    int total_checks;
    int total_failures;
    int cycle;
    cycle = 0;
    while (done !== '1) begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
    total_checks   = 0;
    total_failures = 0;
    for (int kind = 0; kind < KINDS; kind++) begin
      total_checks += checks[kind];
      total_failures += failures[kind];
    end
    if (total_failures != 0) begin
      $fatal(1, "FAIL: %0d of %0d checks failed", total_failures, total_checks);
    end
    $display("PASS: %0d checks", total_checks);
    $finish;
  end

endmodule
