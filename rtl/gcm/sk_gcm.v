// GCM datapath

module sk_gcm #(
    parameter DIRECTION = 0
) (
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
    input  wire          frm_fe_tvalid,
    output wire          gcm_fe_tready,
    input  wire [ 255:0] frm_fe_tdata,
    input  wire [  31:0] frm_fe_tkeep,
    input  wire          frm_fe_tlast,
    input  wire          frm_fe_clear,
    input  wire [   1:0] frm_fe_kind,
    output wire          gcm_be_tvalid,
    input  wire          frm_be_tready,
    output wire [ 255:0] gcm_be_tdata,
    output wire [  31:0] gcm_be_tkeep,
    output wire          gcm_be_tlast,
    output wire          gcm_be_clear,
    output wire [   1:0] gcm_be_kind,
    input  wire          frm_icv_valid,
    output wire          gcm_icv_ready,
    input  wire [ 127:0] frm_icv,
    output wire          gcm_tag_valid,
    input  wire          frm_tag_ready,
    output wire [ 127:0] gcm_tag,
    output wire          gcm_tag_ok
);

  `include "sk_defs.vh"
  `include "sk_gcm_defs.vh"
  `include "sk_aes_func.vh"

  localparam BLOCK_W = SK_GCM_BLOCK_W;
  localparam [SK_GCM_KS_CNT_W-1:0] KS_CREDITS = SK_GCM_KS_DEPTH[SK_GCM_KS_CNT_W-1:0];
  localparam [SK_GCM_PKT_CNT_W-1:0] PKT_CREDITS = SK_GCM_PKT_DEPTH[SK_GCM_PKT_CNT_W-1:0];

  reg                         active_q;
  reg  [ SK_GCM_KS_CNT_W-1:0] ks_credit_q;
  reg  [SK_GCM_PKT_CNT_W-1:0] pkt_credit_q;

  // Counter issue
  wire                        job_take;
  wire                        issue_text_slot;
  wire                        issue_valid;
  wire                        issue_load;
  wire                        issue_text;
  wire                        issue_j0_high;
  wire                        issue_j0_low;
  wire [         BLOCK_W-1:0] issue_block0;
  wire [         BLOCK_W-1:0] issue_block1;
  wire                        issue_key256;
  wire [     SK_GCM_RK_W-1:0] issue_round_keys;
  wire                        meta_push;
  wire [        SK_LEN_W-1:0] meta_text_len;
  wire                        meta_esn;
  wire [         BLOCK_W-1:0] meta_h;
  wire [         BLOCK_W-1:0] meta_h2;
  wire [         BLOCK_W-1:0] meta_aad_hash;

  // Keystream
  wire                        aes_valid;
  wire                        aes_text;
  wire                        aes_j0_high;
  wire                        aes_j0_low;
  wire [         BLOCK_W-1:0] aes_block0;
  wire [         BLOCK_W-1:0] aes_block1;
  wire                        ks_push;
  wire                        ks_in_ready;
  wire [       SK_DATA_W-1:0] ks_in_data;
  wire                        ks_valid;
  wire                        ks_pop;
  wire [       SK_DATA_W-1:0] ks_data;
  wire [ SK_GCM_KS_CNT_W-1:0] ks_count;

  // Per-packet queues
  wire                        j0_push;
  wire                        j0_in_ready;
  wire [         BLOCK_W-1:0] j0_in_data;
  wire                        j0_valid;
  wire                        j0_pop;
  wire [         BLOCK_W-1:0] j0_data;
  wire [SK_GCM_PKT_CNT_W-1:0] j0_count;
  wire                        len_in_ready;
  wire                        len_valid;
  wire                        len_pop;
  wire [        SK_LEN_W-1:0] len_data;
  wire [SK_GCM_PKT_CNT_W-1:0] len_count;
  wire                        meta_in_ready;
  wire [   SK_GCM_META_W-1:0] meta_in_data;
  wire                        meta_valid;
  wire                        meta_pop;
  wire [   SK_GCM_META_W-1:0] meta_data;
  wire [SK_GCM_PKT_CNT_W-1:0] meta_count;
  wire                        tag_push;
  wire                        tag_in_ready;
  wire [         BLOCK_W-1:0] tag_in_data;
  wire                        tag_pop;
  wire [SK_GCM_PKT_CNT_W-1:0] tag_count;

  // GHASH tap
  wire                        tap_valid;
  wire [       SK_DATA_W-1:0] tap_data;
  wire                        tap_first;
  wire                        tap_last;
  wire                        tap_upper;

  // Open the ports one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Count keystream and packet credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ks_credit_q  <= KS_CREDITS;
      pkt_credit_q <= PKT_CREDITS;
    end else begin
      if (issue_text_slot & ~ks_pop) begin
        ks_credit_q <= ks_credit_q - 1'b1;
      end else if (ks_pop & ~issue_text_slot) begin
        ks_credit_q <= ks_credit_q + 1'b1;
      end
      if (job_take & ~tag_pop) begin
        pkt_credit_q <= pkt_credit_q - 1'b1;
      end else if (tag_pop & ~job_take) begin
        pkt_credit_q <= pkt_credit_q + 1'b1;
      end
    end
  end

  sk_gcm_ctr u_ctr (
      .clk             (clk),
      .rst_n           (rst_n),
      .sac_kj_valid    (sac_kj_valid),
      .gcm_kj_ready    (gcm_kj_ready),
      .job_rk          (job_rk),
      .job_key256      (job_key256),
      .job_salt        (job_salt),
      .job_seq         (job_seq),
      .job_iv          (job_iv),
      .job_spi         (job_spi),
      .job_esn         (job_esn),
      .job_h           (job_h),
      .job_h2          (job_h2),
      .job_text_len    (job_text_len),
      .job_credit_ok   (active_q && pkt_credit_q != {SK_GCM_PKT_CNT_W{1'b0}}),
      .ks_credit_ok    (ks_credit_q != {SK_GCM_KS_CNT_W{1'b0}}),
      .job_take        (job_take),
      .issue_text_slot (issue_text_slot),
      .issue_valid     (issue_valid),
      .issue_load      (issue_load),
      .issue_text      (issue_text),
      .issue_j0_high   (issue_j0_high),
      .issue_j0_low    (issue_j0_low),
      .issue_block0    (issue_block0),
      .issue_block1    (issue_block1),
      .issue_key256    (issue_key256),
      .issue_round_keys(issue_round_keys),
      .meta_valid      (meta_push),
      .meta_text_len   (meta_text_len),
      .meta_esn        (meta_esn),
      .meta_h          (meta_h),
      .meta_h2         (meta_h2),
      .meta_aad_hash   (meta_aad_hash)
  );

  sk_gcm_aes u_aes (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (issue_valid),
      .in_load      (issue_load),
      .in_text      (issue_text),
      .in_j0_high   (issue_j0_high),
      .in_j0_low    (issue_j0_low),
      .in_block0    (issue_block0),
      .in_block1    (issue_block1),
      .in_key256    (issue_key256),
      .in_round_keys(issue_round_keys),
      .out_valid    (aes_valid),
      .out_text     (aes_text),
      .out_j0_high  (aes_j0_high),
      .out_j0_low   (aes_j0_low),
      .out_block0   (aes_block0),
      .out_block1   (aes_block1)
  );

  // Queue keystream in stream byte order
  assign ks_push = aes_text;
  assign ks_in_data = {sk_bswap128(aes_block1), sk_bswap128(aes_block0)};

  sk_gcm_rfifo #(
      .WIDTH (SK_DATA_W),
      .DEPTH (SK_GCM_KS_DEPTH),
      .ADDR_W(SK_GCM_KS_ADDR_W),
      .CNT_W (SK_GCM_KS_CNT_W)
  ) u_ks_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ks_push),
      .in_ready (ks_in_ready),
      .in_data  (ks_in_data),
      .out_valid(ks_valid),
      .out_ready(ks_pop),
      .out_data (ks_data),
      .count    (ks_count)
  );

  // Queue E(K, J0) per packet
  assign j0_push = aes_j0_high | aes_j0_low;
  assign j0_in_data = aes_j0_high ? aes_block1 : aes_block0;

  sk_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(SK_GCM_PKT_DEPTH),
      .CNT_W(SK_GCM_PKT_CNT_W)
  ) u_j0_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (j0_push),
      .in_ready (j0_in_ready),
      .in_data  (j0_in_data),
      .out_valid(j0_valid),
      .out_ready(j0_pop),
      .out_data (j0_data),
      .count    (j0_count)
  );

  // Queue text lengths for the XOR stage
  sk_fifo #(
      .WIDTH(SK_LEN_W),
      .DEPTH(SK_GCM_PKT_DEPTH),
      .CNT_W(SK_GCM_PKT_CNT_W)
  ) u_len_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_push),
      .in_ready (len_in_ready),
      .in_data  (meta_text_len),
      .out_valid(len_valid),
      .out_ready(len_pop),
      .out_data (len_data),
      .count    (len_count)
  );

  // Queue hash keys for GHASH
  assign meta_in_data = {meta_esn, meta_text_len, meta_aad_hash, meta_h2, meta_h};

  sk_gcm_rfifo #(
      .WIDTH (SK_GCM_META_W),
      .DEPTH (SK_GCM_PKT_DEPTH),
      .ADDR_W(SK_GCM_PKT_ADDR_W),
      .CNT_W (SK_GCM_PKT_CNT_W)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_push),
      .in_ready (meta_in_ready),
      .in_data  (meta_in_data),
      .out_valid(meta_valid),
      .out_ready(meta_pop),
      .out_data (meta_data),
      .count    (meta_count)
  );

  sk_gcm_xor #(
      .DIRECTION(DIRECTION)
  ) u_xor (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (active_q),
      .frm_fe_tvalid(frm_fe_tvalid),
      .gcm_fe_tready(gcm_fe_tready),
      .frm_fe_tdata (frm_fe_tdata),
      .frm_fe_tkeep (frm_fe_tkeep),
      .frm_fe_tlast (frm_fe_tlast),
      .frm_fe_clear (frm_fe_clear),
      .frm_fe_kind  (frm_fe_kind),
      .ks_valid     (ks_valid),
      .ks_ready     (ks_pop),
      .ks_data      (ks_data),
      .len_valid    (len_valid),
      .len_ready    (len_pop),
      .len_data     (len_data),
      .gcm_be_tvalid(gcm_be_tvalid),
      .frm_be_tready(frm_be_tready),
      .gcm_be_tdata (gcm_be_tdata),
      .gcm_be_tkeep (gcm_be_tkeep),
      .gcm_be_tlast (gcm_be_tlast),
      .gcm_be_clear (gcm_be_clear),
      .gcm_be_kind  (gcm_be_kind),
      .tap_valid    (tap_valid),
      .tap_data     (tap_data),
      .tap_first    (tap_first),
      .tap_last     (tap_last),
      .tap_upper    (tap_upper)
  );

  sk_gcm_ghash u_ghash (
      .clk          (clk),
      .rst_n        (rst_n),
      .tap_valid    (tap_valid),
      .tap_data     (tap_data),
      .tap_first    (tap_first),
      .tap_last     (tap_last),
      .tap_upper    (tap_upper),
      .meta_ready   (meta_pop),
      .meta_text_len(meta_data[SK_GCM_META_W-2-:SK_LEN_W]),
      .meta_esn     (meta_data[SK_GCM_META_W-1]),
      .meta_h       (meta_data[BLOCK_W-1:0]),
      .meta_h2      (meta_data[2*BLOCK_W-1:BLOCK_W]),
      .meta_aad_hash(meta_data[3*BLOCK_W-1:2*BLOCK_W]),
      .j0_ready     (j0_pop),
      .j0_data      (j0_data),
      .tag_valid    (tag_push),
      .tag_data     (tag_in_data)
  );

  // Queue tags for the back editor
  generate
    if (DIRECTION == 0) begin : gen_tag_out
      sk_fifo #(
          .WIDTH(BLOCK_W),
          .DEPTH(SK_GCM_PKT_DEPTH),
          .CNT_W(SK_GCM_PKT_CNT_W)
      ) u_tag_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (tag_push),
          .in_ready (tag_in_ready),
          .in_data  (tag_in_data),
          .out_valid(gcm_tag_valid),
          .out_ready(frm_tag_ready),
          .out_data (gcm_tag),
          .count    (tag_count)
      );

      assign gcm_tag_ok = 1'b0;
      assign gcm_icv_ready = 1'b0;

      wire unused_icv = &{1'b0, frm_icv_valid, frm_icv};
    end else begin : gen_tag_check
      // Queue computed tags and received ICVs apart, because an ICV can
      // arrive after the last text beat of its packet. A packet's ICV follows
      // its key job, so the packet credits bound both queues.
      wire                        calc_valid;
      wire                        calc_pop;
      wire [         BLOCK_W-1:0] calc_data;
      wire [SK_GCM_PKT_CNT_W-1:0] calc_count;
      wire                        icv_valid;
      wire                        icv_in_ready;
      wire [         BLOCK_W-1:0] icv_data;
      wire [SK_GCM_PKT_CNT_W-1:0] icv_count;
      wire                        ok_in_ready;
      wire [SK_GCM_PKT_CNT_W-1:0] ok_count;
      reg                         cmp_valid_q;
      reg                         cmp_ok_q;

      sk_fifo #(
          .WIDTH(BLOCK_W),
          .DEPTH(SK_GCM_PKT_DEPTH),
          .CNT_W(SK_GCM_PKT_CNT_W)
      ) u_calc_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (tag_push),
          .in_ready (tag_in_ready),
          .in_data  (tag_in_data),
          .out_valid(calc_valid),
          .out_ready(calc_pop),
          .out_data (calc_data),
          .count    (calc_count)
      );

      sk_fifo #(
          .WIDTH(BLOCK_W),
          .DEPTH(SK_GCM_PKT_DEPTH),
          .CNT_W(SK_GCM_PKT_CNT_W)
      ) u_icv_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (frm_icv_valid & active_q),
          .in_ready (icv_in_ready),
          .in_data  (frm_icv),
          .out_valid(icv_valid),
          .out_ready(calc_pop),
          .out_data (icv_data),
          .count    (icv_count)
      );

      assign gcm_icv_ready = active_q & icv_in_ready;

      // Compare all 128 bits once both are queued, then register
      assign calc_pop = calc_valid & icv_valid;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmp_valid_q <= 1'b0;
          cmp_ok_q    <= 1'b0;
        end else begin
          cmp_valid_q <= calc_pop;
          cmp_ok_q    <= calc_pop & ~|(calc_data ^ icv_data);
        end
      end

      sk_fifo #(
          .WIDTH(1),
          .DEPTH(SK_GCM_PKT_DEPTH),
          .CNT_W(SK_GCM_PKT_CNT_W)
      ) u_tag_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (cmp_valid_q),
          .in_ready (ok_in_ready),
          .in_data  (cmp_ok_q),
          .out_valid(gcm_tag_valid),
          .out_ready(frm_tag_ready),
          .out_data (gcm_tag_ok),
          .count    (ok_count)
      );

      assign gcm_tag   = {BLOCK_W{1'b0}};
      assign tag_count = calc_count;
    end
  endgenerate

  assign tag_pop = gcm_tag_valid & frm_tag_ready;

endmodule
