// SECDED code geometry

localparam SK_ECC_DATA_W = 64;
localparam SK_ECC_CHECK_W = 8;
localparam SK_ECC_CODE_W = 72;

// Hsiao (72,64) columns, data bit i in [8*i+7:8*i]. Bits 0 to 55 take the 56
// weight-3 patterns in ascending order, bits 56 to 63 take 8'h1F rotated left
// by i - 56. Every check row then covers exactly 26 data bits.
function [8*SK_ECC_DATA_W-1:0] sk_secded_columns;
  input integer unused;
  integer value;
  integer found;
  integer ones;
  integer bit_index;
  reg [7:0] pattern;
  begin
    sk_secded_columns = {8 * SK_ECC_DATA_W{1'b0}};
    found = 0;
    for (value = 0; value < 256; value = value + 1) begin
      pattern = value[7:0];
      ones = 0;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        ones = ones + {31'd0, pattern[bit_index]};
      end
      if ((ones == 3) && (found < 56)) begin
        sk_secded_columns[8*found+:8] = pattern;
        found = found + 1;
      end
    end
    pattern = 8'h1F;
    for (found = 56; found < SK_ECC_DATA_W; found = found + 1) begin
      sk_secded_columns[8*found+:8] = pattern;
      pattern = {pattern[6:0], pattern[7]};
    end
  end
endfunction

localparam [8*SK_ECC_DATA_W-1:0] SK_ECC_COLUMNS = sk_secded_columns(0);
