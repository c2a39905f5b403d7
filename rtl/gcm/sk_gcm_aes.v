// GCM keystream AES pipeline

module sk_gcm_aes (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          in_valid,
    input  wire          in_load,
    input  wire          in_text,
    input  wire          in_j0_high,
    input  wire          in_j0_low,
    input  wire [ 127:0] in_block0,
    input  wire [ 127:0] in_block1,
    input  wire          in_key256,
    input  wire [1919:0] in_round_keys,
    output wire          out_valid,
    output wire          out_text,
    output wire          out_j0_high,
    output wire          out_j0_low,
    output wire [ 127:0] out_block0,
    output wire [ 127:0] out_block1
);

  `include "sk_gcm_defs.vh"

  localparam LAST = SK_GCM_STAGES;
  localparam BLOCK_W = SK_GCM_BLOCK_W;

  // Stage outputs, index j is the register of stage j
  wire [                     LAST:0] stage_valid;
  wire [                   LAST-1:0] stage_load;
  wire [                     LAST:0] stage_text;
  wire [                     LAST:0] stage_j0_high;
  wire [                     LAST:0] stage_j0_low;
  wire [     SK_GCM_SKIP_STAGES-1:0] stage_key256;
  wire [       BLOCK_W*(LAST+1)-1:0] stage_block0;
  wire [       BLOCK_W*(LAST+1)-1:0] stage_block1;
  wire [BLOCK_W*SK_GCM_BUS_KEYS-1:0] stage_bus;

  // Reorder round keys by stage
  // AES-128 blocks pass stages 1 to 4, so stage j uses round key j-4 and
  // the final round falls on the last stage for both key sizes.
  wire [           BLOCK_W*LAST-1:0] stage_keys;

  genvar j;
  generate
    for (j = 1; j <= LAST; j = j + 1) begin : gen_key_map
      if (j <= SK_GCM_SKIP_STAGES) begin : gen_shared
        assign stage_keys[BLOCK_W*(j-1)+:BLOCK_W] = in_round_keys[BLOCK_W*j+:BLOCK_W];
      end else begin : gen_sized
        assign stage_keys[BLOCK_W*(j-1)+:BLOCK_W] =
            in_key256 ? in_round_keys[BLOCK_W*j+:BLOCK_W] :
                        in_round_keys[BLOCK_W*(j-SK_GCM_SKIP_STAGES)+:BLOCK_W];
      end
    end
  endgenerate

  // Add round key 0 in stage 0
  reg                     valid_0;
  reg                     load_0;
  reg                     text_0;
  reg                     j0_high_0;
  reg                     j0_low_0;
  reg                     key256_0;
  reg  [     BLOCK_W-1:0] key_0;
  reg  [BLOCK_W*LAST-1:0] bus_0;
  reg  [     BLOCK_W-1:0] block0_0;
  reg  [     BLOCK_W-1:0] block1_0;
  wire [     BLOCK_W-1:0] key_used_0;

  assign key_used_0 = in_load ? in_round_keys[BLOCK_W-1:0] : key_0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_0   <= 1'b0;
      load_0    <= 1'b0;
      text_0    <= 1'b0;
      j0_high_0 <= 1'b0;
      j0_low_0  <= 1'b0;
    end else begin
      valid_0   <= in_valid;
      load_0    <= in_valid & in_load;
      text_0    <= in_valid & in_text;
      j0_high_0 <= in_valid & in_j0_high;
      j0_low_0  <= in_valid & in_j0_low;
    end
  end

  always @(posedge clk) begin
    if (in_valid & in_load) begin
      key_0    <= in_round_keys[BLOCK_W-1:0];
      bus_0    <= stage_keys;
      key256_0 <= in_key256;
    end
    if (in_valid) begin
      block0_0 <= in_block0 ^ key_used_0;
      block1_0 <= in_block1 ^ key_used_0;
    end
  end

  assign stage_valid[0] = valid_0;
  assign stage_load[0] = load_0;
  assign stage_text[0] = text_0;
  assign stage_j0_high[0] = j0_high_0;
  assign stage_j0_low[0] = j0_low_0;
  assign stage_key256[0] = key256_0;
  assign stage_block0[BLOCK_W-1:0] = block0_0;
  assign stage_block1[BLOCK_W-1:0] = block1_0;
  assign stage_bus[BLOCK_W*LAST-1:0] = bus_0;

  // Round stages 1 to 14
  // Stage j receives keys j to 14 on the bus with the first block of a
  // packet, keeps key j and passes the rest on.
  generate
    for (j = 1; j <= LAST; j = j + 1) begin : gen_round
      localparam IN_KEYS = LAST + 1 - j;
      localparam IN_LSB = BLOCK_W * (LAST * (j - 1) - ((j - 1) * (j - 2)) / 2);

      wire                       valid_in;
      wire                       load_in;
      wire [BLOCK_W*IN_KEYS-1:0] bus_in;
      wire [        BLOCK_W-1:0] block0_in;
      wire [        BLOCK_W-1:0] block1_in;
      wire [        BLOCK_W-1:0] key_used;
      wire                       skip;
      reg                        valid_q;
      reg                        text_q;
      reg                        j0_high_q;
      reg                        j0_low_q;
      reg  [        BLOCK_W-1:0] key_q;
      reg  [        BLOCK_W-1:0] block0_q;
      reg  [        BLOCK_W-1:0] block1_q;
      wire [        BLOCK_W-1:0] round0_out;
      wire [        BLOCK_W-1:0] round1_out;

      assign valid_in  = stage_valid[j-1];
      assign load_in   = stage_load[j-1];
      assign bus_in    = stage_bus[IN_LSB+:BLOCK_W*IN_KEYS];
      assign block0_in = stage_block0[BLOCK_W*(j-1)+:BLOCK_W];
      assign block1_in = stage_block1[BLOCK_W*(j-1)+:BLOCK_W];
      assign key_used  = load_in ? bus_in[BLOCK_W-1:0] : key_q;

      // Control flags
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q   <= 1'b0;
          text_q    <= 1'b0;
          j0_high_q <= 1'b0;
          j0_low_q  <= 1'b0;
        end else begin
          valid_q   <= valid_in;
          text_q    <= stage_text[j-1];
          j0_high_q <= stage_j0_high[j-1];
          j0_low_q  <= stage_j0_low[j-1];
        end
      end

      // Latch this stage's round key
      always @(posedge clk) begin
        if (load_in) begin
          key_q <= bus_in[BLOCK_W-1:0];
        end
      end

      // Pass the load and the remaining keys on
      if (j < LAST) begin : gen_bus
        localparam OUT_LSB = BLOCK_W * (LAST * j - (j * (j - 1)) / 2);
        reg                           load_q;
        reg [BLOCK_W*(IN_KEYS-1)-1:0] bus_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            load_q <= 1'b0;
          end else begin
            load_q <= load_in;
          end
        end

        always @(posedge clk) begin
          if (load_in) begin
            bus_q <= bus_in[BLOCK_W*IN_KEYS-1:BLOCK_W];
          end
        end

        assign stage_load[j] = load_q;
        assign stage_bus[OUT_LSB+:BLOCK_W*(IN_KEYS-1)] = bus_q;
      end

      // Bypass the first stages for AES-128
      if (j <= SK_GCM_SKIP_STAGES) begin : gen_skip
        reg skip_q;

        always @(posedge clk) begin
          if (load_in) begin
            skip_q <= ~stage_key256[j-1];
          end
        end

        assign skip = load_in ? ~stage_key256[j-1] : skip_q;

        if (j < SK_GCM_SKIP_STAGES) begin : gen_size
          reg key256_q;

          always @(posedge clk) begin
            if (load_in) begin
              key256_q <= stage_key256[j-1];
            end
          end

          assign stage_key256[j] = key256_q;
        end
      end else begin : gen_no_skip
        assign skip = 1'b0;
      end

      // Run the round on both lanes
      sk_aes_round u_round0 (
          .state_in   (block0_in),
          .key        (key_used),
          .final_round(j == LAST),
          .state_out  (round0_out)
      );

      sk_aes_round u_round1 (
          .state_in   (block1_in),
          .key        (key_used),
          .final_round(j == LAST),
          .state_out  (round1_out)
      );

      always @(posedge clk) begin
        if (valid_in) begin
          block0_q <= skip ? block0_in : round0_out;
          block1_q <= skip ? block1_in : round1_out;
        end
      end

      assign stage_valid[j] = valid_q;
      assign stage_text[j] = text_q;
      assign stage_j0_high[j] = j0_high_q;
      assign stage_j0_low[j] = j0_low_q;
      assign stage_block0[BLOCK_W*j+:BLOCK_W] = block0_q;
      assign stage_block1[BLOCK_W*j+:BLOCK_W] = block1_q;
    end
  endgenerate

  assign out_valid   = stage_valid[LAST];
  assign out_text    = stage_text[LAST];
  assign out_j0_high = stage_j0_high[LAST];
  assign out_j0_low  = stage_j0_low[LAST];
  assign out_block0  = stage_block0[BLOCK_W*LAST+:BLOCK_W];
  assign out_block1  = stage_block1[BLOCK_W*LAST+:BLOCK_W];

endmodule
