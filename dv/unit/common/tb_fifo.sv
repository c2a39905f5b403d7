// FIFO unit test

module tb_fifo;

  logic clk;
  wire  finished_small;
  wire  finished_deep;
  wire  finished_single;
  int   passed_small;
  int   passed_deep;
  int   passed_single;
  int   failed_small;
  int   failed_deep;
  int   failed_single;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fifo_test #(
      .DEPTH(4),
      .CNT_W(3)
  ) u_small (
      .clk     (clk),
      .finished(finished_small),
      .passed  (passed_small),
      .failed  (failed_small)
  );

  fifo_test #(
      .DEPTH(16),
      .CNT_W(5)
  ) u_deep (
      .clk     (clk),
      .finished(finished_deep),
      .passed  (passed_deep),
      .failed  (failed_deep)
  );

  fifo_test #(
      .DEPTH(1),
      .CNT_W(1)
  ) u_single (
      .clk     (clk),
      .finished(finished_single),
      .passed  (passed_single),
      .failed  (failed_single)
  );

  initial begin
    int passed;
    int failed;
    $display("fifo: random traffic on depths 4, 16 and 1");
    wait (finished_small && finished_deep && finished_single);
    passed = passed_small + passed_deep + passed_single;
    failed = failed_small + failed_deep + failed_single;
    $display("fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fifo failed");
    $finish;
  end

endmodule
