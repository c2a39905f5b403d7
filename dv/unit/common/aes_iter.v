// Iterative AES test engine

module aes_iter (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire         key256,
    input  wire [255:0] key,
    input  wire [127:0] plaintext,
    output reg          done,
    output reg  [127:0] ciphertext,
    output reg  [127:0] recovered
);

  `include "sk_aes_ref.vh"

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_EXPAND = 2'd1;
  localparam [1:0] ST_ENCRYPT = 2'd2;
  localparam [1:0] ST_DECRYPT = 2'd3;

  reg [1:0] state;
  reg [3:0] round;
  reg [3:0] rounds;
  reg [127:0] round_keys[0:14];
  reg [127:0] block;

  wire [127:0] next_key;
  wire [127:0] older_key;
  wire [127:0] last_key;
  wire [7:0] rcon;
  wire rotate;

  // Select the inputs of one key step
  assign older_key = key256 ? round_keys[round-4'd2] : round_keys[round-4'd1];
  assign last_key = round_keys[round-4'd1];
  assign rcon = key256 ? sk_aes_rcon({1'b0, round[3:1]}) : sk_aes_rcon(round);
  assign rotate = key256 ? ~round[0] : 1'b1;
  assign next_key = sk_aes_key_step(older_key, last_key, rcon, rotate);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state  <= ST_IDLE;
      round  <= 4'd0;
      rounds <= 4'd10;
      done   <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            done   <= 1'b0;
            rounds <= key256 ? 4'd14 : 4'd10;
            round  <= key256 ? 4'd2 : 4'd1;
            state  <= ST_EXPAND;
          end
        end
        ST_EXPAND: begin
          if (round == rounds) begin
            round <= 4'd1;
            state <= ST_ENCRYPT;
          end else begin
            round <= round + 4'd1;
          end
        end
        ST_ENCRYPT: begin
          if (round == rounds) begin
            round <= rounds - 4'd1;
            state <= ST_DECRYPT;
          end else begin
            round <= round + 4'd1;
          end
        end
        default: begin
          if (round == 4'd0) begin
            done  <= 1'b1;
            state <= ST_IDLE;
          end else begin
            round <= round - 4'd1;
          end
        end
      endcase
    end
  end

  // Update round keys and the data block
  always @(posedge clk) begin
    case (state)
      ST_IDLE: begin
        if (start) begin
          round_keys[0] <= key[255:128];
          round_keys[1] <= key[127:0];
          block <= plaintext ^ key[255:128];
        end
      end
      ST_EXPAND: begin
        round_keys[round] <= next_key;
      end
      ST_ENCRYPT: begin
        if (round == rounds) begin
          ciphertext <= sk_aes_enc_round(block, round_keys[round], 1'b1);
          block <= sk_aes_enc_round(block, round_keys[round], 1'b1) ^ round_keys[rounds];
        end else begin
          block <= sk_aes_enc_round(block, round_keys[round], 1'b0);
        end
      end
      default: begin
        block <= sk_aes_dec_round(block, round_keys[round], round == 4'd0);
        if (round == 4'd0) begin
          recovered <= sk_aes_dec_round(block, round_keys[round], 1'b1);
        end
      end
    endcase
  end

endmodule
