// SECDED encoder

module sk_secded_enc (
    input  wire [63:0] data,
    output wire [71:0] code
);

  `include "sk_secded_defs.vh"

  reg [SK_ECC_CHECK_W-1:0] check;

  integer bit_index;

  // Fold each data bit into its column
  always @(*) begin
    check = {SK_ECC_CHECK_W{1'b0}};
    for (bit_index = 0; bit_index < SK_ECC_DATA_W; bit_index = bit_index + 1) begin
      if (data[bit_index]) begin
        check = check ^ SK_ECC_COLUMNS[8*bit_index+:8];
      end
    end
  end

  assign code[SK_ECC_CODE_W-1:SK_ECC_DATA_W] = check;
  assign code[SK_ECC_DATA_W-1:0] = data;

endmodule
