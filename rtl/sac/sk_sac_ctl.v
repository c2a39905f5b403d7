// SA cache control

module sk_sac_ctl #(
    parameter DIRECTION = 0,
    parameter DSC_W     = 84
) (
    input wire clk,
    input wire rst_n,

    // Descriptor in
    input  wire        frm_dsc_valid,
    output wire        sac_dsc_ready,
    input  wire [ 7:0] frm_dsc_handle,
    input  wire [13:0] frm_dsc_len,
    input  wire [11:0] frm_dsc_sa,
    input  wire [15:0] frm_dsc_ord,
    input  wire        frm_dsc_v6,
    input  wire [ 6:0] frm_dsc_hlen,
    input  wire [ 7:0] frm_dsc_proto,
    input  wire [ 7:0] frm_dsc_tos,
    input  wire [ 1:0] frm_dsc_kind,
    input  wire [ 7:0] frm_dsc_rsn,
    input  wire [110:0] frm_dsc_ext,

    // Job out
    output wire          sac_job_valid,
    input  wire          sac_job_ready,
    output wire [   1:0] job_kind,
    output wire [   7:0] job_rsn,
    output wire [   7:0] job_handle,
    output wire [  13:0] job_len,
    output wire [  13:0] job_text_len,
    output wire [   7:0] job_pad_len,
    output wire [   7:0] job_next_hdr,
    output wire          job_v6,
    output wire [   6:0] job_hlen,
    output wire [   7:0] job_tos,
    output wire [  11:0] job_sa,
    output wire [  15:0] job_ord,
    output wire          job_tunnel,
    output wire          job_outer_v6,
    output wire          job_udp,
    output wire          job_esn,
    output wire          job_dscp_set,
    output wire [  31:0] job_spi,
    output wire [  63:0] job_seq,
    output wire [ 511:0] job_tpl,
    output wire          job_key256,
    output wire [1919:0] job_rk,
    output wire [ 511:0] job_hk,
    output wire          job_cbc,
    output wire [  31:0] job_salt,
    output wire [  63:0] job_iv,
    output wire [   7:0] job_line,
    output wire [  15:0] job_nat_adj,

    // Fill request
    output wire        ctl_fill_valid,
    input  wire        mem_fill_ready,
    output wire [11:0] ctl_fill_sa,
    output wire [ 7:0] ctl_fill_line,

    // Fill done
    input  wire          mem_fd_valid,
    output wire          ctl_fd_ready,
    input  wire [   7:0] mem_fd_line,
    input  wire [  11:0] mem_fd_sa,
    input  wire          mem_fd_err,
    input  wire [  31:0] mem_fd_flags,
    input  wire [  31:0] mem_fd_spi,
    input  wire [  31:0] mem_fd_salt,
    input  wire [  15:0] mem_fd_nat,
    input  wire [ 255:0] mem_fd_limits,
    input  wire [1919:0] mem_fd_rk,
    input  wire [ 511:0] mem_fd_hk,
    input  wire [ 511:0] mem_fd_tpl,
    input  wire [ 511:0] mem_fd_mut,
    input  wire [1023:0] mem_fd_win,

    // Write request, with the sequence unit's lease writes that a refetch drops
    output wire          ctl_wr_valid,
    output wire          ctl_wr_swallow,
    input  wire          mem_wr_ready,
    output wire [  11:0] ctl_wr_sa,
    output wire [   7:0] ctl_wr_line,
    output wire [   1:0] ctl_wr_kind,
    output wire [ 511:0] ctl_wr_mut,
    output wire [1023:0] ctl_wr_win,
    output wire          ctl_wr_win_en,
    output wire          ctl_wr_faulted,

    // Fault bus, one SA per source
    output wire [ 4:0] ctl_flt_valid,
    output wire [59:0] ctl_flt_sa,

    // Write done
    input wire        mem_wd_valid,
    input wire [ 7:0] mem_wd_line,
    input wire [11:0] mem_wd_sa,
    input wire [ 1:0] mem_wd_kind,
    input wire        mem_wd_err,
    input wire        mem_wd_cancel,

    // Sequence unit
    output wire         ctl_sq_valid,
    input  wire         seq_sq_ready,
    output wire [  1:0] ctl_sq_op,
    output wire [  7:0] ctl_sq_line,
    output wire [ 11:0] ctl_sq_sa,
    output wire [ 13:0] ctl_sq_len,
    output wire [511:0] ctl_sq_mut,
    output wire [ 31:0] ctl_sq_seq_lo,
    output wire [1023:0] ctl_sq_win,
    output wire         ctl_sq_skip_s3,
    output wire         ctl_sq_esn_s3,
    output wire [255:0] ctl_sq_lim_s3,
    output wire [ 23:0] ctl_sq_qline,
    input  wire [  2:0] seq_sq_blocked,
    input  wire         seq_res_valid,
    input  wire         seq_res_skip,
    input  wire         seq_res_drop,
    input  wire [  7:0] seq_res_rsn,
    input  wire         seq_res_fault,
    input  wire         seq_res_unc,
    input  wire [ 63:0] seq_res_seq,
    input  wire         seq_snap_fail,
    input  wire         seq_snap_unc,
    input  wire [ 11:0] seq_snap_sa,
    input  wire         seq_wr_valid,
    input  wire [ 11:0] seq_wr_sa,
    input  wire [  7:0] seq_wr_line,
    input  wire [  1:0] seq_wr_kind,
    input  wire [511:0] seq_wr_mut,
    input  wire [1023:0] seq_wr_win,
    input  wire         seq_rel_valid,
    input  wire [  7:0] seq_rel_line,
    input  wire         seq_cv_ok,
    input  wire         seq_renew_valid,
    input  wire [  7:0] seq_renew_line,

    // Dispositions at the back editor, by path
    input  wire         frm_disp_valid,
    input  wire         frm_disp_pool,

    // Commit holds around a refetch, ingress only
    output wire         rf_hold_valid,
    output wire [  7:0] rf_hold_line,
    input  wire         seq_cm_unc_valid,
    input  wire [  7:0] seq_cm_unc_line,
    output wire         rf_fault_valid,
    output wire [  7:0] rf_fault_line,

    // Commands
    input  wire        evt_cmd_valid,
    output wire        sac_cmd_ready,
    input  wire [ 3:0] evt_cmd_op,
    input  wire [11:0] evt_cmd_sa,
    input  wire [ 7:0] evt_cmd_tag,
    output wire        sac_cmd_done,
    output wire [ 7:0] sac_cmd_done_tag,
    output wire [ 7:0] sac_cmd_done_status,
    output wire [ 3:0] sac_cmd_done_op,
    output wire [11:0] sac_cmd_done_sa,

    // Events and ECC
    output wire        sac_evt_valid,
    output wire [63:0] sac_evt_data,
    output wire [ 2:0] sac_evt_lost,
    output wire        dsp_ecc_corr,
    output wire [ 1:0] ecc_unc,

    // Monitor points
    output wire        mon_dsp_valid,
    output wire [11:0] mon_dsp_sa,
    output wire        mon_dsp_replay,
    output wire        mon_rf_start,
    output wire [11:0] mon_rf_sa
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  localparam TAG_W = SK_SA_W - SK_SET_W;

  // Line table
  wire [          SK_LINES-1:0] ln_valid;
  wire [    SK_LINES*TAG_W-1:0] ln_tag_all;
  wire [        SK_LINES*2-1:0] ln_state_all;
  wire [SK_LINES*SAC_CNT_W-1:0] ln_dcnt_all;
  wire [SK_LINES*SAC_CNT_W-1:0] ln_pcnt_all;
  wire [             TAG_W-1:0] ln_tag            [0:SK_LINES-1];
  wire [                   1:0] ln_state          [0:SK_LINES-1];
  // Dispatched counts, read by the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         SAC_CNT_W-1:0] ln_dcnt           [0:SK_LINES-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         SAC_CNT_W-1:0] ln_pcnt           [0:SK_LINES-1];
  wire [          SK_LINES-1:0] ln_bad;
  wire [          SK_LINES-1:0] ln_drop;
  wire [          SK_LINES-1:0] ln_drop_flt;
  wire [          SK_LINES-1:0] ln_wr_busy;
  wire [          SK_LINES-1:0] ln_dirty;
  wire [          SK_LINES-1:0] ln_rf;
  wire [          SK_LINES-1:0] ln_idle;
  wire [          SK_LINES-1:0] ln_unused;
  wire [          SK_LINES-1:0] ln_unparked;
  wire [          SK_LINES-1:0] ln_free_all;

  // Set views
  wire [     SK_SET_W-1:0] lk_probe_set;
  wire [     SK_SET_W-1:0] lk_set;
  wire [      SK_WAYS-1:0] ln_probe_valid;
  wire [SK_WAYS*TAG_W-1:0] ln_probe_tag;
  wire [      SK_WAYS-1:0] ln_probe_free;
  wire [      SK_WAYS-1:0] ln_set_valid;
  wire [      SK_WAYS-1:0] ln_set_busy;
  wire [      SK_WAYS-1:0] ln_set_bad;
  wire [      SK_WAYS-1:0] ln_set_parked;
  wire [      SK_WAYS-1:0] ln_set_held;
  wire [SK_WAYS*TAG_W-1:0] ln_set_tag;
  wire [      SK_WAYS-1:0] ln_cmd_valid;
  wire [SK_WAYS*TAG_W-1:0] ln_cmd_tag;

  // Lookup
  wire [      SK_SA_W-1:0] lk_query_sa;
  wire                     lk_park;
  wire                     lk_hit_park;
  wire [    SK_LINE_W-1:0] lk_hit_line;
  wire                     lk_count;
  wire                     lk_alloc;
  wire [    SK_LINE_W-1:0] lk_line;
  wire [        TAG_W-1:0] lk_tag;
  wire [  SK_HANDLE_W-1:0] lk_handle;
  wire [        DSC_W-1:0] lk_park_desc;
  wire                     lk_idle;
  wire [      SK_SA_W-1:0] lk_sa;
  wire                     lk_fill_req;
  wire [    SK_LINE_W-1:0] lk_fill_line;
  wire                     snap_clear;
  wire                     lk_snap_req;
  wire [    SK_LINE_W-1:0] lk_snap_line;
  wire [      SK_SA_W-1:0] lk_snap_sa;
  wire                     lq_valid;
  wire                     dsp_lq_take;
  wire                     lq_cache;
  wire [    SK_LINE_W-1:0] lq_line;
  wire [        DSC_W-1:0] lq_desc;

  // Park and replay
  wire                     rq_push_a;
  wire [    SK_LINE_W-1:0] rq_line_a;
  wire                     rq_push_b;
  wire [    SK_LINE_W-1:0] rq_line_b;
  wire [    SK_LINE_W-1:0] rp_line;
  wire                     rp_finish;
  wire                     rp_abandon;
  wire                     rp_valid;
  wire                     dsp_rp_take;
  wire                     rp_cache;
  wire [        DSC_W-1:0] rp_out_desc;

  // Fill done
  wire                     dsp_fd_take;
  wire                     fd_good;
  wire                     fd_take_good;
  wire                     fd_take_bad;

  // Write done
  wire                     wd_lease;
  wire                     wd_line_match;
  wire                     wd_first_lease;
  wire                     wd_flt_valid;
  wire                     wr_take;

  // Fault bus
  wire                     fd_flt_valid;
  wire [  SAC_FLT_SRC-1:0] flt_mark;

  // Snapshot
  wire                     sn_valid;
  wire [    SK_LINE_W-1:0] sn_line;
  wire [      SK_SA_W-1:0] sn_sa;
  wire                     dsp_sn_take;

  // Refetch slots
  wire                     dsp_unc_valid;
  wire [    SK_LINE_W-1:0] dsp_unc_line;
  wire                     dsp_rpk_valid;
  wire [    SK_LINE_W-1:0] dsp_rpk_line;
  wire [        DSC_W-1:0] dsp_rpk_desc;
  wire [    SK_LINE_W-1:0] cu_line;
  wire                     rf_start_valid;
  wire [    SK_LINE_W-1:0] rf_start_line;
  wire [      SK_SA_W-1:0] rf_start_sa;
  wire                     rf_fill_req;
  wire [      SK_SA_W-1:0] rf_fill_sa;
  wire [    SK_LINE_W-1:0] rf_fill_line;
  wire                     rf_push;
  wire [    SK_LINE_W-1:0] rf_push_line;
  wire                     fr_valid;
  wire                     rf_room;
  wire                     dsp_fr_take;
  wire [    SK_LINE_W-1:0] fr_line;
  wire                     fr_drop;
  wire [        DSC_W-1:0] fr_desc;
  wire                     fd_refetch;
  wire                     fd_spoiled;
  wire                     cm_flt_valid;
  wire [      SK_SA_W-1:0] cm_flt_sa;

  // Dispatch reports
  wire                     dsp_rel_valid;
  wire [    SK_LINE_W-1:0] dsp_rel_line;
  wire                     dsp_flt_valid;
  wire [      SK_SA_W-1:0] dsp_flt_sa;
  wire [    SK_LINE_W-1:0] dsp_flt_line;
  wire                     dsp_dirty_valid;
  wire [    SK_LINE_W-1:0] dsp_dirty_line;
  wire                     dsp_ecc_unc;

  // Commands
  wire                     map_installed;
  wire                     map_faulted;
  wire                     cmd_map_valid;
  wire                     cmd_map_installed;
  wire                     cmd_map_faulted;
  wire [      SK_SA_W-1:0] cmd_sa;
  wire [    SK_LINE_W-1:0] cmd_line;
  wire                     cmd_pin_valid;
  wire                     cmd_pin_hold;
  wire                     ln_alloc;
  wire                     cmd_replay_stop;
  wire                     cmd_snap_req;
  wire                     cmd_snap_flush;
  wire                     cmd_snap_zero;
  wire                     cmd_free_valid;
  wire                     cmd_drop_valid;
  wire                     cmd_fill_req;
  wire                     cmd_fill_take;

  // Line table and its set views
  sk_sac_lines #(
      .LINES(SK_LINES),
      .TAG_W(TAG_W),
      .CNT_W(SAC_CNT_W)
  ) u_lines (
      .clk            (clk),
      .rst_n          (rst_n),
      .lk_probe_set   (lk_probe_set),
      .ln_probe_valid (ln_probe_valid),
      .ln_probe_tag   (ln_probe_tag),
      .ln_probe_free  (ln_probe_free),
      .lk_set         (lk_set),
      .ln_set_valid   (ln_set_valid),
      .ln_set_busy    (ln_set_busy),
      .ln_set_bad     (ln_set_bad),
      .ln_set_parked  (ln_set_parked),
      .ln_set_held    (ln_set_held),
      .ln_set_tag     (ln_set_tag),
      .cmd_set        (cmd_sa[SK_SET_W-1:0]),
      .ln_cmd_valid   (ln_cmd_valid),
      .ln_cmd_tag     (ln_cmd_tag),
      .lk_count       (lk_count),
      .lk_park        (lk_park),
      .lk_alloc       (lk_alloc),
      .lk_line        (lk_line),
      .lk_tag         (lk_tag),
      .dsp_rp_take    (dsp_rp_take),
      .rp_line        (rp_line),
      .rp_cache       (rp_cache),
      .rp_finish      (rp_finish),
      .rp_abandon     (rp_abandon),
      .dsp_rel_valid  (dsp_rel_valid),
      .dsp_rel_line   (dsp_rel_line),
      .dsp_dirty_valid(dsp_dirty_valid),
      .dsp_dirty_line (dsp_dirty_line),
      .seq_rel_valid  (seq_rel_valid),
      .seq_rel_line   (seq_rel_line),
      .seq_cv_ok      (seq_cv_ok),
      .seq_renew_valid(seq_renew_valid),
      .seq_renew_line (seq_renew_line),
      .fd_take_good   (fd_take_good),
      .fd_take_bad    (fd_take_bad),
      .mem_fd_line    (mem_fd_line),
      .mem_fd_err     (mem_fd_err),
      .fd_spoiled     (fd_spoiled),
      .wd_first_lease (wd_first_lease),
      .wd_lease       (wd_lease),
      .mem_wd_line    (mem_wd_line),
      .mem_wd_err     (mem_wd_err),
      .cmd_pin_valid  (cmd_pin_valid),
      .cmd_pin_hold   (cmd_pin_hold),
      .cmd_line       (cmd_line),
      .cmd_fill_take  (cmd_fill_take),
      .cmd_drop_valid (cmd_drop_valid),
      .cmd_free_valid (cmd_free_valid),
      .snap_clear     (snap_clear),
      .flt_mark       (flt_mark),
      .flt_sa         (ctl_flt_sa),
      .rf_start_valid (rf_start_valid),
      .rf_start_line  (rf_start_line),
      .rf_push        (rf_push),
      .rf_push_line   (rf_push_line),
      .dsp_fr_take    (dsp_fr_take),
      .fr_drop        (fr_drop),
      .fr_line        (fr_line),
      .ln_valid       (ln_valid),
      .ln_tag_all     (ln_tag_all),
      .ln_state_all   (ln_state_all),
      .ln_dcnt_all    (ln_dcnt_all),
      .ln_pcnt_all    (ln_pcnt_all),
      .ln_bad         (ln_bad),
      .ln_drop        (ln_drop),
      .ln_drop_flt    (ln_drop_flt),
      .ln_wr_busy     (ln_wr_busy),
      .ln_dirty       (ln_dirty),
      .ln_rf          (ln_rf),
      .ln_idle        (ln_idle),
      .ln_unused      (ln_unused),
      .ln_unparked    (ln_unparked)
  );


  // Lookup, with the free lines for descriptors waiting for a way
  assign ln_free_all = (~ln_valid | (ln_idle & ln_unused & ln_unparked & ~ln_wr_busy)) &
      ~({{(SK_LINES - 1) {1'b0}}, cmd_pin_valid} << cmd_line);

  sk_sac_lookup #(
      .DSC_W(DSC_W)
  ) u_lookup (
      .clk              (clk),
      .rst_n            (rst_n),
      .frm_dsc_valid    (frm_dsc_valid),
      .sac_dsc_ready    (sac_dsc_ready),
      .frm_dsc_handle   (frm_dsc_handle),
      .frm_dsc_len      (frm_dsc_len),
      .frm_dsc_sa       (frm_dsc_sa),
      .frm_dsc_ord      (frm_dsc_ord),
      .frm_dsc_v6       (frm_dsc_v6),
      .frm_dsc_hlen     (frm_dsc_hlen),
      .frm_dsc_proto    (frm_dsc_proto),
      .frm_dsc_tos      (frm_dsc_tos),
      .frm_dsc_kind     (frm_dsc_kind),
      .frm_dsc_rsn      (frm_dsc_rsn),
      .frm_dsc_ext      (frm_dsc_ext),
      .lk_query_sa      (lk_query_sa),
      .map_installed    (map_installed),
      .map_faulted      (map_faulted),
      .cmd_map_valid    (cmd_map_valid),
      .cmd_sa           (cmd_sa),
      .cmd_map_installed(cmd_map_installed),
      .cmd_map_faulted  (cmd_map_faulted),
      .lk_probe_set     (lk_probe_set),
      .ln_probe_valid   (ln_probe_valid),
      .ln_probe_tag     (ln_probe_tag),
      .ln_probe_free    (ln_probe_free),
      .lk_set           (lk_set),
      .ln_set_valid     (ln_set_valid),
      .ln_set_busy      (ln_set_busy),
      .ln_set_bad       (ln_set_bad),
      .ln_set_parked    (ln_set_parked),
      .ln_set_held      (ln_set_held),
      .ln_set_tag       (ln_set_tag),
      .ln_free_all      (ln_free_all),
      .lk_park          (lk_park),
      .lk_hit_park      (lk_hit_park),
      .lk_hit_line      (lk_hit_line),
      .lk_count         (lk_count),
      .lk_alloc         (lk_alloc),
      .lk_line          (lk_line),
      .lk_tag           (lk_tag),
      .lk_handle        (lk_handle),
      .lk_park_desc     (lk_park_desc),
      .lk_idle          (lk_idle),
      .lk_sa            (lk_sa),
      .lk_fill_req      (lk_fill_req),
      .cmd_fill_req     (cmd_fill_req | rf_fill_req),
      .mem_fill_ready   (mem_fill_ready),
      .lk_fill_line     (lk_fill_line),
      .lk_snap_req      (lk_snap_req),
      .lk_snap_line     (lk_snap_line),
      .lk_snap_sa       (lk_snap_sa),
      .lk_sn_take       (dsp_sn_take && !cmd_snap_req),
      .dsp_sn_take      (dsp_sn_take),
      .flt_valid        (ctl_flt_valid),
      .flt_sa           (ctl_flt_sa),
      .wr_snap_take     (wr_take && seq_wr_kind != SAC_WR_LEASE),
      .seq_snap_fail    (seq_snap_fail),
      .snap_clear       (snap_clear),
      .lq_valid         (lq_valid),
      .dsp_lq_take      (dsp_lq_take),
      .lq_cache         (lq_cache),
      .lq_line          (lq_line),
      .lq_desc          (lq_desc)
  );

  // Park and replay
  sk_sac_park #(
      .DSC_W(DSC_W)
  ) u_park (
      .clk        (clk),
      .rst_n      (rst_n),
      .lk_park    (lk_park),
      .lk_line    (lk_line),
      .lk_hit_park(lk_hit_park),
      .lk_hit_line(lk_hit_line),
      .lk_handle  (lk_handle),
      .lk_desc    (lk_park_desc),
      .lk_pcnt    (ln_pcnt[lk_line]),
      .rq_push_a  (rq_push_a),
      .rq_line_a  (rq_line_a),
      .rq_push_b  (rq_push_b),
      .rq_line_b  (rq_line_b),
      .rq_push_c  (cmd_drop_valid),
      .rq_line_c  (cmd_line),
      .rp_line    (rp_line),
      .rp_pcnt    (ln_pcnt[rp_line]),
      .rp_drop    (ln_drop[rp_line]),
      .rp_drop_flt(ln_drop_flt[rp_line]),
      .rp_stop    ((cmd_replay_stop && cmd_line == rp_line) || ln_rf[rp_line]),
      .rp_finish  (rp_finish),
      .rp_abandon (rp_abandon),
      .rp_valid   (rp_valid),
      .dsp_rp_take(dsp_rp_take),
      .rp_cache   (rp_cache),
      .rp_out_desc(rp_out_desc)
  );

  // Allocation as the table takes it, behind a refetch start on the same line
  assign ln_alloc = lk_alloc && !(rf_start_valid && (rf_start_line == lk_line));

  // Fill done outcome. A refetch that saw a commit land while it ran fails like an error.
  assign fd_refetch = ln_rf[mem_fd_line];
  assign fd_good = !mem_fd_err && !fd_spoiled && mem_fd_flags[SK_FLG_VALID] &&
      (mem_fd_flags[SK_FLG_INGRESS] == (DIRECTION != 0));
  assign ctl_fd_ready = dsp_fd_take;
  assign fd_take_good = dsp_fd_take && fd_good;
  assign fd_take_bad = dsp_fd_take && !fd_good;

  // Write done outcome
  assign wd_lease = mem_wd_valid && (mem_wd_kind == SAC_WR_LEASE);
  assign wd_line_match = ln_valid[mem_wd_line] &&
      ({ln_tag[mem_wd_line], mem_wd_line[SK_LINE_W-1:2]} == mem_wd_sa);
  assign wd_first_lease = wd_lease && wd_line_match && (ln_state[mem_wd_line] == SAC_LN_LEASING);

  // A cancelled write belongs to an SA that has faulted already, and possibly been installed
  // again since, so it is no fault of its own
  assign wd_flt_valid = mem_wd_valid && mem_wd_err && !mem_wd_cancel;
  assign fd_flt_valid = fd_take_bad && (mem_fd_err || fd_spoiled);

  // Collect every fault source on one bus, for the SA maps, the line table and the write gate
  assign ctl_flt_valid = {cm_flt_valid, seq_snap_fail, fd_flt_valid, wd_flt_valid, dsp_flt_valid};
  assign ctl_flt_sa = {cm_flt_sa, seq_snap_sa, mem_fd_sa, mem_wd_sa, dsp_flt_sa};

  // Mark the line that holds the faulted SA, except for a failed fill or first lease, which
  // drop their parked packets through the failed-fill path instead
  assign flt_mark = ctl_flt_valid & {1'b1, 1'b1, 1'b0, !wd_first_lease, 1'b1};

  // Replay queue pushes: a failed fill or a finished refetch, and a finished first lease.
  // A refetch waits for a cycle without a failed first fill.
  assign rq_push_a = (fd_take_bad && !fd_refetch) || rf_push;
  assign rq_line_a = rf_push ? rf_push_line : mem_fd_line;
  assign rq_push_b = wd_first_lease;
  assign rq_line_b = mem_wd_line;

  // Write requests pass through from the sequence unit, except the lease writes that a
  // refetch drops
  assign ctl_wr_valid = seq_wr_valid && !ctl_wr_swallow;
  assign ctl_wr_sa = seq_wr_sa;
  assign ctl_wr_line = seq_wr_line;
  assign ctl_wr_kind = seq_wr_kind;
  assign ctl_wr_mut = seq_wr_mut;
  assign ctl_wr_win = seq_wr_win;
  assign ctl_wr_win_en = (DIRECTION != 0) && (seq_wr_kind != SAC_WR_LEASE);

  // Flag a write whose line holds its SA with a fault, for the write gate
  assign ctl_wr_faulted = ln_valid[seq_wr_line] && ln_bad[seq_wr_line] &&
      (ln_tag[seq_wr_line] == seq_wr_sa[SK_SA_W-1:SK_SET_W]);
  assign ctl_sq_win = mem_fd_win;
  assign wr_take = ctl_wr_valid && mem_wr_ready;

  // Fill requests come from a miss, a command's refill or a refetch. The lookup yields to
  // both others, and a refetch to a command.
  assign ctl_fill_valid = lk_fill_req | cmd_fill_req | rf_fill_req;
  assign ctl_fill_sa = cmd_fill_req ? cmd_sa : (rf_fill_req ? rf_fill_sa : lk_sa);
  assign ctl_fill_line = cmd_fill_req ? cmd_line :
      (rf_fill_req ? rf_fill_line : lk_fill_line);
  assign cmd_fill_take = cmd_fill_req && mem_fill_ready;

  // Snapshot requests come from a miss or a command, and the command goes first
  assign sn_valid = lk_snap_req | cmd_snap_req;
  assign sn_line = cmd_snap_req ? cmd_line : lk_snap_line;
  assign sn_sa = cmd_snap_req ? cmd_sa : lk_snap_sa;

  // Dispatch
  sk_sac_dispatch #(
      .DIRECTION(DIRECTION),
      .DSC_W    (DSC_W)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .fr_valid      (fr_valid),
      .dsp_fr_take   (dsp_fr_take),
      .fr_cache      (!fr_drop),
      .fr_bad        (ln_bad[fr_line]),
      .fr_line       (fr_line),
      .fr_desc       (fr_desc),
      .rp_valid      (rp_valid),
      .dsp_rp_take   (dsp_rp_take),
      .rp_cache      (rp_cache),
      .rp_bad        (ln_bad[rp_line]),
      .rp_rf         (ln_rf[rp_line]),
      .rp_line       (rp_line),
      .rp_desc       (rp_out_desc),
      .lq_valid      (lq_valid),
      .dsp_lq_take   (dsp_lq_take),
      .lq_cache      (lq_cache),
      .lq_bad        (ln_bad[lq_line]),
      .lq_rf         (ln_rf[lq_line]),
      .lq_line       (lq_line),
      .lq_desc       (lq_desc),
      .rf_room       (rf_room),
      .sn_valid      (sn_valid),
      .dsp_sn_take   (dsp_sn_take),
      .sn_line       (sn_line),
      .sn_sa         (sn_sa),
      .sn_flush      (cmd_snap_req && cmd_snap_flush),
      .sn_zero       (cmd_snap_req && cmd_snap_zero),
      .mem_fd_valid  (mem_fd_valid),
      .dsp_fd_take   (dsp_fd_take),
      .mem_fd_line   (mem_fd_line),
      .mem_fd_sa     (mem_fd_sa),
      .mem_fd_good   (fd_good),
      .mem_fd_refetch(fd_refetch),
      .mem_fd_flags  (mem_fd_flags),
      .mem_fd_spi    (mem_fd_spi),
      .mem_fd_salt   (mem_fd_salt),
      .mem_fd_nat    (mem_fd_nat),
      .mem_fd_limits (mem_fd_limits),
      .mem_fd_rk     (mem_fd_rk),
      .mem_fd_hk     (mem_fd_hk),
      .mem_fd_tpl    (mem_fd_tpl),
      .mem_fd_mut    (mem_fd_mut),
      .ctl_sq_valid  (ctl_sq_valid),
      .seq_sq_ready  (seq_sq_ready),
      .ctl_sq_op     (ctl_sq_op),
      .ctl_sq_line   (ctl_sq_line),
      .ctl_sq_sa     (ctl_sq_sa),
      .ctl_sq_len    (ctl_sq_len),
      .ctl_sq_mut    (ctl_sq_mut),
      .ctl_sq_seq_lo (ctl_sq_seq_lo),
      .ctl_sq_skip_s3(ctl_sq_skip_s3),
      .ctl_sq_esn_s3 (ctl_sq_esn_s3),
      .ctl_sq_lim_s3 (ctl_sq_lim_s3),
      .ctl_sq_qline  (ctl_sq_qline),
      .seq_sq_blocked(seq_sq_blocked),
      .seq_res_valid (seq_res_valid),
      .seq_res_skip  (seq_res_skip),
      .seq_res_drop  (seq_res_drop),
      .seq_res_rsn   (seq_res_rsn),
      .seq_res_fault (seq_res_fault),
      .seq_res_unc   (seq_res_unc),
      .seq_res_seq   (seq_res_seq),
      .sac_job_valid (sac_job_valid),
      .sac_job_ready (sac_job_ready),
      .job_kind      (job_kind),
      .job_rsn       (job_rsn),
      .job_handle    (job_handle),
      .job_len       (job_len),
      .job_text_len  (job_text_len),
      .job_pad_len   (job_pad_len),
      .job_next_hdr  (job_next_hdr),
      .job_v6        (job_v6),
      .job_hlen      (job_hlen),
      .job_tos       (job_tos),
      .job_sa        (job_sa),
      .job_ord       (job_ord),
      .job_tunnel    (job_tunnel),
      .job_outer_v6  (job_outer_v6),
      .job_udp       (job_udp),
      .job_esn       (job_esn),
      .job_dscp_set  (job_dscp_set),
      .job_spi       (job_spi),
      .job_seq       (job_seq),
      .job_tpl       (job_tpl),
      .job_key256    (job_key256),
      .job_rk        (job_rk),
      .job_hk        (job_hk),
      .job_cbc       (job_cbc),
      .job_salt      (job_salt),
      .job_iv        (job_iv),
      .job_line      (job_line),
      .job_nat_adj   (job_nat_adj),
      .dsp_unc_valid (dsp_unc_valid),
      .dsp_unc_line  (dsp_unc_line),
      .rf_start_valid(rf_start_valid),
      .rf_start_line (rf_start_line),
      .dsp_rpk_valid (dsp_rpk_valid),
      .dsp_rpk_line  (dsp_rpk_line),
      .dsp_rpk_desc  (dsp_rpk_desc),
      .dsp_rel_valid (dsp_rel_valid),
      .dsp_rel_line  (dsp_rel_line),
      .dsp_flt_valid (dsp_flt_valid),
      .dsp_flt_sa    (dsp_flt_sa),
      .dsp_flt_line  (dsp_flt_line),
      .dsp_dirty_valid(dsp_dirty_valid),
      .dsp_dirty_line(dsp_dirty_line),
      .dsp_ecc_corr  (dsp_ecc_corr),
      .dsp_ecc_unc   (dsp_ecc_unc),
      .dsp_mon_valid (mon_dsp_valid),
      .dsp_mon_sa    (mon_dsp_sa),
      .dsp_mon_replay(mon_dsp_replay)
  );

  // Commands, SA maps and fault events
  sk_sac_cmd #(
      .DIRECTION(DIRECTION)
  ) u_cmd (
      .clk                (clk),
      .rst_n              (rst_n),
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
      .lk_query_sa        (lk_query_sa),
      .map_installed      (map_installed),
      .map_faulted        (map_faulted),
      .cmd_map_valid      (cmd_map_valid),
      .cmd_map_installed  (cmd_map_installed),
      .cmd_map_faulted    (cmd_map_faulted),
      .lk_idle            (lk_idle),
      .lk_sa              (lk_sa),
      .cmd_sa             (cmd_sa),
      .ln_cmd_valid       (ln_cmd_valid),
      .ln_cmd_tag         (ln_cmd_tag),
      .ln_alloc           (ln_alloc),
      .lk_line            (lk_line),
      .lk_tag             (lk_tag),
      .cmd_line           (cmd_line),
      .cmd_line_valid     (ln_valid[cmd_line]),
      .cmd_line_idle      (ln_idle[cmd_line]),
      .cmd_line_unused    (ln_unused[cmd_line]),
      .cmd_line_unparked  (ln_unparked[cmd_line]),
      .cmd_line_wr_busy   (ln_wr_busy[cmd_line]),
      .cmd_line_bad       (ln_bad[cmd_line] || ln_drop[cmd_line]),
      .cmd_line_pcnt      (ln_pcnt[cmd_line]),
      .cmd_line_pop       (dsp_rp_take && rp_line == cmd_line),
      .cmd_pin_valid      (cmd_pin_valid),
      .cmd_pin_hold       (cmd_pin_hold),
      .cmd_replay_stop    (cmd_replay_stop),
      .cmd_snap_req       (cmd_snap_req),
      .cmd_snap_flush     (cmd_snap_flush),
      .cmd_snap_zero      (cmd_snap_zero),
      .dsp_sn_take        (dsp_sn_take),
      .cmd_free_valid     (cmd_free_valid),
      .cmd_drop_valid     (cmd_drop_valid),
      .cmd_fill_req       (cmd_fill_req),
      .lk_fill_req        (lk_fill_req),
      .mem_fill_ready     (mem_fill_ready),
      .snap_clear         (snap_clear),
      .job_take           (sac_job_valid && sac_job_ready),
      .job_pool           (job_cbc && (job_kind == SK_KIND_PROCESS)),
      .frm_disp_valid     (frm_disp_valid),
      .frm_disp_pool      (frm_disp_pool),
      .wr_take            (wr_take),
      .wr_kind            (seq_wr_kind),
      .wr_sa              (seq_wr_sa),
      .mem_wd_valid       (mem_wd_valid),
      .mem_wd_err         (mem_wd_err),
      .seq_snap_fail      (seq_snap_fail),
      .seq_snap_sa        (seq_snap_sa),
      .flt_valid          (ctl_flt_valid),
      .flt_sa             (ctl_flt_sa),
      .sac_evt_valid      (sac_evt_valid),
      .sac_evt_data       (sac_evt_data),
      .sac_evt_lost       (sac_evt_lost)
  );

  // Refetch slots
  sk_sac_refetch #(
      .DIRECTION(DIRECTION),
      .DSC_W    (DSC_W)
  ) u_refetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .dsp_unc_valid   (dsp_unc_valid),
      .dsp_unc_line    (dsp_unc_line),
      .unc_dirty       (ln_dirty[dsp_unc_line]),
      .unc_bad         (ln_bad[dsp_unc_line]),
      .seq_cm_unc_valid(seq_cm_unc_valid),
      .seq_cm_unc_line (seq_cm_unc_line),
      .cu_line         (cu_line),
      .cu_dirty        (ln_dirty[cu_line]),
      .cu_bad          (ln_bad[cu_line]),
      .cm_flt_valid    (cm_flt_valid),
      .seq_rel_valid   (seq_rel_valid),
      .seq_rel_line    (seq_rel_line),
      .seq_cv_ok       (seq_cv_ok),
      .rf_start_valid  (rf_start_valid),
      .rf_start_line   (rf_start_line),
      .rf_start_sa     (rf_start_sa),
      .dsp_flt_valid   (dsp_flt_valid),
      .dsp_flt_line    (dsp_flt_line),
      .dsp_rpk_valid   (dsp_rpk_valid),
      .dsp_rpk_line    (dsp_rpk_line),
      .dsp_rpk_desc    (dsp_rpk_desc),
      .lk_count        (lk_count),
      .dsp_lq_take     (dsp_lq_take),
      .lq_cache        (lq_cache),
      .dsp_rp_read     (dsp_rp_take && rp_cache),
      .rf_fill_req     (rf_fill_req),
      .rf_fill_sa      (rf_fill_sa),
      .rf_fill_line    (rf_fill_line),
      .cmd_fill_req    (cmd_fill_req),
      .snap_clear      (snap_clear),
      .mem_fill_ready  (mem_fill_ready),
      .rf_room         (rf_room),
      .dsp_fd_take     (dsp_fd_take),
      .mem_fd_line     (mem_fd_line),
      .fd_refetch      (fd_refetch),
      .fd_spoiled      (fd_spoiled),
      .fd_good         (fd_good),
      .fd_take_bad     (fd_take_bad),
      .seq_renew_valid (seq_renew_valid),
      .seq_renew_line  (seq_renew_line),
      .seq_wr_valid    (seq_wr_valid),
      .seq_wr_kind     (seq_wr_kind),
      .seq_wr_line     (seq_wr_line),
      .ctl_wr_swallow  (ctl_wr_swallow),
      .fr_valid        (fr_valid),
      .dsp_fr_take     (dsp_fr_take),
      .fr_line         (fr_line),
      .fr_drop         (fr_drop),
      .fr_drop_flt     (ln_drop_flt[fr_line]),
      .fr_desc         (fr_desc),
      .rf_push         (rf_push),
      .rf_push_line    (rf_push_line),
      .rf_hold_valid   (rf_hold_valid),
      .rf_hold_line    (rf_hold_line),
      .rf_fault_valid  (rf_fault_valid),
      .rf_fault_line   (rf_fault_line),
      .mon_rf_start    (mon_rf_start),
      .mon_rf_sa       (mon_rf_sa)
  );

  assign rf_start_sa = {ln_tag[rf_start_line], rf_start_line[SK_LINE_W-1:2]};
  assign cm_flt_sa = {ln_tag[cu_line], cu_line[SK_LINE_W-1:2]};
  assign fr_drop = ln_drop[fr_line];

  // Count uncorrectable reads of dispatch, commit and write-back snapshot
  assign ecc_unc = {1'b0, dsp_ecc_unc} + {1'b0, seq_cm_unc_valid} + {1'b0, seq_snap_unc};

  // Unpack the table
  genvar gl;
  generate
    for (gl = 0; gl < SK_LINES; gl = gl + 1) begin : g_table
      assign ln_tag[gl] = ln_tag_all[TAG_W*gl+:TAG_W];
      assign ln_state[gl] = ln_state_all[2*gl+:2];
      assign ln_dcnt[gl] = ln_dcnt_all[SAC_CNT_W*gl+:SAC_CNT_W];
      assign ln_pcnt[gl] = ln_pcnt_all[SAC_CNT_W*gl+:SAC_CNT_W];
    end
  endgenerate

  // Unused in the egress build
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ok = (|seq_wr_line) | (|seq_wr_mut);

endmodule
