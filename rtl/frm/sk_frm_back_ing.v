// Ingress back editor

module sk_frm_back_ing (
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
    input  wire         job_udp,
    input  wire         job_esn,
    input  wire [ 63:0] job_seq,
    input  wire [  7:0] job_line,
    input  wire [ 15:0] job_nat_adj,
    input  wire         job_cbc,
    input  wire         gcm_be_tvalid,
    output wire         frm_be_tready,
    input  wire [255:0] gcm_be_tdata,
    input  wire [ 31:0] gcm_be_tkeep,
    input  wire         gcm_be_tlast,
    input  wire         gcm_be_clear,
    input  wire [  1:0] gcm_be_kind,
    input  wire         gcm_tag_valid,
    output wire         frm_tag_ready,
    input  wire         gcm_tag_ok,
    input  wire         cbh_be_tvalid,
    output wire         cbh_be_tready,
    input  wire [255:0] cbh_be_tdata,
    input  wire [ 31:0] cbh_be_tkeep,
    input  wire         cbh_be_tlast,
    input  wire         cbh_be_clear,
    input  wire [  1:0] cbh_be_kind,
    input  wire         cbh_pkt_valid,
    output wire         frm_pkt_ready,
    input  wire [127:0] cbh_pkt_iv,
    input  wire [127:0] cbh_pkt_icv,
    input  wire         cbh_pkt_icv_ok,
    input  wire         frm_tail_valid,
    output wire         frm_tail_ready,
    input  wire [ 63:0] frm_tail,
    output wire         frm_cm_valid,
    input  wire         seq_cm_ready,
    output wire         frm_cm_commit,
    output wire [  7:0] frm_cm_line,
    output wire [ 11:0] frm_cm_sa,
    output wire [ 63:0] frm_cm_seq,
    output wire [ 13:0] frm_cm_len,
    input  wire         seq_cv_valid,
    input  wire         seq_cv_ok,
    input  wire         seq_cv_fault,
    output wire         m_axis_pkt_tvalid,
    input  wire         m_axis_pkt_tready,
    output wire [255:0] m_axis_pkt_tdata,
    output wire [ 31:0] m_axis_pkt_tkeep,
    output wire         m_axis_pkt_tlast,
    output wire [ 31:0] m_axis_pkt_tuser,
    output wire         frm_rec_valid,
    input  wire         evt_rec_ready,
    output wire [ 63:0] frm_rec_data,
    output wire         frm_disp_valid,
    output wire         frm_disp_pool
);

  `include "sk_defs.vh"
  `include "sk_frm_back_ing_defs.vh"

  // Size the buffers and queues
  localparam HOLD_DEPTH = 1024;
  localparam HOLD_ADDR_W = 10;
  localparam HOLD_BANKS = 8;
  localparam HDR_W = 320;
  // Headers wait only from input to release. The result and item queues already limit that span
  // to 33 items, so the ring seldom holds the input.
  localparam HDR_DEPTH = 32;
  localparam HDR_ADDR_W = 5;
  localparam RES_DEPTH = 16;
  localparam TAG_DEPTH = 16;
  localparam PEND_DEPTH = SK_BI_PEND_DEPTH;
  localparam REQ_DEPTH = 4;
  localparam QUEUE_CNT_W = 5;
  localparam BEATS_W = SK_BI_BEATS_W;

  // Word widths of the queues
  localparam INFO_W = 2 + 14 + 1 + 1 + 1 + 2 + 16;
  localparam JOB_W = 8 + 14 + 12 + 16 + 64 + 8;
  localparam RES_W = 2 + 8 + 1 + 3 * BEATS_W + 5 + 2 + 1 + 8 + SK_BI_WORD_W + 16 + 16 + 8 + 16;
  localparam REQ_W = 1 + 8 + 12 + 64 + 14;

  integer k;

  reg running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Queue jobs per stream
  wire              dec_go;
  wire              head_cbc;
  wire              gcm_info_valid;
  wire [INFO_W-1:0] gcm_info;
  wire              gcm_info_pop;
  wire              cbc_grant;
  wire [INFO_W-1:0] cbc_info;
  wire [ JOB_W-1:0] job_rd_d1;
  wire [       6:0] gcm_jobs;
  wire [       5:0] cbc_jobs;

  sk_frm_back_ing_jobs #(
      .INFO_W(INFO_W),
      .JOB_W (JOB_W)
  ) u_jobs (
      .clk           (clk),
      .rst_n         (rst_n),
      .running       (running),
      .sac_bj_valid  (sac_bj_valid),
      .frm_bj_ready  (frm_bj_ready),
      .job_cbc       (job_cbc),
      .job_info      ({job_kind, job_text_len, job_tunnel, job_v6, job_udp, job_tos[1:0], job_nat_adj}),
      .job_word      ({job_rsn, job_len, job_sa, job_ord, job_seq, job_line}),
      .gcm_info_valid(gcm_info_valid),
      .gcm_info      (gcm_info),
      .gcm_info_pop  (gcm_info_pop),
      .cbc_info_read (cbc_grant),
      .cbc_info      (cbc_info),
      .dec_go        (dec_go),
      .dec_cbc       (head_cbc),
      .dec_job       (job_rd_d1),
      .gcm_jobs      (gcm_jobs),
      .cbc_jobs      (cbc_jobs)
  );

  // Choose the next item at item boundaries, round-robin between the GCM
  // stream and the pool. A pool item starts with its completion and reads
  // its facts from RAM, so its beats follow two cycles later.
  reg  gcm_mid;
  reg  cbc_load;
  reg  cbc_item;
  reg  cbc_ok;
  reg  rr_cbc;
  wire in_fire;
  wire in_end;

  wire boundary = running && !gcm_mid && !cbc_load && !cbc_item;
  wire cbc_first = rr_cbc && cbh_pkt_valid;

  assign frm_pkt_ready = boundary && (rr_cbc || !(gcm_be_tvalid && gcm_info_valid));
  assign cbc_grant = cbh_pkt_valid && frm_pkt_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcm_mid  <= 1'b0;
      cbc_load <= 1'b0;
      cbc_item <= 1'b0;
      cbc_ok   <= 1'b0;
      rr_cbc   <= 1'b0;
    end else begin
      cbc_load <= cbc_grant;
      if (cbc_grant) begin
        cbc_ok <= cbh_pkt_icv_ok;
        rr_cbc <= 1'b0;
      end
      if (cbc_load) begin
        cbc_item <= 1'b1;
      end else if (in_end && cbc_item) begin
        cbc_item <= 1'b0;
      end
      if (in_fire && !cbc_item) begin
        gcm_mid <= !gcm_be_tlast;
        if (gcm_be_tlast) begin
          rr_cbc <= 1'b1;
        end
      end
    end
  end

  // Present the chosen stream
  wire [ 1:0] cur_kind;
  wire [13:0] cur_text_len;
  wire        cur_tunnel;
  wire        cur_v6;
  wire        cur_udp;
  wire [ 1:0] cur_ecn;
  wire [15:0] cur_nat_adj;

  assign {cur_kind, cur_text_len, cur_tunnel, cur_v6, cur_udp, cur_ecn, cur_nat_adj} =
      cbc_item ? cbc_info : gcm_info;

  wire         cur_valid = cbc_item || gcm_info_valid;
  wire         be_tvalid = cbc_item ? cbh_be_tvalid : gcm_be_tvalid;
  wire [255:0] be_tdata = cbc_item ? cbh_be_tdata : gcm_be_tdata;
  wire [ 31:0] be_tkeep = cbc_item ? cbh_be_tkeep : gcm_be_tkeep;
  wire         be_tlast = cbc_item ? cbh_be_tlast : gcm_be_tlast;
  wire         be_clear = cbc_item ? cbh_be_clear : gcm_be_clear;

  // Take stream beats while the hold buffer, header ring and result queue have room
  reg  [  HOLD_ADDR_W:0] hold_used;
  reg  [HOLD_ADDR_W-1:0] hold_wr_ptr;
  reg  [   HDR_ADDR_W:0] hdr_count;
  reg  [ HDR_ADDR_W-1:0] hdr_wr_ptr;
  reg  [ HDR_ADDR_W-1:0] hdr_rd_ptr;
  reg  [QUEUE_CNT_W-1:0] res_owed;
  reg                    clear_seen;
  reg                    text_seen;
  reg  [    BEATS_W-1:0] item_beats;
  reg  [          255:0] hdr_stage;
  reg  [          255:0] in_keep_mask;
  wire                   hold_wr_ready;
  wire                   hdr_pop;
  wire                   rd_done;
  wire [    BEATS_W-1:0] rd_hold;

  wire                   hold_room = (hold_used != HOLD_DEPTH[HOLD_ADDR_W:0]);
  wire                   hdr_room = (hdr_count != HDR_DEPTH[HDR_ADDR_W:0]);
  wire                   res_room = (res_owed != RES_DEPTH[QUEUE_CNT_W-1:0]);

  // A pool item over IPv6 brings its header in one clear beat and takes the
  // last 8 header bytes from the tail channel
  wire tail_take = cbc_item && cur_v6 && be_clear;
  wire be_ready = running && cur_valid && hold_room && hold_wr_ready && hdr_room && res_room &&
      (!tail_take || frm_tail_valid);

  assign frm_be_tready = be_ready && !cbc_item && !cbc_load && !(boundary && cbc_first);
  assign cbh_be_tready = be_ready && cbc_item;

  assign in_fire = be_tvalid && (cbc_item ? cbh_be_tready : frm_be_tready);
  assign in_end = in_fire && be_tlast;
  assign gcm_info_pop = in_end && !cbc_item;
  wire hold_wr = in_fire && !be_clear && (cur_kind != SK_KIND_DROP);
  wire hdr_wr = in_fire && be_clear && (!cur_v6 || clear_seen || cbc_item);
  wire first_text = (cur_kind == SK_KIND_PROCESS) && !be_clear && !text_seen;
  wire [BEATS_W-1:0] beats_now = item_beats + {{(BEATS_W - 1) {1'b0}}, hold_wr};
  wire [255:0] in_data_masked = be_tdata & in_keep_mask;

  assign frm_tail_ready = in_fire && tail_take;

  // Expand tkeep to a bit mask
  always @(*) begin
    for (k = 0; k < 32; k = k + 1) begin
      in_keep_mask[8*k+:8] = {8{be_tkeep[k]}};
    end
  end

  // Track the item and the queue occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_seen  <= 1'b0;
      text_seen   <= 1'b0;
      item_beats  <= {BEATS_W{1'b0}};
      hold_wr_ptr <= {HOLD_ADDR_W{1'b0}};
      hold_used   <= {(HOLD_ADDR_W + 1) {1'b0}};
      hdr_wr_ptr  <= {HDR_ADDR_W{1'b0}};
      hdr_rd_ptr  <= {HDR_ADDR_W{1'b0}};
      hdr_count   <= {(HDR_ADDR_W + 1) {1'b0}};
      res_owed    <= {QUEUE_CNT_W{1'b0}};
    end else begin
      if (in_fire) begin
        clear_seen <= be_clear && !hdr_wr;
        text_seen  <= !be_tlast && (text_seen || !be_clear);
        item_beats <= be_tlast ? {BEATS_W{1'b0}} : beats_now;
      end
      if (hold_wr) begin
        hold_wr_ptr <= hold_wr_ptr + 1'b1;
      end
      hold_used <= hold_used + {{HOLD_ADDR_W{1'b0}}, hold_wr} -
          (rd_done ? {{(HOLD_ADDR_W + 1 - BEATS_W) {1'b0}}, rd_hold} : {(HOLD_ADDR_W + 1) {1'b0}});
      if (hdr_wr) begin
        hdr_wr_ptr <= hdr_wr_ptr + 1'b1;
      end
      if (hdr_pop) begin
        hdr_rd_ptr <= hdr_rd_ptr + 1'b1;
      end
      hdr_count <= hdr_count + {{HDR_ADDR_W{1'b0}}, hdr_wr} - {{HDR_ADDR_W{1'b0}}, hdr_pop};
      res_owed <= res_owed + {{(QUEUE_CNT_W - 1) {1'b0}}, in_end} -
          {{(QUEUE_CNT_W - 1) {1'b0}}, dec_go};
    end
  end

  // Stage the first half of an IPv6 header
  always @(posedge clk) begin
    if (in_fire && be_clear && !hdr_wr) begin
      hdr_stage <= in_data_masked;
    end
  end

  // Keep transport headers in item order
  wire [HDR_W-1:0] hdr_rd_data;
  wire [HDR_W-1:0] hdr_wr_data = tail_take ? {frm_tail, in_data_masked} :
      cur_v6 ? {in_data_masked[63:0], hdr_stage} : {{(HDR_W - 256) {1'b0}}, in_data_masked};

  sk_ram_1r1w #(
      .DEPTH (HDR_DEPTH),
      .WIDTH (HDR_W),
      .ADDR_W(HDR_ADDR_W)
  ) u_hdr_ram (
      .clk    (clk),
      .wr_en  (hdr_wr),
      .wr_addr(hdr_wr_ptr),
      .wr_data(hdr_wr_data),
      .rd_en  (hdr_pop),
      .rd_addr(hdr_rd_ptr),
      .rd_data(hdr_rd_data)
  );

  // Hold item beats until they leave or are discarded
  wire                   rd_go;
  wire [HOLD_ADDR_W-1:0] rd_addr;
  wire [          255:0] hold_rd_data;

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
      .rd_addr (rd_addr),
      .rd_data (hold_rd_data)
  );

  // Check the trailer and prepare the rewrite as the text streams in
  wire                    res_valid;
  wire [             1:0] res_kind;
  wire [             7:0] res_rsn;
  wire                    res_dummy;
  wire [     BEATS_W-1:0] res_hold_beats;
  wire [     BEATS_W-1:0] res_read_beats;
  wire [     BEATS_W-1:0] res_out_last;
  wire [             4:0] res_last_bytes;
  wire [             1:0] res_mode;
  wire                    res_tos_en;
  wire [             7:0] res_tos;
  wire [SK_BI_WORD_W-1:0] res_word_sel;
  wire [            15:0] res_word;
  wire [            15:0] res_hdr_len;
  wire [             7:0] res_hdr_nh;
  wire [            15:0] res_hdr_csum;

  sk_frm_back_ing_chk u_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid    (in_fire),
      .beat_data     (in_data_masked),
      .beat_clear    (be_clear),
      .beat_first    (first_text),
      .beat_last     (be_tlast),
      .item_kind     (cur_kind),
      .item_text_len (cur_text_len),
      .item_tunnel   (cur_tunnel),
      .item_v6       (cur_v6),
      .item_udp      (cur_udp),
      .item_ecn      (cur_ecn),
      .item_nat_adj  (cur_nat_adj),
      .item_beats    (beats_now),
      .res_valid     (res_valid),
      .res_kind      (res_kind),
      .res_rsn       (res_rsn),
      .res_dummy     (res_dummy),
      .res_hold_beats(res_hold_beats),
      .res_read_beats(res_read_beats),
      .res_out_last  (res_out_last),
      .res_last_bytes(res_last_bytes),
      .res_mode      (res_mode),
      .res_tos_en    (res_tos_en),
      .res_tos       (res_tos),
      .res_word_sel  (res_word_sel),
      .res_word      (res_word),
      .res_hdr_len   (res_hdr_len),
      .res_hdr_nh    (res_hdr_nh),
      .res_hdr_csum  (res_hdr_csum)
  );

  // Queue item results and tag verdicts for the decision
  wire [RES_W-1:0] res_in = {
    res_kind,
    res_rsn,
    res_dummy,
    res_hold_beats,
    res_read_beats,
    res_out_last,
    res_last_bytes,
    res_mode,
    res_tos_en,
    res_tos,
    res_word_sel,
    res_word,
    res_hdr_len,
    res_hdr_nh,
    res_hdr_csum
  };
  wire res_in_ready;
  wire res_head_valid;
  wire [RES_W-1:0] res_head;
  wire [QUEUE_CNT_W-1:0] res_count;

  sk_fifo #(
      .WIDTH(RES_W),
      .DEPTH(RES_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (res_valid),
      .in_ready (res_in_ready),
      .in_data  (res_in),
      .out_valid(res_head_valid),
      .out_ready(dec_go),
      .out_data (res_head),
      .count    (res_count)
  );

  wire tag_in_ready;
  wire tag_valid;
  wire tag_ok;
  wire tag_pop;
  wire [QUEUE_CNT_W-1:0] tag_count;

  assign frm_tag_ready = running && tag_in_ready;

  sk_fifo #(
      .WIDTH(1),
      .DEPTH(TAG_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gcm_tag_valid && running),
      .in_ready (tag_in_ready),
      .in_data  (gcm_tag_ok),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data (tag_ok),
      .count    (tag_count)
  );

  // Note each item's stream and pool verdict in item order
  wire                   src_valid;
  wire                   head_cbc_ok;
  wire [QUEUE_CNT_W-1:0] src_count;
  wire                   src_in_ready;

  sk_fifo #(
      .WIDTH(2),
      .DEPTH(RES_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_src_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_end),
      .in_ready (src_in_ready),
      .in_data  ({cbc_item, cbc_ok}),
      .out_valid(src_valid),
      .out_ready(dec_go),
      .out_data ({head_cbc, head_cbc_ok}),
      .count    (src_count)
  );

  // Pair each item with its verdict, if any, and read its job
  wire [1:0] head_kind = res_head[RES_W-1-:2];
  wire [7:0] head_rsn = res_head[RES_W-3-:8];
  wire head_process = (head_kind == SK_KIND_PROCESS);
  reg dec_valid_d1;
  reg dec_process_d1;
  reg dec_pool_d1;
  reg [7:0] dec_fail_d1;
  reg [RES_W-1:0] dec_res_d1;
  wire [QUEUE_CNT_W-1:0] pend_count;
  wire [QUEUE_CNT_W-1:0] req_count;
  wire pend_room = ({1'b0, pend_count} + {{QUEUE_CNT_W{1'b0}}, dec_valid_d1}) <
      PEND_DEPTH[QUEUE_CNT_W:0];
  wire req_room = ({1'b0, req_count} + {{QUEUE_CNT_W{1'b0}}, dec_valid_d1}) <
      REQ_DEPTH[QUEUE_CNT_W:0];

  wire head_verdict = head_cbc || tag_valid;
  wire head_ok = head_cbc ? head_cbc_ok : tag_ok;

  assign dec_go = running && res_head_valid && src_valid && (!head_process || head_verdict) &&
      pend_room && req_room;
  assign tag_pop = dec_go && head_process && !head_cbc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_d1 <= 1'b0;
    end else begin
      dec_valid_d1 <= dec_go;
    end
  end

  // An ICV failure outranks every trailer check
  always @(posedge clk) begin
    if (dec_go) begin
      dec_res_d1     <= res_head;
      dec_process_d1 <= head_process;
      dec_pool_d1    <= head_cbc;
      if (!head_process) begin
        dec_fail_d1 <= SK_RSN_NONE;
      end else if (!head_ok) begin
        dec_fail_d1 <= SK_RSN_ICV;
      end else begin
        dec_fail_d1 <= head_rsn;
      end
    end
  end

  // Unpack the decided item and its job
  wire [             1:0] d1_kind;
  wire [             7:0] d1_trailer_rsn;
  wire                    d1_dummy;
  wire [     BEATS_W-1:0] d1_hold_beats;
  wire [     BEATS_W-1:0] d1_read_beats;
  wire [     BEATS_W-1:0] d1_out_last;
  wire [             4:0] d1_last_bytes;
  wire [             1:0] d1_mode;
  wire                    d1_tos_en;
  wire [             7:0] d1_tos;
  wire [SK_BI_WORD_W-1:0] d1_word_sel;
  wire [            15:0] d1_word;
  wire [            15:0] d1_hdr_len;
  wire [             7:0] d1_hdr_nh;
  wire [            15:0] d1_hdr_csum;
  wire [             7:0] d1_job_rsn;
  wire [            13:0] d1_job_len;
  wire [            11:0] d1_job_sa;
  wire [            15:0] d1_job_ord;
  wire [            63:0] d1_job_seq;
  wire [             7:0] d1_job_line;

  assign {
    d1_kind,
    d1_trailer_rsn,
    d1_dummy,
    d1_hold_beats,
    d1_read_beats,
    d1_out_last,
    d1_last_bytes,
    d1_mode,
    d1_tos_en,
    d1_tos,
    d1_word_sel,
    d1_word,
    d1_hdr_len,
    d1_hdr_nh,
    d1_hdr_csum
  } = dec_res_d1;

  assign {d1_job_rsn, d1_job_len, d1_job_sa, d1_job_ord, d1_job_seq, d1_job_line} = job_rd_d1;

  // Issue a commit or a release per process item
  wire d1_commit = (dec_fail_d1 == SK_RSN_NONE);
  wire [REQ_W-1:0] req_in = {d1_commit, d1_job_line, d1_job_sa, d1_job_seq, d1_job_len};
  wire [REQ_W-1:0] req_head;
  wire req_in_ready;

  sk_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dec_valid_d1 && dec_process_d1),
      .in_ready (req_in_ready),
      .in_data  (req_in),
      .out_valid(frm_cm_valid),
      .out_ready(seq_cm_ready),
      .out_data (req_head),
      .count    (req_count)
  );

  assign {frm_cm_commit, frm_cm_line, frm_cm_sa, frm_cm_seq, frm_cm_len} = req_head;

  // Dispose of items in order and send packets and records
  sk_frm_back_ing_rel u_rel (
      .clk              (clk),
      .rst_n            (rst_n),
      .item_valid       (dec_valid_d1),
      .item_count       (pend_count),
      .item_kind        (d1_kind),
      .item_pool        (dec_pool_d1),
      .item_fail        (dec_fail_d1),
      .item_dummy       (d1_dummy),
      .item_hold_beats  (d1_hold_beats),
      .item_read_beats  (d1_read_beats),
      .item_out_last    (d1_out_last),
      .item_last_bytes  (dec_process_d1 ? d1_last_bytes : d1_job_len[4:0]),
      .item_mode        (d1_mode),
      .item_tos_en      (d1_tos_en),
      .item_tos         (d1_tos),
      .item_word_sel    (d1_word_sel),
      .item_word        (d1_word),
      .item_hdr_len     (d1_hdr_len),
      .item_hdr_nh      (d1_hdr_nh),
      .item_hdr_csum    (d1_hdr_csum),
      .item_rsn         (d1_job_rsn),
      .item_len         (d1_job_len),
      .item_sa          (d1_job_sa),
      .item_ord         (d1_job_ord),
      .seq_cv_valid     (seq_cv_valid),
      .seq_cv_ok        (seq_cv_ok),
      .seq_cv_fault     (seq_cv_fault),
      .hdr_pop          (hdr_pop),
      .hdr_rd_data      (hdr_rd_data),
      .rd_go            (rd_go),
      .rd_addr          (rd_addr),
      .hold_rd_data     (hold_rd_data),
      .rd_done          (rd_done),
      .rd_hold          (rd_hold),
      .m_axis_pkt_tvalid(m_axis_pkt_tvalid),
      .m_axis_pkt_tready(m_axis_pkt_tready),
      .m_axis_pkt_tdata (m_axis_pkt_tdata),
      .m_axis_pkt_tkeep (m_axis_pkt_tkeep),
      .m_axis_pkt_tlast (m_axis_pkt_tlast),
      .m_axis_pkt_tuser (m_axis_pkt_tuser),
      .frm_rec_valid    (frm_rec_valid),
      .evt_rec_ready    (evt_rec_ready),
      .frm_rec_data     (frm_rec_data),
      .frm_disp_valid   (frm_disp_valid),
      .frm_disp_pool    (frm_disp_pool)
  );

  // Sink the job fields this editor does not need and the queue readies the credits cover
  wire unused_ok = &{
    1'b0,
    job_hlen,
    job_esn,
    job_tos[7:2],
    gcm_be_kind,
    cbh_be_kind,
    cbh_pkt_iv,
    cbh_pkt_icv,
    src_count,
    src_in_ready,
    gcm_jobs,
    cbc_jobs,
    d1_trailer_rsn,
    res_count,
    tag_count,
    res_in_ready,
    req_in_ready
  };

endmodule
