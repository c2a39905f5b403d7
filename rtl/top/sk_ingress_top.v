// Ingress build top level

module sk_ingress_top (
    input wire clk,
    input wire rst_n,

    input  wire         s_axis_pkt_tvalid,
    output wire         s_axis_pkt_tready,
    input  wire [255:0] s_axis_pkt_tdata,
    input  wire [ 31:0] s_axis_pkt_tkeep,
    input  wire         s_axis_pkt_tlast,
    input  wire [  7:0] s_axis_pkt_tuser,

    output wire         m_axis_pkt_tvalid,
    input  wire         m_axis_pkt_tready,
    output wire [255:0] m_axis_pkt_tdata,
    output wire [ 31:0] m_axis_pkt_tkeep,
    output wire         m_axis_pkt_tlast,
    output wire [ 31:0] m_axis_pkt_tuser,

    output wire        m_axis_rec_tvalid,
    input  wire        m_axis_rec_tready,
    output wire [63:0] m_axis_rec_tdata,
    output wire        m_axis_rec_tlast,

    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire irq
);

  `include "sk_defs.vh"
  `include "sk_cbh_defs.vh"

  localparam DIRECTION = 1;

  wire          rst_n_sync;

  // Packet store and tap
  wire          frm_in_hold;
  wire          parse_in_hold;
  wire          evt_in_hold;
  wire          buf_tap_valid;
  wire [ 255:0] buf_tap_data;
  wire [  31:0] buf_tap_keep;
  wire          buf_tap_last;
  wire [  15:0] buf_tap_user;
  wire          buf_tap_first;
  wire [   7:0] buf_tap_handle;
  wire          buf_tap_oversize;
  wire          frm_rd_valid;
  wire          buf_rd_ready;
  wire [   7:0] frm_rd_handle;
  wire [  13:0] frm_rd_len;
  wire          frm_rd_discard;
  wire          buf_rd_tvalid;
  wire          frm_rd_tready;
  wire [ 255:0] buf_rd_tdata;
  wire [  31:0] buf_rd_tkeep;
  wire          buf_rd_tlast;
  wire [   8:0] buf_free_pages;

  // Descriptors
  wire          frm_dsc_valid;
  wire          sac_dsc_ready;
  wire [   7:0] frm_dsc_handle;
  wire [  13:0] frm_dsc_len;
  wire [  11:0] frm_dsc_sa;
  wire [  15:0] frm_dsc_ord;
  wire          frm_dsc_v6;
  wire [   6:0] frm_dsc_hlen;
  wire [   7:0] frm_dsc_proto;
  wire [   7:0] frm_dsc_tos;
  wire [   1:0] frm_dsc_kind;
  wire [   7:0] frm_dsc_rsn;
  wire [  31:0] frm_dsc_spi;
  wire [   7:0] frm_dsc_lai;
  wire [  31:0] frm_dsc_seq_lo;
  wire [  63:0] frm_dsc_iv;
  wire          frm_dsc_udp;
  wire [  13:0] frm_dsc_text_len;
  wire          lkp_dsc_ready;
  wire          lkp_dsc_valid;
  wire [   7:0] lkp_dsc_handle;
  wire [  13:0] lkp_dsc_len;
  wire [  11:0] lkp_dsc_sa;
  wire [  15:0] lkp_dsc_ord;
  wire          lkp_dsc_v6;
  wire [   6:0] lkp_dsc_hlen;
  wire [   7:0] lkp_dsc_proto;
  wire [   7:0] lkp_dsc_tos;
  wire [   1:0] lkp_dsc_kind;
  wire [   7:0] lkp_dsc_rsn;
  wire [  31:0] lkp_dsc_seq_lo;
  wire [  63:0] lkp_dsc_iv;
  wire          lkp_dsc_udp;
  wire [  13:0] lkp_dsc_text_len;

  // Dispatch job
  wire          sac_job_valid;
  wire          sac_job_ready;
  wire [   1:0] job_kind;
  wire [   7:0] job_rsn;
  wire [   7:0] job_handle;
  wire [  13:0] job_len;
  wire [  13:0] job_text_len;
  wire [   7:0] job_pad_len;
  wire [   7:0] job_next_hdr;
  wire          job_v6;
  wire [   6:0] job_hlen;
  wire [   7:0] job_tos;
  wire [  11:0] job_sa;
  wire [  15:0] job_ord;
  wire          job_tunnel;
  wire          job_outer_v6;
  wire          job_udp;
  wire          job_esn;
  wire          job_dscp_set;
  wire [  31:0] job_spi;
  wire [  63:0] job_seq;
  wire [ 511:0] job_tpl;
  wire          job_key256;
  wire [1919:0] job_rk;
  wire [ 127:0] job_h;
  wire [ 127:0] job_h2;
  wire [  31:0] job_salt;
  wire [  63:0] job_iv;
  wire [   7:0] job_line;
  wire [  15:0] job_nat_adj;
  wire          sac_fj_valid;
  wire          frm_fj_ready;
  wire          sac_bj_valid;
  wire          frm_bj_ready;
  wire          sac_kj_valid;
  wire          gcm_kj_ready;
  wire          cbh_kj_valid;
  wire          cbh_kj_ready;
  wire          job_gcm_key;
  wire          job_cbh_key;
  wire          job_key_ready;

  // Front stream
  wire          frm_fe_tvalid;
  wire          gcm_fe_tready;
  wire [ 255:0] frm_fe_tdata;
  wire [  31:0] frm_fe_tkeep;
  wire          frm_fe_tlast;
  wire          frm_fe_clear;
  wire [   1:0] frm_fe_kind;
  wire          frm_fe_cbc;
  wire          fe_gcm_tvalid;
  wire          fe_cbh_tvalid;
  wire          fe_tready;
  wire          cbh_fe_tready;
  wire          frm_tail_valid;
  wire          frm_tail_ready;
  wire [  63:0] frm_tail;

  // Back stream and tags
  wire          gcm_be_tvalid;
  wire          frm_be_tready;
  wire [ 255:0] gcm_be_tdata;
  wire [  31:0] gcm_be_tkeep;
  wire          gcm_be_tlast;
  wire          gcm_be_clear;
  wire [   1:0] gcm_be_kind;
  wire          gcm_tag_valid;
  wire          frm_tag_ready;
  wire [ 127:0] gcm_tag;
  wire          gcm_icv_ready;
  wire          gcm_tag_ok;
  wire          frm_icv_valid;
  wire [ 127:0] frm_icv;
  wire          frm_icv_cbc;
  wire [ 127:0] frm_icv_iv;
  wire          icv_gcm_valid;
  wire          icv_cbh_valid;
  wire          icv_ready;
  wire          cbh_icv_ready;

  // Pool output
  wire          cbh_be_tvalid;
  wire          cbh_be_tready;
  wire [ 255:0] cbh_be_tdata;
  wire [  31:0] cbh_be_tkeep;
  wire          cbh_be_tlast;
  wire          cbh_be_clear;
  wire [   1:0] cbh_be_kind;
  wire          cbh_pkt_valid;
  wire          frm_pkt_ready;
  wire [ 127:0] cbh_pkt_iv;
  wire [ 127:0] cbh_pkt_icv;
  wire          cbh_pkt_icv_ok;

  // Commits
  wire          frm_cm_valid;
  wire          seq_cm_ready;
  wire          frm_cm_commit;
  wire [   7:0] frm_cm_line;
  wire [  11:0] frm_cm_sa;
  wire [  63:0] frm_cm_seq;
  wire [  13:0] frm_cm_len;
  wire          seq_cv_valid;
  wire          seq_cv_ok;
  wire          seq_cv_fault;

  // Records, commands, events and registers
  wire          frm_rec_valid;
  wire          evt_rec_ready;
  wire [  63:0] frm_rec_data;
  wire          frm_disp_valid;
  wire          frm_disp_pool;
  wire          evt_cmd_valid;
  wire          sac_cmd_ready;
  wire [   3:0] evt_cmd_op;
  wire [  11:0] evt_cmd_sa;
  wire [   7:0] evt_cmd_tag;
  wire [  31:0] evt_cmd_arg;
  wire [   7:0] evt_cmd_lai;
  wire          cmd_to_lkp;
  wire          cmd_ready;
  wire          sac_cmd_valid;
  wire          lkp_cmd_valid;
  wire          lkp_cmd_ready;
  wire          lkp_cmd_done;
  wire [   7:0] lkp_cmd_done_tag;
  wire [   7:0] lkp_cmd_done_status;
  wire [   3:0] lkp_cmd_done_op;
  wire [  11:0] lkp_cmd_done_sa;
  wire          cmd_done;
  wire [   7:0] cmd_done_tag;
  wire [   7:0] cmd_done_status;
  wire [   3:0] cmd_done_op;
  wire [  11:0] cmd_done_sa;
  wire          sac_cmd_done;
  wire [   7:0] sac_cmd_done_tag;
  wire [   7:0] sac_cmd_done_status;
  wire [   3:0] sac_cmd_done_op;
  wire [  11:0] sac_cmd_done_sa;
  wire          sac_evt_valid;
  wire [  63:0] sac_evt_data;
  wire [   2:0] sac_evt_lost;
  wire          seq_evt_valid;
  wire [  63:0] seq_evt_data;
  wire [   1:0] sac_ecc_corr;
  wire [   1:0] sac_ecc_uncorr;
  wire          evt_enable;
  wire [  63:0] evt_ctx_base;
  wire [  15:0] evt_udp_port;
  wire          evt_ready;

  // Reset release
  sk_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // Input hold
  assign frm_in_hold = parse_in_hold | evt_in_hold;

  sk_buf u_buf (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .s_axis_pkt_tvalid(s_axis_pkt_tvalid),
      .s_axis_pkt_tready(s_axis_pkt_tready),
      .s_axis_pkt_tdata (s_axis_pkt_tdata),
      .s_axis_pkt_tkeep (s_axis_pkt_tkeep),
      .s_axis_pkt_tlast (s_axis_pkt_tlast),
      .s_axis_pkt_tuser ({8'd0, s_axis_pkt_tuser}),
      .frm_in_hold      (frm_in_hold),
      .buf_tap_valid    (buf_tap_valid),
      .buf_tap_data     (buf_tap_data),
      .buf_tap_keep     (buf_tap_keep),
      .buf_tap_last     (buf_tap_last),
      .buf_tap_user     (buf_tap_user),
      .buf_tap_first    (buf_tap_first),
      .buf_tap_handle   (buf_tap_handle),
      .buf_tap_oversize (buf_tap_oversize),
      .frm_rd_valid     (frm_rd_valid),
      .buf_rd_ready     (buf_rd_ready),
      .frm_rd_handle    (frm_rd_handle),
      .frm_rd_len       (frm_rd_len),
      .frm_rd_discard   (frm_rd_discard),
      .buf_rd_tvalid    (buf_rd_tvalid),
      .frm_rd_tready    (frm_rd_tready),
      .buf_rd_tdata     (buf_rd_tdata),
      .buf_rd_tkeep     (buf_rd_tkeep),
      .buf_rd_tlast     (buf_rd_tlast),
      .buf_free_pages   (buf_free_pages)
  );

  sk_frm_parse #(
      .DIRECTION(DIRECTION)
  ) u_parse (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .buf_tap_valid   (buf_tap_valid),
      .buf_tap_data    (buf_tap_data),
      .buf_tap_keep    (buf_tap_keep),
      .buf_tap_last    (buf_tap_last),
      .buf_tap_user    (buf_tap_user),
      .buf_tap_first   (buf_tap_first),
      .buf_tap_handle  (buf_tap_handle),
      .buf_tap_oversize(buf_tap_oversize),
      .frm_in_hold     (parse_in_hold),
      .frm_dsc_valid   (frm_dsc_valid),
      .sac_dsc_ready   (lkp_dsc_ready),
      .frm_dsc_handle  (frm_dsc_handle),
      .frm_dsc_len     (frm_dsc_len),
      .frm_dsc_sa      (frm_dsc_sa),
      .frm_dsc_ord     (frm_dsc_ord),
      .frm_dsc_v6      (frm_dsc_v6),
      .frm_dsc_hlen    (frm_dsc_hlen),
      .frm_dsc_proto   (frm_dsc_proto),
      .frm_dsc_tos     (frm_dsc_tos),
      .frm_dsc_kind    (frm_dsc_kind),
      .frm_dsc_rsn     (frm_dsc_rsn),
      .frm_dsc_spi     (frm_dsc_spi),
      .frm_dsc_lai     (frm_dsc_lai),
      .frm_dsc_seq_lo  (frm_dsc_seq_lo),
      .frm_dsc_iv      (frm_dsc_iv),
      .frm_dsc_udp     (frm_dsc_udp),
      .frm_dsc_text_len(frm_dsc_text_len),
      .evt_udp_port    (evt_udp_port)
  );

  sk_lkp u_lkp (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .frm_dsc_valid      (frm_dsc_valid),
      .lkp_dsc_ready      (lkp_dsc_ready),
      .frm_dsc_handle     (frm_dsc_handle),
      .frm_dsc_len        (frm_dsc_len),
      .frm_dsc_sa         (frm_dsc_sa),
      .frm_dsc_ord        (frm_dsc_ord),
      .frm_dsc_v6         (frm_dsc_v6),
      .frm_dsc_hlen       (frm_dsc_hlen),
      .frm_dsc_proto      (frm_dsc_proto),
      .frm_dsc_tos        (frm_dsc_tos),
      .frm_dsc_kind       (frm_dsc_kind),
      .frm_dsc_rsn        (frm_dsc_rsn),
      .frm_dsc_spi        (frm_dsc_spi),
      .frm_dsc_lai        (frm_dsc_lai),
      .frm_dsc_seq_lo     (frm_dsc_seq_lo),
      .frm_dsc_iv         (frm_dsc_iv),
      .frm_dsc_udp        (frm_dsc_udp),
      .frm_dsc_text_len   (frm_dsc_text_len),
      .lkp_dsc_valid      (lkp_dsc_valid),
      .sac_dsc_ready      (sac_dsc_ready),
      .lkp_dsc_handle     (lkp_dsc_handle),
      .lkp_dsc_len        (lkp_dsc_len),
      .lkp_dsc_sa         (lkp_dsc_sa),
      .lkp_dsc_ord        (lkp_dsc_ord),
      .lkp_dsc_v6         (lkp_dsc_v6),
      .lkp_dsc_hlen       (lkp_dsc_hlen),
      .lkp_dsc_proto      (lkp_dsc_proto),
      .lkp_dsc_tos        (lkp_dsc_tos),
      .lkp_dsc_kind       (lkp_dsc_kind),
      .lkp_dsc_rsn        (lkp_dsc_rsn),
      .lkp_dsc_seq_lo     (lkp_dsc_seq_lo),
      .lkp_dsc_iv         (lkp_dsc_iv),
      .lkp_dsc_udp        (lkp_dsc_udp),
      .lkp_dsc_text_len   (lkp_dsc_text_len),
      .evt_cmd_valid      (lkp_cmd_valid),
      .lkp_cmd_ready      (lkp_cmd_ready),
      .evt_cmd_op         (evt_cmd_op),
      .evt_cmd_sa         (evt_cmd_sa),
      .evt_cmd_tag        (evt_cmd_tag),
      .evt_cmd_arg        (evt_cmd_arg),
      .evt_cmd_lai        (evt_cmd_lai),
      .lkp_cmd_done       (lkp_cmd_done),
      .lkp_cmd_done_tag   (lkp_cmd_done_tag),
      .lkp_cmd_done_status(lkp_cmd_done_status),
      .lkp_cmd_done_op    (lkp_cmd_done_op),
      .lkp_cmd_done_sa    (lkp_cmd_done_sa)
  );

  // Route SA table commands to sk_lkp and the rest to sk_sac
  assign cmd_to_lkp      = (evt_cmd_op == SK_CMD_LKP_INSERT) | (evt_cmd_op == SK_CMD_LKP_DELETE);
  assign lkp_cmd_valid   = evt_cmd_valid & cmd_to_lkp;
  assign sac_cmd_valid   = evt_cmd_valid & ~cmd_to_lkp;
  assign cmd_ready       = cmd_to_lkp ? lkp_cmd_ready : sac_cmd_ready;

  // Merge completions; sk_evt runs one command at a time
  assign cmd_done        = sac_cmd_done | lkp_cmd_done;
  assign cmd_done_tag    = lkp_cmd_done ? lkp_cmd_done_tag : sac_cmd_done_tag;
  assign cmd_done_status = lkp_cmd_done ? lkp_cmd_done_status : sac_cmd_done_status;
  assign cmd_done_op     = lkp_cmd_done ? lkp_cmd_done_op : sac_cmd_done_op;
  assign cmd_done_sa     = lkp_cmd_done ? lkp_cmd_done_sa : sac_cmd_done_sa;

  // Take H and H squared from the hash key of GCM jobs
  wire [511:0] job_hk;
  wire         job_cbc;

  assign job_h  = job_hk[127:0];
  assign job_h2 = job_hk[255:128];

  sk_sac #(
      .DIRECTION(DIRECTION)
  ) u_sac (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .frm_dsc_valid      (lkp_dsc_valid),
      .sac_dsc_ready      (sac_dsc_ready),
      .frm_dsc_handle     (lkp_dsc_handle),
      .frm_dsc_len        (lkp_dsc_len),
      .frm_dsc_sa         (lkp_dsc_sa),
      .frm_dsc_ord        (lkp_dsc_ord),
      .frm_dsc_v6         (lkp_dsc_v6),
      .frm_dsc_hlen       (lkp_dsc_hlen),
      .frm_dsc_proto      (lkp_dsc_proto),
      .frm_dsc_tos        (lkp_dsc_tos),
      .frm_dsc_kind       (lkp_dsc_kind),
      .frm_dsc_rsn        (lkp_dsc_rsn),
      .frm_dsc_seq_lo     (lkp_dsc_seq_lo),
      .frm_dsc_iv         (lkp_dsc_iv),
      .frm_dsc_udp        (lkp_dsc_udp),
      .frm_dsc_text_len   (lkp_dsc_text_len),
      .sac_job_valid      (sac_job_valid),
      .sac_job_ready      (sac_job_ready),
      .job_kind           (job_kind),
      .job_rsn            (job_rsn),
      .job_handle         (job_handle),
      .job_len            (job_len),
      .job_text_len       (job_text_len),
      .job_pad_len        (job_pad_len),
      .job_next_hdr       (job_next_hdr),
      .job_v6             (job_v6),
      .job_hlen           (job_hlen),
      .job_tos            (job_tos),
      .job_sa             (job_sa),
      .job_ord            (job_ord),
      .job_tunnel         (job_tunnel),
      .job_outer_v6       (job_outer_v6),
      .job_udp            (job_udp),
      .job_esn            (job_esn),
      .job_dscp_set       (job_dscp_set),
      .job_spi            (job_spi),
      .job_seq            (job_seq),
      .job_tpl            (job_tpl),
      .job_key256         (job_key256),
      .job_rk             (job_rk),
      .job_hk             (job_hk),
      .job_cbc            (job_cbc),
      .job_salt           (job_salt),
      .job_iv             (job_iv),
      .job_line           (job_line),
      .job_nat_adj        (job_nat_adj),
      .frm_rel_valid      (1'b0),
      .frm_rel_line       (8'd0),
      .frm_disp_valid     (frm_disp_valid),
      .frm_disp_pool      (frm_disp_pool),
      .frm_cm_valid       (frm_cm_valid),
      .seq_cm_ready       (seq_cm_ready),
      .frm_cm_commit      (frm_cm_commit),
      .frm_cm_line        (frm_cm_line),
      .frm_cm_sa          (frm_cm_sa),
      .frm_cm_seq         (frm_cm_seq),
      .frm_cm_len         (frm_cm_len),
      .seq_cv_valid       (seq_cv_valid),
      .seq_cv_ok          (seq_cv_ok),
      .seq_cv_fault       (seq_cv_fault),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .evt_ctx_base       (evt_ctx_base),
      .evt_cmd_valid      (sac_cmd_valid),
      .sac_cmd_ready      (sac_cmd_ready),
      .evt_cmd_op         (evt_cmd_op),
      .evt_cmd_sa         (evt_cmd_sa),
      .evt_cmd_tag        (evt_cmd_tag),
      .sac_cmd_done       (sac_cmd_done),
      .sac_cmd_done_tag   (sac_cmd_done_tag),
      .sac_cmd_done_status(sac_cmd_done_status),
      .sac_cmd_done_op    (sac_cmd_done_op),
      .sac_cmd_done_sa    (sac_cmd_done_sa),
      .sac_evt_valid      (sac_evt_valid),
      .sac_evt_data       (sac_evt_data),
      .sac_evt_lost       (sac_evt_lost),
      .seq_evt_valid      (seq_evt_valid),
      .seq_evt_data       (seq_evt_data),
      .sac_ecc_corr       (sac_ecc_corr),
      .sac_ecc_uncorr     (sac_ecc_uncorr)
  );

  // Split the dispatch job over its receivers, with the key job to sk_gcm
  // or to the pool
  assign job_gcm_key   = (job_kind == SK_KIND_PROCESS) & ~job_cbc;
  assign job_cbh_key   = (job_kind == SK_KIND_PROCESS) & job_cbc;
  assign job_key_ready = job_gcm_key ? gcm_kj_ready : (job_cbh_key ? cbh_kj_ready : 1'b1);
  assign sac_job_ready = frm_fj_ready & frm_bj_ready & job_key_ready;
  assign sac_fj_valid  = sac_job_valid & frm_bj_ready & job_key_ready;
  assign sac_bj_valid  = sac_job_valid & frm_fj_ready & job_key_ready;
  assign sac_kj_valid  = sac_job_valid & job_gcm_key & frm_fj_ready & frm_bj_ready;
  assign cbh_kj_valid  = sac_job_valid & job_cbh_key & frm_fj_ready & frm_bj_ready;

  sk_frm_front_ing u_front (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .sac_fj_valid  (sac_fj_valid),
      .frm_fj_ready  (frm_fj_ready),
      .job_kind      (job_kind),
      .job_handle    (job_handle),
      .job_len       (job_len),
      .job_text_len  (job_text_len),
      .job_v6        (job_v6),
      .job_tunnel    (job_tunnel),
      .job_udp       (job_udp),
      .job_cbc       (job_cbc),
      .frm_rd_valid  (frm_rd_valid),
      .buf_rd_ready  (buf_rd_ready),
      .frm_rd_handle (frm_rd_handle),
      .frm_rd_len    (frm_rd_len),
      .frm_rd_discard(frm_rd_discard),
      .buf_rd_tvalid (buf_rd_tvalid),
      .frm_rd_tready (frm_rd_tready),
      .buf_rd_tdata  (buf_rd_tdata),
      .buf_rd_tkeep  (buf_rd_tkeep),
      .buf_rd_tlast  (buf_rd_tlast),
      .frm_fe_tvalid (frm_fe_tvalid),
      .gcm_fe_tready (fe_tready),
      .frm_fe_tdata  (frm_fe_tdata),
      .frm_fe_tkeep  (frm_fe_tkeep),
      .frm_fe_tlast  (frm_fe_tlast),
      .frm_fe_clear  (frm_fe_clear),
      .frm_fe_kind   (frm_fe_kind),
      .frm_fe_cbc    (frm_fe_cbc),
      .frm_icv_valid (frm_icv_valid),
      .gcm_icv_ready (icv_ready),
      .frm_icv       (frm_icv),
      .frm_icv_cbc   (frm_icv_cbc),
      .frm_icv_iv    (frm_icv_iv),
      .frm_tail_valid(frm_tail_valid),
      .frm_tail_ready(frm_tail_ready),
      .frm_tail      (frm_tail)
  );

  // Steer CBC items and their ICVs to the pool
  assign fe_gcm_tvalid = frm_fe_tvalid & ~frm_fe_cbc;
  assign fe_cbh_tvalid = frm_fe_tvalid & frm_fe_cbc;
  assign fe_tready     = frm_fe_cbc ? cbh_fe_tready : gcm_fe_tready;
  assign icv_gcm_valid = frm_icv_valid & ~frm_icv_cbc;
  assign icv_cbh_valid = frm_icv_valid & frm_icv_cbc;
  assign icv_ready     = frm_icv_cbc ? cbh_icv_ready : gcm_icv_ready;

  sk_gcm #(
      .DIRECTION(DIRECTION)
  ) u_gcm (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .sac_kj_valid (sac_kj_valid),
      .gcm_kj_ready (gcm_kj_ready),
      .job_rk       (job_rk),
      .job_key256   (job_key256),
      .job_salt     (job_salt),
      .job_seq      (job_seq),
      .job_iv       (job_iv),
      .job_spi      (job_spi),
      .job_esn      (job_esn),
      .job_h        (job_h),
      .job_h2       (job_h2),
      .job_text_len (job_text_len),
      .frm_fe_tvalid(fe_gcm_tvalid),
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
      .frm_icv_valid(icv_gcm_valid),
      .gcm_icv_ready(gcm_icv_ready),
      .frm_icv      (frm_icv),
      .gcm_tag_valid(gcm_tag_valid),
      .frm_tag_ready(frm_tag_ready),
      .gcm_tag      (gcm_tag),
      .gcm_tag_ok   (gcm_tag_ok)
  );

  // Start the inverse cipher of the pool from the last two round keys
  wire [SK_CBH_RK_PAIR_W-1:0] cbh_rk_pair = job_key256 ?
      job_rk[SK_CBH_RK_LAST_256_LSB+:SK_CBH_RK_PAIR_W] :
      job_rk[SK_CBH_RK_LAST_128_LSB+:SK_CBH_RK_PAIR_W];

  sk_cbh #(
      .DIRECTION(DIRECTION)
  ) u_cbh (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .sac_kj_valid  (cbh_kj_valid),
      .cbh_kj_ready  (cbh_kj_ready),
      .job_rk_pair   (cbh_rk_pair),
      .job_key256    (job_key256),
      .job_hk        (job_hk),
      .job_spi       (job_spi),
      .job_seq       (job_seq),
      .job_esn       (job_esn),
      .job_iv        (128'd0),
      .job_text_len  (job_text_len),
      .frm_fe_tvalid (fe_cbh_tvalid),
      .cbh_fe_tready (cbh_fe_tready),
      .frm_fe_tdata  (frm_fe_tdata),
      .frm_fe_tkeep  (frm_fe_tkeep),
      .frm_fe_tlast  (frm_fe_tlast),
      .frm_fe_clear  (frm_fe_clear),
      .frm_fe_kind   (frm_fe_kind),
      .cbh_be_tvalid (cbh_be_tvalid),
      .frm_be_tready (cbh_be_tready),
      .cbh_be_tdata  (cbh_be_tdata),
      .cbh_be_tkeep  (cbh_be_tkeep),
      .cbh_be_tlast  (cbh_be_tlast),
      .cbh_be_clear  (cbh_be_clear),
      .cbh_be_kind   (cbh_be_kind),
      .frm_icv_valid (icv_cbh_valid),
      .cbh_icv_ready (cbh_icv_ready),
      .frm_icv       (frm_icv),
      .frm_icv_iv    (frm_icv_iv),
      .cbh_pkt_valid (cbh_pkt_valid),
      .frm_pkt_ready (frm_pkt_ready),
      .cbh_pkt_iv    (cbh_pkt_iv),
      .cbh_pkt_icv   (cbh_pkt_icv),
      .cbh_pkt_icv_ok(cbh_pkt_icv_ok)
  );

  sk_frm_back_ing u_back (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .sac_bj_valid     (sac_bj_valid),
      .frm_bj_ready     (frm_bj_ready),
      .job_kind         (job_kind),
      .job_rsn          (job_rsn),
      .job_len          (job_len),
      .job_text_len     (job_text_len),
      .job_v6           (job_v6),
      .job_hlen         (job_hlen),
      .job_tos          (job_tos),
      .job_sa           (job_sa),
      .job_ord          (job_ord),
      .job_tunnel       (job_tunnel),
      .job_udp          (job_udp),
      .job_esn          (job_esn),
      .job_seq          (job_seq),
      .job_line         (job_line),
      .job_nat_adj      (job_nat_adj),
      .job_cbc          (job_cbc),
      .gcm_be_tvalid    (gcm_be_tvalid),
      .frm_be_tready    (frm_be_tready),
      .gcm_be_tdata     (gcm_be_tdata),
      .gcm_be_tkeep     (gcm_be_tkeep),
      .gcm_be_tlast     (gcm_be_tlast),
      .gcm_be_clear     (gcm_be_clear),
      .gcm_be_kind      (gcm_be_kind),
      .gcm_tag_valid    (gcm_tag_valid),
      .frm_tag_ready    (frm_tag_ready),
      .gcm_tag_ok       (gcm_tag_ok),
      .cbh_be_tvalid    (cbh_be_tvalid),
      .cbh_be_tready    (cbh_be_tready),
      .cbh_be_tdata     (cbh_be_tdata),
      .cbh_be_tkeep     (cbh_be_tkeep),
      .cbh_be_tlast     (cbh_be_tlast),
      .cbh_be_clear     (cbh_be_clear),
      .cbh_be_kind      (cbh_be_kind),
      .cbh_pkt_valid    (cbh_pkt_valid),
      .frm_pkt_ready    (frm_pkt_ready),
      .cbh_pkt_iv       (cbh_pkt_iv),
      .cbh_pkt_icv      (cbh_pkt_icv),
      .cbh_pkt_icv_ok   (cbh_pkt_icv_ok),
      .frm_tail_valid   (frm_tail_valid),
      .frm_tail_ready   (frm_tail_ready),
      .frm_tail         (frm_tail),
      .frm_cm_valid     (frm_cm_valid),
      .seq_cm_ready     (seq_cm_ready),
      .frm_cm_commit    (frm_cm_commit),
      .frm_cm_line      (frm_cm_line),
      .frm_cm_sa        (frm_cm_sa),
      .frm_cm_seq       (frm_cm_seq),
      .frm_cm_len       (frm_cm_len),
      .seq_cv_valid     (seq_cv_valid),
      .seq_cv_ok        (seq_cv_ok),
      .seq_cv_fault     (seq_cv_fault),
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

  sk_evt #(
      .DIRECTION(DIRECTION)
  ) u_evt (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .irq                (irq),
      .evt_enable         (evt_enable),
      .evt_ctx_base       (evt_ctx_base),
      .evt_udp_port       (evt_udp_port),
      .evt_ready          (evt_ready),
      .evt_in_hold        (evt_in_hold),
      .evt_cmd_valid      (evt_cmd_valid),
      .sac_cmd_ready      (cmd_ready),
      .evt_cmd_op         (evt_cmd_op),
      .evt_cmd_sa         (evt_cmd_sa),
      .evt_cmd_tag        (evt_cmd_tag),
      .evt_cmd_arg        (evt_cmd_arg),
      .evt_cmd_lai        (evt_cmd_lai),
      .sac_cmd_done       (cmd_done),
      .sac_cmd_done_tag   (cmd_done_tag),
      .sac_cmd_done_status(cmd_done_status),
      .sac_cmd_done_op    (cmd_done_op),
      .sac_cmd_done_sa    (cmd_done_sa),
      .sac_evt_valid      (sac_evt_valid),
      .sac_evt_data       (sac_evt_data),
      .sac_evt_lost       (sac_evt_lost),
      .seq_evt_valid      (seq_evt_valid),
      .seq_evt_data       (seq_evt_data),
      .sac_ecc_corr       (sac_ecc_corr),
      .sac_ecc_uncorr     (sac_ecc_uncorr),
      .s_axis_pkt_tvalid  (s_axis_pkt_tvalid),
      .s_axis_pkt_tready  (s_axis_pkt_tready),
      .s_axis_pkt_tkeep   (s_axis_pkt_tkeep),
      .s_axis_pkt_tlast   (s_axis_pkt_tlast),
      .m_axis_pkt_tvalid  (m_axis_pkt_tvalid),
      .m_axis_pkt_tready  (m_axis_pkt_tready),
      .m_axis_pkt_tkeep   (m_axis_pkt_tkeep),
      .m_axis_pkt_tlast   (m_axis_pkt_tlast),
      .m_axis_pkt_tuser   (m_axis_pkt_tuser),
      .frm_rec_valid      (frm_rec_valid),
      .evt_rec_ready      (evt_rec_ready),
      .frm_rec_data       (frm_rec_data),
      .m_axis_rec_tvalid  (m_axis_rec_tvalid),
      .m_axis_rec_tready  (m_axis_rec_tready),
      .m_axis_rec_tdata   (m_axis_rec_tdata),
      .m_axis_rec_tlast   (m_axis_rec_tlast)
  );

  // Sink the egress-only outputs of shared units
  wire unused_egress = &{1'b0, gcm_tag, job_pad_len, job_next_hdr, job_dscp_set, job_tpl, job_outer_v6};

endmodule
