// GCM counter block issue

module sk_gcm_ctr (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          sac_kj_valid,
    output wire          gcm_kj_ready,
    input  wire [1919:0] job_rk,
    input  wire          job_key256,
    input  wire [  31:0] job_salt,
    input  wire [  63:0] job_seq,
    input  wire [  63:0] job_iv,
    input  wire [  31:0] job_spi,
    input  wire          job_esn,
    input  wire [ 127:0] job_h,
    input  wire [ 127:0] job_h2,
    input  wire [  13:0] job_text_len,
    input  wire          job_credit_ok,
    input  wire          ks_credit_ok,
    output wire          job_take,
    output wire          issue_text_slot,
    output reg           issue_valid,
    output reg           issue_load,
    output reg           issue_text,
    output reg           issue_j0_high,
    output reg           issue_j0_low,
    output reg  [ 127:0] issue_block0,
    output reg  [ 127:0] issue_block1,
    output wire          issue_key256,
    output wire [1919:0] issue_round_keys,
    output wire          meta_valid,
    output wire [  13:0] meta_text_len,
    output wire          meta_esn,
    output wire [ 127:0] meta_h,
    output wire [ 127:0] meta_h2,
    output wire [ 127:0] meta_aad_hash
);

  `include "sk_defs.vh"
  `include "sk_gcm_defs.vh"

  localparam [31:0] J0_COUNTER = 32'd1;
  localparam [SK_GCM_CTR_W-1:0] FIRST_COUNTER = 2;
  localparam [SK_GCM_CTR_W-1:0] COUNTER_STEP = 2;
  localparam CTR_PAD_W = 32 - SK_GCM_CTR_W;

  // Held key job
  reg                       job_valid_q;
  reg                       job_fresh_q;
  reg                       meta_valid_q;
  reg  [SK_GCM_BLOCK_W-1:0] aad_hash_q;
  reg  [   SK_GCM_RK_W-1:0] job_rk_q;
  reg                       job_key256_q;
  reg  [SK_GCM_NONCE_W-1:0] job_nonce_q;
  reg  [SK_GCM_BEATS_W-1:0] job_beats_q;
  reg                       job_odd_q;
  reg  [      SK_LEN_W-1:0] job_len_q;
  reg                       job_esn_q;
  reg  [SK_GCM_BLOCK_W-1:0] job_h_q;
  reg  [SK_GCM_BLOCK_W-1:0] job_h2_q;
  reg  [SK_GCM_BLOCK_W-1:0] job_aad_q;

  // Packet being issued
  reg                       cur_active_q;
  reg  [SK_GCM_NONCE_W-1:0] cur_nonce_q;
  reg  [  SK_GCM_CTR_W-1:0] cur_ctr_q;
  reg  [SK_GCM_BEATS_W-1:0] cur_left_q;
  reg                       cur_odd_q;

  wire [SK_GCM_BEATS_W-1:0] text_beats;
  wire                      text_odd;
  wire                      start_ok;
  wire [SK_GCM_BLOCK_W-1:0] aad_block;

  // Slot decision
  reg                       slot_valid;
  reg                       slot_start;
  reg                       slot_text;
  reg                       slot_j0_high;
  reg                       slot_j0_low;
  reg                       slot_done;
  reg  [SK_GCM_NONCE_W-1:0] slot_nonce;
  reg  [  SK_GCM_CTR_W-1:0] slot_ctr;
  reg  [SK_GCM_BEATS_W-1:0] slot_left;
  reg                       slot_odd;

  // Count beats and the parity of the block count
  // The block count is odd when the last beat holds 1 to 16 text bytes.
  assign text_beats = job_text_len[SK_LEN_W-1:5] + {{(SK_GCM_BEATS_W-1){1'b0}}, |job_text_len[4:0]};
  assign text_odd = (|job_text_len[4:0]) & (~job_text_len[4] | ~|job_text_len[3:0]);

  // Form the AAD block
  assign aad_block = job_esn ? {job_spi, job_seq, 32'd0} : {job_spi, job_seq[31:0], 64'd0};

  // Take a key job
  // The held job is free again one cycle after its first slot issued,
  // when stage 0 has latched its round keys.
  assign gcm_kj_ready = job_credit_ok & (~job_valid_q | issue_load);
  assign job_take = sac_kj_valid & gcm_kj_ready;
  assign start_ok = job_valid_q & ~issue_load & ~cur_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q  <= 1'b0;
      job_fresh_q  <= 1'b0;
      meta_valid_q <= 1'b0;
    end else begin
      job_fresh_q  <= job_take;
      meta_valid_q <= job_fresh_q;
      if (job_take) begin
        job_valid_q <= 1'b1;
      end else if (issue_load) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      job_rk_q     <= job_rk;
      job_key256_q <= job_key256;
      job_nonce_q  <= {job_salt, job_iv};
      job_beats_q  <= text_beats;
      job_odd_q    <= text_odd;
      job_len_q    <= job_text_len;
      job_esn_q    <= job_esn;
      job_h_q      <= job_h;
      job_h2_q     <= job_h2;
      job_aad_q    <= aad_block;
    end
  end

  // Choose the next slot
  always @(*) begin
    slot_valid   = 1'b0;
    slot_start   = 1'b0;
    slot_text    = 1'b0;
    slot_j0_high = 1'b0;
    slot_j0_low  = 1'b0;
    slot_done    = 1'b0;
    slot_nonce   = cur_nonce_q;
    slot_ctr     = cur_ctr_q;
    slot_left    = cur_left_q;
    slot_odd     = cur_odd_q;

    if (!cur_active_q) begin
      slot_nonce = job_nonce_q;
      slot_ctr   = FIRST_COUNTER;
      slot_left  = job_beats_q;
      slot_odd   = job_odd_q;
    end

    if (cur_active_q || start_ok) begin
      if (slot_left != {SK_GCM_BEATS_W{1'b0}}) begin
        slot_valid = ks_credit_ok;
        slot_text  = 1'b1;
        if (slot_left == {{(SK_GCM_BEATS_W - 1) {1'b0}}, 1'b1} && slot_odd) begin
          slot_j0_high = 1'b1;
          slot_done    = 1'b1;
        end
      end else begin
        slot_valid  = 1'b1;
        slot_j0_low = 1'b1;
        slot_done   = 1'b1;
      end
      slot_start = start_ok & slot_valid;
    end
  end

  // Register the slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid   <= 1'b0;
      issue_load    <= 1'b0;
      issue_text    <= 1'b0;
      issue_j0_high <= 1'b0;
      issue_j0_low  <= 1'b0;
    end else begin
      issue_valid   <= slot_valid;
      issue_load    <= slot_start;
      issue_text    <= slot_valid & slot_text;
      issue_j0_high <= slot_valid & slot_j0_high;
      issue_j0_low  <= slot_valid & slot_j0_low;
    end
  end

  always @(posedge clk) begin
    if (slot_valid) begin
      issue_block0 <= slot_j0_low ? {slot_nonce, J0_COUNTER} : {slot_nonce, {CTR_PAD_W{1'b0}}, slot_ctr};
      issue_block1 <= slot_j0_high ? {slot_nonce, J0_COUNTER} :
                                     {slot_nonce, {CTR_PAD_W{1'b0}}, slot_ctr[SK_GCM_CTR_W-1:1], 1'b1};
    end
  end

  assign issue_text_slot = slot_valid & slot_text;

  // Advance the packet being issued
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_active_q <= 1'b0;
    end else if (slot_valid) begin
      cur_active_q <= ~slot_done;
    end
  end

  always @(posedge clk) begin
    if (slot_valid) begin
      cur_nonce_q <= slot_nonce;
      cur_odd_q   <= slot_odd;
      if (slot_text) begin
        cur_ctr_q  <= slot_ctr + COUNTER_STEP;
        cur_left_q <= slot_left - 1'b1;
      end
    end
  end

  // Hand the held keys to stage 0
  assign issue_key256 = job_key256_q;
  assign issue_round_keys = job_rk_q;

  // Multiply the AAD block by H
  wire [SK_GCM_BLOCK_W-1:0] aad_product;

  sk_gf128_mul u_mul_aad (
      .a      (job_aad_q),
      .b      (job_h_q),
      .product(aad_product)
  );

  always @(posedge clk) begin
    if (job_fresh_q) begin
      aad_hash_q <= aad_product;
    end
  end

  // Record the packet for the data side
  // The record is written two cycles after the take. The held job cannot
  // change before then, because its first slot issues one cycle after the
  // take at the earliest and the next take follows that slot.
  assign meta_valid = meta_valid_q;
  assign meta_text_len = job_len_q;
  assign meta_esn = job_esn_q;
  assign meta_h = job_h_q;
  assign meta_h2 = job_h2_q;
  assign meta_aad_hash = aad_hash_q;

endmodule
