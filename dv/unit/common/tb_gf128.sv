// GF(2^128) multiply unit test

module tb_gf128;

  `include "sk_aes_ref.vh"

  // GCM specification test case 2
  localparam logic [127:0] HASH_KEY = 128'h66e94bd4ef8a2c3b884cfa59ca342b2e;
  localparam logic [127:0] CIPHER_BLOCK = 128'h0388dace60b6a392f328c2b971b2fe78;
  localparam logic [127:0] LENGTH_BLOCK = 128'h00000000000000000000000000000080;
  localparam logic [127:0] FIRST_HASH = 128'h5e2ec746917062882c85b0685353deb7;
  localparam logic [127:0] FINAL_HASH = 128'hf38cbb1ad69223dcc3457ae5b6b0f885;
  localparam logic [127:0] ONE = {1'b1, 127'd0};

  int passed = 0;
  int failed = 0;

  task automatic check(input string what, input logic [127:0] got, input logic [127:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL gf128 %s got %h expected %h", what, got, expected);
    end
  endtask

  initial begin
    logic [127:0] a;
    logic [127:0] b;
    logic [127:0] c;

    // Check known answers
    $display("gf128: GCM test case 2");
    check("C*H", sk_gf128_mul(CIPHER_BLOCK, HASH_KEY), FIRST_HASH);
    check("GHASH", sk_gf128_mul(FIRST_HASH ^ LENGTH_BLOCK, HASH_KEY), FINAL_HASH);

    // Check identities on random operands
    $display("gf128: identities");
    for (int trial = 0; trial < 200; trial++) begin
      a = {$urandom(), $urandom(), $urandom(), $urandom()};
      b = {$urandom(), $urandom(), $urandom(), $urandom()};
      c = {$urandom(), $urandom(), $urandom(), $urandom()};
      check("identity", sk_gf128_mul(a, ONE), a);
      check("commute", sk_gf128_mul(a, b), sk_gf128_mul(b, a));
      check("distribute", sk_gf128_mul(a, b ^ c), sk_gf128_mul(a, b) ^ sk_gf128_mul(a, c));
      check("associate", sk_gf128_mul(sk_gf128_mul(a, b), c), sk_gf128_mul(a, sk_gf128_mul(b, c)));
    end

    // Check the byte swap
    check("bswap", sk_bswap128(128'h000102030405060708090a0b0c0d0e0f),
          128'h0f0e0d0c0b0a09080706050403020100);

    $display("gf128: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "gf128 failed");
    $finish;
  end

endmodule
