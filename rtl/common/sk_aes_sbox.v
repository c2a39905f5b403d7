// AES S-box in a tower field

module sk_aes_sbox (
    input  wire [7:0] in_byte,
    output wire [7:0] out_byte
);

  // The inversion runs in GF((2^4)^2), built as GF(2^4)[z]/(z^2 + z + LAMBDA)
  // over GF(2^4) = GF(2)[y]/(y^4 + y + 1). A byte holds the z coefficient in
  // its high nibble. Row j of a matrix selects the input bits whose sum is
  // output bit j. TO_TOWER maps x to the root 8'h50 of the AES polynomial, and
  // FROM_TOWER maps back and applies the affine matrix in one step.
  localparam [3:0] LAMBDA = 4'ha;
  localparam [63:0] TO_TOWER = {
    8'b10100000,
    8'b11010010,
    8'b00001100,
    8'b10100010,
    8'b00011000,
    8'b00000100,
    8'b11100100,
    8'b10100101
  };
  localparam [63:0] FROM_TOWER = {
    8'b00001110,
    8'b01110000,
    8'b01100110,
    8'b00011001,
    8'b01001111,
    8'b11101101,
    8'b00010011,
    8'b10101111
  };
  localparam [7:0] AFFINE_CONSTANT = 8'h63;

  function [7:0] linear_map;
    input [63:0] matrix;
    input [7:0] value;
    integer row;
    begin
      for (row = 0; row < 8; row = row + 1) begin
        linear_map[row] = ^(matrix[8*row+:8] & value);
      end
    end
  endfunction

  function [3:0] gf16_mul;
    input [3:0] a;
    input [3:0] b;
    reg [6:0] wide;
    integer i;
    begin
      wide = 7'd0;
      for (i = 0; i < 4; i = i + 1) begin
        wide = wide ^ ({7{b[i]}} & ({3'd0, a} << i));
      end
      // Reduce with y^4 = y + 1
      gf16_mul = wide[3:0] ^ {wide[6:4], 1'b0} ^ {1'b0, wide[6:4]};
    end
  endfunction

  // Zero maps to zero, as the S-box requires
  function [3:0] gf16_inv;
    input [3:0] value;
    begin
      case (value)
        4'h0: gf16_inv = 4'h0;
        4'h1: gf16_inv = 4'h1;
        4'h2: gf16_inv = 4'h9;
        4'h3: gf16_inv = 4'he;
        4'h4: gf16_inv = 4'hd;
        4'h5: gf16_inv = 4'hb;
        4'h6: gf16_inv = 4'h7;
        4'h7: gf16_inv = 4'h6;
        4'h8: gf16_inv = 4'hf;
        4'h9: gf16_inv = 4'h2;
        4'ha: gf16_inv = 4'hc;
        4'hb: gf16_inv = 4'h5;
        4'hc: gf16_inv = 4'ha;
        4'hd: gf16_inv = 4'h4;
        4'he: gf16_inv = 4'h3;
        default: gf16_inv = 4'h8;
      endcase
    end
  endfunction

  wire [7:0] tower;
  wire [3:0] high;
  wire [3:0] low;
  wire [3:0] norm;
  wire [3:0] norm_inverse;
  wire [7:0] inverse;

  // Map into the tower field
  assign tower = linear_map(TO_TOWER, in_byte);
  assign high = tower[7:4];
  assign low = tower[3:0];

  // Invert (high z + low) through its norm
  assign norm = gf16_mul(gf16_mul(high, high), LAMBDA) ^ gf16_mul(high, low) ^ gf16_mul(low, low);
  assign norm_inverse = gf16_inv(norm);
  assign inverse = {gf16_mul(high, norm_inverse), gf16_mul(high ^ low, norm_inverse)};

  // Map back and add the affine constant
  assign out_byte = linear_map(FROM_TOWER, inverse) ^ AFFINE_CONSTANT;

endmodule
