// CBC engine round-key step

module sk_cbh_eng_key #(
    parameter DIRECTION = 0
) (
    input  wire [255:0] key_pair,
    input  wire         key256,
    input  wire [  3:0] round,
    output wire [127:0] next_key
);

  `include "sk_aes_func.vh"

  wire [127:0] lower_key = key_pair[127:0];
  wire [127:0] upper_key = key_pair[255:128];

  // AES-256 rotates on every other step
  wire         rotate = ~key256 | ~round[0];

  if (DIRECTION == 0) begin : gen_forward
    wire [3:0] rcon_index = key256 ? {1'b0, round[3:1]} + 4'd1 : round + 4'd2;

    // Step from round keys k and k+1 to k+2
    sk_aes_key_step u_step (
        .older_key(key256 ? lower_key : upper_key),
        .last_word(upper_key[31:0]),
        .rcon     (sk_aes_rcon(rcon_index)),
        .rotate   (rotate),
        .next_key (next_key)
    );
  end else begin : gen_inverse
    wire [  3:0] rcon_index = key256 ? 4'd7 - {1'b0, round[3:1]} : 4'd9 - round;
    wire [127:0] newer_key = key256 ? upper_key : lower_key;
    wire [ 31:0] word1 = newer_key[95:64] ^ newer_key[127:96];
    wire [ 31:0] word2 = newer_key[63:32] ^ newer_key[95:64];
    wire [ 31:0] word3 = newer_key[31:0] ^ newer_key[63:32];
    wire [ 31:0] last_word = key256 ? lower_key[31:0] : word3;
    wire [ 31:0] chosen = rotate ? {last_word[23:0], last_word[31:24]} : last_word;
    wire [ 31:0] substituted;

    // Step from round keys k and k+1 back to k-1
    sk_aes_sbox #(
        .BYTES(4)
    ) u_sbox (
        .in_bytes (chosen),
        .out_bytes(substituted)
    );

    wire [31:0] temp = substituted ^ (rotate ? {sk_aes_rcon(rcon_index), 24'h000000} : 32'h0);

    assign next_key = {newer_key[127:96] ^ temp, word1, word2, word3};
  end

endmodule
