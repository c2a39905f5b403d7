// GCM datapath checker

module sk_gcm_sva #(
    parameter int KS_DEPTH  = 32,
    parameter int PKT_DEPTH = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         sac_kj_valid,
    input logic         gcm_kj_ready,
    input logic [ 13:0] job_text_len,
    input logic [ 63:0] job_seq,
    input logic         frm_fe_tvalid,
    input logic         gcm_fe_tready,
    input logic [255:0] frm_fe_tdata,
    input logic [ 31:0] frm_fe_tkeep,
    input logic         frm_fe_tlast,
    input logic         frm_fe_clear,
    input logic [  1:0] frm_fe_kind,
    input logic         gcm_be_tvalid,
    input logic         frm_be_tready,
    input logic [255:0] gcm_be_tdata,
    input logic [ 31:0] gcm_be_tkeep,
    input logic         gcm_be_tlast,
    input logic         gcm_be_clear,
    input logic [  1:0] gcm_be_kind,
    input logic         gcm_tag_valid,
    input logic         frm_tag_ready,
    input logic [127:0] gcm_tag,
    input logic         aes_valid,
    input logic         aes_text,
    input logic         aes_j0_high,
    input logic         aes_j0_low,
    input logic         ks_push,
    input logic         ks_in_ready,
    input logic         ks_pop,
    input logic         ks_valid,
    input logic [  5:0] ks_count,
    input logic [  5:0] ks_credit,
    input logic         j0_push,
    input logic         j0_in_ready,
    input logic         j0_pop,
    input logic         j0_valid,
    input logic         meta_push,
    input logic         meta_in_ready,
    input logic         len_in_ready,
    input logic         meta_pop,
    input logic         meta_valid,
    input logic         len_pop,
    input logic         len_valid,
    input logic         tag_push,
    input logic         tag_in_ready,
    input logic [  4:0] pkt_credit,
    input logic         text_last
);

  localparam logic [1:0] KIND_PROCESS = 2'd0;

  int unsigned jobs_taken;
  int unsigned packets_started;
  int unsigned packets_sent;
  int unsigned tags_sent;

  wire fe_fire = frm_fe_tvalid && gcm_fe_tready;
  wire be_fire = gcm_be_tvalid && frm_be_tready;
  wire tag_fire = gcm_tag_valid && frm_tag_ready;
  wire kj_fire = sac_kj_valid && gcm_kj_ready;
  wire text_fire = fe_fire && frm_fe_kind == KIND_PROCESS && !frm_fe_clear;

  // Count packets and tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_taken <= 0;
      packets_started <= 0;
      packets_sent <= 0;
      tags_sent <= 0;
    end else begin
      jobs_taken <= jobs_taken + 32'(kj_fire);
      packets_started <= packets_started + 32'(len_pop);
      packets_sent <= packets_sent + 32'(be_fire && gcm_be_tlast && gcm_be_kind == KIND_PROCESS);
      tags_sent <= tags_sent + 32'(tag_fire);
    end
  end

  // Closed ports in reset
  // A reset held from time zero has no edge in simulation and acts at the
  // first clock, so the check starts in the second reset cycle.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !gcm_kj_ready && !gcm_fe_tready && !gcm_be_tvalid
      && !gcm_tag_valid);

  // Handshake stability
  a_kj_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sac_kj_valid && !gcm_kj_ready |=> sac_kj_valid && $stable(
      job_text_len
  ) && $stable(
      job_seq
  ));

  a_fe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      frm_fe_tvalid && !gcm_fe_tready |=> frm_fe_tvalid && $stable(
      frm_fe_tdata
  ) && $stable(
      frm_fe_tkeep
  ) && $stable(
      frm_fe_tlast
  ) && $stable(
      frm_fe_clear
  ) && $stable(
      frm_fe_kind
  ));

  a_be_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcm_be_tvalid && !frm_be_tready |=> gcm_be_tvalid && $stable(
      gcm_be_tdata
  ) && $stable(
      gcm_be_tkeep
  ) && $stable(
      gcm_be_tlast
  ) && $stable(
      gcm_be_clear
  ) && $stable(
      gcm_be_kind
  ));

  a_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      gcm_tag_valid && !frm_tag_ready |=> gcm_tag_valid && $stable(
      gcm_tag
  ));

  // Key jobs carry text
  a_text_len :
  assert property (@(posedge clk) disable iff (!rst_n) kj_fire |-> job_text_len != 14'd0);

  // Text ends where the stream item ends
  a_text_last :
  assert property (@(posedge clk) disable iff (!rst_n) text_fire |-> frm_fe_tlast == text_last);

  // Keystream slots
  a_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      aes_valid |-> (aes_text || aes_j0_high || aes_j0_low) && !(aes_j0_high && aes_j0_low));

  // FIFO bounds
  a_ks_room :
  assert property (@(posedge clk) disable iff (!rst_n) ks_push |-> ks_in_ready);

  a_ks_data :
  assert property (@(posedge clk) disable iff (!rst_n) ks_pop |-> ks_valid);

  a_ks_credit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ks_credit) + 32'(ks_count) <= KS_DEPTH);

  a_j0_room :
  assert property (@(posedge clk) disable iff (!rst_n) j0_push |-> j0_in_ready);

  a_j0_ready_for_tag :
  assert property (@(posedge clk) disable iff (!rst_n) j0_pop |-> j0_valid);

  a_meta_room :
  assert property (@(posedge clk) disable iff (!rst_n) meta_push |-> meta_in_ready && len_in_ready);

  a_meta_data :
  assert property (@(posedge clk) disable iff (!rst_n) meta_pop |-> meta_valid);

  a_len_data :
  assert property (@(posedge clk) disable iff (!rst_n) len_pop |-> len_valid);

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_in_ready);

  a_pkt_credit :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pkt_credit) <= PKT_DEPTH);

  // One tag per processed packet, after its last beat
  a_packet_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) packets_started <= jobs_taken);

  a_tag_after_packet :
  assert property (@(posedge clk) disable iff (!rst_n) tag_fire |-> tags_sent < packets_sent);

  a_tags_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      tags_sent <= packets_sent && packets_sent - tags_sent <= PKT_DEPTH);

endmodule

bind sk_gcm sk_gcm_sva #(
    .KS_DEPTH (SK_GCM_KS_DEPTH),
    .PKT_DEPTH(SK_GCM_PKT_DEPTH)
) u_sk_gcm_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .sac_kj_valid (sac_kj_valid),
    .gcm_kj_ready (gcm_kj_ready),
    .job_text_len (job_text_len),
    .job_seq      (job_seq),
    .frm_fe_tvalid(frm_fe_tvalid),
    .gcm_fe_tready(gcm_fe_tready),
    .frm_fe_tdata (frm_fe_tdata),
    .frm_fe_tkeep (frm_fe_tkeep),
    .frm_fe_tlast (frm_fe_tlast),
    .frm_fe_clear (frm_fe_clear),
    .frm_fe_kind  (frm_fe_kind),
    .gcm_be_tvalid(gcm_be_tvalid),
    .frm_be_tready(frm_be_tready),
    .gcm_be_tdata (gcm_be_tdata),
    .gcm_be_tkeep (gcm_be_tkeep),
    .gcm_be_tlast (gcm_be_tlast),
    .gcm_be_clear (gcm_be_clear),
    .gcm_be_kind  (gcm_be_kind),
    .gcm_tag_valid(gcm_tag_valid),
    .frm_tag_ready(frm_tag_ready),
    .gcm_tag      (gcm_tag),
    .aes_valid    (aes_valid),
    .aes_text     (aes_text),
    .aes_j0_high  (aes_j0_high),
    .aes_j0_low   (aes_j0_low),
    .ks_push      (ks_push),
    .ks_in_ready  (ks_in_ready),
    .ks_pop       (ks_pop),
    .ks_valid     (ks_valid),
    .ks_count     (ks_count),
    .ks_credit    (ks_credit_q),
    .j0_push      (j0_push),
    .j0_in_ready  (j0_in_ready),
    .j0_pop       (j0_pop),
    .j0_valid     (j0_valid),
    .meta_push    (meta_push),
    .meta_in_ready(meta_in_ready),
    .len_in_ready (len_in_ready),
    .meta_pop     (meta_pop),
    .meta_valid   (meta_valid),
    .len_pop      (len_pop),
    .len_valid    (len_valid),
    .tag_push     (tag_push),
    .tag_in_ready (tag_in_ready),
    .pkt_credit   (pkt_credit_q),
    .text_last    (u_xor.last_text)
);
