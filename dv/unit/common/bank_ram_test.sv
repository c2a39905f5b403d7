// Random traffic against one banked RAM

module bank_ram_test #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 40,
    parameter int ADDR_W = 6,
    parameter int CYCLES = 40000
) (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed,
    output int   forwarded,
    output int   stalled
);

  localparam int BANKS = 8;

  logic              rst_n = 1'b0;
  logic              wr_valid = 1'b0;
  wire               wr_ready;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [ WIDTH-1:0] wr_data = '0;
  logic              rd_valid = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  wire  [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] reference       [DEPTH];
  bit                written         [DEPTH];
  logic [ WIDTH-1:0] expected_s1;
  logic [ WIDTH-1:0] expected_s2;
  bit                check_s1 = 1'b0;
  bit                check_s2 = 1'b0;
  int                write_weight;
  int                read_weight;
  logic [       2:0] hot_bank;
  bit                accepted;

  sk_bank_ram #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .BANKS (BANKS),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_addr (rd_addr),
      .rd_data (rd_data)
  );

  task automatic check(input string what, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL bank_ram depth %0d %s at %0t", DEPTH, what, $time);
    end
  endtask

  // Draw an address, often from one hot bank to collide with reads
  function automatic logic [ADDR_W-1:0] pick_address();
    logic [ADDR_W-1:0] address;
    address = ADDR_W'($urandom());
    if ($urandom_range(3, 0) != 0) address[2:0] = hot_bank;
    if (DEPTH > 64 && $urandom_range(1, 0) == 0) address[ADDR_W-1:5] = '0;
    return address;
  endfunction

  initial begin
    finished = 1'b0;
    passed = 0;
    failed = 0;
    forwarded = 0;
    stalled = 0;
    write_weight = 50;
    read_weight = 50;
    hot_bank = 3'd0;
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Change the traffic mix now and then
      if (cycle % 500 == 0) begin
        write_weight = $urandom_range(100, 10);
        read_weight  = $urandom_range(100, 10);
        hot_bank     = 3'($urandom_range(BANKS - 1, 0));
      end

      // Offer a write, holding it until taken, and a read
      if (!wr_valid) begin
        wr_valid = ($urandom_range(99, 0) < write_weight);
        wr_addr = pick_address();
        wr_data = WIDTH'({
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        });
      end
      rd_valid = ($urandom_range(99, 0) < read_weight);
      rd_addr  = pick_address();

      // Record what the design sees this cycle
      #1;
      if (wr_valid && !wr_ready) stalled++;
      if (rd_valid && u_ram.forward_hit) forwarded++;
      accepted = wr_valid && wr_ready;

      @(posedge clk);

      // Check read data two cycles after the request
      if (check_s2) check("read data", rd_data === expected_s2);
      check_s2 = check_s1;
      expected_s2 = expected_s1;
      check_s1 = rd_valid && written[rd_addr];
      expected_s1 = reference[rd_addr];

      // Apply the write after sampling, as only later reads see it
      if (accepted) begin
        reference[wr_addr] = wr_data;
        written[wr_addr]   = 1'b1;
      end

      @(negedge clk);
      if (accepted) wr_valid = 1'b0;
    end
    finished = 1'b1;
  end

endmodule
