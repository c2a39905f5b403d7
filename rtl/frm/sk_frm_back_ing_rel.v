// Ingress back editor disposition and output

module sk_frm_back_ing_rel (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         item_valid,
    output wire [  4:0] item_count,
    input  wire [  1:0] item_kind,
    input  wire         item_pool,
    input  wire [  7:0] item_fail,
    input  wire         item_dummy,
    input  wire [  8:0] item_hold_beats,
    input  wire [  8:0] item_read_beats,
    input  wire [  8:0] item_out_last,
    input  wire [  4:0] item_last_bytes,
    input  wire [  1:0] item_mode,
    input  wire         item_tos_en,
    input  wire [  7:0] item_tos,
    input  wire [  2:0] item_word_sel,
    input  wire [ 15:0] item_word,
    input  wire [ 15:0] item_hdr_len,
    input  wire [  7:0] item_hdr_nh,
    input  wire [ 15:0] item_hdr_csum,
    input  wire [  7:0] item_rsn,
    input  wire [ 13:0] item_len,
    input  wire [ 11:0] item_sa,
    input  wire [ 15:0] item_ord,
    input  wire         seq_cv_valid,
    input  wire         seq_cv_ok,
    input  wire         seq_cv_fault,
    output wire         hdr_pop,
    input  wire [319:0] hdr_rd_data,
    output wire         rd_go,
    output reg  [  9:0] rd_addr,
    input  wire [255:0] hold_rd_data,
    output wire         rd_done,
    output wire [  8:0] rd_hold,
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

  // Size the queues
  localparam HOLD_ADDR_W = 10;
  localparam HDR_W = 320;
  localparam PEND_DEPTH = SK_BI_PEND_DEPTH;
  localparam EMIT_DEPTH = 4;
  localparam RDCMD_DEPTH = 8;
  localparam REC_DEPTH = 8;
  localparam DISP_DEPTH = 32;
  localparam BODY_DEPTH = 8;
  localparam QUEUE_CNT_W = 5;
  localparam BEATS_W = SK_BI_BEATS_W;

  // Word widths of the queues
  localparam RES_W = 2 + 8 + 1 + 3 * BEATS_W + 5 + 2 + 1 + 8 + SK_BI_WORD_W + 16 + 16 + 8 + 16;
  localparam PEND_W = RES_W + 1 + 8 + 14 + 12 + 16;
  localparam EMIT_W = HDR_W + 32 + 2 + 2 * BEATS_W + 5 + 1 + 8 + SK_BI_WORD_W + 16;
  localparam RDCMD_W = 1 + 2 * BEATS_W;

  reg running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Queue decided items for their verdicts
  wire [PEND_W-1:0] pend_in = {
    item_kind,
    item_pool,
    item_fail,
    item_dummy,
    item_hold_beats,
    item_read_beats,
    item_out_last,
    item_last_bytes,
    item_mode,
    item_tos_en,
    item_tos,
    item_word_sel,
    item_word,
    item_hdr_len,
    item_hdr_nh,
    item_hdr_csum,
    item_rsn,
    item_len,
    item_sa,
    item_ord
  };
  wire pend_in_ready;
  wire pend_valid;
  wire pend_pop;
  wire [PEND_W-1:0] pend_head;

  sk_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(PEND_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_pend_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_valid),
      .in_ready (pend_in_ready),
      .in_data  (pend_in),
      .out_valid(pend_valid),
      .out_ready(pend_pop),
      .out_data (pend_head),
      .count    (item_count)
  );

  // Keep commit verdicts. Each verdict belongs to a queued item and this queue is as deep as the
  // item queue, which lets the verdict pulse go without a ready.
  wire verdict_in_ready;
  wire verdict_valid;
  wire verdict_ok;
  wire verdict_fault;
  wire verdict_pop;
  wire [QUEUE_CNT_W-1:0] verdict_count;

  sk_fifo #(
      .WIDTH(2),
      .DEPTH(PEND_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_verdict_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_cv_valid && running),
      .in_ready (verdict_in_ready),
      .in_data  ({seq_cv_fault, seq_cv_ok}),
      .out_valid(verdict_valid),
      .out_ready(verdict_pop),
      .out_data ({verdict_fault, verdict_ok}),
      .count    (verdict_count)
  );

  // Unpack the oldest undisposed item
  wire [             1:0] ph_kind;
  wire                    ph_pool;
  wire [             7:0] ph_fail;
  wire                    ph_dummy;
  wire [     BEATS_W-1:0] ph_hold_beats;
  wire [     BEATS_W-1:0] ph_read_beats;
  wire [     BEATS_W-1:0] ph_out_last;
  wire [             4:0] ph_last_bytes;
  wire [             1:0] ph_mode;
  wire                    ph_tos_en;
  wire [             7:0] ph_tos;
  wire [SK_BI_WORD_W-1:0] ph_word_sel;
  wire [            15:0] ph_word;
  wire [            15:0] ph_hdr_len;
  wire [             7:0] ph_hdr_nh;
  wire [            15:0] ph_hdr_csum;
  wire [             7:0] ph_rsn;
  wire [            13:0] ph_len;
  wire [            11:0] ph_sa;
  wire [            15:0] ph_ord;

  assign {
    ph_kind,
    ph_pool,
    ph_fail,
    ph_dummy,
    ph_hold_beats,
    ph_read_beats,
    ph_out_last,
    ph_last_bytes,
    ph_mode,
    ph_tos_en,
    ph_tos,
    ph_word_sel,
    ph_word,
    ph_hdr_len,
    ph_hdr_nh,
    ph_hdr_csum,
    ph_rsn,
    ph_len,
    ph_sa,
    ph_ord
  } = pend_head;

  // Dispose of each item in order once its verdict is in
  reg rel_valid_r1;
  wire [QUEUE_CNT_W-1:0] emit_count;
  wire [QUEUE_CNT_W-1:0] rec_count;
  wire [QUEUE_CNT_W-1:0] rdcmd_count;
  wire emit_room = ({1'b0, emit_count} + {{QUEUE_CNT_W{1'b0}}, rel_valid_r1}) <
      EMIT_DEPTH[QUEUE_CNT_W:0];
  wire rec_room = ({1'b0, rec_count} + {{QUEUE_CNT_W{1'b0}}, rel_valid_r1}) <
      REC_DEPTH[QUEUE_CNT_W:0];
  wire rdcmd_room = ({1'b0, rdcmd_count} + {{QUEUE_CNT_W{1'b0}}, rel_valid_r1}) <
      RDCMD_DEPTH[QUEUE_CNT_W:0];
  wire [5:0] disp_count;
  wire disp_room = ({1'b0, disp_count} + {6'd0, rel_valid_r1}) < DISP_DEPTH;
  wire ph_process = (ph_kind == SK_KIND_PROCESS);
  wire rel_go = running && pend_valid && (!ph_process || verdict_valid) && emit_room && rec_room &&
      rdcmd_room && disp_room;

  assign pend_pop    = rel_go;
  assign verdict_pop = rel_go && ph_process;
  assign hdr_pop     = rel_go && ph_process && (ph_mode != SK_BI_MODE_PASS);

  // Name the disposition. A dummy is committed and then dropped.
  wire deliver = ph_process ? ((ph_fail == SK_RSN_NONE) && verdict_ok && !ph_dummy) :
      (ph_kind != SK_KIND_DROP);
  reg [7:0] proc_rsn;

  always @(*) begin
    if (ph_fail != SK_RSN_NONE) begin
      proc_rsn = ph_fail;
    end else if (!verdict_ok) begin
      proc_rsn = verdict_fault ? SK_RSN_SA_FAULTED : SK_RSN_REPLAY;
    end else begin
      proc_rsn = SK_RSN_DUMMY;
    end
  end

  wire unmatched = (ph_kind == SK_KIND_EXCEPTION) || (ph_kind == SK_KIND_BYPASS);
  wire [SK_SA_W-1:0] out_sa = unmatched ? {SK_SA_W{1'b0}} : ph_sa;
  wire [1:0] out_status = ph_process ? SK_ST_PROCESSED :
      (ph_kind == SK_KIND_BYPASS) ? SK_ST_BYPASS : SK_ST_EXCEPTION;
  wire [63:0] rec_word = {
    (ph_kind == SK_KIND_EXCEPTION) ? SK_REC_EXCEPTION : SK_REC_DROP,
    ph_process ? proc_rsn : ph_rsn,
    out_sa,
    ph_ord,
    ph_len,
    10'd0
  };
  wire skip_read = !deliver || (ph_read_beats == {BEATS_W{1'b0}});
  wire [RDCMD_W-1:0] rdcmd_word = {
    skip_read, ph_read_beats - {{(BEATS_W - 1) {1'b0}}, 1'b1}, ph_hold_beats
  };

  // Register the disposition while the header ring is read
  reg r1_deliver;
  reg r1_pool;
  reg r1_rec_need;
  reg r1_rdcmd_need;
  reg [63:0] r1_rec;
  reg [RDCMD_W-1:0] r1_rdcmd;
  reg [31:0] r1_user;
  reg [1:0] r1_mode;
  reg [BEATS_W-1:0] r1_read_beats;
  reg [BEATS_W-1:0] r1_out_last;
  reg [4:0] r1_last_bytes;
  reg r1_tos_en;
  reg [7:0] r1_tos;
  reg [SK_BI_WORD_W-1:0] r1_word_sel;
  reg [15:0] r1_word;
  reg [15:0] r1_hdr_len;
  reg [7:0] r1_hdr_nh;
  reg [15:0] r1_hdr_csum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_r1 <= 1'b0;
    end else begin
      rel_valid_r1 <= rel_go;
    end
  end

  always @(posedge clk) begin
    if (rel_go) begin
      r1_deliver    <= deliver;
      r1_pool       <= ph_pool;
      r1_rec_need   <= !deliver || (ph_kind == SK_KIND_EXCEPTION);
      r1_rdcmd_need <= (ph_hold_beats != {BEATS_W{1'b0}});
      r1_rec        <= rec_word;
      r1_rdcmd      <= rdcmd_word;
      r1_user       <= {2'b00, out_status, out_sa, ph_ord};
      r1_mode       <= ph_mode;
      r1_read_beats <= ph_read_beats;
      r1_out_last   <= ph_out_last;
      r1_last_bytes <= ph_last_bytes;
      r1_tos_en     <= ph_tos_en;
      r1_tos        <= ph_tos;
      r1_word_sel   <= ph_word_sel;
      r1_word       <= ph_word;
      r1_hdr_len    <= ph_hdr_len;
      r1_hdr_nh     <= ph_hdr_nh;
      r1_hdr_csum   <= ph_hdr_csum;
    end
  end

  // Rewrite length, protocol and checksum in the transport header
  reg [HDR_W-1:0] hdr_patched;

  always @(*) begin
    hdr_patched = {HDR_W{1'b0}};
    if (r1_mode == SK_BI_MODE_V4) begin
      hdr_patched          = hdr_rd_data;
      hdr_patched[8*2+:8]  = r1_hdr_len[15:8];
      hdr_patched[8*3+:8]  = r1_hdr_len[7:0];
      hdr_patched[8*9+:8]  = r1_hdr_nh;
      hdr_patched[8*10+:8] = r1_hdr_csum[15:8];
      hdr_patched[8*11+:8] = r1_hdr_csum[7:0];
    end else if (r1_mode == SK_BI_MODE_V6) begin
      hdr_patched         = hdr_rd_data;
      hdr_patched[8*4+:8] = r1_hdr_len[15:8];
      hdr_patched[8*5+:8] = r1_hdr_len[7:0];
      hdr_patched[8*6+:8] = r1_hdr_nh;
    end
  end

  // Queue packets, records and hold reads
  wire [EMIT_W-1:0] emit_in = {
    hdr_patched,
    r1_user,
    r1_mode,
    r1_read_beats,
    r1_out_last,
    r1_last_bytes,
    r1_tos_en,
    r1_tos,
    r1_word_sel,
    r1_word
  };
  wire emit_in_ready;
  wire emit_valid;
  wire emit_pop;
  wire [EMIT_W-1:0] emit_head;

  sk_fifo #(
      .WIDTH(EMIT_W),
      .DEPTH(EMIT_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_emit_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_valid_r1 && r1_deliver),
      .in_ready (emit_in_ready),
      .in_data  (emit_in),
      .out_valid(emit_valid),
      .out_ready(emit_pop),
      .out_data (emit_head),
      .count    (emit_count)
  );

  wire rec_in_ready;

  sk_fifo #(
      .WIDTH(64),
      .DEPTH(REC_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_valid_r1 && r1_rec_need),
      .in_ready (rec_in_ready),
      .in_data  (r1_rec),
      .out_valid(frm_rec_valid),
      .out_ready(evt_rec_ready),
      .out_data (frm_rec_data),
      .count    (rec_count)
  );

  wire rdcmd_in_ready;
  wire rdcmd_valid;
  wire [RDCMD_W-1:0] rdcmd_head;

  sk_fifo #(
      .WIDTH(RDCMD_W),
      .DEPTH(RDCMD_DEPTH),
      .CNT_W(QUEUE_CNT_W)
  ) u_rdcmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_valid_r1 && r1_rdcmd_need),
      .in_ready (rdcmd_in_ready),
      .in_data  (r1_rdcmd),
      .out_valid(rdcmd_valid),
      .out_ready(rd_done),
      .out_data (rdcmd_head),
      .count    (rdcmd_count)
  );

  // Read the beats an item sends and step over the rest of it
  wire                   rc_skip;
  wire [    BEATS_W-1:0] rc_last;
  reg  [    BEATS_W-1:0] rd_beat;
  reg  [HOLD_ADDR_W-1:0] rd_base;
  reg                    rd_valid_d1;
  reg                    rd_valid_d2;
  wire [QUEUE_CNT_W-1:0] body_count;

  assign {rc_skip, rc_last, rd_hold} = rdcmd_head;

  wire body_room = ({1'b0, body_count} + {{QUEUE_CNT_W{1'b0}}, rd_valid_d1} +
      {{QUEUE_CNT_W{1'b0}}, rd_valid_d2}) < BODY_DEPTH[QUEUE_CNT_W:0];
  wire [HOLD_ADDR_W-1:0] rd_base_next = rd_base + {{(HOLD_ADDR_W - BEATS_W) {1'b0}}, rd_hold};

  assign rd_go   = rdcmd_valid && !rc_skip && body_room;
  assign rd_done = rdcmd_valid && (rc_skip || (rd_go && (rd_beat == rc_last)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat     <= {BEATS_W{1'b0}};
      rd_base     <= {HOLD_ADDR_W{1'b0}};
      rd_addr     <= {HOLD_ADDR_W{1'b0}};
      rd_valid_d1 <= 1'b0;
      rd_valid_d2 <= 1'b0;
    end else begin
      rd_valid_d1 <= rd_go;
      rd_valid_d2 <= rd_valid_d1;
      if (rd_done) begin
        rd_beat <= {BEATS_W{1'b0}};
        rd_base <= rd_base_next;
        rd_addr <= rd_base_next;
      end else if (rd_go) begin
        rd_beat <= rd_beat + 1'b1;
        rd_addr <= rd_addr + 1'b1;
      end
    end
  end

  // Buffer read beats for the realigner
  wire body_in_ready;
  wire body_valid;
  wire body_pop;
  wire [255:0] body_data;

  sk_fifo #(
      .WIDTH(256),
      .DEPTH(BODY_DEPTH),
      .CNT_W(QUEUE_CNT_W)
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
  wire [       HDR_W-1:0] eh_hdr;
  wire [            31:0] eh_user;
  wire [             1:0] eh_mode;
  wire [     BEATS_W-1:0] eh_read_beats;
  wire [     BEATS_W-1:0] eh_out_last;
  wire [             4:0] eh_last_bytes;
  wire                    eh_tos_en;
  wire [             7:0] eh_tos;
  wire [SK_BI_WORD_W-1:0] eh_word_sel;
  wire [            15:0] eh_word;

  assign {
    eh_hdr,
    eh_user,
    eh_mode,
    eh_read_beats,
    eh_out_last,
    eh_last_bytes,
    eh_tos_en,
    eh_tos,
    eh_word_sel,
    eh_word
  } = emit_head;

  sk_frm_back_ing_emit u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .emit_valid       (emit_valid),
      .emit_pop         (emit_pop),
      .emit_hdr         (eh_hdr),
      .emit_user        (eh_user),
      .emit_mode        (eh_mode),
      .emit_read_beats  (eh_read_beats),
      .emit_out_last    (eh_out_last),
      .emit_last_bytes  (eh_last_bytes),
      .emit_tos_en      (eh_tos_en),
      .emit_tos         (eh_tos),
      .emit_word_sel    (eh_word_sel),
      .emit_word        (eh_word),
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

  // Report each item's disposition in order, marked by path
  sk_frm_back_disp #(
      .DEPTH(DISP_DEPTH),
      .CNT_W(6)
  ) u_disp (
      .clk           (clk),
      .rst_n         (rst_n),
      .item_valid    (rel_valid_r1),
      .item_pool     (r1_pool),
      .item_pkt      (r1_deliver),
      .item_rec      (r1_rec_need),
      .item_count    (disp_count),
      .pkt_end       (m_axis_pkt_tvalid && m_axis_pkt_tready && m_axis_pkt_tlast),
      .rec_take      (frm_rec_valid && evt_rec_ready),
      .frm_disp_valid(frm_disp_valid),
      .frm_disp_pool (frm_disp_pool)
  );

  // Sink the queue readies, which the credits make redundant
  wire unused_ok = &{
    1'b0,
    pend_in_ready,
    verdict_in_ready,
    verdict_count,
    emit_in_ready,
    rec_in_ready,
    rdcmd_in_ready,
    body_in_ready
  };

endmodule
