// =============================================================================
// tb_repair_codec_flush.sv: encoder image ends at several chain lengths
// =============================================================================

module tb_repair_codec_flush;

  localparam int SIZES = 8;
  localparam int TEST_CYCLES = 10000000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic             start = 1'b0;
  logic [SIZES-1:0] finished;
  int               checks       [SIZES];
  int               errors       [SIZES];

  repair_codec_flush_bench #(
      .CHAIN_BITS(864),
      .TAIL_BITS (6),
      .END_SET   (0),
      .ROUNDS    (20)
  ) u_bench_864 (
      .clk     (clk),
      .start   (start),
      .finished(finished[0]),
      .checks  (checks[0]),
      .errors  (errors[0])
  );

  repair_codec_flush_bench #(
      .CHAIN_BITS(301),
      .TAIL_BITS (6),
      .END_SET   (1),
      .ROUNDS    (60)
  ) u_bench_301 (
      .clk     (clk),
      .start   (start),
      .finished(finished[1]),
      .checks  (checks[1]),
      .errors  (errors[1])
  );

  repair_codec_flush_bench #(
      .CHAIN_BITS(257),
      .TAIL_BITS (6),
      .END_SET   (1),
      .ROUNDS    (60)
  ) u_bench_257 (
      .clk     (clk),
      .start   (start),
      .finished(finished[2]),
      .checks  (checks[2]),
      .errors  (errors[2])
  );

  repair_codec_flush_bench #(
      .CHAIN_BITS(108),
      .TAIL_BITS (9),
      .END_SET   (2),
      .ROUNDS    (300)
  ) u_bench_108 (
      .clk     (clk),
      .start   (start),
      .finished(finished[3]),
      .checks  (checks[3]),
      .errors  (errors[3])
  );

  repair_codec_flush_bench #(
      .CHAIN_BITS(13),
      .TAIL_BITS (13),
      .END_SET   (2),
      .ROUNDS    (1500)
  ) u_bench_13 (
      .clk     (clk),
      .start   (start),
      .finished(finished[4]),
      .checks  (checks[4]),
      .errors  (errors[4])
  );

  repair_codec_flush_bench #(
      .CHAIN_BITS(9),
      .TAIL_BITS (9),
      .END_SET   (2),
      .ROUNDS    (1500)
  ) u_bench_9 (
      .clk     (clk),
      .start   (start),
      .finished(finished[5]),
      .checks  (checks[5]),
      .errors  (errors[5])
  );

  repair_codec_flush_bench #(
      .CHAIN_BITS(2),
      .TAIL_BITS (2),
      .END_SET   (2),
      .ROUNDS    (800)
  ) u_bench_2 (
      .clk     (clk),
      .start   (start),
      .finished(finished[6]),
      .checks  (checks[6]),
      .errors  (errors[6])
  );

  repair_codec_flush_bench #(
      .CHAIN_BITS(1),
      .TAIL_BITS (1),
      .END_SET   (2),
      .ROUNDS    (800)
  ) u_bench_1 (
      .clk     (clk),
      .start   (start),
      .finished(finished[7]),
      .checks  (checks[7]),
      .errors  (errors[7])
  );

  // Cycle watchdog
  initial begin
    repeat (TEST_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", TEST_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin
    int total_checks;
    int total_errors;
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (&finished);
    total_checks = 0;
    total_errors = 0;
    for (int i = 0; i < SIZES; i++) begin
      total_checks += checks[i];
      total_errors += errors[i];
    end
    if (total_errors != 0) begin
      $display("TEST FAILED: %0d of %0d checks failed", total_errors, total_checks);
      $fatal(1, "encoder mismatch");
    end
    $display("TEST PASSED (%0d checks)", total_checks);
    $finish;
  end

endmodule
