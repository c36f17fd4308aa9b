// Free map unit testbench

module tb_atc_free #(
    // Environments built, all by default. A coverage run builds them in parts that run at once.
    parameter bit FULL_ENV       = 1'b1,
    parameter bit SMALL_ENV      = 1'b1,
    parameter bit SLOW_ENV       = 1'b1,
    parameter bit WIDE_ENV       = 1'b1,
    parameter bit WIDE_SMALL_ENV = 1'b1
);

  logic full_finished;
  int   full_checks;
  int   full_errors;
  logic small_finished;
  int   small_checks;
  int   small_errors;
  logic slow_finished;
  int   slow_checks;
  int   slow_errors;
  logic wide_finished;
  int   wide_checks;
  int   wide_errors;
  logic wide_small_finished;
  int   wide_small_checks;
  int   wide_small_errors;

  // Full size
  if (FULL_ENV) begin : g_full
    tb_atc_free_env #(
        .SLOT_COUNT(4096),
        .OP_COUNT  (3000),
        .ACL_SIZE  (256),
        .SEED      (32'h0BAD_F00D),
        .NAME      ("free4096")
    ) u_full (
        .finished(full_finished),
        .checks  (full_checks),
        .errors  (full_errors)
    );
  end else begin : g_full_left_out
    assign full_finished = 1'b1;
    assign full_checks   = 0;
    assign full_errors   = 0;
    initial $display("free4096: left out of this run");
  end

  // Formal size
  if (SMALL_ENV) begin : g_small
    tb_atc_free_env #(
        .SLOT_COUNT(16),
        .OP_COUNT  (3000),
        .ACL_SIZE  (8),
        .SEED      (32'h1357_2468),
        .NAME      ("free16")
    ) u_small (
        .finished(small_finished),
        .checks  (small_checks),
        .errors  (small_errors)
    );
  end else begin : g_small_left_out
    assign small_finished = 1'b1;
    assign small_checks   = 0;
    assign small_errors   = 0;
    initial $display("free16: left out of this run");
  end

  // Formal size with a release delay longer than the queue, so the queue fills
  if (SLOW_ENV) begin : g_slow
    tb_atc_free_env #(
        .SLOT_COUNT   (16),
        .RELEASE_DELAY(12),
        .OP_COUNT     (3000),
        .ACL_SIZE     (8),
        .SEED         (32'h2468_1357),
        .NAME         ("free16slow")
    ) u_slow (
        .finished(slow_finished),
        .checks  (slow_checks),
        .errors  (slow_errors)
    );
  end else begin : g_slow_left_out
    assign slow_finished = 1'b1;
    assign slow_checks   = 0;
    assign slow_errors   = 0;
    initial $display("free16slow: left out of this run");
  end

  // Full size with a wide ACL region beside the others
  if (WIDE_ENV) begin : g_wide
    tb_atc_free_env #(
        .SLOT_COUNT(4096),
        .OP_COUNT  (8000),
        .ACL_SIZE  (256),
        .WIDE_SIZE (256),
        .SEED      (32'h3C3C_A5A5),
        .NAME      ("wide4096")
    ) u_wide (
        .finished(wide_finished),
        .checks  (wide_checks),
        .errors  (wide_errors)
    );
  end else begin : g_wide_left_out
    assign wide_finished = 1'b1;
    assign wide_checks   = 0;
    assign wide_errors   = 0;
    initial $display("wide4096: left out of this run");
  end

  // Formal size with a wide region of two pairs
  if (WIDE_SMALL_ENV) begin : g_wide_small
    tb_atc_free_env #(
        .SLOT_COUNT(16),
        .OP_COUNT  (8000),
        .ACL_SIZE  (8),
        .WIDE_SIZE (4),
        .SEED      (32'h5A5A_0F0F),
        .NAME      ("wide16")
    ) u_wide_small (
        .finished(wide_small_finished),
        .checks  (wide_small_checks),
        .errors  (wide_small_errors)
    );
  end else begin : g_wide_small_left_out
    assign wide_small_finished = 1'b1;
    assign wide_small_checks   = 0;
    assign wide_small_errors   = 0;
    initial $display("wide16: left out of this run");
  end

  initial begin
    int checks;
    int errors;
    wait (full_finished && small_finished && slow_finished && wide_finished &&
          wide_small_finished);
    checks = full_checks + small_checks + slow_checks + wide_checks + wide_small_checks;
    errors = full_errors + small_errors + slow_errors + wide_errors + wide_small_errors;
    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d of %0d checks failed", errors, checks);
    end
  end

endmodule
