// AES functions

// Include this file once inside a module body. Functions cannot be guarded,
// so a second include in the same module is a redeclaration error.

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

function [127:0] sk_bswap128;
  input [127:0] value;
  integer index;
  begin
    for (index = 0; index < 16; index = index + 1) begin
      sk_bswap128[8*index+:8] = value[127-8*index-:8];
    end
  end
endfunction
