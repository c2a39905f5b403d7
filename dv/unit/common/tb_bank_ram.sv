// Banked RAM unit test

module tb_bank_ram;

  logic clk;
  wire  finished_small;
  wire  finished_full;
  int   passed_small;
  int   passed_full;
  int   failed_small;
  int   failed_full;
  int   forwarded_small;
  int   forwarded_full;
  int   stalled_small;
  int   stalled_full;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  bank_ram_test #(
      .DEPTH (64),
      .WIDTH (40),
      .ADDR_W(6)
  ) u_small (
      .clk      (clk),
      .finished (finished_small),
      .passed   (passed_small),
      .failed   (failed_small),
      .forwarded(forwarded_small),
      .stalled  (stalled_small)
  );

  bank_ram_test #(
      .DEPTH (2048),
      .WIDTH (256),
      .ADDR_W(11)
  ) u_full (
      .clk      (clk),
      .finished (finished_full),
      .passed   (passed_full),
      .failed   (failed_full),
      .forwarded(forwarded_full),
      .stalled  (stalled_full)
  );

  initial begin
    int passed;
    int failed;
    $display("bank_ram: random traffic on 64 x 40 and 2,048 x 256");
    wait (finished_small && finished_full);
    $display("bank_ram: %0d forwarded reads, %0d stalled write cycles",
             forwarded_small + forwarded_full, stalled_small + stalled_full);
    passed = passed_small + passed_full;
    failed = failed_small + failed_full;

    // Require that forwarding and a full queue were both exercised
    if (forwarded_small == 0 || forwarded_full == 0) failed++;
    else passed++;
    if (stalled_small == 0 || stalled_full == 0) failed++;
    else passed++;

    $display("bank_ram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "bank_ram failed");
    $finish;
  end

endmodule
