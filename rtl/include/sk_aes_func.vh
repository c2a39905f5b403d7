// AES and GHASH functions

// Include this file once inside a module body. Functions cannot be guarded,
// so a second include in the same module is a redeclaration error.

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

// Round constant of key expansion step index (1 to 10)
function [7:0] sk_aes_rcon;
  input [3:0] index;
  begin
    case (index)
      4'd1: sk_aes_rcon = 8'h01;
      4'd2: sk_aes_rcon = 8'h02;
      4'd3: sk_aes_rcon = 8'h04;
      4'd4: sk_aes_rcon = 8'h08;
      4'd5: sk_aes_rcon = 8'h10;
      4'd6: sk_aes_rcon = 8'h20;
      4'd7: sk_aes_rcon = 8'h40;
      4'd8: sk_aes_rcon = 8'h80;
      4'd9: sk_aes_rcon = 8'h1b;
      4'd10: sk_aes_rcon = 8'h36;
      default: sk_aes_rcon = 8'h00;
    endcase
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

function [7:0] sk_aes_xtime;
  input [7:0] value;
  begin
    sk_aes_xtime = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  end
endfunction

function [31:0] sk_aes_mix_column;
  input [31:0] column;
  reg [7:0] a0;
  reg [7:0] a1;
  reg [7:0] a2;
  reg [7:0] a3;
  begin
    a0 = column[31:24];
    a1 = column[23:16];
    a2 = column[15:8];
    a3 = column[7:0];
    sk_aes_mix_column = {
      sk_aes_xtime(a0) ^ sk_aes_xtime(a1) ^ a1 ^ a2 ^ a3,
      a0 ^ sk_aes_xtime(a1) ^ sk_aes_xtime(a2) ^ a2 ^ a3,
      a0 ^ a1 ^ sk_aes_xtime(a2) ^ sk_aes_xtime(a3) ^ a3,
      sk_aes_xtime(a0) ^ a0 ^ a1 ^ a2 ^ sk_aes_xtime(a3)
    };
  end
endfunction

// Inverse MixColumns as a pre-multiply by {04}x^2 + {05} followed by
// MixColumns, which keeps the xtime depth at three.
function [31:0] sk_aes_inv_mix_column;
  input [31:0] column;
  reg [7:0] a0;
  reg [7:0] a1;
  reg [7:0] a2;
  reg [7:0] a3;
  reg [7:0] u;
  reg [7:0] v;
  begin
    a0 = column[31:24];
    a1 = column[23:16];
    a2 = column[15:8];
    a3 = column[7:0];
    u = sk_aes_xtime(sk_aes_xtime(a0 ^ a2));
    v = sk_aes_xtime(sk_aes_xtime(a1 ^ a3));
    sk_aes_inv_mix_column = sk_aes_mix_column({a0 ^ u, a1 ^ v, a2 ^ u, a3 ^ v});
  end
endfunction

function [127:0] sk_aes_shift_rows;
  input [127:0] state;
  integer row;
  integer column;
  begin
    for (column = 0; column < 4; column = column + 1) begin
      for (row = 0; row < 4; row = row + 1) begin
        sk_aes_shift_rows[127-8*(4*column+row)-:8] = state[127-8*(4*((column+row)%4)+row)-:8];
      end
    end
  end
endfunction

function [127:0] sk_aes_inv_shift_rows;
  input [127:0] state;
  integer row;
  integer column;
  begin
    for (column = 0; column < 4; column = column + 1) begin
      for (row = 0; row < 4; row = row + 1) begin
        sk_aes_inv_shift_rows[127-8*(4*((column+row)%4)+row)-:8] = state[127-8*(4*column+row)-:8];
      end
    end
  end
endfunction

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

function [127:0] sk_aes_mix_columns;
  input [127:0] state;
  begin
    sk_aes_mix_columns = {
      sk_aes_mix_column(state[127:96]),
      sk_aes_mix_column(state[95:64]),
      sk_aes_mix_column(state[63:32]),
      sk_aes_mix_column(state[31:0])
    };
  end
endfunction

function [127:0] sk_aes_inv_mix_columns;
  input [127:0] state;
  begin
    sk_aes_inv_mix_columns = {
      sk_aes_inv_mix_column(state[127:96]),
      sk_aes_inv_mix_column(state[95:64]),
      sk_aes_inv_mix_column(state[63:32]),
      sk_aes_inv_mix_column(state[31:0])
    };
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

function [127:0] sk_bswap128;
  input [127:0] value;
  integer index;
  begin
    for (index = 0; index < 16; index = index + 1) begin
      sk_bswap128[8*index+:8] = value[127-8*index-:8];
    end
  end
endfunction
