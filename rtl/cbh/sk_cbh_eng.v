// CBC/HMAC serial engine

module sk_cbh_eng #(
    parameter DIRECTION = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         job_valid,
    output wire         eng_job_ready,
    input  wire [255:0] job_rk_pair,
    input  wire         job_key256,
    input  wire [255:0] job_ipad,
    input  wire [255:0] job_opad,
    input  wire [ 31:0] job_spi,
    input  wire [ 63:0] job_seq,
    input  wire         job_esn,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [127:0] job_iv,
    input  wire [127:0] job_icv,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  9:0] job_blocks,
    input  wire [  7:0] job_tag,
    input  wire         in_valid,
    output wire         eng_in_ready,
    input  wire [255:0] in_data,
    output wire         eng_out_valid,
    input  wire         out_ready,
    output wire [255:0] eng_out_data,
    output wire         eng_done_valid,
    input  wire         done_ready,
    output wire [  7:0] eng_done_tag,
    output wire [127:0] eng_done_iv,
    output wire [127:0] eng_done_icv,
    output wire         eng_done_icv_ok
);

  `include "sk_cbh_eng_defs.vh"

  // Swap the bytes of a block locally. The AES function header is left to the
  // units below, because a flattened second copy is reported as hidden.
  function [127:0] reverse_bytes;
    input [127:0] value;
    integer index;
    begin
      for (index = 0; index < 16; index = index + 1) begin
        reverse_bytes[8*index+:8] = value[127-8*index-:8];
      end
    end
  endfunction

  localparam BLOCK_W = SK_CBH_BLOCK_W;
  localparam BEAT_W = SK_CBH_BEAT_W;
  localparam PAIR_W = SK_CBH_RK_PAIR_W;
  localparam PAD_W = SK_CBH_PAD_W;
  localparam BLOCKS_W = SK_CBH_BLOCKS_W;
  localparam TAG_W = SK_CBH_TAG_W;
  localparam DEPTH = SK_CBH_RING_DEPTH;
  localparam PTR_W = SK_CBH_RING_PTR_W;
  localparam INDEX_W = SK_CBH_RING_INDEX_W;
  localparam WORD_INDEX_W = SK_CBH_WORD_INDEX_W;
  localparam SHA_BLOCKS_W = SK_CBH_SHA_BLOCKS_W;
  localparam [PTR_W-1:0] RING_FULL = DEPTH;
  localparam [PTR_W-1:0] RING_PAIR_FREE = DEPTH - 2;

  // Leave reset before taking a job
  reg running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Job slots
  reg  [               1:0] slot_valid;
  reg                       accept_slot;
  reg                       done_slot;
  reg  [               1:0] wr_done;
  reg  [               1:0] sha_done;
  reg  [               1:0] out_done;
  reg  [               1:0] fin_done;
  reg  [               1:0] slot_key256;
  reg  [               1:0] slot_icv_ok;
  reg  [      2*PAIR_W-1:0] slot_rk_pair;
  reg  [       2*PAD_W-1:0] slot_ipad;
  reg  [       2*PAD_W-1:0] slot_opad;
  reg  [              63:0] slot_spi;
  reg  [             127:0] slot_seq;
  reg  [     2*BLOCK_W-1:0] slot_iv;
  reg  [     2*BLOCK_W-1:0] slot_icv;
  reg  [    2*BLOCKS_W-1:0] slot_blocks;
  reg  [       2*TAG_W-1:0] slot_tag;
  reg  [2*WORD_INDEX_W-1:0] slot_text_end;
  reg  [2*WORD_INDEX_W-1:0] slot_msg_words;
  reg  [2*SHA_BLOCKS_W-1:0] slot_sha_blocks;

  wire                      accept = job_valid & eng_job_ready;
  wire [               1:0] slot_accept = {accept & accept_slot, accept & ~accept_slot};
  wire                      done_fire = eng_done_valid & done_ready;

  // Size the HMAC message in words and blocks. The ipad block is already in
  // the chaining state, so the message takes ceil((4 * words + 9) / 64) blocks,
  // which is (words + 18) / 16.
  wire [  WORD_INDEX_W-1:0] job_text_end = {job_blocks, 2'b00} + SK_CBH_HEADER_WORDS;
  wire [  WORD_INDEX_W-1:0] job_msg_words = job_text_end + {{(WORD_INDEX_W - 1) {1'b0}}, job_esn};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  WORD_INDEX_W-1:0] job_msg_padded = job_msg_words + 12'd18;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  SHA_BLOCKS_W-1:0] job_sha_blocks = job_msg_padded[WORD_INDEX_W-1:4];

  assign eng_job_ready = running & ~slot_valid[accept_slot];

  // Unit interfaces
  wire [   PTR_W-1:0] wr_ptr;
  wire [   PTR_W-1:0] free_ptr;
  wire [ INDEX_W-1:0] aes_rd_index;
  wire [ BLOCK_W-1:0] aes_rd_data;
  wire                aes_wr_valid;
  wire [ INDEX_W-1:0] aes_wr_index;
  wire [ BLOCK_W-1:0] aes_wr_data;
  wire                fin;
  wire                iv_valid;
  wire                iv_slot;
  wire [ BLOCK_W-1:0] iv_data;
  wire                res_valid;
  wire                res_ready;
  wire [ BLOCK_W-1:0] res_data;
  wire                res_last;
  wire [ INDEX_W-1:0] sha_rd_index;
  wire [         1:0] sha_rd_word;
  wire [        31:0] sha_rd_data;
  wire                icv_valid;
  wire                icv_slot;
  wire [ BLOCK_W-1:0] icv;
  reg                 fin_slot;
  reg  [BLOCKS_W-1:0] fin_count;

  // Slot control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid  <= 2'b00;
      accept_slot <= 1'b0;
      done_slot   <= 1'b0;
      sha_done    <= 2'b00;
      fin_done    <= 2'b00;
      fin_slot    <= 1'b0;
      fin_count   <= {BLOCKS_W{1'b0}};
    end else begin
      slot_valid <= (slot_valid | slot_accept) & ~({done_slot, ~done_slot} &{2{done_fire}});
      sha_done   <= sha_done & ~slot_accept;
      fin_done   <= fin_done & ~slot_accept;
      if (accept) begin
        accept_slot <= ~accept_slot;
      end
      if (done_fire) begin
        done_slot <= ~done_slot;
      end
      if (icv_valid) begin
        sha_done[icv_slot] <= 1'b1;
      end

      // Count the entries the AES unit has finalized for the SHA unit
      if (fin) begin
        if (fin_count == slot_blocks[BLOCKS_W*fin_slot+:BLOCKS_W]) begin
          fin_done[fin_slot] <= 1'b1;
          fin_slot <= ~fin_slot;
          fin_count <= {BLOCKS_W{1'b0}};
        end else begin
          fin_count <= fin_count + 1'b1;
        end
      end
    end
  end

  // Slot payload
  always @(posedge clk) begin
    if (accept) begin
      slot_key256[accept_slot] <= job_key256;
      slot_rk_pair[PAIR_W*accept_slot+:PAIR_W] <= job_rk_pair;
      slot_ipad[PAD_W*accept_slot+:PAD_W] <= job_ipad;
      slot_opad[PAD_W*accept_slot+:PAD_W] <= job_opad;
      slot_spi[32*accept_slot+:32] <= job_spi;
      slot_seq[64*accept_slot+:64] <= job_seq;
      slot_blocks[BLOCKS_W*accept_slot+:BLOCKS_W] <= job_blocks;
      slot_tag[TAG_W*accept_slot+:TAG_W] <= job_tag;
      slot_text_end[WORD_INDEX_W*accept_slot+:WORD_INDEX_W] <= job_text_end;
      slot_msg_words[WORD_INDEX_W*accept_slot+:WORD_INDEX_W] <= job_msg_words;
      slot_sha_blocks[SHA_BLOCKS_W*accept_slot+:SHA_BLOCKS_W] <= job_sha_blocks;
    end
    if (DIRECTION != 0 && accept) begin
      slot_iv[BLOCK_W*accept_slot+:BLOCK_W]  <= job_iv;
      slot_icv[BLOCK_W*accept_slot+:BLOCK_W] <= job_icv;
    end
    if (DIRECTION == 0 && iv_valid) begin
      slot_iv[BLOCK_W*iv_slot+:BLOCK_W] <= iv_data;
    end
    if (icv_valid) begin
      slot_icv[BLOCK_W*icv_slot+:BLOCK_W] <= icv;
      slot_icv_ok[icv_slot] <= DIRECTION == 0 || ~|(icv ^ slot_icv[BLOCK_W*icv_slot+:BLOCK_W]);
    end
  end

  // Write the IV entry, then two text blocks a beat
  reg                 wr_slot;
  reg                 wr_iv_done;
  reg  [BLOCKS_W-1:0] wr_left;
  reg  [   PTR_W-1:0] wr_ptr_q;

  wire [   PTR_W-1:0] ring_used = wr_ptr_q - free_ptr;
  wire                wr_job_here = slot_valid[wr_slot] & ~wr_done[wr_slot];
  wire                iv_write = wr_job_here & ~wr_iv_done & (ring_used != RING_FULL);
  wire                in_fire = in_valid & eng_in_ready;
  wire                in_pair = wr_left != {{(BLOCKS_W - 1) {1'b0}}, 1'b1};
  wire [   PTR_W-1:0] wr_step = in_pair ? 5'd2 : 5'd1;
  wire [BLOCKS_W-1:0] wr_step_blocks = in_pair ? 10'd2 : 10'd1;

  assign eng_in_ready = wr_job_here & wr_iv_done & (ring_used <= RING_PAIR_FREE);
  assign wr_ptr = wr_ptr_q;

  // Step the writer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot    <= 1'b0;
      wr_iv_done <= 1'b0;
      wr_done    <= 2'b00;
      wr_ptr_q   <= {PTR_W{1'b0}};
    end else begin
      wr_done <= wr_done & ~slot_accept;
      if (iv_write) begin
        wr_iv_done <= 1'b1;
        wr_ptr_q   <= wr_ptr_q + 1'b1;
      end else if (in_fire) begin
        wr_ptr_q <= wr_ptr_q + wr_step;
        if (!in_pair || wr_left == 2) begin
          wr_iv_done       <= 1'b0;
          wr_done[wr_slot] <= 1'b1;
          wr_slot          <= ~wr_slot;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (iv_write) begin
      wr_left <= slot_blocks[BLOCKS_W*wr_slot+:BLOCKS_W];
    end else if (in_fire) begin
      wr_left <= wr_left - wr_step_blocks;
    end
  end

  // Text ring, one flop entry per 16-byte block
  wire [BLOCK_W*DEPTH-1:0] ring_flat;
  wire [      INDEX_W-1:0] wr_index_low = wr_ptr_q[INDEX_W-1:0];
  wire [      INDEX_W-1:0] wr_index_high = wr_index_low + 1'b1;
  wire [      BLOCK_W-1:0] iv_entry = reverse_bytes(slot_iv[BLOCK_W*wr_slot+:BLOCK_W]);

  // Store the received IV in ingress, while egress only reserves the entry
  wire                     iv_store = DIRECTION != 0 && iv_write;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : gen_ring
      reg [BLOCK_W-1:0] entry_q;

      always @(posedge clk) begin
        if (aes_wr_valid && aes_wr_index == entry) begin
          entry_q <= aes_wr_data;
        end else if (iv_store && wr_index_low == entry) begin
          entry_q <= iv_entry;
        end else if (in_fire && wr_index_low == entry) begin
          entry_q <= reverse_bytes(in_data[BLOCK_W-1:0]);
        end else if (in_fire && in_pair && wr_index_high == entry) begin
          entry_q <= reverse_bytes(in_data[BEAT_W-1:BLOCK_W]);
        end
      end

      assign ring_flat[BLOCK_W*entry+:BLOCK_W] = entry_q;
    end
  endgenerate

  wire [BLOCK_W-1:0] sha_rd_entry = ring_flat[BLOCK_W*sha_rd_index+:BLOCK_W];

  assign aes_rd_data = ring_flat[BLOCK_W*aes_rd_index+:BLOCK_W];
  assign sha_rd_data = sha_rd_entry[BLOCK_W-1-32*sha_rd_word-:32];

  sk_cbh_eng_aes #(
      .DIRECTION(DIRECTION)
  ) u_aes (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_accept  (slot_accept),
      .slot_valid   (slot_valid),
      .slot_rk_pair (slot_rk_pair),
      .slot_key256  (slot_key256),
      .slot_blocks  (slot_blocks),
      .slot_spi     (slot_spi),
      .slot_seq     (slot_seq),
      .slot_iv      (slot_iv),
      .wr_ptr       (wr_ptr),
      .ring_rd_index(aes_rd_index),
      .ring_rd_data (aes_rd_data),
      .ring_wr_valid(aes_wr_valid),
      .ring_wr_index(aes_wr_index),
      .ring_wr_data (aes_wr_data),
      .fin          (fin),
      .iv_valid     (iv_valid),
      .iv_slot      (iv_slot),
      .iv_data      (iv_data),
      .res_valid    (res_valid),
      .res_ready    (res_ready),
      .res_data     (res_data),
      .res_last     (res_last)
  );

  sk_cbh_eng_sha u_sha (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_accept    (slot_accept),
      .slot_valid     (slot_valid),
      .slot_ipad      (slot_ipad),
      .slot_opad      (slot_opad),
      .slot_spi       (slot_spi),
      .slot_seq       (slot_seq),
      .slot_blocks    (slot_blocks),
      .slot_text_end  (slot_text_end),
      .slot_msg_words (slot_msg_words),
      .slot_sha_blocks(slot_sha_blocks),
      .fin_slot       (fin_slot),
      .fin_count      (fin_count),
      .fin_done       (fin_done),
      .ring_rd_index  (sha_rd_index),
      .ring_rd_word   (sha_rd_word),
      .ring_rd_data   (sha_rd_data),
      .free_ptr       (free_ptr),
      .icv_valid      (icv_valid),
      .icv_slot       (icv_slot),
      .icv            (icv)
  );

  // Output packer: a block waits for its pair, then leaves as one beat
  reg                half_valid;
  reg  [BLOCK_W-1:0] half_q;
  reg                beat_valid;
  reg                beat_last;
  reg  [ BEAT_W-1:0] beat_q;
  reg                out_slot;

  wire               res_fire = res_valid & res_ready;
  wire               res_to_half = ~half_valid & ~res_last;
  wire               out_fire = beat_valid & out_ready;

  assign res_ready = res_to_half | ~beat_valid;

  // Track the beat and the job it ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid <= 1'b0;
      beat_valid <= 1'b0;
      out_slot   <= 1'b0;
      out_done   <= 2'b00;
    end else begin
      out_done <= out_done & ~slot_accept;
      if (out_fire) begin
        beat_valid <= 1'b0;
      end
      if (res_fire) begin
        half_valid <= res_to_half;
        if (!res_to_half) begin
          beat_valid <= 1'b1;
        end
      end
      if (out_fire && beat_last) begin
        out_done[out_slot] <= 1'b1;
        out_slot <= ~out_slot;
      end
    end
  end

  // Pair the blocks, and send an odd last block alone
  always @(posedge clk) begin
    if (res_fire && res_to_half) begin
      half_q <= res_data;
    end
    if (res_fire && !res_to_half) begin
      beat_q    <= half_valid ? {res_data, half_q} : {{BLOCK_W{1'b0}}, res_data};
      beat_last <= res_last;
    end
  end

  assign eng_out_valid = beat_valid;
  assign eng_out_data = beat_q;

  // Completion in job order
  assign eng_done_valid = slot_valid[done_slot] & sha_done[done_slot] & out_done[done_slot];
  assign eng_done_tag = slot_tag[TAG_W*done_slot+:TAG_W];
  assign eng_done_iv = slot_iv[BLOCK_W*done_slot+:BLOCK_W];
  assign eng_done_icv = slot_icv[BLOCK_W*done_slot+:BLOCK_W];
  assign eng_done_icv_ok = slot_icv_ok[done_slot];

endmodule
