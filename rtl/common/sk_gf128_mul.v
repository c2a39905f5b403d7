// GF(2^128) multiplier

module sk_gf128_mul (
    input  wire [127:0] a,
    input  wire [127:0] b,
    output reg  [127:0] product
);

  // Operands and product use the GCM bit order, where bit 127 holds x^0.
  // Two levels of Karatsuba split the carry-less product into nine 32 by 32
  // products instead of sixteen, which saves about 40% of the area for four
  // more XOR levels.

  // Carry-less product of two 32-bit polynomials
  // Each coefficient is its own XOR reduction, which synthesis builds as a
  // balanced tree.
  function [62:0] clmul32;
    input [31:0] x;
    input [31:0] y;
    reg [31:0] y_reversed;
    reg [93:0] padded;
    integer i;
    integer k;
    begin
      for (i = 0; i < 32; i = i + 1) begin
        y_reversed[i] = y[31-i];
      end
      padded = {31'd0, y_reversed, 31'd0};
      for (k = 0; k < 63; k = k + 1) begin
        clmul32[k] = ^(x & padded[62-k+:32]);
      end
    end
  endfunction

  function [126:0] clmul64;
    input [63:0] x;
    input [63:0] y;
    reg [62:0] low;
    reg [62:0] high;
    reg [62:0] middle;
    begin
      low = clmul32(x[31:0], y[31:0]);
      high = clmul32(x[63:32], y[63:32]);
      middle = clmul32(x[31:0] ^ x[63:32], y[31:0] ^ y[63:32]) ^ low ^ high;
      clmul64 = {64'd0, low} ^ {32'd0, middle, 32'd0} ^ {high, 64'd0};
    end
  endfunction

  wire    [127:0] a_poly;
  wire    [127:0] b_poly;
  wire    [126:0] low;
  wire    [126:0] high;
  wire    [126:0] middle;
  wire    [254:0] wide;
  reg     [254:0] folded;

  integer         n;

  // Reverse into polynomial order
  genvar i;
  generate
    for (i = 0; i < 128; i = i + 1) begin : gen_reverse
      assign a_poly[i] = a[127-i];
      assign b_poly[i] = b[127-i];
    end
  endgenerate

  // Form the carry-less product
  assign low = clmul64(a_poly[63:0], b_poly[63:0]);
  assign high = clmul64(a_poly[127:64], b_poly[127:64]);
  assign middle = clmul64(
      a_poly[63:0] ^ a_poly[127:64], b_poly[63:0] ^ b_poly[127:64]
  ) ^ low ^ high;
  assign wide = {128'd0, low} ^ {64'd0, middle, 64'd0} ^ {high, 128'd0};

  // Reduce by x^128 + x^7 + x^2 + x + 1 and reverse back
  always @(*) begin
    folded = wide;
    for (n = 254; n >= 128; n = n - 1) begin
      folded[n-128] = folded[n-128] ^ folded[n];
      folded[n-127] = folded[n-127] ^ folded[n];
      folded[n-126] = folded[n-126] ^ folded[n];
      folded[n-121] = folded[n-121] ^ folded[n];
    end
    for (n = 0; n < 128; n = n + 1) begin
      product[127-n] = folded[n];
    end
  end

endmodule
