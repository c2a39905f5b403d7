// GCM GHASH and tag

module sk_gcm_ghash (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         tap_valid,
    input  wire [255:0] tap_data,
    input  wire         tap_first,
    input  wire         tap_last,
    input  wire         tap_upper,
    output wire         meta_ready,
    input  wire [ 13:0] meta_text_len,
    input  wire         meta_esn,
    input  wire [127:0] meta_h,
    input  wire [127:0] meta_h2,
    input  wire [127:0] meta_aad_hash,
    output wire         j0_ready,
    input  wire [127:0] j0_data,
    output wire         tag_valid,
    output wire [127:0] tag_data
);

  `include "sk_defs.vh"
  `include "sk_gcm_defs.vh"
  `include "sk_aes_func.vh"

  localparam BLOCK_W = SK_GCM_BLOCK_W;
  localparam [31:0] AAD_BITS = 32'd64;
  localparam [31:0] AAD_BITS_ESN = 32'd96;

  wire [BLOCK_W-1:0] meta_length;
  wire [BLOCK_W-1:0] length_now;

  // Stage 1, blocks in GCM order
  reg                valid_s1;
  reg                first_s1;
  reg                last_s1;
  reg                even_s1;
  reg  [BLOCK_W-1:0] x1_s1;
  reg  [BLOCK_W-1:0] x2_s1;
  reg  [BLOCK_W-1:0] h_s1;
  reg  [BLOCK_W-1:0] h2_s1;
  reg  [BLOCK_W-1:0] aad_hash_s1;
  reg  [BLOCK_W-1:0] length_s1;

  // Stage 2, second block times H
  reg                valid_s2;
  reg                first_s2;
  reg                last_s2;
  reg                even_s2;
  reg  [BLOCK_W-1:0] pre_s2;
  reg  [BLOCK_W-1:0] product_s2;
  reg  [BLOCK_W-1:0] h_s2;
  reg  [BLOCK_W-1:0] h2_s2;
  reg  [BLOCK_W-1:0] length_s2;

  // Stage 3, accumulator
  reg                valid_s3;
  reg                even_s3;
  reg  [BLOCK_W-1:0] hash_q;
  reg  [BLOCK_W-1:0] h_s3;
  reg  [BLOCK_W-1:0] length_s3;

  // Stage 4, final hash
  reg                valid_s4;
  reg  [BLOCK_W-1:0] hash_s4;

  // Multiplier outputs
  wire [BLOCK_W-1:0] x2_times_h;
  wire [BLOCK_W-1:0] fold_product;
  wire [BLOCK_W-1:0] length_product;

  // Build the length block
  assign meta_length = {32'd0, meta_esn ? AAD_BITS_ESN : AAD_BITS, 47'd0, meta_text_len, 3'd0};
  assign length_now  = tap_first ? meta_length : length_s1;

  // Take the packet record with the first beat
  assign meta_ready  = tap_valid & tap_first;

  // Stage 1: pair the blocks
  // A last beat with at most 16 text bytes pairs its block with the length
  // block. A full last beat leaves the length block to stage 4.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
      last_s1  <= 1'b0;
      even_s1  <= 1'b0;
    end else begin
      valid_s1 <= tap_valid;
      first_s1 <= tap_valid & tap_first;
      last_s1  <= tap_valid & tap_last;
      even_s1  <= tap_valid & tap_last & tap_upper;
    end
  end

  always @(posedge clk) begin
    if (tap_valid) begin
      x1_s1 <= sk_bswap128(tap_data[BLOCK_W-1:0]);
      x2_s1 <= (tap_last & ~tap_upper) ? length_now : sk_bswap128(tap_data[2*BLOCK_W-1:BLOCK_W]);
      if (tap_first) begin
        h_s1        <= meta_h;
        h2_s1       <= meta_h2;
        aad_hash_s1 <= meta_aad_hash;
        length_s1   <= meta_length;
      end
    end
  end

  // Stage 2: multiply the second block by H
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
      even_s2  <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
      last_s2  <= last_s1;
      even_s2  <= even_s1;
    end
  end

  sk_gf128_mul u_mul_x2 (
      .a      (x2_s1),
      .b      (h_s1),
      .product(x2_times_h)
  );

  always @(posedge clk) begin
    if (valid_s1) begin
      product_s2 <= x2_times_h;
      pre_s2     <= first_s1 ? (x1_s1 ^ aad_hash_s1) : x1_s1;
      h_s2       <= h_s1;
      h2_s2      <= h2_s1;
      length_s2  <= length_s1;
    end
  end

  // Stage 3: fold the pair into the accumulator
  // This multiply and reduction is the one loop of the datapath. The first
  // beat of a packet starts from zero, with A times H already in pre_s2.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      even_s3  <= 1'b0;
    end else begin
      valid_s3 <= valid_s2 & last_s2;
      even_s3  <= even_s2;
    end
  end

  sk_gf128_mul u_mul_fold (
      .a      ((first_s2 ? {BLOCK_W{1'b0}} : hash_q) ^ pre_s2),
      .b      (h2_s2),
      .product(fold_product)
  );

  always @(posedge clk) begin
    if (valid_s2) begin
      hash_q <= fold_product ^ product_s2;
    end
    if (valid_s2 & last_s2) begin
      h_s3      <= h_s2;
      length_s3 <= length_s2;
    end
  end

  // Stage 4: add a trailing length block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  sk_gf128_mul u_mul_length (
      .a      (hash_q ^ length_s3),
      .b      (h_s3),
      .product(length_product)
  );

  always @(posedge clk) begin
    if (valid_s3) begin
      hash_s4 <= even_s3 ? length_product : hash_q;
    end
  end

  // Mask with E(K, J0)
  assign j0_ready  = valid_s4;
  assign tag_valid = valid_s4;
  assign tag_data  = hash_s4 ^ j0_data;

endmodule
