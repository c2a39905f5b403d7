// Egress back editor

module sk_frm_back #(
    parameter DIRECTION = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sac_bj_valid,
    output wire         frm_bj_ready,
    input  wire [  1:0] job_kind,
    input  wire [  7:0] job_rsn,
    input  wire [ 13:0] job_len,
    input  wire [ 13:0] job_text_len,
    input  wire         job_v6,
    input  wire [  6:0] job_hlen,
    input  wire [  7:0] job_tos,
    input  wire [ 11:0] job_sa,
    input  wire [ 15:0] job_ord,
    input  wire         job_tunnel,
    input  wire         job_outer_v6,
    input  wire         job_udp,
    input  wire         job_esn,
    input  wire         job_dscp_set,
    input  wire [ 31:0] job_spi,
    input  wire [ 63:0] job_seq,
    input  wire [511:0] job_tpl,
    input  wire         job_cbc,
    input  wire [  7:0] job_line,
    output wire         frm_rel_valid,
    output wire [  7:0] frm_rel_line,
    output wire         frm_disp_valid,
    output wire         frm_disp_pool,
    input  wire         frm_fe_tap_valid,
    input  wire [255:0] frm_fe_tdata,
    input  wire [ 31:0] frm_fe_tkeep,
    input  wire         frm_fe_tlast,
    input  wire         frm_fe_clear,
    input  wire         gcm_be_tvalid,
    output wire         frm_be_tready,
    input  wire [255:0] gcm_be_tdata,
    input  wire [ 31:0] gcm_be_tkeep,
    input  wire         gcm_be_tlast,
    input  wire         gcm_be_clear,
    input  wire [  1:0] gcm_be_kind,
    input  wire         gcm_tag_valid,
    output wire         frm_tag_ready,
    input  wire [127:0] gcm_tag,
    input  wire         cbh_pkt_valid,
    output wire         frm_pkt_ready,
    input  wire [127:0] cbh_pkt_iv,
    input  wire [127:0] cbh_pkt_icv,
    input  wire         cbh_be_tvalid,
    output wire         frm_pool_tready,
    input  wire [255:0] cbh_be_tdata,
    input  wire [ 31:0] cbh_be_tkeep,
    input  wire         cbh_be_tlast,
    input  wire         cbh_be_clear,
    input  wire [  1:0] cbh_be_kind,
    output wire         m_axis_pkt_tvalid,
    input  wire         m_axis_pkt_tready,
    output wire [255:0] m_axis_pkt_tdata,
    output wire [ 31:0] m_axis_pkt_tkeep,
    output wire         m_axis_pkt_tlast,
    output wire [ 31:0] m_axis_pkt_tuser,
    output wire         frm_rec_valid,
    input  wire         evt_rec_ready,
    output wire [ 63:0] frm_rec_data
);

  `include "sk_defs.vh"

  // Size the slots, hold buffer and queues
  localparam SLOT_W = 8;
  localparam SLOTS = 256;
  localparam HOLD_DEPTH = 1024;
  localparam HOLD_ADDR_W = 10;
  localparam HOLD_BANKS = 8;
  localparam HDR_DEPTH = 8;
  localparam BODY_DEPTH = 8;
  localparam REC_DEPTH = 8;
  localparam DISP_DEPTH = 32;
  localparam TAGWAIT_DEPTH = 16;
  localparam CLEAR_W = 320;
  localparam TPL_W = 352;
  localparam PREFIX_W = 576;

  // Stop the stream early enough that items still in the sum pipeline find room in the tag queue
  localparam SUM_STAGES = 8;
  localparam TAGWAIT_LIMIT = TAGWAIT_DEPTH - SUM_STAGES;

  // Lay out the job word
  localparam JOB_TPL_LSB = 0;
  localparam JOB_SPI_LSB = JOB_TPL_LSB + TPL_W;
  localparam JOB_SEQ_LSB = JOB_SPI_LSB + 32;
  localparam JOB_KIND_LSB = JOB_SEQ_LSB + 64;
  localparam JOB_RSN_LSB = JOB_KIND_LSB + 2;
  localparam JOB_LEN_LSB = JOB_RSN_LSB + 8;
  localparam JOB_TEXT_LSB = JOB_LEN_LSB + 14;
  localparam JOB_TOS_LSB = JOB_TEXT_LSB + 14;
  localparam JOB_SA_LSB = JOB_TOS_LSB + 8;
  localparam JOB_ORD_LSB = JOB_SA_LSB + 12;
  localparam JOB_FLAG_LSB = JOB_ORD_LSB + 16;
  localparam JOB_W = JOB_FLAG_LSB + 5;

  localparam FLAG_V6 = 0;
  localparam FLAG_TUNNEL = 1;
  localparam FLAG_OUTER_V6 = 2;
  localparam FLAG_UDP = 3;
  localparam FLAG_DSCP_SET = 4;

  // Lay out the header entry
  localparam HE_PREFIX_LSB = 0;
  localparam HE_ICV_LSB = HE_PREFIX_LSB + PREFIX_W;
  localparam HE_USER_LSB = HE_ICV_LSB + 128;
  localparam HE_END_LSB = HE_USER_LSB + 32;
  localparam HE_POS_LSB = HE_END_LSB + 9;
  localparam HE_LAST_LSB = HE_POS_LSB + 3;
  localparam HE_SHIFT_LSB = HE_LAST_LSB + 5;
  localparam HE_FLAG_LSB = HE_SHIFT_LSB + 3;
  localparam HE_W = HE_FLAG_LSB + 6;

  localparam HF_EXC = 0;
  localparam HF_H2 = 1;
  localparam HF_V4 = 2;
  localparam HF_UDP6 = 3;
  localparam HF_EXTRA = 4;
  localparam HF_TAIL = 5;

  integer k;
  integer m;

  reg running;
  wire plan_go;
  wire rd_go;
  wire [JOB_W-1:0] job_rd_p1;
  wire [CLEAR_W-1:0] clear_p1;
  wire [127:0] tag_p1;
  wire [255:0] hold_rd_data;
  wire tagwait_in_ready;
  wire hdr_in_ready;
  wire csum_in_ready;
  wire rdcmd_in_ready;
  wire rec_in_ready;
  wire body_in_ready;

  // Merge the GCM stream and the pool at item boundaries
  wire job_pool = job_cbc && (job_kind == SK_KIND_PROCESS);
  wire [JOB_W-1:0] job_word = {
    job_dscp_set,
    job_udp,
    job_outer_v6,
    job_tunnel,
    job_v6,
    job_ord,
    job_sa,
    job_tos,
    job_text_len,
    job_len,
    job_rsn,
    job_kind,
    job_seq,
    job_spi,
    job_tpl[TPL_W-1:0]
  };

  reg [HOLD_ADDR_W:0] hold_used;
  reg [HOLD_ADDR_W-1:0] hold_wr_ptr;
  reg [HOLD_ADDR_W-1:0] hold_rd_ptr;
  wire hold_wr_ready;
  wire [4:0] tagwait_count;
  wire hold_room = (hold_used != HOLD_DEPTH[HOLD_ADDR_W:0]);
  wire tag_room = (tagwait_count < TAGWAIT_LIMIT[4:0]);

  wire in_fire;
  wire [255:0] in_data;
  wire [31:0] in_keep;
  wire in_last;
  wire in_clear;
  wire [1:0] in_kind;
  wire in_pool;
  wire [SLOT_W-1:0] item_slot;
  wire [SLOT_W-1:0] plan_slot;
  wire plan_pool_p1;
  wire [127:0] pool_iv_p1;
  wire [127:0] pool_icv_p1;
  wire [CLEAR_W-1:0] pool_hdr_p1;
  reg pool_done;

  sk_frm_back_merge #(
      .JOB_W  (JOB_W),
      .CLEAR_W(CLEAR_W)
  ) u_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .sac_bj_valid    (sac_bj_valid),
      .frm_bj_ready    (frm_bj_ready),
      .job_pool        (job_pool),
      .job_word        (job_word),
      .job_line        (job_line),
      .pool_done       (pool_done),
      .frm_rel_valid   (frm_rel_valid),
      .frm_rel_line    (frm_rel_line),
      .frm_fe_tap_valid(frm_fe_tap_valid),
      .frm_fe_tdata    (frm_fe_tdata),
      .frm_fe_tkeep    (frm_fe_tkeep),
      .frm_fe_tlast    (frm_fe_tlast),
      .frm_fe_clear    (frm_fe_clear),
      .gcm_be_tvalid   (gcm_be_tvalid),
      .frm_be_tready   (frm_be_tready),
      .gcm_be_tdata    (gcm_be_tdata),
      .gcm_be_tkeep    (gcm_be_tkeep),
      .gcm_be_tlast    (gcm_be_tlast),
      .gcm_be_clear    (gcm_be_clear),
      .gcm_be_kind     (gcm_be_kind),
      .cbh_pkt_valid   (cbh_pkt_valid),
      .frm_pkt_ready   (frm_pkt_ready),
      .cbh_pkt_iv      (cbh_pkt_iv),
      .cbh_pkt_icv     (cbh_pkt_icv),
      .cbh_be_tvalid   (cbh_be_tvalid),
      .frm_pool_tready (frm_pool_tready),
      .cbh_be_tdata    (cbh_be_tdata),
      .cbh_be_tkeep    (cbh_be_tkeep),
      .cbh_be_tlast    (cbh_be_tlast),
      .cbh_be_clear    (cbh_be_clear),
      .cbh_be_kind     (cbh_be_kind),
      .hold_ok         (running && hold_room && hold_wr_ready),
      .tag_room        (tag_room),
      .in_fire         (in_fire),
      .in_data         (in_data),
      .in_keep         (in_keep),
      .in_last         (in_last),
      .in_clear        (in_clear),
      .in_kind         (in_kind),
      .in_pool         (in_pool),
      .item_slot       (item_slot),
      .plan_go         (plan_go),
      .plan_slot       (plan_slot),
      .plan_pool_p1    (plan_pool_p1),
      .job_rd_p1       (job_rd_p1),
      .pool_iv_p1      (pool_iv_p1),
      .pool_icv_p1     (pool_icv_p1),
      .pool_hdr_p1     (pool_hdr_p1)
  );

  // Take merged beats into the hold buffer. A stored packet can always leave, so a partly stored
  // packet never blocks the one ahead of it.
  reg in_first_data;
  reg in_clear_seen;
  reg [255:0] clear_stage;
  wire in_data_beat = in_fire && !in_clear;
  wire hold_wr = in_data_beat && (in_kind != SK_KIND_DROP);
  wire clear_wr = in_fire && in_clear;
  reg [255:0] in_keep_mask;
  wire [255:0] in_data_masked = in_data & in_keep_mask;

  // An IPv6 header arrives as two clear beats, the second holding bytes 32 to 39
  wire [CLEAR_W-1:0] clear_word = in_clear_seen ? {in_data_masked[CLEAR_W-257:0], clear_stage} :
      {{(CLEAR_W - 256) {1'b0}}, in_data_masked};

  // Expand tkeep to a bit mask
  always @(*) begin
    for (k = 0; k < 32; k = k + 1) begin
      in_keep_mask[8*k+:8] = {8{in_keep[k]}};
    end
  end

  // Advance the input state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running       <= 1'b0;
      in_first_data <= 1'b1;
      in_clear_seen <= 1'b0;
      hold_wr_ptr   <= {HOLD_ADDR_W{1'b0}};
    end else begin
      running <= 1'b1;
      if (in_fire) begin
        in_clear_seen <= in_clear && !in_last;
      end
      if (in_data_beat) begin
        in_first_data <= in_last;
      end
      if (hold_wr) begin
        hold_wr_ptr <= hold_wr_ptr + 1'b1;
      end
    end
  end

  // Hold packets until they leave
  sk_bank_ram #(
      .DEPTH (HOLD_DEPTH),
      .WIDTH (256),
      .BANKS (HOLD_BANKS),
      .ADDR_W(HOLD_ADDR_W)
  ) u_hold (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(hold_wr),
      .wr_ready(hold_wr_ready),
      .wr_addr (hold_wr_ptr),
      .wr_data (in_data_masked),
      .rd_valid(rd_go),
      .rd_addr (hold_rd_ptr),
      .rd_data (hold_rd_data)
  );

  // Keep the transport header by slot
  sk_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH (CLEAR_W),
      .ADDR_W(SLOT_W)
  ) u_clear_ram (
      .clk    (clk),
      .wr_en  (clear_wr),
      .wr_addr(item_slot),
      .wr_data(clear_word),
      .rd_en  (plan_go),
      .rd_addr(plan_slot),
      .rd_data(clear_p1)
  );

  // Sum the item in 16-bit words for the IPv6 UDP checksum
  reg              sum_valid_s1;
  reg              sum_first_s1;
  reg              sum_last_s1;
  reg              sum_proc_s1;
  reg              sum_pool_s1;
  reg [SLOT_W-1:0] sum_slot_s1;
  reg [     255:0] sum_data_s1;
  reg [      16:0] sum_s2         [      0:7];
  reg [      17:0] sum_s3         [      0:3];
  reg [      18:0] sum_s4         [      0:1];
  reg [      19:0] sum_s5;
  reg [      31:0] sum_acc_s6;
  reg [      16:0] sum_fold_s7;
  reg [      15:0] sum_final_s8;
  reg [       5:2] sum_valid_pipe;
  reg [       5:2] sum_first_pipe;
  reg [       8:2] sum_last_pipe;
  reg [       8:2] sum_proc_pipe;
  reg [       8:2] sum_pool_pipe;
  reg [SLOT_W-1:0] sum_slot_pipe  [      2:8];
  reg [      15:0] sum_mem        [0:SLOTS-1];

  // Track valid and last through the sum stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s1   <= 1'b0;
      sum_valid_pipe <= 4'd0;
      sum_last_pipe  <= 7'd0;
    end else begin
      sum_valid_s1   <= in_data_beat;
      sum_valid_pipe <= {sum_valid_pipe[4:2], sum_valid_s1};
      sum_last_pipe  <= {sum_last_pipe[7:2], sum_valid_s1 && sum_last_s1};
    end
  end

  // Stage the beat and its item fields
  always @(posedge clk) begin
    if (clear_wr && !in_clear_seen) begin
      clear_stage <= in_data_masked;
    end
    if (in_data_beat) begin
      sum_first_s1 <= in_first_data;
      sum_last_s1  <= in_last;
      sum_proc_s1  <= (in_kind == SK_KIND_PROCESS);
      sum_pool_s1  <= in_pool;
      sum_slot_s1  <= item_slot;
      sum_data_s1  <= in_data_masked;
    end
    sum_first_pipe   <= {sum_first_pipe[4:2], sum_first_s1};
    sum_proc_pipe    <= {sum_proc_pipe[7:2], sum_proc_s1};
    sum_pool_pipe    <= {sum_pool_pipe[7:2], sum_pool_s1};
    sum_slot_pipe[2] <= sum_slot_s1;
    for (m = 3; m <= 8; m = m + 1) begin
      sum_slot_pipe[m] <= sum_slot_pipe[m-1];
    end

    // Reduce one beat
    for (m = 0; m < 8; m = m + 1) begin
      sum_s2[m] <= {1'b0, sum_data_s1[32*m+:8], sum_data_s1[32*m+8+:8]} +
          {1'b0, sum_data_s1[32*m+16+:8], sum_data_s1[32*m+24+:8]};
    end
    for (m = 0; m < 4; m = m + 1) begin
      sum_s3[m] <= {1'b0, sum_s2[2*m]} + {1'b0, sum_s2[2*m+1]};
    end
    for (m = 0; m < 2; m = m + 1) begin
      sum_s4[m] <= {1'b0, sum_s3[2*m]} + {1'b0, sum_s3[2*m+1]};
    end
    sum_s5 <= {1'b0, sum_s4[0]} + {1'b0, sum_s4[1]};

    // Accumulate the beats of one item
    if (sum_valid_pipe[5]) begin
      sum_acc_s6 <= (sum_first_pipe[5] ? 32'd0 : sum_acc_s6) + {12'd0, sum_s5};
    end
    sum_fold_s7  <= {1'b0, sum_acc_s6[15:0]} + {1'b0, sum_acc_s6[31:16]};
    sum_final_s8 <= sum_fold_s7[15:0] + {15'd0, sum_fold_s7[16]};

    if (sum_last_pipe[8]) begin
      sum_mem[sum_slot_pipe[8]] <= sum_final_s8;
    end
  end

  // Hand GCM process items to the tag channel after their sum is stored. Pool items brought their
  // ICV with them.
  wire              sum_end_s8 = sum_last_pipe[8];
  wire              tagwait_push = sum_end_s8 && sum_proc_pipe[8] && !sum_pool_pipe[8];
  wire              tagwait_valid;
  wire [SLOT_W-1:0] tagwait_slot;
  wire              tag_fire = gcm_tag_valid && frm_tag_ready;

  assign frm_tag_ready = running && tagwait_valid;

  sk_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(TAGWAIT_DEPTH),
      .CNT_W(5)
  ) u_tagwait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tagwait_push),
      .in_ready (tagwait_in_ready),
      .in_data  (sum_slot_pipe[8]),
      .out_valid(tagwait_valid),
      .out_ready(tag_fire),
      .out_data (tagwait_slot),
      .count    (tagwait_count)
  );

  // Keep tags by slot
  sk_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH (128),
      .ADDR_W(SLOT_W)
  ) u_tag_ram (
      .clk    (clk),
      .wr_en  (tag_fire),
      .wr_addr(tagwait_slot),
      .wr_data(gcm_tag),
      .rd_en  (plan_go),
      .rd_addr(plan_slot),
      .rd_data(tag_p1)
  );

  // Mark slots whose item and tag are both in
  reg [SLOTS-1:0] done_bits;
  wire [SLOTS-1:0] done_set_item = {{(SLOTS - 1) {1'b0}}, sum_end_s8 && !tagwait_push} <<
      sum_slot_pipe[8];
  wire [SLOTS-1:0] done_set_tag = {{(SLOTS - 1) {1'b0}}, tag_fire} << tagwait_slot;
  wire [SLOTS-1:0] done_clear = {{(SLOTS - 1) {1'b0}}, plan_go} << plan_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_bits <= {SLOTS{1'b0}};
    end else begin
      done_bits <= (done_bits | done_set_item | done_set_tag) & ~done_clear;
    end
  end

  // Plan one job per cycle while the queues have room for it. Every planned job takes a credit in
  // every queue, drops included, which keeps the check to two compares.
  wire        item_valid_r2;
  wire        hdr_push;
  wire        rec_push;
  wire [ 3:0] hdr_count;
  wire [ 3:0] rec_count;
  reg         plan_valid_p1;
  reg  [15:0] dsum_p1;
  wire [ 5:0] disp_count;
  wire [ 1:0] plan_inflight = {1'b0, plan_valid_p1} + {1'b0, item_valid_r2};
  assign plan_go = running && done_bits[plan_slot] &&
      (({1'b0, hdr_count} + {3'b000, plan_inflight}) < HDR_DEPTH) &&
      (({1'b0, rec_count} + {3'b000, plan_inflight}) < REC_DEPTH) &&
      (({1'b0, disp_count} + {5'd0, plan_inflight}) < DISP_DEPTH);

  // Track the planned job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_p1 <= 1'b0;
    end else begin
      plan_valid_p1 <= plan_go;
    end
  end

  // Read the item sum with the job
  always @(posedge clk) begin
    if (plan_go) begin
      dsum_p1 <= sum_mem[plan_slot];
    end
  end

  // Build headers and records
  wire [PREFIX_W-1:0] hdr_prefix_r2;
  wire [       127:0] hdr_icv_r2;
  wire [        31:0] hdr_user_r2;
  wire                hdr_exc_r2;
  wire                hdr_h2_r2;
  wire [         2:0] hdr_shift_r2;
  wire                hdr_v4_r2;
  wire                hdr_udp6_r2;
  wire [         8:0] hdr_last_beat_r2;
  wire [         2:0] hdr_icv_pos_r2;
  wire                hdr_extra_r2;
  wire                hdr_tail_r2;
  wire [         4:0] hdr_last_bytes_r2;
  wire [        63:0] rec_data_r2;
  wire                csum_push;
  wire [        15:0] csum_ip_r10;
  wire [        15:0] csum_udp_r10;

  sk_frm_back_hdr #(
      .DIRECTION(DIRECTION)
  ) u_hdr (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid_p1     (plan_valid_p1),
      .job_kind_p1      (job_rd_p1[JOB_KIND_LSB+:2]),
      .job_rsn_p1       (job_rd_p1[JOB_RSN_LSB+:8]),
      .job_len_p1       (job_rd_p1[JOB_LEN_LSB+:14]),
      .job_text_len_p1  (job_rd_p1[JOB_TEXT_LSB+:14]),
      .job_v6_p1        (job_rd_p1[JOB_FLAG_LSB+FLAG_V6]),
      .job_tos_p1       (job_rd_p1[JOB_TOS_LSB+:8]),
      .job_sa_p1        (job_rd_p1[JOB_SA_LSB+:12]),
      .job_ord_p1       (job_rd_p1[JOB_ORD_LSB+:16]),
      .job_tunnel_p1    (job_rd_p1[JOB_FLAG_LSB+FLAG_TUNNEL]),
      .job_outer_v6_p1  (job_rd_p1[JOB_FLAG_LSB+FLAG_OUTER_V6]),
      .job_udp_p1       (job_rd_p1[JOB_FLAG_LSB+FLAG_UDP]),
      .job_dscp_set_p1  (job_rd_p1[JOB_FLAG_LSB+FLAG_DSCP_SET]),
      .job_spi_p1       (job_rd_p1[JOB_SPI_LSB+:32]),
      .job_seq_p1       (job_rd_p1[JOB_SEQ_LSB+:64]),
      .job_tpl_p1       (job_rd_p1[JOB_TPL_LSB+:TPL_W]),
      .job_cbc_p1       (plan_pool_p1),
      .clear_p1         (plan_pool_p1 ? pool_hdr_p1 : clear_p1),
      .tag_p1           (plan_pool_p1 ? pool_icv_p1 : tag_p1),
      .iv_p1            (pool_iv_p1),
      .dsum_p1          (dsum_p1),
      .item_valid_r2    (item_valid_r2),
      .hdr_valid_r2     (hdr_push),
      .hdr_prefix_r2    (hdr_prefix_r2),
      .hdr_icv_r2       (hdr_icv_r2),
      .hdr_user_r2      (hdr_user_r2),
      .hdr_exc_r2       (hdr_exc_r2),
      .hdr_h2_r2        (hdr_h2_r2),
      .hdr_shift_r2     (hdr_shift_r2),
      .hdr_v4_r2        (hdr_v4_r2),
      .hdr_udp6_r2      (hdr_udp6_r2),
      .hdr_last_beat_r2 (hdr_last_beat_r2),
      .hdr_icv_pos_r2   (hdr_icv_pos_r2),
      .hdr_extra_r2     (hdr_extra_r2),
      .hdr_tail_r2      (hdr_tail_r2),
      .hdr_last_bytes_r2(hdr_last_bytes_r2),
      .rec_valid_r2     (rec_push),
      .rec_data_r2      (rec_data_r2),
      .csum_valid_r10   (csum_push),
      .csum_ip_r10      (csum_ip_r10),
      .csum_udp_r10     (csum_udp_r10)
  );

  // Queue headers, checksums, read commands and records
  wire [HE_W-1:0] hdr_entry_r2 = {
    hdr_tail_r2,
    hdr_extra_r2,
    hdr_udp6_r2,
    hdr_v4_r2,
    hdr_h2_r2,
    hdr_exc_r2,
    hdr_shift_r2,
    hdr_last_bytes_r2,
    hdr_icv_pos_r2,
    hdr_last_beat_r2,
    hdr_user_r2,
    hdr_icv_r2,
    hdr_prefix_r2
  };
  wire [HE_W-1:0] hdr_head;
  wire hdr_valid;
  wire hdr_pop;
  wire [31:0] csum_head;
  wire csum_valid;
  wire [3:0] csum_count;
  wire [8:0] rdcmd_last_beat;
  wire rdcmd_valid;
  wire rdcmd_pop;
  wire [3:0] rdcmd_count;

  sk_fifo #(
      .WIDTH(HE_W),
      .DEPTH(HDR_DEPTH),
      .CNT_W(4)
  ) u_hdr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hdr_push),
      .in_ready (hdr_in_ready),
      .in_data  (hdr_entry_r2),
      .out_valid(hdr_valid),
      .out_ready(hdr_pop),
      .out_data (hdr_head),
      .count    (hdr_count)
  );

  sk_fifo #(
      .WIDTH(32),
      .DEPTH(HDR_DEPTH),
      .CNT_W(4)
  ) u_csum_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (csum_push),
      .in_ready (csum_in_ready),
      .in_data  ({csum_udp_r10, csum_ip_r10}),
      .out_valid(csum_valid),
      .out_ready(hdr_pop),
      .out_data (csum_head),
      .count    (csum_count)
  );

  sk_fifo #(
      .WIDTH(9),
      .DEPTH(HDR_DEPTH),
      .CNT_W(4)
  ) u_rdcmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hdr_push),
      .in_ready (rdcmd_in_ready),
      .in_data  (hdr_last_beat_r2),
      .out_valid(rdcmd_valid),
      .out_ready(rdcmd_pop),
      .out_data (rdcmd_last_beat),
      .count    (rdcmd_count)
  );

  sk_fifo #(
      .WIDTH(64),
      .DEPTH(REC_DEPTH),
      .CNT_W(4)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_push),
      .in_ready (rec_in_ready),
      .in_data  (rec_data_r2),
      .out_valid(frm_rec_valid),
      .out_ready(evt_rec_ready),
      .out_data (frm_rec_data),
      .count    (rec_count)
  );

  // Read held beats ahead of the realigner
  reg  [  8:0] rd_beat;
  reg          rd_valid_d1;
  reg          rd_valid_d2;
  wire [  3:0] body_count;
  wire         body_valid;
  wire         body_pop;
  wire [255:0] body_data;
  wire [  1:0] rd_inflight = {1'b0, rd_valid_d1} + {1'b0, rd_valid_d2};
  assign rd_go = rdcmd_valid && (({1'b0, body_count} + {3'b000, rd_inflight}) < BODY_DEPTH);

  assign rdcmd_pop = rd_go && (rd_beat == rdcmd_last_beat);

  // Advance the read pointer and the hold count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat     <= 9'd0;
      rd_valid_d1 <= 1'b0;
      rd_valid_d2 <= 1'b0;
      hold_rd_ptr <= {HOLD_ADDR_W{1'b0}};
      hold_used   <= {(HOLD_ADDR_W + 1) {1'b0}};
    end else begin
      rd_valid_d1 <= rd_go;
      rd_valid_d2 <= rd_valid_d1;
      if (rd_go) begin
        hold_rd_ptr <= hold_rd_ptr + 1'b1;
        rd_beat     <= rdcmd_pop ? 9'd0 : rd_beat + 9'd1;
      end
      if (hold_wr && !rd_go) begin
        hold_used <= hold_used + 1'b1;
      end else if (rd_go && !hold_wr) begin
        hold_used <= hold_used - 1'b1;
      end
    end
  end

  // Buffer read beats for the realigner
  sk_fifo #(
      .WIDTH(256),
      .DEPTH(BODY_DEPTH),
      .CNT_W(4)
  ) u_body_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid_d2),
      .in_ready (body_in_ready),
      .in_data  (hold_rd_data),
      .out_valid(body_valid),
      .out_ready(body_pop),
      .out_data (body_data),
      .count    (body_count)
  );

  // Emit packets
  sk_frm_back_emit u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .hdr_valid        (hdr_valid),
      .hdr_pop          (hdr_pop),
      .hdr_prefix       (hdr_head[HE_PREFIX_LSB+:PREFIX_W]),
      .hdr_icv          (hdr_head[HE_ICV_LSB+:128]),
      .hdr_user         (hdr_head[HE_USER_LSB+:32]),
      .hdr_exc          (hdr_head[HE_FLAG_LSB+HF_EXC]),
      .hdr_h2           (hdr_head[HE_FLAG_LSB+HF_H2]),
      .hdr_shift        (hdr_head[HE_SHIFT_LSB+:3]),
      .hdr_v4           (hdr_head[HE_FLAG_LSB+HF_V4]),
      .hdr_udp6         (hdr_head[HE_FLAG_LSB+HF_UDP6]),
      .hdr_last_beat    (hdr_head[HE_END_LSB+:9]),
      .hdr_icv_pos      (hdr_head[HE_POS_LSB+:3]),
      .hdr_extra        (hdr_head[HE_FLAG_LSB+HF_EXTRA]),
      .hdr_tail         (hdr_head[HE_FLAG_LSB+HF_TAIL]),
      .hdr_last_bytes   (hdr_head[HE_LAST_LSB+:5]),
      .csum_valid       (csum_valid),
      .csum_ip          (csum_head[15:0]),
      .csum_udp         (csum_head[31:16]),
      .body_valid       (body_valid),
      .body_pop         (body_pop),
      .body_data        (body_data),
      .m_axis_pkt_tvalid(m_axis_pkt_tvalid),
      .m_axis_pkt_tready(m_axis_pkt_tready),
      .m_axis_pkt_tdata (m_axis_pkt_tdata),
      .m_axis_pkt_tkeep (m_axis_pkt_tkeep),
      .m_axis_pkt_tlast (m_axis_pkt_tlast),
      .m_axis_pkt_tuser (m_axis_pkt_tuser)
  );

  // Release a pool packet once its last beat is taken. Every header entry leaves as exactly one
  // packet, so one flag per entry marks the packets whose line is still counted.
  reg  pool_r2;
  wire pool_flag_in_ready;
  wire pool_flag_valid;
  wire pool_flag;
  wire [4:0] pool_flag_count;
  wire pkt_end = m_axis_pkt_tvalid && m_axis_pkt_tready && m_axis_pkt_tlast;

  sk_fifo #(
      .WIDTH(1),
      .DEPTH(2 * HDR_DEPTH),
      .CNT_W(5)
  ) u_pool_flags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hdr_push),
      .in_ready (pool_flag_in_ready),
      .in_data  (pool_r2),
      .out_valid(pool_flag_valid),
      .out_ready(pkt_end),
      .out_data (pool_flag),
      .count    (pool_flag_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_r2   <= 1'b0;
      pool_done <= 1'b0;
    end else begin
      pool_r2   <= plan_pool_p1;
      pool_done <= pkt_end && pool_flag;
    end
  end

  // Report each job's disposition in order, marked by path
  sk_frm_back_disp #(
      .DEPTH(DISP_DEPTH),
      .CNT_W(6)
  ) u_disp (
      .clk           (clk),
      .rst_n         (rst_n),
      .item_valid    (item_valid_r2),
      .item_pool     (pool_r2),
      .item_pkt      (hdr_push),
      .item_rec      (rec_push),
      .item_count    (disp_count),
      .pkt_end       (pkt_end),
      .rec_take      (frm_rec_valid && evt_rec_ready),
      .frm_disp_valid(frm_disp_valid),
      .frm_disp_pool (frm_disp_pool)
  );

  // Sink the fields the egress editor ignores
  wire unused_ok = &{
    1'b0,
    job_hlen,
    job_esn,
    job_tpl[511:TPL_W],
    csum_count,
    rdcmd_count,
    tagwait_in_ready,
    hdr_in_ready,
    csum_in_ready,
    rdcmd_in_ready,
    rec_in_ready,
    body_in_ready,
    pool_flag_in_ready,
    pool_flag_valid,
    pool_flag_count
  };

endmodule
