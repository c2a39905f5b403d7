// Random traffic against one FIFO

module fifo_test #(
    parameter int DEPTH  = 4,
    parameter int CNT_W  = 3,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

  localparam int WIDTH = 16;

  logic             rst_n = 1'b0;
  logic             in_valid = 1'b0;
  wire              in_ready;
  logic [WIDTH-1:0] in_data = '0;
  wire              out_valid;
  logic             out_ready = 1'b0;
  wire  [WIDTH-1:0] out_data;
  wire  [CNT_W-1:0] count;

  logic [WIDTH-1:0] expected         [$];
  bit               accepted;
  int               push_weight;
  int               pop_weight;

  sk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .CNT_W(CNT_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  task automatic check(input string what, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL fifo depth %0d %s at %0t", DEPTH, what, $time);
    end
  endtask

  initial begin
    finished = 1'b0;
    passed = 0;
    failed = 0;
    push_weight = 50;
    pop_weight = 50;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Change the traffic mix every 1,000 cycles
      if (cycle % 1000 == 0) begin
        push_weight = $urandom_range(95, 5);
        pop_weight  = $urandom_range(95, 5);
      end

      // Drive at the falling edge, holding an offered word until taken
      if (!in_valid) begin
        in_valid = ($urandom_range(99, 0) < push_weight);
        in_data  = WIDTH'($urandom());
      end
      out_ready = ($urandom_range(99, 0) < pop_weight);

      // Compare outputs with the reference queue
      #1;
      check("count", count == CNT_W'(expected.size()));
      check("in_ready", in_ready == (expected.size() != DEPTH));
      check("out_valid", out_valid == (expected.size() != 0));
      if (out_valid && expected.size() != 0) begin
        check("data", out_data == expected[0]);
      end

      // Update the reference at the rising edge
      accepted = in_valid && in_ready;
      @(posedge clk);
      if (out_valid && out_ready) void'(expected.pop_front());
      if (accepted) expected.push_back(in_data);
      @(negedge clk);
      if (accepted) in_valid = 1'b0;

      // Reset in mid-traffic once
      if (cycle == CYCLES / 2) begin
        rst_n = 1'b0;
        in_valid = 1'b0;
        expected.delete();
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    finished = 1'b1;
  end

endmodule
