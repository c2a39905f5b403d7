// RAM read data unit test

module tb_ram_read;

  localparam int DEPTH = 16;
  localparam int ADDR_W = 4;
  localparam int WIDTH = 40;
  localparam int NARROW_W = 5;
  localparam int BANK_DEPTH = 64;
  localparam int BANK_ADDR_W = 6;
  localparam int CYCLES = 4000;

  logic                   clk;
  logic                   rst_n;

  // One-port RAMs, a wide and a narrow one on the same controls
  logic                   sp_en;
  logic                   sp_we;
  logic [     ADDR_W-1:0] sp_addr;
  logic [      WIDTH-1:0] sp_wdata;
  wire  [      WIDTH-1:0] sp_rdata;
  logic [   NARROW_W-1:0] narrow_wdata;
  wire  [   NARROW_W-1:0] narrow_rdata;

  // Register file
  logic                   rf_wr_en;
  logic [     ADDR_W-1:0] rf_wr_addr;
  logic [      WIDTH-1:0] rf_wr_data;
  logic                   rf_rd_en;
  logic [     ADDR_W-1:0] rf_rd_addr;
  wire  [      WIDTH-1:0] rf_rd_data;

  // Banked RAM
  logic                   bank_wr_valid;
  wire                    bank_wr_ready;
  logic [BANK_ADDR_W-1:0] bank_wr_addr;
  logic [      WIDTH-1:0] bank_wr_data;
  logic                   bank_rd_valid;
  logic [BANK_ADDR_W-1:0] bank_rd_addr;
  wire  [      WIDTH-1:0] bank_rd_data;

  // Reference contents and the last defined read data of each RAM
  logic [      WIDTH-1:0] sp_ref           [     DEPTH];
  logic [   NARROW_W-1:0] narrow_ref       [     DEPTH];
  logic [      WIDTH-1:0] rf_ref           [     DEPTH];
  logic [      WIDTH-1:0] bank_ref         [BANK_DEPTH];
  logic [      WIDTH-1:0] sp_last;
  logic [   NARROW_W-1:0] narrow_last;
  logic [      WIDTH-1:0] rf_last;
  logic [      WIDTH-1:0] bank_last;

  // Banked RAM read pipeline
  bit                     bank_read_s1;
  bit                     bank_read_s2;
  logic [      WIDTH-1:0] bank_expect_s1;
  logic [      WIDTH-1:0] bank_expect_s2;

  int                     passed;
  int                     failed;
  int                     narrow_undefined;
  int                     narrow_changed;
  int                     collisions;

  sk_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  sk_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (NARROW_W),
      .ADDR_W(ADDR_W)
  ) u_narrow (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(narrow_wdata),
      .rdata(narrow_rdata)
  );

  sk_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_rf (
      .clk    (clk),
      .wr_en  (rf_wr_en),
      .wr_addr(rf_wr_addr),
      .wr_data(rf_wr_data),
      .rd_en  (rf_rd_en),
      .rd_addr(rf_rd_addr),
      .rd_data(rf_rd_data)
  );

  sk_bank_ram #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (WIDTH),
      .BANKS (8),
      .ADDR_W(BANK_ADDR_W)
  ) u_bank (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(bank_wr_valid),
      .wr_ready(bank_wr_ready),
      .wr_addr (bank_wr_addr),
      .wr_data (bank_wr_data),
      .rd_valid(bank_rd_valid),
      .rd_addr (bank_rd_addr),
      .rd_data (bank_rd_data)
  );

  task automatic check(input string what, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL ram_read %s at %0t", what, $time);
    end
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom()});
  endfunction

  // Run one cycle of the one-port RAMs and check what it leaves on rdata
  task automatic sp_step(input bit en, input bit we, input logic [ADDR_W-1:0] addr,
                         input logic [WIDTH-1:0] data, input string what);
    logic [   WIDTH-1:0] expected;
    logic [NARROW_W-1:0] narrow_expected;
    sp_en = en;
    sp_we = we;
    sp_addr = addr;
    sp_wdata = data;
    narrow_wdata = data[NARROW_W-1:0];
    expected = sp_ref[addr];
    narrow_expected = narrow_ref[addr];
    @(posedge clk);
    if (en && we) begin
      sp_ref[addr] = data;
      narrow_ref[addr] = data[NARROW_W-1:0];
    end
    @(negedge clk);
    if (en && !we) begin
      check({"one-port ", what}, sp_rdata === expected);
      check({"narrow one-port ", what}, narrow_rdata === narrow_expected);
      sp_last = expected;
      narrow_last = narrow_expected;
    end else begin
      check({"one-port ", what}, sp_rdata !== sp_last);
      narrow_undefined++;
      if (narrow_rdata !== narrow_last) narrow_changed++;
    end
  endtask

  // Run one cycle of the register file
  task automatic rf_step(input bit rd, input logic [ADDR_W-1:0] rd_addr, input bit wr,
                         input logic [ADDR_W-1:0] wr_addr, input logic [WIDTH-1:0] data,
                         input string what);
    logic [WIDTH-1:0] expected;
    bit               collide;
    rf_rd_en = rd;
    rf_rd_addr = rd_addr;
    rf_wr_en = wr;
    rf_wr_addr = wr_addr;
    rf_wr_data = data;
    expected = rf_ref[rd_addr];
    collide = rd && wr && (rd_addr == wr_addr);
    if (collide) collisions++;
    @(posedge clk);
    if (wr) rf_ref[wr_addr] = data;
    @(negedge clk);
    if (collide) begin
      check({"register file ", what},
            (rf_rd_data !== expected) && (rf_rd_data !== data) && (rf_rd_data !== rf_last));
    end else if (rd) begin
      check({"register file ", what}, rf_rd_data === expected);
      rf_last = expected;
    end else begin
      check({"register file ", what}, rf_rd_data !== rf_last);
    end
  endtask

  // Run one cycle of the banked RAM, whose read data follows two cycles later
  task automatic bank_step(input bit rd, input logic [BANK_ADDR_W-1:0] rd_addr, input bit wr,
                           input logic [BANK_ADDR_W-1:0] wr_addr, input logic [WIDTH-1:0] data,
                           output bit accepted, input string what);
    logic [WIDTH-1:0] expected;
    bank_rd_valid = rd;
    bank_rd_addr = rd_addr;
    bank_wr_valid = wr;
    bank_wr_addr = wr_addr;
    bank_wr_data = data;
    expected = bank_ref[rd_addr];
    #1;
    accepted = wr && bank_wr_ready;
    @(posedge clk);
    if (accepted) bank_ref[wr_addr] = data;
    bank_read_s2   = bank_read_s1;
    bank_expect_s2 = bank_expect_s1;
    bank_read_s1   = rd;
    bank_expect_s1 = expected;
    @(negedge clk);
    if (bank_read_s2) begin
      check({"banked ", what}, bank_rd_data === bank_expect_s2);
      bank_last = bank_expect_s2;
    end else begin
      check({"banked ", what}, bank_rd_data !== bank_last);
    end
  endtask

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    logic [      WIDTH-1:0] word;
    bit                     accepted;
    bit                     pending;
    logic [BANK_ADDR_W-1:0] pending_addr;
    logic [      WIDTH-1:0] pending_data;

    passed = 0;
    failed = 0;
    narrow_undefined = 0;
    narrow_changed = 0;
    collisions = 0;
    rst_n = 1'b0;
    sp_en = 1'b0;
    sp_we = 1'b0;
    sp_addr = '0;
    sp_wdata = '0;
    narrow_wdata = '0;
    rf_wr_en = 1'b0;
    rf_rd_en = 1'b0;
    rf_wr_addr = '0;
    rf_rd_addr = '0;
    rf_wr_data = '0;
    bank_wr_valid = 1'b0;
    bank_rd_valid = 1'b0;
    bank_wr_addr = '0;
    bank_rd_addr = '0;
    bank_wr_data = '0;
    bank_read_s1 = 1'b0;
    bank_read_s2 = 1'b0;
    sp_last = '0;
    narrow_last = '0;
    rf_last = '0;
    bank_last = '0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Fill every RAM
    $display("ram_read: filling");
    for (int index = 0; index < DEPTH; index++) begin
      sp_step(1'b1, 1'b1, ADDR_W'(index), random_word(), "fill");
      rf_step(1'b0, '0, 1'b1, ADDR_W'(index), random_word(), "fill");
    end
    for (int index = 0; index < BANK_DEPTH; index++) begin
      word = random_word();
      accepted = 1'b0;
      while (!accepted) bank_step(1'b0, '0, 1'b1, BANK_ADDR_W'(index), word, accepted, "fill");
    end
    repeat (2) bank_step(1'b0, '0, 1'b0, '0, '0, accepted, "fill drain");

    // Read, then idle, write and read again on the one-port RAM
    $display("ram_read: one-port read, idle, write");
    sp_step(1'b1, 1'b0, 4'd3, '0, "read");
    sp_step(1'b0, 1'b0, 4'd3, '0, "idle after read");
    if ($isunknown(sp_rdata)) $display("ram_read: undefined data is X");
    else $display("ram_read: undefined data is random");
    sp_step(1'b0, 1'b0, 4'd3, '0, "second idle");
    sp_step(1'b1, 1'b0, 4'd5, '0, "read");
    sp_step(1'b1, 1'b1, 4'd6, random_word(), "write after read");
    sp_step(1'b1, 1'b0, 4'd6, '0, "read of the written word");
    sp_step(1'b1, 1'b0, 4'd6, '0, "same read again");
    sp_step(1'b1, 1'b1, 4'd6, random_word(), "write over the read word");
    sp_step(1'b1, 1'b0, 4'd7, '0, "read");
    sp_step(1'b1, 1'b0, 4'd8, '0, "back-to-back read");

    // Read, idle and collide on the register file
    $display("ram_read: register file read, idle, collision");
    rf_step(1'b1, 4'd2, 1'b0, '0, '0, "read");
    rf_step(1'b0, '0, 1'b0, '0, '0, "idle after read");
    rf_step(1'b1, 4'd2, 1'b0, '0, '0, "read");
    rf_step(1'b0, '0, 1'b1, 4'd9, random_word(), "write after read");
    rf_step(1'b1, 4'd4, 1'b1, 4'd4, random_word(), "read-write collision");
    rf_step(1'b1, 4'd4, 1'b0, '0, '0, "read after the collision");
    rf_step(1'b1, 4'd4, 1'b1, 4'd5, random_word(), "read beside a write");
    rf_step(1'b1, 4'd5, 1'b1, 4'd5, random_word(), "second collision");

    // Read, then idle on the banked RAM, directly and through the write queue
    $display("ram_read: banked read, idle, forwarded read");
    bank_step(1'b1, 6'd10, 1'b0, '0, '0, accepted, "read");
    bank_step(1'b0, '0, 1'b0, '0, '0, accepted, "read in flight");
    bank_step(1'b0, '0, 1'b0, '0, '0, accepted, "idle after read");
    bank_step(1'b0, '0, 1'b0, '0, '0, accepted, "second idle");
    word = random_word();
    bank_step(1'b1, 6'd20, 1'b1, 6'd12, word, accepted, "write queued behind a read");
    bank_step(1'b1, 6'd12, 1'b0, '0, '0, accepted, "forwarded read");
    bank_step(1'b0, '0, 1'b0, '0, '0, accepted, "forwarded read in flight");
    bank_step(1'b0, '0, 1'b0, '0, '0, accepted, "idle after forwarded read");
    bank_step(1'b0, '0, 1'b1, 6'd20, random_word(), accepted, "write only");
    bank_step(1'b0, '0, 1'b0, '0, '0, accepted, "idle after write");

    // Mix operations at random, checking every cycle
    $display("ram_read: %0d random cycles on each RAM", CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      sp_step(($urandom_range(3, 0) != 0), ($urandom_range(2, 0) == 0), ADDR_W'($urandom()),
              random_word(), "random");
    end
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic [ADDR_W-1:0] read_addr;
      read_addr = ADDR_W'($urandom());
      rf_step(($urandom_range(3, 0) != 0), read_addr, ($urandom_range(1, 0) == 0), ($urandom_range(
              3, 0) == 0) ? read_addr : ADDR_W'($urandom()), random_word(), "random");
    end
    pending = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (!pending) begin
        pending = ($urandom_range(1, 0) == 0);
        pending_addr = BANK_ADDR_W'($urandom());
        pending_data = random_word();
      end
      bank_step(($urandom_range(3, 0) != 0), BANK_ADDR_W'($urandom()), pending, pending_addr,
                pending_data, accepted, "random");
      if (accepted) pending = 1'b0;
    end
    bank_step(1'b0, '0, pending, pending_addr, pending_data, accepted, "drain");

    // A five-bit word repeats by chance once in 32 cycles
    $display("ram_read: narrow one-port changed in %0d of %0d undefined cycles", narrow_changed,
             narrow_undefined);
    check("narrow one-port undefined data", narrow_changed * 10 >= narrow_undefined * 8);
    $display("ram_read: %0d register file collisions", collisions);
    check("collisions seen", collisions > 100);

    // Check that idle cycles, which draw undefined words, leave the
    // testbench's random sequence alone
    $display("ram_read: testbench random sequence");
    begin
      int unsigned seed_value;
      int unsigned expected_draw;
      seed_value = 32'd12345;
      void'($urandom(seed_value));
      void'($urandom());
      expected_draw = $urandom();
      seed_value = 32'd12345;
      void'($urandom(seed_value));
      void'($urandom());
      repeat (8) sp_step(1'b0, 1'b0, '0, '0, "idle");
      check("testbench random sequence", $urandom() == expected_draw);
    end

    $display("ram_read: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ram_read failed");
    $finish;
  end

endmodule
