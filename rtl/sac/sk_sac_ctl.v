// SA cache control

module sk_sac_ctl #(
    parameter DIRECTION = 0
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
    output wire [ 127:0] job_h,
    output wire [ 127:0] job_h2,
    output wire [  31:0] job_salt,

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
    input  wire [ 255:0] mem_fd_limits,
    input  wire [1919:0] mem_fd_rk,
    input  wire [ 511:0] mem_fd_hk,
    input  wire [ 511:0] mem_fd_tpl,
    input  wire [ 511:0] mem_fd_mut,
    /* verilator lint_off UNUSEDSIGNAL */
    // The egress build keeps no window.
    input  wire [1023:0] mem_fd_win,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write request
    output wire          ctl_wr_valid,
    input  wire          mem_wr_ready,
    output wire [  11:0] ctl_wr_sa,
    output wire [   7:0] ctl_wr_line,
    output wire [   1:0] ctl_wr_kind,
    output wire [ 511:0] ctl_wr_mut,
    output wire [1023:0] ctl_wr_win,
    output wire          ctl_wr_win_en,

    // Write done
    input wire        mem_wd_valid,
    input wire [ 7:0] mem_wd_line,
    input wire [11:0] mem_wd_sa,
    input wire [ 1:0] mem_wd_kind,
    input wire        mem_wd_err,

    // Sequence unit
    output wire         ctl_sq_valid,
    input  wire         seq_sq_ready,
    output wire [  1:0] ctl_sq_op,
    output wire [  7:0] ctl_sq_line,
    output wire [ 11:0] ctl_sq_sa,
    output wire [ 13:0] ctl_sq_len,
    output wire [511:0] ctl_sq_mut,
    output wire         ctl_sq_skip_s3,
    output wire         ctl_sq_esn_s3,
    output wire [255:0] ctl_sq_lim_s3,
    output wire [  7:0] ctl_sq_qline,
    input  wire         seq_sq_blocked,
    input  wire         seq_res_valid,
    input  wire         seq_res_skip,
    input  wire         seq_res_drop,
    input  wire [  7:0] seq_res_rsn,
    input  wire         seq_res_fault,
    input  wire [ 63:0] seq_res_seq,
    input  wire         seq_snap_fail,
    input  wire [ 11:0] seq_snap_sa,
    input  wire         seq_wr_valid,
    input  wire [ 11:0] seq_wr_sa,
    input  wire [  7:0] seq_wr_line,
    input  wire [  1:0] seq_wr_kind,
    input  wire [511:0] seq_wr_mut,
    input  wire         seq_renew_valid,
    input  wire [  7:0] seq_renew_line,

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
    output wire        dsp_ecc_corr
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  localparam TAG_W = SK_SA_W - SK_SET_W;
  localparam SETS = 1 << SK_SET_W;

  // Lookup phases
  localparam [1:0] LK_EMPTY = 2'd0;
  localparam [1:0] LK_DECIDE = 2'd1;
  localparam [1:0] LK_REREAD = 2'd2;

  // Replay engine phases
  localparam [1:0] RP_IDLE = 2'd0;
  localparam [1:0] RP_START = 2'd1;
  localparam [1:0] RP_WAIT = 2'd2;
  localparam [1:0] RP_HOLD = 2'd3;

  integer                   i;

  reg                       run_q;

  // Line state
  reg     [   SK_LINES-1:0] ln_valid;
  reg     [      TAG_W-1:0] ln_tag         [0:SK_LINES-1];
  reg     [            1:0] ln_state       [0:SK_LINES-1];
  reg     [  SAC_CNT_W-1:0] ln_dcnt        [0:SK_LINES-1];
  reg     [  SAC_CNT_W-1:0] ln_pcnt        [0:SK_LINES-1];
  reg     [SK_HANDLE_W-1:0] ln_head        [0:SK_LINES-1];
  reg     [SK_HANDLE_W-1:0] ln_tail        [0:SK_LINES-1];
  reg     [   SK_LINES-1:0] ln_bad;
  reg     [   SK_LINES-1:0] ln_drop;
  reg     [   SK_LINES-1:0] ln_drop_flt;
  reg     [   SK_LINES-1:0] ln_wr_busy;
  reg     [SK_HANDLE_W-1:0] link           [0:SK_PAGES-1];
  reg     [            2:0] plru           [    0:SETS-1];

  // Lookup
  reg     [            1:0] lk_phase;
  reg     [  SAC_DSC_W-1:0] lk_desc;
  reg     [    SK_WAYS-1:0] lk_hitv;
  reg     [    SK_WAYS-1:0] lk_freev;
  reg     [    SK_WAYS-1:0] lk_validv;
  reg                       lk_inst;
  reg                       lk_flt;
  reg                       lk_snap_done;

  // Replay
  reg     [            1:0] rp_phase;
  reg     [  SK_LINE_W-1:0] rp_line;
  reg     [  SAC_DSC_W-1:0] rp_desc;
  reg                       rp_byp;
  reg     [  SAC_DSC_W-1:0] rp_byp_data;
  reg     [  SK_LINE_W-1:0] rq_mem         [0:SK_LINES-1];
  reg     [  SK_LINE_W-1:0] rq_wp;
  reg     [  SK_LINE_W-1:0] rq_rp;
  reg     [    SK_LINE_W:0] rq_count;

  // Lookup decode
  wire                      dsc_take;
  wire    [   SK_SET_W-1:0] in_set;
  wire    [   SK_SET_W-1:0] lk_set;
  wire    [      TAG_W-1:0] lk_tagv;
  wire    [    SK_SA_W-1:0] lk_sa;
  reg     [    SK_WAYS-1:0] probe_hitv;
  reg     [    SK_WAYS-1:0] probe_freev;
  reg     [    SK_WAYS-1:0] probe_validv;
  wire    [   SK_SET_W-1:0] probe_set;
  wire    [      TAG_W-1:0] probe_tag;
  wire    [  SK_LINE_W-1:0] probe_line     [ 0:SK_WAYS-1];
  reg     [            1:0] hit_way;
  wire    [  SK_LINE_W-1:0] hit_line;
  wire                      lk_any_hit;
  wire                      hit_fresh;
  wire                      hit_busy;
  reg     [            1:0] vic_way;
  wire    [  SK_LINE_W-1:0] vic_line;
  wire                      vic_wb;
  wire                      lk_process;
  wire    [  SAC_DSC_W-1:0] in_desc;
  wire    [            7:0] noinst_rsn;

  // Lookup actions
  reg                       lq_push;
  reg                       lq_push_cache;
  reg     [  SAC_DSC_W-1:0] lq_push_desc;
  reg     [  SK_LINE_W-1:0] lq_push_line;
  reg                       lk_done;
  reg                       lk_reread;
  reg                       lk_park;
  reg                       lk_alloc;
  reg                       lk_count;
  reg     [  SK_LINE_W-1:0] lk_line;
  reg                       lk_fill_req;
  reg                       lk_snap_req;
  wire                      lq_in_ready;
  wire                      lq_valid;
  wire                      lq_cache;
  wire    [  SK_LINE_W-1:0] lq_line;
  wire    [  SAC_DSC_W-1:0] lq_desc;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [            2:0] lq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      dsp_lq_take;
  wire    [SK_HANDLE_W-1:0] lk_handle;

  // Replay actions
  wire                      rq_push_a;
  wire    [  SK_LINE_W-1:0] rq_line_a;
  wire                      rq_push_b;
  wire    [  SK_LINE_W-1:0] rq_line_b;
  wire                      rq_pop;
  wire                      rp_valid;
  wire                      rp_cache;
  wire                      dsp_rp_take;
  wire                      rp_append;
  wire    [  SAC_CNT_W-1:0] rp_pcnt;
  wire    [  SAC_CNT_W-1:0] rp_left;
  wire    [SK_HANDLE_W-1:0] rp_next;
  reg                       rp_read;
  reg     [SK_HANDLE_W-1:0] rp_addr;
  reg                       rp_finish;
  wire    [  SAC_DSC_W-1:0] dram_rd_data;
  wire    [  SAC_DSC_W-1:0] rp_out_desc;

  // Fill done
  wire                      dsp_fd_take;
  wire                      fd_good;
  wire                      fd_take_good;
  wire                      fd_take_bad;

  // Write done
  wire                      wd_lease;
  wire                      wd_line_match;
  wire                      wd_first_lease;
  wire                      wr_take;

  // Snapshot
  wire                      sn_valid;
  wire    [  SK_LINE_W-1:0] sn_line;
  wire    [    SK_SA_W-1:0] sn_sa;
  wire                      dsp_sn_take;

  // Dispatch reports
  wire                      dsp_rel_valid;
  wire    [  SK_LINE_W-1:0] dsp_rel_line;
  wire                      dsp_flt_valid;
  wire    [    SK_SA_W-1:0] dsp_flt_sa;
  wire    [  SK_LINE_W-1:0] dsp_flt_line;

  // Command probe
  wire                      cmd_hold;
  wire                      cmd_snap_req;
  wire    [    SK_SA_W-1:0] cmd_sa;
  wire    [  SK_LINE_W-1:0] cmd_line;
  wire                      cmd_probe_hit;
  wire    [  SK_LINE_W-1:0] cmd_probe_line;
  wire                      cmd_line_quiet;
  wire                      cmd_free_valid;
  wire    [  SK_LINE_W-1:0] cmd_free_line;
  wire                      map_installed;
  wire                      map_faulted;
  wire                      wd_bad;
  reg     [            3:0] snap_pending;

  // Descriptor packing
  assign in_desc = {
    frm_dsc_rsn,
    frm_dsc_kind,
    frm_dsc_tos,
    frm_dsc_proto,
    frm_dsc_hlen,
    frm_dsc_v6,
    frm_dsc_ord,
    frm_dsc_sa,
    frm_dsc_len,
    frm_dsc_handle
  };

  assign lk_sa = lk_desc[SAC_DSC_SA_LSB+:SK_SA_W];
  assign lk_set = lk_sa[SK_SET_W-1:0];
  assign lk_tagv = lk_sa[SK_SA_W-1:SK_SET_W];
  assign lk_handle = lk_desc[SAC_DSC_HANDLE_LSB+:SK_HANDLE_W];
  assign lk_process = (lk_desc[SAC_DSC_KIND_LSB+:2] == SK_KIND_PROCESS);
  assign in_set = frm_dsc_sa[SK_SET_W-1:0];

  // Probe one set, for a new descriptor or a retry
  assign probe_set = (lk_phase == LK_REREAD) ? lk_set : in_set;
  assign probe_tag = (lk_phase == LK_REREAD) ? lk_tagv : frm_dsc_sa[SK_SA_W-1:SK_SET_W];

  genvar gw;
  generate
    for (gw = 0; gw < SK_WAYS; gw = gw + 1) begin : g_probe
      assign probe_line[gw] = {probe_set, gw[1:0]};
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < SK_WAYS; i = i + 1) begin
      probe_validv[i] = ln_valid[probe_line[i]];
      probe_hitv[i] = ln_valid[probe_line[i]] && (ln_tag[probe_line[i]] == probe_tag);
      probe_freev[i] = !ln_valid[probe_line[i]] ||
          ((ln_state[probe_line[i]] == SAC_LN_IDLE) &&
           (ln_dcnt[probe_line[i]] == {SAC_CNT_W{1'b0}}) &&
           (ln_pcnt[probe_line[i]] == {SAC_CNT_W{1'b0}}) && !ln_wr_busy[probe_line[i]]);
    end
  end

  // Hit way and victim way
  always @(*) begin
    hit_way = 2'd0;
    for (i = SK_WAYS - 1; i >= 0; i = i - 1) begin
      if (lk_hitv[i]) begin
        hit_way = i[1:0];
      end
    end
  end

  // Prefer an empty way, then the pseudo-LRU way, then any free way
  always @(*) begin
    vic_way = 2'd0;
    for (i = SK_WAYS - 1; i >= 0; i = i - 1) begin
      if (lk_freev[i]) begin
        vic_way = i[1:0];
      end
    end
    if (lk_freev[{plru[lk_set][0], plru[lk_set][0]?plru[lk_set][2] : plru[lk_set][1]}]) begin
      vic_way = {plru[lk_set][0], plru[lk_set][0] ? plru[lk_set][2] : plru[lk_set][1]};
    end
    for (i = SK_WAYS - 1; i >= 0; i = i - 1) begin
      if (lk_freev[i] && !lk_validv[i]) begin
        vic_way = i[1:0];
      end
    end
  end

  assign lk_any_hit = |lk_hitv;
  assign hit_line = {lk_set, hit_way};
  assign hit_fresh = ln_valid[hit_line];
  assign hit_busy = (ln_state[hit_line] != SAC_LN_IDLE);
  assign vic_line = {lk_set, vic_way};
  assign vic_wb = ln_valid[vic_line] && !ln_bad[vic_line];
  assign noinst_rsn = lk_flt ? SK_RSN_SA_FAULTED : SK_RSN_NOT_INSTALLED;

  // Lookup decision. A result is pushed only when the queue has room, because a
  // waiting decision can change as the line state moves on.
  always @(*) begin
    lq_push = 1'b0;
    lq_push_cache = 1'b0;
    lq_push_desc = lk_desc;
    lq_push_line = hit_line;
    lk_done = 1'b0;
    lk_reread = 1'b0;
    lk_park = 1'b0;
    lk_alloc = 1'b0;
    lk_count = 1'b0;
    lk_line = hit_line;
    lk_fill_req = 1'b0;
    lk_snap_req = 1'b0;
    if (lk_phase == LK_DECIDE) begin
      if (!lk_process) begin
        lq_push = lq_in_ready;
        lk_done = lq_in_ready;
      end else if (lk_any_hit && hit_fresh && hit_busy) begin
        lk_park = 1'b1;
        lk_done = 1'b1;
      end else if (!lk_inst) begin
        lq_push = lq_in_ready;
        lq_push_desc[SAC_DSC_KIND_LSB+:2] = SK_KIND_DROP;
        lq_push_desc[SAC_DSC_RSN_LSB+:8] = noinst_rsn;
        lk_done = lq_in_ready;
      end else if (lk_any_hit && hit_fresh && ln_bad[hit_line]) begin
        lq_push = lq_in_ready;
        lq_push_desc[SAC_DSC_KIND_LSB+:2] = SK_KIND_DROP;
        lq_push_desc[SAC_DSC_RSN_LSB+:8] = SK_RSN_SA_FAULTED;
        lk_done = lq_in_ready;
      end else if (lk_any_hit && hit_fresh) begin
        lq_push = lq_in_ready;
        lq_push_cache = 1'b1;
        lk_count = lq_in_ready;
        lk_done = lq_in_ready;
      end else if (lk_any_hit || !(|lk_freev)) begin
        lk_reread = 1'b1;
      end else begin
        lk_line = vic_line;
        // Take the victim's snapshot before the fill, so the fill always lands later.
        // The fill also waits until every snapshot has reached the memory side as a
        // write, because the memory side orders a fill only behind writes it has seen.
        lk_snap_req = vic_wb && !lk_snap_done;
        lk_fill_req = (!vic_wb || lk_snap_done) && (snap_pending == 4'd0);
        if (lk_fill_req && mem_fill_ready) begin
          lk_alloc = 1'b1;
          lk_park  = 1'b1;
          lk_done  = 1'b1;
        end
      end
    end
  end

  assign dsc_take = frm_dsc_valid & sac_dsc_ready;
  assign sac_dsc_ready = run_q && (lk_phase == LK_EMPTY) && !cmd_hold;

  assign ctl_fill_valid = lk_fill_req;
  assign ctl_fill_sa = lk_sa;
  assign ctl_fill_line = vic_line;

  // Lookup results toward dispatch
  sk_fifo #(
      .WIDTH(1 + SK_LINE_W + SAC_DSC_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_lq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lq_push),
      .in_ready (lq_in_ready),
      .in_data  ({lq_push_cache, lq_push_line, lq_push_desc}),
      .out_valid(lq_valid),
      .out_ready(dsp_lq_take),
      .out_data ({lq_cache, lq_line, lq_desc}),
      .count    (lq_count)
  );

  // Parked descriptors, indexed by handle
  sk_ram_1r1w #(
      .DEPTH (SK_PAGES),
      .WIDTH (SAC_DSC_W),
      .ADDR_W(SK_HANDLE_W)
  ) u_dsc_ram (
      .clk    (clk),
      .wr_en  (lk_park),
      .wr_addr(lk_handle),
      .wr_data(lk_desc),
      .rd_en  (rp_read),
      .rd_addr(rp_addr),
      .rd_data(dram_rd_data)
  );

  // Replay walker: one descriptor every other cycle
  assign rp_append = lk_park && (lk_line == rp_line);
  assign rp_pcnt = ln_pcnt[rp_line];
  assign rp_left = rp_pcnt - {{(SAC_CNT_W - 1) {1'b0}}, dsp_rp_take} +
      {{(SAC_CNT_W - 1) {1'b0}}, rp_append};
  assign rp_next = (rp_pcnt == {{(SAC_CNT_W - 1) {1'b0}}, 1'b1} && rp_append) ? lk_handle :
      link[ln_head[rp_line]];
  assign rp_valid = (rp_phase == RP_HOLD);
  assign rp_cache = !ln_drop[rp_line];
  assign rp_out_desc = ln_drop[rp_line] ? {
    (ln_drop_flt[rp_line] ? SK_RSN_SA_FAULTED : SK_RSN_CTX_INVALID),
    SK_KIND_DROP,
    rp_desc[SAC_DSC_KIND_LSB-1:0]
  } : rp_desc;

  always @(*) begin
    rp_read   = 1'b0;
    rp_addr   = ln_head[rp_line];
    rp_finish = 1'b0;
    if (rp_phase == RP_START) begin
      if (rp_pcnt == {SAC_CNT_W{1'b0}}) begin
        rp_addr   = lk_handle;
        rp_read   = rp_append;
        rp_finish = !rp_append;
      end else begin
        rp_read = 1'b1;
      end
    end else if (rp_phase == RP_HOLD && dsp_rp_take) begin
      rp_addr   = rp_next;
      rp_read   = (rp_left != {SAC_CNT_W{1'b0}});
      rp_finish = (rp_left == {SAC_CNT_W{1'b0}});
    end
  end

  assign rq_pop = (rp_phase == RP_IDLE) && (rq_count != {(SK_LINE_W + 1) {1'b0}});

  // Fill done outcome
  assign fd_good = !mem_fd_err && mem_fd_flags[SK_FLG_VALID] &&
      (mem_fd_flags[SK_FLG_INGRESS] == (DIRECTION != 0));
  assign ctl_fd_ready = dsp_fd_take;
  assign fd_take_good = dsp_fd_take && fd_good;
  assign fd_take_bad = dsp_fd_take && !fd_good;

  // Write done outcome
  assign wd_lease = mem_wd_valid && (mem_wd_kind == SAC_WR_LEASE);
  assign wd_line_match = ln_valid[mem_wd_line] &&
      ({ln_tag[mem_wd_line], mem_wd_line[SK_LINE_W-1:2]} == mem_wd_sa);
  assign wd_first_lease = wd_lease && wd_line_match && (ln_state[mem_wd_line] == SAC_LN_LEASING);
  assign wd_bad = wd_lease && mem_wd_err && wd_line_match && !wd_first_lease;

  // Replay queue pushes: a failed fill, and a finished first lease
  assign rq_push_a = fd_take_bad;
  assign rq_line_a = mem_fd_line;
  assign rq_push_b = wd_first_lease;
  assign rq_line_b = mem_wd_line;

  // Write requests pass through from the sequence unit
  assign ctl_wr_valid = seq_wr_valid;
  assign ctl_wr_sa = seq_wr_sa;
  assign ctl_wr_line = seq_wr_line;
  assign ctl_wr_kind = seq_wr_kind;
  assign ctl_wr_mut = seq_wr_mut;
  assign ctl_wr_win = {1024{1'b0}};
  assign ctl_wr_win_en = 1'b0;
  assign wr_take = seq_wr_valid && mem_wr_ready;

  // Snapshot requests come from a miss or an uninstall, never both
  assign sn_valid = lk_snap_req | cmd_snap_req;
  assign sn_line = cmd_snap_req ? cmd_line : vic_line;
  assign sn_sa = cmd_snap_req ? cmd_sa : {ln_tag[vic_line], lk_set};

  // Dispatch
  sk_sac_dispatch #(
      .DIRECTION(DIRECTION),
      .DSC_W    (SAC_DSC_W)
  ) u_dispatch (
      .clk           (clk),
      .rst_n         (rst_n),
      .rp_valid      (rp_valid),
      .dsp_rp_take   (dsp_rp_take),
      .rp_cache      (rp_cache),
      .rp_bad        (ln_bad[rp_line]),
      .rp_line       (rp_line),
      .rp_desc       (rp_out_desc),
      .lq_valid      (lq_valid),
      .dsp_lq_take   (dsp_lq_take),
      .lq_cache      (lq_cache),
      .lq_bad        (ln_bad[lq_line]),
      .lq_line       (lq_line),
      .lq_desc       (lq_desc),
      .sn_valid      (sn_valid),
      .dsp_sn_take   (dsp_sn_take),
      .sn_line       (sn_line),
      .sn_sa         (sn_sa),
      .mem_fd_valid  (mem_fd_valid),
      .dsp_fd_take   (dsp_fd_take),
      .mem_fd_line   (mem_fd_line),
      .mem_fd_sa     (mem_fd_sa),
      .mem_fd_good   (fd_good),
      .mem_fd_flags  (mem_fd_flags),
      .mem_fd_spi    (mem_fd_spi),
      .mem_fd_salt   (mem_fd_salt),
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
      .job_h         (job_h),
      .job_h2        (job_h2),
      .job_salt      (job_salt),
      .dsp_rel_valid (dsp_rel_valid),
      .dsp_rel_line  (dsp_rel_line),
      .dsp_flt_valid (dsp_flt_valid),
      .dsp_flt_sa    (dsp_flt_sa),
      .dsp_flt_line  (dsp_flt_line),
      .dsp_ecc_corr  (dsp_ecc_corr)
  );

  // Command probe of the SA's own set
  assign cmd_probe_hit = |probe_cmd_hitv(cmd_sa);
  assign cmd_probe_line = {cmd_sa[SK_SET_W-1:0], probe_cmd_way(cmd_sa)};
  assign cmd_line_quiet = (ln_state[cmd_probe_line] == SAC_LN_IDLE) &&
      (ln_dcnt[cmd_probe_line] == {SAC_CNT_W{1'b0}}) &&
      (ln_pcnt[cmd_probe_line] == {SAC_CNT_W{1'b0}}) && !ln_wr_busy[cmd_probe_line];

  function [SK_WAYS-1:0] probe_cmd_hitv;
    input [SK_SA_W-1:0] sa;
    integer w;
    begin
      for (w = 0; w < SK_WAYS; w = w + 1) begin
        probe_cmd_hitv[w] = ln_valid[{sa[SK_SET_W-1:0], w[1:0]}] &&
            (ln_tag[{sa[SK_SET_W-1:0], w[1:0]}] == sa[SK_SA_W-1:SK_SET_W]);
      end
    end
  endfunction

  function [1:0] probe_cmd_way;
    input [SK_SA_W-1:0] sa;
    reg [SK_WAYS-1:0] hits;
    integer w;
    begin
      hits = probe_cmd_hitv(sa);
      probe_cmd_way = 2'd0;
      for (w = SK_WAYS - 1; w >= 0; w = w - 1) begin
        if (hits[w]) begin
          probe_cmd_way = w[1:0];
        end
      end
    end
  endfunction

  // Commands, SA maps and fault events
  sk_sac_cmd u_cmd (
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
      .lk_query_sa        ((lk_phase == LK_REREAD) ? lk_sa : frm_dsc_sa),
      .map_installed      (map_installed),
      .map_faulted        (map_faulted),
      .cmd_sa             (cmd_sa),
      .cmd_probe_hit      (cmd_probe_hit),
      .cmd_probe_line     (cmd_probe_line),
      .cmd_line_quiet     (cmd_line_quiet),
      .cmd_line_bad       (ln_bad[cmd_probe_line]),
      .lk_idle            (lk_phase == LK_EMPTY),
      .cmd_hold           (cmd_hold),
      .cmd_snap_req       (cmd_snap_req),
      .cmd_line           (cmd_line),
      .dsp_sn_take        (dsp_sn_take),
      .cmd_free_valid     (cmd_free_valid),
      .cmd_free_line      (cmd_free_line),
      .wr_take            (wr_take),
      .wr_kind            (seq_wr_kind),
      .wr_sa              (seq_wr_sa),
      .mem_wd_valid       (mem_wd_valid),
      .mem_wd_sa          (mem_wd_sa),
      .mem_wd_err         (mem_wd_err),
      .seq_snap_fail      (seq_snap_fail),
      .seq_snap_sa        (seq_snap_sa),
      .dsp_flt_valid      (dsp_flt_valid),
      .dsp_flt_sa         (dsp_flt_sa),
      .fd_flt_valid       (fd_take_bad && mem_fd_err),
      .fd_flt_sa          (mem_fd_sa),
      .sac_evt_valid      (sac_evt_valid),
      .sac_evt_data       (sac_evt_data)
  );

  // Lookup and replay control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      lk_phase <= LK_EMPTY;
      lk_desc <= {SAC_DSC_W{1'b0}};
      lk_hitv <= {SK_WAYS{1'b0}};
      lk_freev <= {SK_WAYS{1'b0}};
      lk_validv <= {SK_WAYS{1'b0}};
      lk_inst <= 1'b0;
      lk_flt <= 1'b0;
      lk_snap_done <= 1'b0;
      rp_phase <= RP_IDLE;
      rp_line <= {SK_LINE_W{1'b0}};
      rp_desc <= {SAC_DSC_W{1'b0}};
      rp_byp <= 1'b0;
      rp_byp_data <= {SAC_DSC_W{1'b0}};
      rq_wp <= {SK_LINE_W{1'b0}};
      rq_rp <= {SK_LINE_W{1'b0}};
      rq_count <= {(SK_LINE_W + 1) {1'b0}};
      snap_pending <= 4'd0;
    end else begin
      run_q <= 1'b1;

      // Lookup phases
      case (lk_phase)
        LK_EMPTY: begin
          if (dsc_take) begin
            lk_desc  <= in_desc;
            lk_phase <= LK_DECIDE;
          end
        end
        LK_DECIDE: begin
          if (lk_done) begin
            lk_phase <= LK_EMPTY;
          end else if (lk_reread) begin
            lk_phase <= LK_REREAD;
          end
        end
        default: begin
          lk_phase <= LK_DECIDE;
        end
      endcase

      // Sample the set at acceptance and at every retry
      if (dsc_take || lk_phase == LK_REREAD) begin
        lk_hitv <= probe_hitv;
        lk_freev <= probe_freev;
        lk_validv <= probe_validv;
        lk_inst <= map_installed;
        lk_flt <= map_faulted;
        lk_snap_done <= 1'b0;
      end else if (lk_phase == LK_DECIDE) begin
        if (lk_snap_req && dsp_sn_take) begin
          lk_snap_done <= 1'b1;
        end
      end

      // Replay queue with two push ports
      if (rq_push_a) begin
        rq_mem[rq_wp] <= rq_line_a;
      end
      if (rq_push_b) begin
        rq_mem[rq_wp+{{(SK_LINE_W-1) {1'b0}}, rq_push_a}] <= rq_line_b;
      end
      rq_wp <= rq_wp + {{(SK_LINE_W - 1) {1'b0}}, rq_push_a} +
          {{(SK_LINE_W - 1) {1'b0}}, rq_push_b};
      if (rq_pop) begin
        rp_line <= rq_mem[rq_rp];
        rq_rp   <= rq_rp + 1'b1;
      end
      rq_count <= rq_count + {{SK_LINE_W{1'b0}}, rq_push_a} + {{SK_LINE_W{1'b0}}, rq_push_b} -
          {{SK_LINE_W{1'b0}}, rq_pop};

      // Replay walker
      rp_byp <= rp_read && lk_park && (lk_handle == rp_addr);
      rp_byp_data <= lk_desc;
      case (rp_phase)
        RP_IDLE: begin
          if (rq_pop) begin
            rp_phase <= RP_START;
          end
        end
        RP_START: begin
          if (rp_finish) begin
            rp_phase <= RP_IDLE;
          end else if (rp_read) begin
            rp_phase <= RP_WAIT;
          end
        end
        RP_WAIT: begin
          rp_desc  <= rp_byp ? rp_byp_data : dram_rd_data;
          rp_phase <= RP_HOLD;
        end
        default: begin
          if (dsp_rp_take) begin
            rp_phase <= rp_finish ? RP_IDLE : RP_WAIT;
          end
        end
      endcase

      // Snapshots not yet handed to the memory side
      snap_pending <= snap_pending + {3'd0, dsp_sn_take} -
          {3'd0, (wr_take && seq_wr_kind == SAC_WR_EVICT)} - {3'd0, seq_snap_fail};
    end
  end

  // Per-line state
  generate
    for (gw = 0; gw < SK_LINES; gw = gw + 1) begin : g_line
      wire ev_count = lk_count && (lk_line == gw);
      wire ev_park = lk_park && (lk_line == gw);
      wire ev_alloc = lk_alloc && (lk_line == gw);
      wire ev_pop = dsp_rp_take && (rp_line == gw);
      wire ev_pop_count = ev_pop && rp_cache;
      wire ev_rel = dsp_rel_valid && (dsp_rel_line == gw);
      wire ev_fd_good = fd_take_good && (mem_fd_line == gw);
      wire ev_fd_bad = fd_take_bad && (mem_fd_line == gw);
      wire ev_wd_first = wd_first_lease && (mem_wd_line == gw);
      wire ev_wd_lease = wd_lease && (mem_wd_line == gw);
      wire ev_finish = rp_finish && (rp_line == gw);
      wire ev_bad = (dsp_flt_valid && dsp_flt_line == gw) || (wd_bad && mem_wd_line == gw);
      wire ev_renew = seq_renew_valid && (seq_renew_line == gw);
      wire ev_cmd_free = cmd_free_valid && (cmd_free_line == gw);
      wire [SAC_CNT_W-1:0] pcnt_after_pop = ln_pcnt[gw] - {{(SAC_CNT_W - 1) {1'b0}}, ev_pop};
      wire reap = ln_valid[gw] && ln_bad[gw] && (ln_state[gw] == SAC_LN_IDLE) &&
          (ln_dcnt[gw] == {SAC_CNT_W{1'b0}}) && (ln_pcnt[gw] == {SAC_CNT_W{1'b0}}) &&
          !ln_wr_busy[gw] && !ev_count && !ev_park;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ln_valid[gw] <= 1'b0;
          ln_tag[gw] <= {TAG_W{1'b0}};
          ln_state[gw] <= SAC_LN_IDLE;
          ln_dcnt[gw] <= {SAC_CNT_W{1'b0}};
          ln_pcnt[gw] <= {SAC_CNT_W{1'b0}};
          ln_head[gw] <= {SK_HANDLE_W{1'b0}};
          ln_tail[gw] <= {SK_HANDLE_W{1'b0}};
          ln_bad[gw] <= 1'b0;
          ln_drop[gw] <= 1'b0;
          ln_drop_flt[gw] <= 1'b0;
          ln_wr_busy[gw] <= 1'b0;
        end else begin
          // Counts
          ln_dcnt[gw] <= ln_dcnt[gw] + {{(SAC_CNT_W - 1) {1'b0}}, ev_count} +
              {{(SAC_CNT_W - 1) {1'b0}}, ev_pop_count} - {{(SAC_CNT_W - 1) {1'b0}}, ev_rel};
          ln_pcnt[gw] <= pcnt_after_pop + {{(SAC_CNT_W - 1) {1'b0}}, ev_park};

          // Park list head and tail
          if (ev_park) begin
            ln_tail[gw] <= lk_handle;
            if (pcnt_after_pop == {SAC_CNT_W{1'b0}}) begin
              ln_head[gw] <= lk_handle;
            end else if (ev_pop) begin
              ln_head[gw] <= link[ln_head[gw]];
            end
          end else if (ev_pop) begin
            ln_head[gw] <= link[ln_head[gw]];
          end

          // Line life cycle
          if (ev_alloc) begin
            ln_valid[gw] <= 1'b1;
            ln_tag[gw] <= lk_tagv;
            ln_state[gw] <= SAC_LN_FILLING;
            ln_bad[gw] <= 1'b0;
            ln_drop[gw] <= 1'b0;
            ln_drop_flt[gw] <= 1'b0;
          end else if (ev_fd_good) begin
            ln_state[gw] <= SAC_LN_LEASING;
          end else if (ev_fd_bad) begin
            ln_state[gw] <= SAC_LN_REPLAYING;
            ln_drop[gw] <= 1'b1;
            ln_drop_flt[gw] <= mem_fd_err;
          end else if (ev_wd_first) begin
            ln_state[gw] <= SAC_LN_REPLAYING;
            if (mem_wd_err) begin
              ln_drop[gw] <= 1'b1;
              ln_drop_flt[gw] <= 1'b1;
            end
          end else if (ev_finish) begin
            ln_state[gw] <= SAC_LN_IDLE;
            if (ln_drop[gw]) begin
              ln_valid[gw] <= 1'b0;
            end
          end else if (ev_cmd_free || reap) begin
            ln_valid[gw] <= 1'b0;
            ln_bad[gw]   <= 1'b0;
          end

          if (ev_bad) begin
            ln_bad[gw] <= 1'b1;
          end

          // Lease write in flight
          if (ev_fd_good || ev_renew) begin
            ln_wr_busy[gw] <= 1'b1;
          end else if (ev_wd_lease) begin
            ln_wr_busy[gw] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // Links and replacement state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SK_PAGES; i = i + 1) begin
        link[i] <= {SK_HANDLE_W{1'b0}};
      end
      for (i = 0; i < SETS; i = i + 1) begin
        plru[i] <= 3'd0;
      end
    end else begin
      // Chain a parked descriptor behind the tail
      if (lk_park && (ln_pcnt[lk_line] - {{(SAC_CNT_W - 1) {1'b0}},
                                          (dsp_rp_take && rp_line == lk_line)}) !=
          {SAC_CNT_W{1'b0}}) begin
        link[ln_tail[lk_line]] <= lk_handle;
      end

      // Point the tree away from the way just used
      if (lk_park || lk_count) begin
        plru[lk_set][0] <= ~lk_line[1];
        if (lk_line[1]) begin
          plru[lk_set][2] <= ~lk_line[0];
        end else begin
          plru[lk_set][1] <= ~lk_line[0];
        end
      end
    end
  end

  // Unused in the egress build
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ok = (|seq_wr_line) | (|seq_wr_mut) | (|lq_count);

endmodule
