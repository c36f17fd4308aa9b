// Free map unit testbench

module tb_atc_free;

  logic full_finished;
  int   full_checks;
  int   full_errors;
  logic small_finished;
  int   small_checks;
  int   small_errors;
  logic slow_finished;
  int   slow_checks;
  int   slow_errors;

  // Full size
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

  // Formal size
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

  // Formal size with a release delay longer than the queue, so the queue fills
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

  initial begin
    wait (full_finished && small_finished && slow_finished);
    if (full_errors + small_errors + slow_errors == 0) begin
      $display("PASS: %0d checks", full_checks + small_checks + slow_checks);
      $finish;
    end else begin
      $fatal(1, "FAIL: %0d of %0d checks failed", full_errors + small_errors + slow_errors,
             full_checks + small_checks + slow_checks);
    end
  end

endmodule
