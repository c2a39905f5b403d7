// Reference AES and GHASH functions

// Include this file once inside a testbench module body, in place of
// sk_aes_func.vh. Functions cannot be guarded, so a second include in the same
// module is a redeclaration error.

`include "sk_aes_func.vh"
`include "sk_aes_sbox.vh"

function [31:0] sk_aes_sub_word;
  input [31:0] word;
  begin
    sk_aes_sub_word = {
      sk_aes_sbox(word[31:24]),
      sk_aes_sbox(word[23:16]),
      sk_aes_sbox(word[15:8]),
      sk_aes_sbox(word[7:0])
    };
  end
endfunction

function [31:0] sk_aes_rot_word;
  input [31:0] word;
  begin
    sk_aes_rot_word = {word[23:0], word[31:24]};
  end
endfunction

// Next round key from the two before it. AES-128 passes its previous round
// key as both older_key and last_key, with rotate set and the rcon of step i
// for round key i. AES-256 starts from the two key halves and, for round key
// i (2 to 14), passes round keys i-2 and i-1, rotate = ~i[0] and the rcon of
// step i/2.
// Only word 3 of last_key feeds the step, so the unused-bit warning is
// waived for this function alone.
/* verilator lint_off UNUSEDSIGNAL */
function [127:0] sk_aes_key_step;
  input [127:0] older_key;
  input [127:0] last_key;
  input [7:0] rcon;
  input rotate;
  reg [31:0] temp;
  reg [31:0] word0;
  reg [31:0] word1;
  reg [31:0] word2;
  reg [31:0] word3;
  begin
    if (rotate) begin
      temp = sk_aes_sub_word(sk_aes_rot_word(last_key[31:0])) ^ {rcon, 24'h000000};
    end else begin
      temp = sk_aes_sub_word(last_key[31:0]);
    end
    word0 = older_key[127:96] ^ temp;
    word1 = older_key[95:64] ^ word0;
    word2 = older_key[63:32] ^ word1;
    word3 = older_key[31:0] ^ word2;
    sk_aes_key_step = {word0, word1, word2, word3};
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

function [127:0] sk_aes_sub_bytes;
  input [127:0] state;
  begin
    sk_aes_sub_bytes = {
      sk_aes_sub_word(state[127:96]),
      sk_aes_sub_word(state[95:64]),
      sk_aes_sub_word(state[63:32]),
      sk_aes_sub_word(state[31:0])
    };
  end
endfunction

function [127:0] sk_aes_inv_sub_bytes;
  input [127:0] state;
  integer index;
  begin
    for (index = 0; index < 16; index = index + 1) begin
      sk_aes_inv_sub_bytes[8*index+:8] = sk_aes_inv_sbox(state[8*index+:8]);
    end
  end
endfunction

// One cipher round. The caller XORs round key 0 into the input block first
// and sets last for the final round.
function [127:0] sk_aes_enc_round;
  input [127:0] state;
  input [127:0] round_key;
  input last;
  reg [127:0] shifted;
  begin
    shifted = sk_aes_shift_rows(sk_aes_sub_bytes(state));
    if (last) begin
      sk_aes_enc_round = shifted ^ round_key;
    end else begin
      sk_aes_enc_round = sk_aes_mix_columns(shifted) ^ round_key;
    end
  end
endfunction

// One inverse cipher round. The caller XORs the final round key into the
// input block first, applies round keys in descending order and sets last
// with round key 0.
function [127:0] sk_aes_dec_round;
  input [127:0] state;
  input [127:0] round_key;
  input last;
  reg [127:0] keyed;
  begin
    keyed = sk_aes_inv_sub_bytes(sk_aes_inv_shift_rows(state)) ^ round_key;
    if (last) begin
      sk_aes_dec_round = keyed;
    end else begin
      sk_aes_dec_round = sk_aes_inv_mix_columns(keyed);
    end
  end
endfunction

// GF(2^128) product in GCM bit order, where bit [127] holds x^0
function [127:0] sk_gf128_mul;
  input [127:0] a;
  input [127:0] b;
  reg [127:0] product;
  reg [127:0] shifted;
  integer index;
  begin
    product = 128'd0;
    shifted = b;
    for (index = 0; index < 128; index = index + 1) begin
      if (a[127-index]) begin
        product = product ^ shifted;
      end
      shifted = {1'b0, shifted[127:1]} ^ (shifted[0] ? {8'he1, 120'd0} : 128'd0);
    end
    sk_gf128_mul = product;
  end
endfunction
