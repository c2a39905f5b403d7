// Register-file and reset synchronizer unit test

module tb_ram_1r1w;

  localparam int DEPTH = 32;
  localparam int WIDTH = 24;
  localparam int ADDR_W = 5;
  localparam int CYCLES = 20000;

  logic              clk;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  wire  [ WIDTH-1:0] rd_data;
  logic              rst_n_in;
  wire               rst_n_out;

  logic [ WIDTH-1:0] reference    [DEPTH];
  bit                written      [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic [ WIDTH-1:0] written_word;
  bit                check_next;
  bit                collide_next;
  int                collisions;
  int                passed;
  int                failed;

  sk_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  sk_rst_sync u_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  task automatic check(input string what, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL ram_1r1w %s at %0t", what, $time);
    end
  endtask

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    passed = 0;
    failed = 0;
    collisions = 0;
    check_next = 1'b0;
    collide_next = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    rst_n_in = 1'b1;
    for (int index = 0; index < DEPTH; index++) written[index] = 1'b0;

    // Check the reset synchronizer edges
    $display("ram_1r1w: reset synchronizer");
    @(negedge clk);
    rst_n_in = 1'b0;
    #1 check("asserts at once", !rst_n_out);
    @(negedge clk);
    rst_n_in = 1'b1;
    @(posedge clk);
    #1 check("low after one edge", !rst_n_out);
    @(posedge clk);
    #1 check("released after two edges", rst_n_out);
    rst_n_in = 1'b0;
    #1 check("asserts between edges", !rst_n_out);
    rst_n_in = 1'b1;

    // Run random reads and writes with same-address collisions, which
    // return neither the old nor the new word
    $display("ram_1r1w: random traffic");
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (check_next) check("read data", rd_data === expected);
      if (collide_next) check("collision data", rd_data !== expected && rd_data !== written_word);
      wr_en = ($urandom_range(1, 0) == 1);
      wr_addr = ADDR_W'($urandom());
      wr_data = WIDTH'($urandom());
      rd_en = ($urandom_range(3, 0) != 0);
      rd_addr = ($urandom_range(3, 0) == 0) ? wr_addr : ADDR_W'($urandom());
      collide_next = wr_en && rd_en && rd_addr == wr_addr && written[rd_addr];
      if (collide_next) collisions++;
      check_next   = rd_en && written[rd_addr] && !collide_next;
      written_word = wr_data;
      if (rd_en) expected = reference[rd_addr];
      @(posedge clk);
      if (wr_en) begin
        reference[wr_addr] = wr_data;
        written[wr_addr]   = 1'b1;
      end
    end

    $display("ram_1r1w: %0d same-address collisions", collisions);
    check("collisions seen", collisions > 0);
    $display("ram_1r1w: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ram_1r1w failed");
    $finish;
  end

endmodule
