// AES encryption round

module sk_aes_round (
    input  wire [127:0] state_in,
    input  wire [127:0] key,
    input  wire         final_round,
    output wire [127:0] state_out
);

  `include "sk_aes_func.vh"

  wire [127:0] substituted;
  wire [127:0] shifted;

  // Substitute every byte
  genvar i;
  generate
    for (i = 0; i < 16; i = i + 1) begin : gen_sbox
      sk_aes_sbox u_sbox (
          .in_byte (state_in[8*i+:8]),
          .out_byte(substituted[8*i+:8])
      );
    end
  endgenerate

  // Shift rows, mix columns except in the final round, add the key
  assign shifted   = sk_aes_shift_rows(substituted);
  assign state_out = (final_round ? shifted : sk_aes_mix_columns(shifted)) ^ key;

endmodule
