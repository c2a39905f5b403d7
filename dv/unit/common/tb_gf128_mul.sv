// GF(2^128) multiplier unit test

module tb_gf128_mul;

  // GCM specification test case 2
  localparam logic [127:0] HASH_KEY = 128'h66e94bd4ef8a2c3b884cfa59ca342b2e;
  localparam logic [127:0] CIPHER_BLOCK = 128'h0388dace60b6a392f328c2b971b2fe78;
  localparam logic [127:0] LENGTH_BLOCK = 128'h00000000000000000000000000000080;
  localparam logic [127:0] FIRST_HASH = 128'h5e2ec746917062882c85b0685353deb7;
  localparam logic [127:0] FINAL_HASH = 128'hf38cbb1ad69223dcc3457ae5b6b0f885;
  localparam logic [127:0] ONE = {1'b1, 127'd0};

  logic [127:0] a;
  logic [127:0] b;
  wire  [127:0] product;

  int           passed = 0;
  int           failed = 0;

  sk_gf128_mul u_mul (
      .a      (a),
      .b      (b),
      .product(product)
  );

  // Reference product, algorithm 1 of the GCM specification
  function automatic logic [127:0] ref_mul(input logic [127:0] x, input logic [127:0] y);
    logic [127:0] z = 128'd0;
    logic [127:0] v = y;
    for (int i = 0; i < 128; i++) begin
      if (x[127-i]) z ^= v;
      v = v[0] ? ((v >> 1) ^ {8'he1, 120'd0}) : (v >> 1);
    end
    return z;
  endfunction

  task automatic check(input string what, input logic [127:0] expected);
    #1;
    if (product === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL gf128_mul %s a %h b %h got %h expected %h", what, a, b, product, expected);
    end
  endtask

  initial begin
    // Check known answers
    $display("gf128_mul: GCM test case 2");
    a = CIPHER_BLOCK;
    b = HASH_KEY;
    check("C*H", FIRST_HASH);
    a = FIRST_HASH ^ LENGTH_BLOCK;
    check("GHASH", FINAL_HASH);

    // Check the identity and single-bit operands, which reach every reduction tap
    $display("gf128_mul: identity and single bits");
    for (int position = 0; position < 128; position++) begin
      a = ONE;
      b = 128'd1 << position;
      check("identity", b);
      a = 128'd1 << position;
      b = 128'd1;
      check("single bits", ref_mul(a, b));
    end

    // Check random operands against the reference
    $display("gf128_mul: 2000 random products");
    for (int trial = 0; trial < 2000; trial++) begin
      a = {$urandom(), $urandom(), $urandom(), $urandom()};
      b = {$urandom(), $urandom(), $urandom(), $urandom()};
      check("random", ref_mul(a, b));
    end

    $display("gf128_mul: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gf128_mul failed");
    $finish;
  end

endmodule
