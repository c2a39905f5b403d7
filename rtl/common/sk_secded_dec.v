// SECDED decoder

module sk_secded_dec (
    input  wire [71:0] code,
    output wire [63:0] data,
    output wire        corrected,
    output wire        uncorrectable
);

  `include "sk_secded_defs.vh"

  wire    [ SK_ECC_DATA_W-1:0] data_in;
  wire    [SK_ECC_CHECK_W-1:0] check_in;
  reg     [SK_ECC_CHECK_W-1:0] syndrome;
  reg     [ SK_ECC_DATA_W-1:0] flip;
  wire                         syndrome_zero;
  wire                         check_bit_error;

  integer                      bit_index;

  assign data_in  = code[SK_ECC_DATA_W-1:0];
  assign check_in = code[SK_ECC_CODE_W-1:SK_ECC_DATA_W];

  // Recompute the check bits into a syndrome
  always @(*) begin
    syndrome = check_in;
    for (bit_index = 0; bit_index < SK_ECC_DATA_W; bit_index = bit_index + 1) begin
      if (data_in[bit_index]) begin
        syndrome = syndrome ^ SK_ECC_COLUMNS[8*bit_index+:8];
      end
    end
  end

  // Match the syndrome against every data column
  always @(*) begin
    for (bit_index = 0; bit_index < SK_ECC_DATA_W; bit_index = bit_index + 1) begin
      flip[bit_index] = (syndrome == SK_ECC_COLUMNS[8*bit_index+:8]);
    end
  end

  // Classify the error
  assign syndrome_zero = (syndrome == {SK_ECC_CHECK_W{1'b0}});
  assign check_bit_error = ~syndrome_zero &&
      ((syndrome & (syndrome - 1'b1)) == {SK_ECC_CHECK_W{1'b0}});
  assign corrected = check_bit_error | (|flip);
  assign uncorrectable = ~syndrome_zero & ~corrected;

  assign data = data_in ^ flip;

endmodule
