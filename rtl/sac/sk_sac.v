// SA cache and sequence unit

module sk_sac #(
    parameter        DIRECTION  = 0,
    parameter [63:0] LEASE_STEP = 64'd65536,
    parameter [63:0] LEASE_LOW  = 64'd32768
) (
    input wire clk,
    input wire rst_n,

    // Descriptor in
    input wire frm_dsc_valid,
    output wire sac_dsc_ready,
    input wire [7:0] frm_dsc_handle,
    input wire [13:0] frm_dsc_len,
    input wire [11:0] frm_dsc_sa,
    input wire [15:0] frm_dsc_ord,
    input wire frm_dsc_v6,
    input wire [6:0] frm_dsc_hlen,
    input wire [7:0] frm_dsc_proto,
    input wire [7:0] frm_dsc_tos,
    input wire [1:0] frm_dsc_kind,
    input wire [7:0] frm_dsc_rsn,
    input wire [31:0] frm_dsc_seq_lo,
    input wire [63:0] frm_dsc_iv,
    input wire frm_dsc_udp,
    input wire [13:0] frm_dsc_text_len,

    // Dispatch job
    output wire sac_job_valid,
    input wire sac_job_ready,
    output wire [1:0] job_kind,
    output wire [7:0] job_rsn,
    output wire [7:0] job_handle,
    output wire [13:0] job_len,
    output wire [13:0] job_text_len,
    output wire [7:0] job_pad_len,
    output wire [7:0] job_next_hdr,
    output wire job_v6,
    output wire [6:0] job_hlen,
    output wire [7:0] job_tos,
    output wire [11:0] job_sa,
    output wire [15:0] job_ord,
    output wire job_tunnel,
    output wire job_outer_v6,
    output wire job_udp,
    output wire job_esn,
    output wire job_dscp_set,
    output wire [31:0] job_spi,
    output wire [63:0] job_seq,
    output wire [511:0] job_tpl,
    output wire job_key256,
    output wire [1919:0] job_rk,
    output wire [511:0] job_hk,
    output wire job_cbc,
    output wire [31:0] job_salt,
    output wire [63:0] job_iv,
    output wire [7:0] job_line,
    output wire [15:0] job_nat_adj,

    // Egress pool releases, one per CBC job when the pool has finished it
    input wire frm_rel_valid,
    input wire [7:0] frm_rel_line,

    // Dispositions at the back editor, by path
    input wire frm_disp_valid,
    input wire frm_disp_pool,

    // Commit requests and verdicts, ingress only
    input wire frm_cm_valid,
    output wire seq_cm_ready,
    input wire frm_cm_commit,
    input wire [7:0] frm_cm_line,
    input wire [11:0] frm_cm_sa,
    input wire [63:0] frm_cm_seq,
    input wire [13:0] frm_cm_len,
    output wire seq_cv_valid,
    output wire seq_cv_ok,
    output wire seq_cv_fault,

    // Context memory
    output wire [3:0] m_axi_awid,
    output wire [63:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [255:0] m_axi_wdata,
    output wire [31:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [3:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [3:0] m_axi_arid,
    output wire [63:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [3:0] m_axi_rid,
    input wire [255:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    // Context base and commands
    input wire [63:0] evt_ctx_base,
    input wire evt_cmd_valid,
    output wire sac_cmd_ready,
    input wire [3:0] evt_cmd_op,
    input wire [11:0] evt_cmd_sa,
    input wire [7:0] evt_cmd_tag,
    output wire sac_cmd_done,
    output wire [7:0] sac_cmd_done_tag,
    output wire [7:0] sac_cmd_done_status,
    output wire [3:0] sac_cmd_done_op,
    output wire [11:0] sac_cmd_done_sa,

    // Events and ECC
    output wire sac_evt_valid,
    output wire [63:0] sac_evt_data,
    output wire [2:0] sac_evt_lost,
    output wire seq_evt_valid,
    output wire [63:0] seq_evt_data,
    output wire [1:0] sac_ecc_corr,
    output wire [1:0] sac_ecc_uncorr
);

  `include "sk_sac_defs.vh"

  localparam DSC_W = (DIRECTION != 0) ? SAC_DSC_ING_W : SAC_DSC_W;

  // Cache control to memory side
  wire          ctl_fill_valid;
  wire          mem_fill_ready;
  wire [  11:0] ctl_fill_sa;
  wire [   7:0] ctl_fill_line;
  wire          mem_fd_valid;
  wire          ctl_fd_ready;
  wire [   7:0] mem_fd_line;
  wire [  11:0] mem_fd_sa;
  wire          mem_fd_err;
  wire [  31:0] mem_fd_flags;
  wire [  31:0] mem_fd_spi;
  wire [  31:0] mem_fd_salt;
  wire [  15:0] mem_fd_nat;
  wire [ 255:0] mem_fd_limits;
  wire [1919:0] mem_fd_rk;
  wire [ 511:0] mem_fd_hk;
  wire [ 511:0] mem_fd_tpl;
  wire [ 511:0] mem_fd_mut;
  wire [1023:0] mem_fd_win;
  wire          ctl_wr_valid;
  wire          mem_wr_ready;
  wire [  11:0] ctl_wr_sa;
  wire [   7:0] ctl_wr_line;
  wire [   1:0] ctl_wr_kind;
  wire [ 511:0] ctl_wr_mut;
  wire [1023:0] ctl_wr_win;
  wire          ctl_wr_win_en;
  wire          ctl_wr_faulted;
  wire [   4:0] ctl_flt_valid;
  wire [  59:0] ctl_flt_sa;
  wire          mem_wd_valid;
  wire [   7:0] mem_wd_line;
  wire [  11:0] mem_wd_sa;
  wire [   1:0] mem_wd_kind;
  wire          mem_wd_err;
  wire          mem_wd_cancel;

  // Cache control to sequence unit
  wire          ctl_sq_valid;
  wire          seq_sq_ready;
  wire [   1:0] ctl_sq_op;
  wire [   7:0] ctl_sq_line;
  wire [  11:0] ctl_sq_sa;
  wire [  13:0] ctl_sq_len;
  wire [ 511:0] ctl_sq_mut;
  wire [  31:0] ctl_sq_seq_lo;
  wire [1023:0] ctl_sq_win;
  wire [1023:0] seq_wr_win;
  wire          seq_rel_valid;
  wire [   7:0] seq_rel_line;
  wire          ctl_sq_skip_s3;
  wire          ctl_sq_esn_s3;
  wire [ 255:0] ctl_sq_lim_s3;
  wire [  23:0] ctl_sq_qline;
  wire [   2:0] seq_sq_blocked;
  wire          seq_res_valid;
  wire          seq_res_skip;
  wire          seq_res_drop;
  wire [   7:0] seq_res_rsn;
  wire          seq_res_fault;
  wire          seq_res_unc;
  wire [  63:0] seq_res_seq;
  wire          seq_snap_fail;
  wire          seq_snap_unc;
  wire [  11:0] seq_snap_sa;
  wire          seq_wr_valid;
  wire [  11:0] seq_wr_sa;
  wire [   7:0] seq_wr_line;
  wire [   1:0] seq_wr_kind;
  wire [ 511:0] seq_wr_mut;
  wire          seq_renew_valid;
  wire [   7:0] seq_renew_line;
  wire          ctl_wr_swallow;
  wire          seq_wr_ready;
  wire          rf_hold_valid;
  wire [   7:0] rf_hold_line;
  wire          seq_cm_unc_valid;
  wire [   7:0] seq_cm_unc_line;
  wire          rf_fault_valid;
  wire [   7:0] rf_fault_line;
  wire          seq_ecc_corr;
  wire          dsp_ecc_corr;

  // Monitor points, read by testbenches through the hierarchy
  /* verilator lint_off UNUSEDSIGNAL */
  wire          mon_dsp_valid;
  wire [  11:0] mon_dsp_sa;
  wire          mon_dsp_replay;
  wire          mon_rf_start;
  wire [  11:0] mon_rf_sa;
  wire          mon_fill_issue;
  wire [  11:0] mon_fill_sa;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count both corrections of a cycle
  assign sac_ecc_corr = {1'b0, dsp_ecc_corr} + {1'b0, seq_ecc_corr};

  // Cache control
  sk_sac_ctl #(
      .DIRECTION(DIRECTION),
      .DSC_W    (DSC_W)
  ) u_ctl (
      .clk                (clk),
      .rst_n              (rst_n),
      .frm_dsc_valid      (frm_dsc_valid),
      .sac_dsc_ready      (sac_dsc_ready),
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
      .frm_dsc_ext        ({frm_dsc_text_len, frm_dsc_udp, frm_dsc_iv, frm_dsc_seq_lo}),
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
      .ctl_fill_valid     (ctl_fill_valid),
      .mem_fill_ready     (mem_fill_ready),
      .ctl_fill_sa        (ctl_fill_sa),
      .ctl_fill_line      (ctl_fill_line),
      .mem_fd_valid       (mem_fd_valid),
      .ctl_fd_ready       (ctl_fd_ready),
      .mem_fd_line        (mem_fd_line),
      .mem_fd_sa          (mem_fd_sa),
      .mem_fd_err         (mem_fd_err),
      .mem_fd_flags       (mem_fd_flags),
      .mem_fd_spi         (mem_fd_spi),
      .mem_fd_salt        (mem_fd_salt),
      .mem_fd_nat         (mem_fd_nat),
      .mem_fd_limits      (mem_fd_limits),
      .mem_fd_rk          (mem_fd_rk),
      .mem_fd_hk          (mem_fd_hk),
      .mem_fd_tpl         (mem_fd_tpl),
      .mem_fd_mut         (mem_fd_mut),
      .mem_fd_win         (mem_fd_win),
      .ctl_wr_valid       (ctl_wr_valid),
      .ctl_wr_swallow     (ctl_wr_swallow),
      .mem_wr_ready       (mem_wr_ready),
      .ctl_wr_sa          (ctl_wr_sa),
      .ctl_wr_line        (ctl_wr_line),
      .ctl_wr_kind        (ctl_wr_kind),
      .ctl_wr_mut         (ctl_wr_mut),
      .ctl_wr_win         (ctl_wr_win),
      .ctl_wr_win_en      (ctl_wr_win_en),
      .ctl_wr_faulted     (ctl_wr_faulted),
      .ctl_flt_valid      (ctl_flt_valid),
      .ctl_flt_sa         (ctl_flt_sa),
      .mem_wd_valid       (mem_wd_valid),
      .mem_wd_line        (mem_wd_line),
      .mem_wd_sa          (mem_wd_sa),
      .mem_wd_kind        (mem_wd_kind),
      .mem_wd_err         (mem_wd_err),
      .mem_wd_cancel      (mem_wd_cancel),
      .ctl_sq_valid       (ctl_sq_valid),
      .seq_sq_ready       (seq_sq_ready),
      .ctl_sq_op          (ctl_sq_op),
      .ctl_sq_line        (ctl_sq_line),
      .ctl_sq_sa          (ctl_sq_sa),
      .ctl_sq_len         (ctl_sq_len),
      .ctl_sq_mut         (ctl_sq_mut),
      .ctl_sq_seq_lo      (ctl_sq_seq_lo),
      .ctl_sq_win         (ctl_sq_win),
      .ctl_sq_skip_s3     (ctl_sq_skip_s3),
      .ctl_sq_esn_s3      (ctl_sq_esn_s3),
      .ctl_sq_lim_s3      (ctl_sq_lim_s3),
      .ctl_sq_qline       (ctl_sq_qline),
      .seq_sq_blocked     (seq_sq_blocked),
      .seq_res_valid      (seq_res_valid),
      .seq_res_skip       (seq_res_skip),
      .seq_res_drop       (seq_res_drop),
      .seq_res_rsn        (seq_res_rsn),
      .seq_res_fault      (seq_res_fault),
      .seq_res_unc        (seq_res_unc),
      .seq_res_seq        (seq_res_seq),
      .seq_snap_fail      (seq_snap_fail),
      .seq_snap_unc       (seq_snap_unc),
      .seq_snap_sa        (seq_snap_sa),
      .seq_wr_valid       (seq_wr_valid),
      .seq_wr_sa          (seq_wr_sa),
      .seq_wr_line        (seq_wr_line),
      .seq_wr_kind        (seq_wr_kind),
      .seq_wr_mut         (seq_wr_mut),
      .seq_wr_win         (seq_wr_win),
      .seq_rel_valid      (seq_rel_valid),
      .seq_rel_line       (seq_rel_line),
      .seq_cv_ok          (seq_cv_ok),
      .seq_renew_valid    (seq_renew_valid),
      .seq_renew_line     (seq_renew_line),
      .frm_disp_valid     (frm_disp_valid),
      .frm_disp_pool      (frm_disp_pool),
      .rf_hold_valid      (rf_hold_valid),
      .rf_hold_line       (rf_hold_line),
      .seq_cm_unc_valid   (seq_cm_unc_valid),
      .seq_cm_unc_line    (seq_cm_unc_line),
      .rf_fault_valid     (rf_fault_valid),
      .rf_fault_line      (rf_fault_line),
      .evt_cmd_valid      (evt_cmd_valid),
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
      .dsp_ecc_corr       (dsp_ecc_corr),
      .ecc_unc            (sac_ecc_uncorr),
      .mon_dsp_valid      (mon_dsp_valid),
      .mon_dsp_sa         (mon_dsp_sa),
      .mon_dsp_replay     (mon_dsp_replay),
      .mon_rf_start       (mon_rf_start),
      .mon_rf_sa          (mon_rf_sa)
  );

  // A lease write that a refetch drops is taken from the sequence unit without a slot
  assign seq_wr_ready = mem_wr_ready | ctl_wr_swallow;

  // Sequence state
  generate
    if (DIRECTION == 0) begin : g_seq_eg
    sk_seq #(
        .DIRECTION (DIRECTION),
        .LEASE_STEP(LEASE_STEP),
        .LEASE_LOW (LEASE_LOW)
    ) u_seq (
        .clk            (clk),
        .rst_n          (rst_n),
        .ctl_sq_valid   (ctl_sq_valid),
        .seq_sq_ready   (seq_sq_ready),
        .ctl_sq_op      (ctl_sq_op),
        .ctl_sq_line    (ctl_sq_line),
        .ctl_sq_sa      (ctl_sq_sa),
        .ctl_sq_len     (ctl_sq_len),
        .ctl_sq_mut     (ctl_sq_mut),
        .ctl_sq_skip_s3 (ctl_sq_skip_s3),
        .ctl_sq_esn_s3  (ctl_sq_esn_s3),
        .ctl_sq_lim_s3  (ctl_sq_lim_s3),
        .ctl_sq_qline   (ctl_sq_qline),
        .seq_sq_blocked (seq_sq_blocked),
        .seq_res_valid  (seq_res_valid),
        .seq_res_skip   (seq_res_skip),
        .seq_res_drop   (seq_res_drop),
        .seq_res_rsn    (seq_res_rsn),
        .seq_res_fault  (seq_res_fault),
        .seq_res_seq    (seq_res_seq),
        .seq_snap_fail  (seq_snap_fail),
        .seq_snap_sa    (seq_snap_sa),
        .seq_wr_valid   (seq_wr_valid),
        .mem_wr_ready   (seq_wr_ready),
        .seq_wr_sa      (seq_wr_sa),
        .seq_wr_line    (seq_wr_line),
        .seq_wr_kind    (seq_wr_kind),
        .seq_wr_mut     (seq_wr_mut),
        .seq_renew_valid(seq_renew_valid),
        .seq_renew_line (seq_renew_line),
        .mem_wd_valid   (mem_wd_valid),
        .mem_wd_line    (mem_wd_line),
        .mem_wd_kind    (mem_wd_kind),
        .mem_wd_err     (mem_wd_err),
        .seq_evt_valid  (seq_evt_valid),
        .seq_evt_data   (seq_evt_data),
        .seq_ecc_corr   (seq_ecc_corr)
    );

      // Egress CBC jobs keep their line count until the pool has finished them
      assign seq_wr_win    = {1024{1'b0}};
      assign seq_rel_valid = frm_rel_valid;
      assign seq_rel_line  = frm_rel_line;
      assign seq_cm_ready  = 1'b0;
      assign seq_cv_valid  = 1'b0;
      assign seq_cv_ok     = 1'b0;
      assign seq_cv_fault  = 1'b0;
      // An egress fault is always the request's own uncorrectable read
      assign seq_res_unc   = seq_res_fault;
      assign seq_snap_unc  = seq_snap_fail;
      assign seq_cm_unc_valid = 1'b0;
      assign seq_cm_unc_line = 8'd0;

      wire unused_ing = &{1'b0, ctl_sq_win, ctl_sq_seq_lo, frm_cm_valid, frm_cm_commit,
                         frm_cm_line, frm_cm_sa, frm_cm_seq, frm_cm_len, rf_hold_valid,
                         rf_hold_line, rf_fault_valid, rf_fault_line};
    end else begin : g_seq_ing
    sk_seq_ing #(
        .DIRECTION (DIRECTION),
        .LEASE_STEP(LEASE_STEP),
        .LEASE_LOW (LEASE_LOW)
    ) u_seq (
        .clk            (clk),
        .rst_n          (rst_n),
        .ctl_sq_valid   (ctl_sq_valid),
        .seq_sq_ready   (seq_sq_ready),
        .ctl_sq_op      (ctl_sq_op),
        .ctl_sq_line    (ctl_sq_line),
        .ctl_sq_sa      (ctl_sq_sa),
        .ctl_sq_len     (ctl_sq_len),
        .ctl_sq_mut     (ctl_sq_mut),
        .ctl_sq_win     (ctl_sq_win),
        .ctl_sq_seq_lo  (ctl_sq_seq_lo),
        .ctl_sq_skip_s3 (ctl_sq_skip_s3),
        .ctl_sq_esn_s3  (ctl_sq_esn_s3),
        .ctl_sq_lim_s3  (ctl_sq_lim_s3),
        .ctl_sq_qline   (ctl_sq_qline),
        .seq_sq_blocked (seq_sq_blocked),
        .seq_res_valid  (seq_res_valid),
        .seq_res_skip   (seq_res_skip),
        .seq_res_drop   (seq_res_drop),
        .seq_res_rsn    (seq_res_rsn),
        .seq_res_fault  (seq_res_fault),
        .seq_res_unc    (seq_res_unc),
        .seq_res_seq    (seq_res_seq),
        .seq_snap_fail  (seq_snap_fail),
        .seq_snap_unc   (seq_snap_unc),
        .seq_snap_sa    (seq_snap_sa),
        .seq_wr_valid   (seq_wr_valid),
        .mem_wr_ready   (seq_wr_ready),
        .seq_wr_sa      (seq_wr_sa),
        .seq_wr_line    (seq_wr_line),
        .seq_wr_kind    (seq_wr_kind),
        .seq_wr_mut     (seq_wr_mut),
        .seq_wr_win     (seq_wr_win),
        .seq_renew_valid(seq_renew_valid),
        .seq_renew_line (seq_renew_line),
        .mem_wd_valid   (mem_wd_valid),
        .mem_wd_line    (mem_wd_line),
        .mem_wd_kind    (mem_wd_kind),
        .mem_wd_err     (mem_wd_err),
        .seq_evt_valid  (seq_evt_valid),
        .seq_evt_data   (seq_evt_data),
        .seq_ecc_corr   (seq_ecc_corr),
        .frm_cm_valid   (frm_cm_valid),
        .seq_cm_ready   (seq_cm_ready),
        .frm_cm_commit  (frm_cm_commit),
        .frm_cm_line    (frm_cm_line),
        .frm_cm_sa      (frm_cm_sa),
        .frm_cm_seq     (frm_cm_seq),
        .frm_cm_len     (frm_cm_len),
        .seq_cv_valid   (seq_cv_valid),
        .seq_cv_ok      (seq_cv_ok),
        .seq_rel_valid  (seq_rel_valid),
        .seq_rel_line   (seq_rel_line),
        .seq_cv_fault   (seq_cv_fault),
        .rf_hold_valid  (rf_hold_valid),
        .rf_hold_line   (rf_hold_line),
        .rf_fault_valid (rf_fault_valid),
        .rf_fault_line  (rf_fault_line),
        .seq_cm_unc_valid(seq_cm_unc_valid),
        .seq_cm_unc_line(seq_cm_unc_line)
    );

      wire unused_rel = &{1'b0, frm_rel_valid, frm_rel_line};
    end
  endgenerate

  // Context memory master
  sk_sac_mem #(
      .DIRECTION(DIRECTION)
  ) u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .evt_ctx_base  (evt_ctx_base),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .ctl_fill_valid(ctl_fill_valid),
      .mem_fill_ready(mem_fill_ready),
      .ctl_fill_sa   (ctl_fill_sa),
      .ctl_fill_line (ctl_fill_line),
      .mem_fd_valid  (mem_fd_valid),
      .ctl_fd_ready  (ctl_fd_ready),
      .mem_fd_line   (mem_fd_line),
      .mem_fd_sa     (mem_fd_sa),
      .mem_fd_err    (mem_fd_err),
      .mem_fd_flags  (mem_fd_flags),
      .mem_fd_spi    (mem_fd_spi),
      .mem_fd_salt   (mem_fd_salt),
      .mem_fd_nat    (mem_fd_nat),
      .mem_fd_limits (mem_fd_limits),
      .mem_fd_rk     (mem_fd_rk),
      .mem_fd_hk     (mem_fd_hk),
      .mem_fd_tpl    (mem_fd_tpl),
      .mem_fd_mut    (mem_fd_mut),
      .mem_fd_win    (mem_fd_win),
      .ctl_wr_valid  (ctl_wr_valid),
      .mem_wr_ready  (mem_wr_ready),
      .ctl_wr_sa     (ctl_wr_sa),
      .ctl_wr_line   (ctl_wr_line),
      .ctl_wr_kind   (ctl_wr_kind),
      .ctl_wr_mut    (ctl_wr_mut),
      .ctl_wr_win    (ctl_wr_win),
      .ctl_wr_win_en (ctl_wr_win_en),
      .ctl_wr_faulted(ctl_wr_faulted),
      .ctl_flt_valid (ctl_flt_valid),
      .ctl_flt_sa    (ctl_flt_sa),
      .mem_wd_valid  (mem_wd_valid),
      .mem_wd_line   (mem_wd_line),
      .mem_wd_sa     (mem_wd_sa),
      .mem_wd_kind   (mem_wd_kind),
      .mem_wd_err    (mem_wd_err),
      .mem_wd_cancel (mem_wd_cancel),
      .mem_ar_issue  (mon_fill_issue),
      .mem_ar_sa     (mon_fill_sa)
  );

endmodule
