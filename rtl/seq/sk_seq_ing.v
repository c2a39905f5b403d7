// Ingress sequence and replay unit

module sk_seq_ing #(
    parameter        DIRECTION  = 1,
    parameter [63:0] LEASE_STEP = 64'd65536,
    parameter [63:0] LEASE_LOW  = 64'd32768,
    parameter        WIN_SIZE   = 1024
) (
    input wire clk,
    input wire rst_n,

    // Operation from the cache control
    input  wire          ctl_sq_valid,
    output wire          seq_sq_ready,
    input  wire [   1:0] ctl_sq_op,
    input  wire [   7:0] ctl_sq_line,
    input  wire [  11:0] ctl_sq_sa,
    /* verilator lint_off UNUSEDSIGNAL */
    // Packet lengths count at commit, and only the first 36 bytes of the image are kept.
    input  wire [  13:0] ctl_sq_len,
    input  wire [ 511:0] ctl_sq_mut,
    input  wire [1023:0] ctl_sq_win,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  31:0] ctl_sq_seq_lo,

    // Context facts three cycles after the operation
    input wire         ctl_sq_skip_s3,
    input wire         ctl_sq_esn_s3,
    input wire [255:0] ctl_sq_lim_s3,

    // Lease block query, never blocked in ingress
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [23:0] ctl_sq_qline,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ 2:0] seq_sq_blocked,

    // Packet verdict, five cycles after the operation
    output wire        seq_res_valid,
    output wire        seq_res_skip,
    output wire        seq_res_drop,
    output wire [ 7:0] seq_res_rsn,
    // A fault with seq_res_unc set is an unreadable row on a line that has
    // not faulted, which a refetch can repair
    output wire        seq_res_fault,
    output wire        seq_res_unc,
    output wire [63:0] seq_res_seq,

    // Snapshot of a faulted line, and whether its own read was uncorrectable
    output reg        seq_snap_fail,
    output reg        seq_snap_unc,
    output reg [11:0] seq_snap_sa,

    // State write request
    output wire          seq_wr_valid,
    input  wire          mem_wr_ready,
    output wire [  11:0] seq_wr_sa,
    output wire [   7:0] seq_wr_line,
    output wire [   1:0] seq_wr_kind,
    output wire [ 511:0] seq_wr_mut,
    output wire [1023:0] seq_wr_win,
    output wire          seq_renew_valid,
    output wire [   7:0] seq_renew_line,

    // Write done, used only for egress lease renewals
    /* verilator lint_off UNUSEDSIGNAL */
    input wire       mem_wd_valid,
    input wire [7:0] mem_wd_line,
    input wire [1:0] mem_wd_kind,
    input wire       mem_wd_err,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commit request from the back editor
    input  wire        frm_cm_valid,
    output wire        seq_cm_ready,
    input  wire        frm_cm_commit,
    input  wire [ 7:0] frm_cm_line,
    input  wire [11:0] frm_cm_sa,
    input  wire [63:0] frm_cm_seq,
    input  wire [13:0] frm_cm_len,

    // Commit verdict and line release
    output reg       seq_cv_valid,
    output reg       seq_cv_ok,
    output reg       seq_cv_fault,
    output reg       seq_rel_valid,
    output reg [7:0] seq_rel_line,

    // Refetch in place and commit-time errors
    input  wire       rf_hold_valid,
    input  wire [7:0] rf_hold_line,
    input  wire       rf_fault_valid,
    input  wire [7:0] rf_fault_line,
    output reg        seq_cm_unc_valid,
    output reg  [7:0] seq_cm_unc_line,

    // Events and ECC
    output reg        seq_evt_valid,
    output reg [63:0] seq_evt_data,
    output reg        seq_ecc_corr
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"
  `include "sk_seq_ing_defs.vh"

  localparam WIN_LOG = $clog2(WIN_SIZE);
  localparam WIN_WORDS = (WIN_SIZE + 63) / 64;
  localparam WIN_BITS = WIN_WORDS * 64;
  localparam WIN_ROW = WIN_WORDS * SAC_ECC_W;
  localparam ST_W = SEQ_ST_WORDS * 64;
  localparam ST_ROW = SEQ_ST_WORDS * SAC_ECC_W;
  localparam LIM_W = SEQ_LIM_WORDS * 64;
  localparam LIM_ROW = SEQ_LIM_WORDS * SAC_ECC_W;
  localparam MUT_W = 288;
  localparam WR_W = SK_SA_W + SK_LINE_W + 2 + MUT_W + WIN_SIZE;
  localparam WR_DEPTH = 4;
  localparam CREDIT_W = 3;
  localparam CQ_W = 1 + SK_LINE_W + SK_SA_W + 64 + SK_LEN_W;
  localparam CQ_IDX_W = SEQ_CQ_CNT_W - 1;

  // Signed distance bounds for 33-bit differences of low halves
  localparam [32:0] DIST_ONE = 33'd1;
  localparam [32:0] DIST_WIN = 33'd0 + WIN_SIZE;
  localparam [32:0] DIST_NEG_WIN = -DIST_WIN;
  localparam [32:0] DIST_WRAP_LOW = 33'h1_0000_0000 - DIST_WIN + 33'd1;
  localparam [32:0] DIST_WRAP_FAR = DIST_WIN - 33'h1_0000_0000;
  localparam [31:0] TOP_EDGE = WIN_SIZE - 1;

  // Admission
  reg                      run_q;
  reg                      phase_q;
  reg                      fill_gap;
  reg  [     CREDIT_W-1:0] credit_used;
  reg                      scrub_valid;
  reg  [    SK_LINE_W-1:0] scrub_line;

  // Per-line flags
  reg  [     SK_LINES-1:0] soft_flag;
  reg  [     SK_LINES-1:0] hard_flag;
  reg  [     SK_LINES-1:0] poison;
  reg  [     SK_LINES-1:0] lim_valid;
  reg  [     SK_LINES-1:0] held;

  // Commit queue, oldest first. The first cq_issued entries are in the pipeline.
  reg  [         CQ_W-1:0] cq_entry       [0:SEQ_CQ_DEPTH-1];
  reg  [ SEQ_CQ_CNT_W-1:0] cq_count;
  reg  [ SEQ_CQ_CNT_W-1:0] cq_issued;

  // Stage valid bits
  reg                      v_s1;
  reg                      v_s2;
  reg                      v_s3;
  reg                      v_s4;
  reg                      v_s5;

  // Stage 1
  reg  [   SEQ_KIND_W-1:0] kind_s1;
  reg  [    SK_LINE_W-1:0] line_s1;
  reg  [      SK_SA_W-1:0] sa_s1;
  reg  [     SK_LEN_W-1:0] len_s1;
  reg  [             63:0] num_s1;
  reg  [     WIN_SIZE-1:0] host_s1;

  // Context of the fill in flight. The empty slot after a fill keeps a second
  // fill out until the first has left stage 4.
  reg  [        MUT_W-1:0] fill_image;
  reg                      fill_refetch;

  // Stage 2
  reg  [   SEQ_KIND_W-1:0] kind_s2;
  reg  [    SK_LINE_W-1:0] line_s2;
  reg  [      SK_SA_W-1:0] sa_s2;
  reg  [     SK_LEN_W-1:0] len_s2;
  reg  [             63:0] num_s2;
  wire [       ST_ROW-1:0] st_row_s2;
  wire [      WIN_ROW-1:0] win_row_s2;
  wire [      LIM_ROW-1:0] lim_row_s2;

  // Stage 3
  reg  [   SEQ_KIND_W-1:0] kind_s3;
  reg  [    SK_LINE_W-1:0] line_s3;
  reg  [      SK_SA_W-1:0] sa_s3;
  reg  [     SK_LEN_W-1:0] len_s3;
  reg  [             63:0] num_s3;
  reg  [         ST_W-1:0] st_s3;
  reg  [     WIN_SIZE-1:0] win_s3;
  reg  [        LIM_W-1:0] slim_s3;
  reg                      corr_row_s3;
  reg                      unc_row_s3;
  reg                      corr_lim_s3;
  reg                      unc_lim_s3;

  // Stage 4
  reg  [   SEQ_KIND_W-1:0] kind_s4;
  reg                      flush_s1;
  reg                      flush_s2;
  reg                      flush_s3;
  reg                      flush_s4;
  reg  [    SK_LINE_W-1:0] line_s4;
  reg  [      SK_SA_W-1:0] sa_s4;
  reg  [             63:0] num_s4;
  reg  [         ST_W-1:0] st_s4;
  reg  [     WIN_SIZE-1:0] win_s4;
  reg                      pend_s4;
  reg                      skip_s4;
  reg                      esn_s4;
  reg  [            127:0] hlim_s4;
  reg  [        LIM_W-1:0] slim_s4;
  reg  [             32:0] dist_s4;
  reg  [             32:0] dist_hi_s4;
  reg  [             32:0] dist_c_s4;
  reg  [             32:0] dist_hi_c_s4;
  reg  [             31:0] hi_inc_s4;
  reg  [             31:0] hi_dec_s4;
  reg  [             31:0] hi_inc_c_s4;
  reg  [             31:0] hi_dec_c_s4;
  reg  [              2:0] top_flags_s4;
  reg  [              2:0] top_flags_c_s4;
  reg  [      WIN_LOG-1:0] start_s4;
  reg                      start_le_s4;
  reg  [             32:0] bytes_lo_s4;
  reg  [             32:0] pkts_lo_s4;
  reg                      unc_s4;
  reg                      lim_bad_s4;

  // Stage 5
  reg  [   SEQ_KIND_W-1:0] kind_s5;
  reg  [    SK_LINE_W-1:0] line_s5;
  reg  [      SK_SA_W-1:0] sa_s5;
  reg                      skip_s5;
  reg                      fault_s5;
  reg                      unc_s5;
  reg                      read_unc_s5;
  reg                      drop_s5;
  reg  [              7:0] rsn_s5;
  reg  [             63:0] res_seq_s5;
  reg                      hard_evt_s5;
  reg                      ok_s5;
  reg                      wr_s5;
  reg  [        LIM_W-1:0] slim_s5;
  reg                      lim_bad_s5;
  reg                      lim_wr_s5;
  reg                      mute_s5;

  // Forwarding history of RAM writes, newest first. Two commit-path writes and
  // one fill can land within the three cycles a write stays invisible to reads.
  reg                      h0_valid;
  reg  [    SEQ_AGE_W-1:0] h0_age;
  reg  [    SK_LINE_W-1:0] h0_line;
  reg  [         ST_W-1:0] h0_st;
  reg  [     WIN_SIZE-1:0] h0_win;
  reg                      h0_adv;
  reg                      h1_valid;
  reg  [    SEQ_AGE_W-1:0] h1_age;
  reg  [    SK_LINE_W-1:0] h1_line;
  reg  [         ST_W-1:0] h1_st;
  reg  [     WIN_SIZE-1:0] h1_win;
  reg                      h2_valid;
  reg  [    SEQ_AGE_W-1:0] h2_age;
  reg  [    SK_LINE_W-1:0] h2_line;
  reg  [         ST_W-1:0] h2_st;
  reg  [     WIN_SIZE-1:0] h2_win;

  // Admission and entry
  wire                     op_take;
  wire                     scrub_go;
  wire                     cm_take;
  wire                     cq_backlog;
  wire [         CQ_W-1:0] cq_next;
  wire                     cq_go;
  wire                     cp_req;
  wire                     cp_block;
  wire                     cp_go;
  wire                     cp_commit;
  wire [    SK_LINE_W-1:0] cp_line;
  wire [      SK_SA_W-1:0] cp_sa;
  wire [             63:0] cp_seq;
  wire [     SK_LEN_W-1:0] cp_len;
  wire [         CQ_W-1:0] cq_in;
  wire [ SEQ_CQ_CNT_W-1:0] cq_wr_at;
  wire                     cq_pop;
  reg  [   SEQ_KIND_W-1:0] in_kind;
  wire [    SK_LINE_W-1:0] in_line;
  wire                     in_valid;
  wire                     rd_en;
  wire                     lim_rd_en;

  // RAM ports
  wire                     ram_wr;
  wire [         ST_W-1:0] st_wr_plain;
  wire [     WIN_BITS-1:0] win_wr_plain;
  wire [       ST_ROW-1:0] st_wr_row;
  wire [      WIN_ROW-1:0] win_wr_row;
  wire                     lim_wr;
  wire [      LIM_ROW-1:0] lim_wr_row;

  // Decode
  wire [         ST_W-1:0] st_dec;
  wire [     WIN_BITS-1:0] win_dec;
  wire [        LIM_W-1:0] lim_dec;
  wire [ SEQ_ST_WORDS-1:0] st_corr;
  wire [ SEQ_ST_WORDS-1:0] st_unc;
  wire [    WIN_WORDS-1:0] win_corr;
  wire [    WIN_WORDS-1:0] win_unc;
  wire [SEQ_LIM_WORDS-1:0] lim_corr;
  wire [SEQ_LIM_WORDS-1:0] lim_unc;

  // Stage 3, base state and distances
  wire                     reads_s3;
  wire                     pend_s3;
  wire                     h0_hit;
  wire                     h1_hit;
  wire                     h2_hit;
  wire                     fwd_s3;
  reg  [         ST_W-1:0] base_st;
  reg  [     WIN_SIZE-1:0] base_win;
  wire [             63:0] base_top;
  wire [             63:0] cm_top_s4;
  wire [      WIN_LOG-1:0] start_s3;
  wire                     scrub_req_s3;
  wire                     count_row_s3;
  wire                     count_lim_s3;
  wire                     unc_read_s3;
  wire                     snap_unc_s3;

  // Commits taken back from the pipeline
  wire                     cmrel_s1;
  wire                     cmrel_s2;
  wire                     cmrel_s3;
  wire                     cmrel_s4;
  wire                     cmrel_s5;
  wire                     rf_hit_s1;
  wire                     rf_hit_s2;
  wire                     rf_hit_s3;
  wire                     rf_hit_s4;
  wire                     rf_hit_s5;
  wire                     unc_cm_s3;
  wire                     kill_s4;
  wire                     kill_s3;
  wire                     kill_s2;
  wire                     kill_s1;
  wire                     kill_any;
  wire [              1:0] live_count;
  wire                     verdict_s5;

  // Stage 4, packet verdict
  wire                     is_pkt_s4;
  wire                     is_commit_s4;
  wire                     is_cpath_s4;
  wire                     fault_s4;
  wire                     sel_c;
  wire [             32:0] pk_dist;
  wire [             32:0] pk_dist_hi;
  wire [             31:0] pk_hi_inc;
  wire [             31:0] pk_hi_dec;
  wire [              2:0] pk_top_flags;
  wire [             31:0] pk_top_hi;
  wire [         ST_W-1:0] cur_st;
  wire [     WIN_SIZE-1:0] cur_win;
  wire                     pk_bit;
  wire                     wrap_up;
  wire                     wrap_down;
  wire [             31:0] esn_hi;
  wire                     esn_below;
  wire                     esn_ahead;
  wire [              2:0] pk_class;
  wire                     pk_ahead;
  wire                     pk_below;
  wire                     pk_replay;
  wire                     hard_hit;
  wire                     pk_live;
  wire                     pk_drop_hard;
  wire                     pk_drop_below;
  wire                     pk_drop_replay;
  wire [             63:0] pk_seq;

  // Stage 4, commit update
  wire [              2:0] cm_class;
  wire                     cm_ahead;
  wire                     cm_far;
  wire                     cm_inwin;
  wire                     cm_bit;
  wire                     cm_accept;
  wire                     cm_adv;
  wire [     WIN_SIZE-1:0] from_start;
  wire [     WIN_SIZE-1:0] from_end;
  wire [     WIN_SIZE-1:0] upto_end;
  wire [     WIN_SIZE-1:0] end_bit;
  wire [     WIN_SIZE-1:0] clear_mask;
  reg  [         ST_W-1:0] new_st;
  reg  [     WIN_SIZE-1:0] new_win;
  wire [             31:0] bytes_hi_sum;
  wire [             31:0] pkts_hi_sum;

  // Window rotation for fills and snapshots
  wire                     is_fill_s4;
  wire [     WIN_SIZE-1:0] rot_in;
  wire [      WIN_LOG-1:0] rot_amount;
  wire [     WIN_SIZE-1:0] rot_out;
  wire [      WIN_LOG-1:0] fill_start;

  // State write images
  wire                     soft_now;
  reg  [        MUT_W-1:0] snap_mut;
  reg  [        MUT_W-1:0] fill_mut;

  // Stage 5
  wire                     soft_bytes_hit;
  wire                     soft_pkts_hit;
  wire                     soft_evt_s5;
  wire                     hard_out_s5;

  // Write queue
  wire                     push;
  wire [              1:0] push_kind;
  wire [         WR_W-1:0] wr_in_data;
  wire [         WR_W-1:0] wr_out_data;
  wire                     wr_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     wr_in_ready;
  wire [              2:0] wr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Bit p is set for window positions p at or above start
  function [WIN_SIZE-1:0] win_from;
    input [WIN_LOG-1:0] start;
    reg [WIN_SIZE-1:0] acc;
    integer level;
    integer p;
    integer half;
    begin
      acc = {WIN_SIZE{1'b0}};
      acc[0] = 1'b1;
      for (level = 0; level < WIN_LOG; level = level + 1) begin
        half = 1 << level;
        for (p = 2 * half - 1; p >= 0; p = p - 1) begin
          if (p >= half) begin
            acc[p] = start[level] ? acc[p-half] : 1'b1;
          end else begin
            acc[p] = start[level] ? 1'b0 : acc[p];
          end
        end
      end
      win_from = acc;
    end
  endfunction

  // Rotate toward higher positions
  function [WIN_SIZE-1:0] win_rotl;
    input [WIN_SIZE-1:0] value;
    input [WIN_LOG-1:0] amount;
    reg [WIN_SIZE-1:0] acc;
    integer level;
    begin
      acc = value;
      for (level = 0; level < WIN_LOG; level = level + 1) begin
        if (amount[level]) begin
          acc = (acc << (1 << level)) | (acc >> (WIN_SIZE - (1 << level)));
        end
      end
      win_rotl = acc;
    end
  endfunction

  function [WIN_SIZE-1:0] win_reverse;
    input [WIN_SIZE-1:0] value;
    integer p;
    begin
      for (p = 0; p < WIN_SIZE; p = p + 1) begin
        win_reverse[p] = value[WIN_SIZE-1-p];
      end
    end
  endfunction

  // Place N against T from the high-half difference and the low-half difference.
  // Returns {ahead by W or more, ahead, inside the window}.
  function [2:0] win_class;
    input [32:0] dist_hi;
    input [32:0] distance;
    reg hi_zero;
    reg hi_one;
    reg hi_minus;
    reg hi_far_up;
    reg ahead;
    reg far;
    reg in_window;
    begin
      hi_zero = (dist_hi == 33'd0);
      hi_one = (dist_hi == 33'd1);
      hi_minus = (dist_hi == {33{1'b1}});
      hi_far_up = ~dist_hi[32] & ~hi_zero & ~hi_one;
      ahead = hi_far_up | hi_one | (hi_zero & ($signed(distance) >= $signed(DIST_ONE)));
      far = hi_far_up | (hi_one & ($signed(distance) >= $signed(DIST_WRAP_FAR))) |
          (hi_zero & ($signed(distance) >= $signed(DIST_WIN)));
      in_window = (hi_zero & ($signed(distance) < $signed(DIST_ONE)) &
                   ($signed(distance) > $signed(DIST_NEG_WIN))) |
          (hi_minus & ($signed(distance) >= $signed(DIST_WRAP_LOW)));
      win_class = {far, ahead, in_window};
    end
  endfunction

  // Operations take even cycles and commit-path requests odd cycles, so the
  // state and window RAMs need one read port each. Every write lands at stage
  // 5, in acceptance order, and is forwarded to requests that read before it.
  // A fill holds its window image until stage 4, so the next operation slot is
  // left empty.
  assign seq_sq_ready = run_q & ~phase_q & ~fill_gap & (credit_used < WR_DEPTH[CREDIT_W-1:0]);
  assign op_take = ctl_sq_valid & seq_sq_ready;
  assign scrub_go = run_q & phase_q & scrub_valid;

  // Commit-path requests issue in order from the commit queue. A request goes
  // straight from the back editor when nothing is queued ahead of it, and is
  // queued as well until its verdict. Requests of a held line wait in order.
  assign cq_backlog = (cq_issued != cq_count);
  assign cq_next = cq_entry[cq_issued[CQ_IDX_W-1:0]];
  assign seq_cm_ready = run_q & phase_q & ~scrub_valid & ~cq_backlog &
      (cq_count < SEQ_CQ_DEPTH[SEQ_CQ_CNT_W-1:0]) & ~held[frm_cm_line];
  assign cm_take = frm_cm_valid & seq_cm_ready;
  assign cq_in = {frm_cm_commit, frm_cm_line, frm_cm_sa, frm_cm_seq, frm_cm_len};
  assign {cp_commit, cp_line, cp_sa, cp_seq, cp_len} = cq_backlog ? cq_next : cq_in;
  assign cq_go = run_q & phase_q & ~scrub_valid & cq_backlog & ~held[cp_line];
  assign cp_req = cq_go | cm_take;

  // A refetch starting this cycle or a request taken back holds the issue
  assign cp_block = rf_hold_valid & (rf_hold_line == cp_line);
  assign cp_go = cp_req & ~cp_block & ~kill_any;
  assign in_valid = op_take | scrub_go | cp_go;

  always @(*) begin
    if (phase_q) begin
      in_kind = scrub_valid ? SEQ_KIND_SCRUB : (cp_commit ? SEQ_KIND_COMMIT : SEQ_KIND_RELEASE);
    end else if (ctl_sq_op == SEQ_OP_FILL) begin
      in_kind = SEQ_KIND_FILL;
    end else if ((ctl_sq_op == SEQ_OP_SNAP) || (ctl_sq_op == SEQ_OP_FLUSH)) begin
      in_kind = SEQ_KIND_SNAP;
    end else begin
      in_kind = SEQ_KIND_PKT;
    end
  end

  assign in_line = phase_q ? (scrub_valid ? scrub_line : cp_line) : ctl_sq_line;

  // Read the RAMs at stage 1 from registered requests. The request handshakes
  // arrive late in the cycle, and the enable and address fan out to every
  // macro. The rows are decoded straight from the macro outputs at stage 2.
  assign rd_en = v_s1 & (kind_s1 != SEQ_KIND_FILL) & (kind_s1 != SEQ_KIND_RELEASE);
  assign lim_rd_en = v_s1 & (kind_s1 == SEQ_KIND_COMMIT);

  assign seq_sq_blocked = 3'd0;
  assign seq_renew_valid = 1'b0;
  assign seq_renew_line = {SK_LINE_W{1'b0}};

  // State, window and soft limit RAMs
  sk_ram_1r1w #(
      .DEPTH (SK_LINES),
      .WIDTH (ST_ROW),
      .ADDR_W(SK_LINE_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (ram_wr),
      .wr_addr(h0_line),
      .wr_data(st_wr_row),
      .rd_en  (rd_en),
      .rd_addr(line_s1),
      .rd_data(st_row_s2)
  );

  sk_ram_1r1w #(
      .DEPTH (SK_LINES),
      .WIDTH (WIN_ROW),
      .ADDR_W(SK_LINE_W)
  ) u_win_ram (
      .clk    (clk),
      .wr_en  (ram_wr),
      .wr_addr(h0_line),
      .wr_data(win_wr_row),
      .rd_en  (rd_en),
      .rd_addr(line_s1),
      .rd_data(win_row_s2)
  );

  sk_ram_1r1w #(
      .DEPTH (SK_LINES),
      .WIDTH (LIM_ROW),
      .ADDR_W(SK_LINE_W)
  ) u_lim_ram (
      .clk    (clk),
      .wr_en  (lim_wr_s5),
      .wr_addr(line_s5),
      .wr_data(lim_wr_row),
      .rd_en  (lim_rd_en),
      .rd_addr(line_s1),
      .rd_data(lim_row_s2)
  );

  // Writes come from the newest history entry. Soft limits are written by the
  // first packet of a line at stage 5, a cycle of the other parity from the
  // commit reads at stage 1, so the two never meet on the limit RAM.
  assign ram_wr = v_s5 & wr_s5;
  assign st_wr_plain = h0_st;
  assign win_wr_plain = {{(WIN_BITS - WIN_SIZE) {1'b0}}, h0_win};
  assign lim_wr = v_s4 & is_pkt_s4 & ~skip_s4 & ~lim_valid[line_s4];

  // Encode and decode every word
  genvar gw;
  generate
    for (gw = 0; gw < SEQ_ST_WORDS; gw = gw + 1) begin : g_st
      sk_secded_enc u_enc (
          .data(st_wr_plain[64*gw+:64]),
          .code(st_wr_row[SAC_ECC_W*gw+:SAC_ECC_W])
      );

      sk_secded_dec u_dec (
          .code         (st_row_s2[SAC_ECC_W*gw+:SAC_ECC_W]),
          .data         (st_dec[64*gw+:64]),
          .corrected    (st_corr[gw]),
          .uncorrectable(st_unc[gw])
      );
    end

    for (gw = 0; gw < WIN_WORDS; gw = gw + 1) begin : g_win
      sk_secded_enc u_enc (
          .data(win_wr_plain[64*gw+:64]),
          .code(win_wr_row[SAC_ECC_W*gw+:SAC_ECC_W])
      );

      sk_secded_dec u_dec (
          .code         (win_row_s2[SAC_ECC_W*gw+:SAC_ECC_W]),
          .data         (win_dec[64*gw+:64]),
          .corrected    (win_corr[gw]),
          .uncorrectable(win_unc[gw])
      );
    end

    for (gw = 0; gw < SEQ_LIM_WORDS; gw = gw + 1) begin : g_lim
      sk_secded_enc u_enc (
          .data(slim_s5[64*gw+:64]),
          .code(lim_wr_row[SAC_ECC_W*gw+:SAC_ECC_W])
      );

      sk_secded_dec u_dec (
          .code         (lim_row_s2[SAC_ECC_W*gw+:SAC_ECC_W]),
          .data         (lim_dec[64*gw+:64]),
          .corrected    (lim_corr[gw]),
          .uncorrectable(lim_unc[gw])
      );
    end
  endgenerate

  // Stages 1 to 3, datapath only
  always @(posedge clk) begin
    kind_s1 <= in_kind;
    flush_s1 <= !phase_q && (ctl_sq_op == SEQ_OP_FLUSH);
    line_s1 <= in_line;
    sa_s1   <= phase_q ? cp_sa : ctl_sq_sa;
    len_s1  <= cp_len;
    num_s1  <= phase_q ? cp_seq : {32'd0, ctl_sq_seq_lo};
    if (op_take && ctl_sq_op == SEQ_OP_FILL) begin
      host_s1 <= ctl_sq_win[WIN_SIZE-1:0];
      fill_image <= ctl_sq_mut[MUT_W-1:0];
      fill_refetch <= held[ctl_sq_line];
    end

    kind_s2 <= kind_s1;
    flush_s2 <= flush_s1;
    line_s2 <= line_s1;
    sa_s2 <= sa_s1;
    len_s2 <= len_s1;
    num_s2 <= num_s1;

    kind_s3 <= kind_s2;
    flush_s3 <= flush_s2;
    line_s3 <= line_s2;
    sa_s3 <= sa_s2;
    len_s3 <= len_s2;
    num_s3 <= num_s2;
    st_s3 <= st_dec;
    win_s3 <= win_dec[WIN_SIZE-1:0];
    slim_s3 <= lim_dec;
    corr_row_s3 <= (|st_corr) | (|win_corr);
    unc_row_s3 <= (|st_unc) | (|win_unc);
    corr_lim_s3 <= |lim_corr;
    unc_lim_s3 <= |lim_unc;
  end

  // Take the newest state of the line from a commit one stage ahead, from the
  // writes this read could not see, or from the RAM
  assign reads_s3 = (kind_s3 == SEQ_KIND_PKT) | (kind_s3 == SEQ_KIND_SNAP) |
      (kind_s3 == SEQ_KIND_COMMIT) | (kind_s3 == SEQ_KIND_SCRUB);
  assign pend_s3 = v_s4 & is_cpath_s4 & (line_s4 == line_s3);
  assign h0_hit = h0_valid & (h0_age <= SEQ_AGE_LIVE) & (h0_line == line_s3);
  assign h1_hit = h1_valid & (h1_age <= SEQ_AGE_LIVE) & (h1_line == line_s3);
  assign h2_hit = h2_valid & (h2_age <= SEQ_AGE_LIVE) & (h2_line == line_s3);
  assign fwd_s3 = pend_s3 | h0_hit | h1_hit | h2_hit;

  always @(*) begin
    if (pend_s3) begin
      base_st  = st_s4;
      base_win = win_s4;
    end else if (h0_hit) begin
      base_st  = h0_st;
      base_win = h0_win;
    end else if (h1_hit) begin
      base_st  = h1_st;
      base_win = h1_win;
    end else if (h2_hit) begin
      base_st  = h2_st;
      base_win = h2_win;
    end else begin
      base_st  = st_s3;
      base_win = win_s3;
    end
  end

  assign base_top = base_st[SEQ_ST_TOP_LSB+:64];
  assign cm_top_s4 = num_s4;
  assign start_s3 = base_top[WIN_LOG-1:0] + {{(WIN_LOG - 1) {1'b0}}, 1'b1};

  // ECC outcomes of the read. Only commit-path requests count a corrected row,
  // because they write it back. Operations ask for a scrub instead. A packet
  // or scrub that reads an uncorrectable row is refused without a write, and
  // only a snapshot faults the line.
  assign unc_read_s3 = reads_s3 & unc_row_s3 & ~fwd_s3;
  assign snap_unc_s3 = v_s3 & (kind_s3 == SEQ_KIND_SNAP) & unc_read_s3;
  assign scrub_req_s3 = v_s3 & ((kind_s3 == SEQ_KIND_PKT) | (kind_s3 == SEQ_KIND_SNAP)) &
      corr_row_s3 & ~unc_row_s3 & ~fwd_s3;
  assign count_row_s3 = v_s3 & ((kind_s3 == SEQ_KIND_COMMIT) | (kind_s3 == SEQ_KIND_SCRUB)) &
      corr_row_s3 & ~unc_row_s3 & ~fwd_s3 & ~(kill_s3 & cmrel_s3);

  // Take commits and releases back from the pipeline. A commit that reads an
  // uncorrectable row waits for the refetch or fault of its line, and a refetch
  // start takes back every commit of its line whose verdict is not yet out.
  // Every younger request goes back too, so verdicts stay in order. A request
  // at stage 4 or 5 has already been forwarded, so it runs on muted and its
  // write lands before the fill replaces the row.
  assign cmrel_s1 = v_s1 & ((kind_s1 == SEQ_KIND_COMMIT) | (kind_s1 == SEQ_KIND_RELEASE));
  assign cmrel_s2 = v_s2 & ((kind_s2 == SEQ_KIND_COMMIT) | (kind_s2 == SEQ_KIND_RELEASE));
  assign cmrel_s3 = v_s3 & ((kind_s3 == SEQ_KIND_COMMIT) | (kind_s3 == SEQ_KIND_RELEASE));
  assign cmrel_s4 = v_s4 & ((kind_s4 == SEQ_KIND_COMMIT) | (kind_s4 == SEQ_KIND_RELEASE));
  assign cmrel_s5 = v_s5 & ((kind_s5 == SEQ_KIND_COMMIT) | (kind_s5 == SEQ_KIND_RELEASE)) &
      ~mute_s5;
  assign rf_hit_s1 = rf_hold_valid & cmrel_s1 & (line_s1 == rf_hold_line);
  assign rf_hit_s2 = rf_hold_valid & cmrel_s2 & (line_s2 == rf_hold_line);
  assign rf_hit_s3 = rf_hold_valid & cmrel_s3 & (line_s3 == rf_hold_line);
  assign rf_hit_s4 = rf_hold_valid & cmrel_s4 & (line_s4 == rf_hold_line);
  assign rf_hit_s5 = rf_hold_valid & cmrel_s5 & (line_s5 == rf_hold_line);
  assign unc_cm_s3 = v_s3 & (kind_s3 == SEQ_KIND_COMMIT) & unc_row_s3 & ~fwd_s3 & ~poison[line_s3];
  assign kill_s4 = rf_hit_s5 | rf_hit_s4;
  assign kill_s3 = kill_s4 | rf_hit_s3 | unc_cm_s3;
  assign kill_s2 = kill_s3 | rf_hit_s2;
  assign kill_s1 = kill_s2 | rf_hit_s1;
  assign kill_any = kill_s1;

  // Older requests that stay in the pipeline after a take-back
  assign live_count = {1'b0, cmrel_s1 & ~kill_s1} + {1'b0, cmrel_s2 & ~kill_s2} +
      {1'b0, cmrel_s3 & ~kill_s3} + {1'b0, cmrel_s4 & ~kill_s4};
  assign verdict_s5 = cmrel_s5 & ~rf_hit_s5;
  assign count_lim_s3 = v_s3 & (kind_s3 == SEQ_KIND_COMMIT) & corr_lim_s3 & ~unc_lim_s3 &
      lim_valid[line_s3];

  // Stage 3, low and high differences against the base top and, for a packet
  // behind a commit of its line, against that commit's number
  always @(posedge clk) begin
    kind_s4 <= kind_s3;
    flush_s4 <= flush_s3;
    line_s4 <= line_s3;
    sa_s4 <= sa_s3;
    num_s4 <= num_s3;
    st_s4 <= base_st;
    win_s4 <= base_win;
    pend_s4 <= pend_s3;
    skip_s4 <= ctl_sq_skip_s3;
    esn_s4 <= ctl_sq_esn_s3;
    hlim_s4 <= {
      ctl_sq_lim_s3[SAC_LIM_HARD_PKTS_LSB+:64], ctl_sq_lim_s3[SAC_LIM_HARD_BYTES_LSB+:64]
    };
    slim_s4 <= (kind_s3 == SEQ_KIND_COMMIT) ? slim_s3 :
        {ctl_sq_lim_s3[SAC_LIM_SOFT_PKTS_LSB+:64], ctl_sq_lim_s3[SAC_LIM_SOFT_BYTES_LSB+:64]};
    dist_s4 <= {1'b0, num_s3[31:0]} - {1'b0, base_top[31:0]};
    dist_hi_s4 <= {1'b0, num_s3[63:32]} - {1'b0, base_top[63:32]};
    dist_c_s4 <= {1'b0, num_s3[31:0]} - {1'b0, cm_top_s4[31:0]};
    dist_hi_c_s4 <= {1'b0, num_s3[63:32]} - {1'b0, cm_top_s4[63:32]};
    hi_inc_s4 <= base_top[63:32] + 32'd1;
    hi_dec_s4 <= base_top[63:32] - 32'd1;
    hi_inc_c_s4 <= cm_top_s4[63:32] + 32'd1;
    hi_dec_c_s4 <= cm_top_s4[63:32] - 32'd1;
    top_flags_s4 <= {
      base_top[31:0] >= TOP_EDGE, base_top[63:32] == 32'd0, base_top[63:32] == 32'hFFFF_FFFF
    };
    top_flags_c_s4 <= {
      cm_top_s4[31:0] >= TOP_EDGE, cm_top_s4[63:32] == 32'd0, cm_top_s4[63:32] == 32'hFFFF_FFFF
    };
    start_s4 <= start_s3;
    start_le_s4 <= (start_s3 <= num_s3[WIN_LOG-1:0]);
    bytes_lo_s4 <= {1'b0, base_st[SEQ_ST_BYTES_LSB+:32]} + {19'd0, len_s3};
    pkts_lo_s4 <= {1'b0, base_st[SEQ_ST_PKTS_LSB+:32]} + 33'd1;
    unc_s4 <= unc_read_s3;
    lim_bad_s4 <= unc_lim_s3;
  end

  // Stage 4 common terms
  assign is_pkt_s4 = (kind_s4 == SEQ_KIND_PKT);
  assign is_fill_s4 = (kind_s4 == SEQ_KIND_FILL);
  assign is_commit_s4 = (kind_s4 == SEQ_KIND_COMMIT);
  assign is_cpath_s4 = (kind_s4 == SEQ_KIND_COMMIT) | (kind_s4 == SEQ_KIND_SCRUB);
  assign fault_s4 = poison[line_s4] | unc_s4;

  // A packet behind a commit of its line takes the commit's result, which is
  // in the newest history entry by now
  assign sel_c = pend_s4 & h0_adv;
  assign pk_dist = sel_c ? dist_c_s4 : dist_s4;
  assign pk_dist_hi = sel_c ? dist_hi_c_s4 : dist_hi_s4;
  assign pk_hi_inc = sel_c ? hi_inc_c_s4 : hi_inc_s4;
  assign pk_hi_dec = sel_c ? hi_dec_c_s4 : hi_dec_s4;
  assign pk_top_flags = sel_c ? top_flags_c_s4 : top_flags_s4;
  assign cur_st = pend_s4 ? h0_st : st_s4;
  assign cur_win = pend_s4 ? h0_win : win_s4;
  assign pk_top_hi = cur_st[SEQ_ST_TOP_LSB+32+:32];
  assign pk_bit = cur_win[num_s4[WIN_LOG-1:0]];

  // Infer the ESN high half as in RFC 4303 Appendix A. The flags are Tl >= W - 1,
  // Th 0 and Th at its largest.
  // A low half of 0 never wraps down, so N is 0 only with Th 0 and no wrap.
  assign wrap_up = pk_top_flags[2] & ($signed(pk_dist) <= $signed(DIST_NEG_WIN));
  assign wrap_down = ~pk_top_flags[2] & ($signed(pk_dist) >= $signed(DIST_WRAP_LOW));
  assign esn_hi = wrap_up ? pk_hi_inc : (wrap_down ? pk_hi_dec : pk_top_hi);
  assign esn_below = (wrap_up & pk_top_flags[0]) | (wrap_down & pk_top_flags[1]) |
      ((num_s4[31:0] == 32'd0) & ~wrap_up & pk_top_flags[1]);
  assign esn_ahead = wrap_up | (~wrap_down & ($signed(pk_dist) >= $signed(DIST_ONE)));

  // Without ESN the number is the low half and is placed directly
  assign pk_class = win_class(pk_dist_hi, pk_dist);
  assign pk_ahead = esn_s4 ? esn_ahead : pk_class[1];
  assign pk_below = esn_s4 ? esn_below : ((num_s4[31:0] == 32'd0) | ~(pk_class[1] | pk_class[0]));
  assign pk_replay = ~pk_ahead & pk_bit;
  assign pk_seq = esn_s4 ? {esn_hi, num_s4[31:0]} : {32'd0, num_s4[31:0]};

  // Hard limits, checked before the window
  assign hard_hit = ((|hlim_s4[63:0]) &
                     ((cur_st[SEQ_ST_BYTES_LSB+32+:32] > hlim_s4[63:32]) |
                      ((cur_st[SEQ_ST_BYTES_LSB+32+:32] == hlim_s4[63:32]) &
                       (cur_st[SEQ_ST_BYTES_LSB+:32] >= hlim_s4[31:0])))) |
      ((|hlim_s4[127:64]) &
       ((cur_st[SEQ_ST_PKTS_LSB+32+:32] > hlim_s4[127:96]) |
        ((cur_st[SEQ_ST_PKTS_LSB+32+:32] == hlim_s4[127:96]) &
         (cur_st[SEQ_ST_PKTS_LSB+:32] >= hlim_s4[95:64]))));

  assign pk_live = v_s4 & is_pkt_s4 & ~skip_s4 & ~fault_s4;
  assign pk_drop_hard = pk_live & hard_hit;
  assign pk_drop_below = pk_live & ~hard_hit & pk_below;
  assign pk_drop_replay = pk_live & ~hard_hit & ~pk_below & pk_replay;

  // Stage 4, commit recheck and window update
  assign cm_class = win_class(dist_hi_s4, dist_s4);
  assign cm_far = cm_class[2];
  assign cm_ahead = cm_class[1];
  assign cm_inwin = cm_class[0];
  assign cm_bit = win_s4[num_s4[WIN_LOG-1:0]];
  assign cm_accept = v_s4 & is_commit_s4 & ~fault_s4 & (num_s4 != 64'd0) &
      (cm_ahead | (cm_inwin & ~cm_bit));
  assign cm_adv = cm_accept & cm_ahead;

  // Clear the positions of the numbers the top moves past, then set N
  assign from_start = win_from(start_s4);
  assign from_end = win_from(num_s4[WIN_LOG-1:0]);
  assign upto_end = ~{from_end[WIN_SIZE-2:0], 1'b0};
  assign end_bit = from_end & upto_end;
  assign clear_mask = cm_far ? {WIN_SIZE{1'b1}} :
      (start_le_s4 ? (from_start & upto_end) : (from_start | upto_end));

  assign bytes_hi_sum = st_s4[SEQ_ST_BYTES_LSB+32+:32] + {31'd0, bytes_lo_s4[32]};
  assign pkts_hi_sum = st_s4[SEQ_ST_PKTS_LSB+32+:32] + {31'd0, pkts_lo_s4[32]};

  // Rotate between the host form (bit j for T - j) and the stored form (bit
  // N mod W for N). A fill rotates left by T + 1, a snapshot right by T + 1.
  assign fill_start = fill_image[SAC_MUT_SEQ_LSB+:WIN_LOG] + {{(WIN_LOG - 1) {1'b0}}, 1'b1};
  assign rot_in = is_fill_s4 ? win_reverse(host_s1) : cur_win;
  assign rot_amount = is_fill_s4 ? fill_start : ~cur_st[SEQ_ST_TOP_LSB+:WIN_LOG];
  assign rot_out = win_rotl(rot_in, rot_amount);

  // New state of a writer
  always @(*) begin
    new_st  = st_s4;
    new_win = win_s4;
    if (is_fill_s4) begin
      new_st  = fill_image[ST_W-1:0];
      new_win = rot_out;
    end else if (cm_adv) begin
      new_st[SEQ_ST_TOP_LSB+:64] = num_s4;
      new_win = (win_s4 & ~clear_mask) | end_bit;
    end else if (cm_accept) begin
      new_win = win_s4 | end_bit;
    end
    if (cm_accept) begin
      new_st[SEQ_ST_BYTES_LSB+:64] = {bytes_hi_sum, bytes_lo_s4[31:0]};
      new_st[SEQ_ST_PKTS_LSB+:64]  = {pkts_hi_sum, pkts_lo_s4[31:0]};
    end
  end

  // Build the state write images. A fill leaves CHECKED_OUT set, and so does a flush,
  // because the line stays cached. An eviction snapshot clears it. Both snapshots
  // take a soft expiry raised this cycle by a commit ahead.
  assign soft_now = soft_flag[line_s4] | (soft_evt_s5 & (line_s5 == line_s4));

  always @(*) begin
    snap_mut = {MUT_W{1'b0}};
    snap_mut[SAC_MUT_SEQ_LSB+:64] = cur_st[SEQ_ST_TOP_LSB+:64];
    snap_mut[SAC_MUT_LEASE_LSB+:64] = cur_st[SEQ_ST_LEASE_LSB+:64];
    snap_mut[SAC_MUT_BYTES_LSB+:64] = cur_st[SEQ_ST_BYTES_LSB+:64];
    snap_mut[SAC_MUT_PKTS_LSB+:64] = cur_st[SEQ_ST_PKTS_LSB+:64];
    snap_mut[SAC_MUT_STATE_LSB+SK_STB_SOFT_EXPIRED] = soft_now;
    snap_mut[SAC_MUT_STATE_LSB+SK_STB_HARD_EXPIRED] = hard_flag[line_s4];
    snap_mut[SAC_MUT_STATE_LSB+SK_STB_CHECKED_OUT] = flush_s4;

    fill_mut = fill_image;
    fill_mut[SAC_MUT_STATE_LSB+:32] = {
      29'd0,
      fill_image[SAC_MUT_STATE_LSB+SK_STB_HARD_EXPIRED],
      fill_image[SAC_MUT_STATE_LSB+SK_STB_SOFT_EXPIRED],
      1'b1
    };
  end

  // Stage 4 to 5
  always @(posedge clk) begin
    kind_s5 <= kind_s4;
    line_s5 <= line_s4;
    sa_s5 <= sa_s4;
    skip_s5 <= skip_s4;
    fault_s5 <= fault_s4;
    unc_s5 <= unc_s4 & ~poison[line_s4];
    read_unc_s5 <= unc_s4;
    drop_s5 <= pk_drop_hard | pk_drop_below | pk_drop_replay;
    rsn_s5 <= pk_drop_hard ? SK_RSN_HARD_LIFETIME :
        (pk_drop_below ? SK_RSN_BELOW_WINDOW : SK_RSN_REPLAY);
    res_seq_s5 <= pk_seq;
    hard_evt_s5 <= pk_drop_hard & ~hard_flag[line_s4];
    ok_s5 <= cm_accept;
    wr_s5 <= is_fill_s4 | (is_cpath_s4 & ~fault_s4);
    slim_s5 <= slim_s4;
    lim_bad_s5 <= lim_bad_s4;
  end

  // Stage 5, packet verdict out
  assign seq_res_valid = v_s5 & (kind_s5 == SEQ_KIND_PKT);
  assign seq_res_skip = skip_s5;
  assign seq_res_drop = drop_s5;
  assign seq_res_rsn = rsn_s5;
  assign seq_res_fault = fault_s5;
  assign seq_res_unc = unc_s5;
  assign seq_res_seq = res_seq_s5;

  // Stage 5, soft lifetime on the committed counts
  assign soft_bytes_hit = (|slim_s5[SEQ_LIM_BYTES_LSB+:64]) &
      ((h0_st[SEQ_ST_BYTES_LSB+32+:32] > slim_s5[SEQ_LIM_BYTES_LSB+32+:32]) |
       ((h0_st[SEQ_ST_BYTES_LSB+32+:32] == slim_s5[SEQ_LIM_BYTES_LSB+32+:32]) &
        (h0_st[SEQ_ST_BYTES_LSB+:32] >= slim_s5[SEQ_LIM_BYTES_LSB+:32])));
  assign soft_pkts_hit = (|slim_s5[SEQ_LIM_PKTS_LSB+:64]) &
      ((h0_st[SEQ_ST_PKTS_LSB+32+:32] > slim_s5[SEQ_LIM_PKTS_LSB+32+:32]) |
       ((h0_st[SEQ_ST_PKTS_LSB+32+:32] == slim_s5[SEQ_LIM_PKTS_LSB+32+:32]) &
        (h0_st[SEQ_ST_PKTS_LSB+:32] >= slim_s5[SEQ_LIM_PKTS_LSB+:32])));
  assign soft_evt_s5 = verdict_s5 & (kind_s5 == SEQ_KIND_COMMIT) & ok_s5 & ~lim_bad_s5 &
      (soft_bytes_hit | soft_pkts_hit) & ~soft_flag[line_s5];
  assign hard_out_s5 = v_s5 & (kind_s5 == SEQ_KIND_PKT) & hard_evt_s5;

  // Write queue, sized by the credit so it never overflows, and loaded
  // straight from stage 4. A refetch in place leaves the stored state alone,
  // so its fill writes nothing.
  assign push = v_s4 & ((is_fill_s4 & ~fill_refetch) | ((kind_s4 == SEQ_KIND_SNAP) & ~fault_s4));
  assign push_kind = is_fill_s4 ? SAC_WR_LEASE : (flush_s4 ? SAC_WR_FLUSH : SAC_WR_EVICT);
  assign wr_in_data = {
    sa_s4,
    line_s4,
    push_kind,
    is_fill_s4 ? fill_mut : snap_mut,
    is_fill_s4 ? {WIN_SIZE{1'b0}} : win_reverse(rot_out)
  };

  sk_fifo #(
      .WIDTH(WR_W),
      .DEPTH(WR_DEPTH),
      .CNT_W(3)
  ) u_wr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (wr_in_ready),
      .in_data  (wr_in_data),
      .out_valid(seq_wr_valid),
      .out_ready(mem_wr_ready),
      .out_data (wr_out_data),
      .count    (wr_count)
  );

  assign wr_pop = seq_wr_valid & mem_wr_ready;
  assign seq_wr_sa = wr_out_data[WR_W-1-:SK_SA_W];
  assign seq_wr_line = wr_out_data[WR_W-1-SK_SA_W-:SK_LINE_W];
  assign seq_wr_kind = wr_out_data[MUT_W+WIN_SIZE+:2];
  assign seq_wr_mut = {{(512 - MUT_W) {1'b0}}, wr_out_data[WIN_SIZE+:MUT_W]};
  assign seq_wr_win = {{(SEQ_HOST_WIN_W - WIN_SIZE) {1'b0}}, wr_out_data[WIN_SIZE-1:0]};

  // Forwarding history, loaded by every writer at stage 4
  always @(posedge clk) begin
    if (v_s4 && (is_fill_s4 || is_cpath_s4)) begin
      h0_line <= line_s4;
      h0_st   <= new_st;
      h0_win  <= new_win;
      h0_adv  <= cm_adv;
      h1_line <= h0_line;
      h1_st   <= h0_st;
      h1_win  <= h0_win;
      h2_line <= h1_line;
      h2_st   <= h1_st;
      h2_win  <= h1_win;
    end
  end

  // Commit queue storage, shifted toward the head at each verdict
  assign cq_pop   = verdict_s5;
  assign cq_wr_at = cq_count - {{(SEQ_CQ_CNT_W - 1) {1'b0}}, cq_pop};

  genvar gq;
  generate
    for (gq = 0; gq < SEQ_CQ_DEPTH; gq = gq + 1) begin : g_cq
      wire [CQ_W-1:0] behind;

      if (gq < SEQ_CQ_DEPTH - 1) begin : g_mid
        assign behind = cq_entry[gq+1];
      end else begin : g_last
        assign behind = cq_entry[gq];
      end

      always @(posedge clk) begin
        if (cm_take && cq_wr_at == gq) begin
          cq_entry[gq] <= cq_in;
        end else if (cq_pop) begin
          cq_entry[gq] <= behind;
        end
      end
    end
  endgenerate

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      phase_q <= 1'b0;
      fill_gap <= 1'b0;
      credit_used <= {CREDIT_W{1'b0}};
      scrub_valid <= 1'b0;
      scrub_line <= {SK_LINE_W{1'b0}};
      soft_flag <= {SK_LINES{1'b0}};
      hard_flag <= {SK_LINES{1'b0}};
      poison <= {SK_LINES{1'b0}};
      lim_valid <= {SK_LINES{1'b0}};
      held <= {SK_LINES{1'b0}};
      cq_count <= {SEQ_CQ_CNT_W{1'b0}};
      cq_issued <= {SEQ_CQ_CNT_W{1'b0}};
      mute_s5 <= 1'b0;
      lim_wr_s5 <= 1'b0;
      v_s1 <= 1'b0;
      v_s2 <= 1'b0;
      v_s3 <= 1'b0;
      v_s4 <= 1'b0;
      v_s5 <= 1'b0;
      h0_valid <= 1'b0;
      h0_age <= SEQ_AGE_OLD;
      h1_valid <= 1'b0;
      h1_age <= SEQ_AGE_OLD;
      h2_valid <= 1'b0;
      h2_age <= SEQ_AGE_OLD;
      seq_snap_fail <= 1'b0;
      seq_snap_unc <= 1'b0;
      seq_snap_sa <= {SK_SA_W{1'b0}};
      seq_cv_valid <= 1'b0;
      seq_cv_ok <= 1'b0;
      seq_cv_fault <= 1'b0;
      seq_cm_unc_valid <= 1'b0;
      seq_cm_unc_line <= {SK_LINE_W{1'b0}};
      seq_rel_valid <= 1'b0;
      seq_rel_line <= {SK_LINE_W{1'b0}};
      seq_evt_valid <= 1'b0;
      seq_evt_data <= 64'd0;
      seq_ecc_corr <= 1'b0;
    end else begin
      run_q <= 1'b1;
      phase_q <= ~phase_q;
      v_s1 <= in_valid;
      v_s2 <= v_s1 & ~(kill_s1 & cmrel_s1);
      v_s3 <= v_s2 & ~(kill_s2 & cmrel_s2);
      v_s4 <= v_s3 & ~(kill_s3 & cmrel_s3);
      v_s5 <= v_s4;
      mute_s5 <= kill_s4 & cmrel_s4;
      lim_wr_s5 <= lim_wr;

      // Queue every commit-path request until its verdict. After a take-back
      // the older requests still in the pipeline stay issued.
      cq_count <= cq_count + {{(SEQ_CQ_CNT_W - 1) {1'b0}}, cm_take} -
          {{(SEQ_CQ_CNT_W - 1) {1'b0}}, cq_pop};
      if (kill_any) begin
        cq_issued <= {{(SEQ_CQ_CNT_W - 2) {1'b0}}, live_count};
      end else begin
        cq_issued <= cq_issued + {{(SEQ_CQ_CNT_W - 1) {1'b0}}, cp_go} -
            {{(SEQ_CQ_CNT_W - 1) {1'b0}}, cq_pop};
      end

      // Skip the operation slot after a fill
      if (op_take && ctl_sq_op == SEQ_OP_FILL) begin
        fill_gap <= 1'b1;
      end else if (!phase_q) begin
        fill_gap <= 1'b0;
      end

      // Reserve a queue entry per operation, return it when nothing is pushed
      credit_used <= credit_used + {{(CREDIT_W - 1) {1'b0}}, op_take} -
          {{(CREDIT_W - 1) {1'b0}}, (v_s1 && kind_s1 == SEQ_KIND_PKT)} -
          {{(CREDIT_W - 1) {1'b0}}, (v_s4 && kind_s4 == SEQ_KIND_SNAP && fault_s4)} -
          {{(CREDIT_W - 1) {1'b0}}, (v_s4 && is_fill_s4 && fill_refetch)} -
          {{(CREDIT_W - 1) {1'b0}}, wr_pop};

      // History ages
      if (v_s4 && (is_fill_s4 || is_cpath_s4)) begin
        h0_valid <= 1'b1;
        h0_age   <= {SEQ_AGE_W{1'b0}};
        h1_valid <= h0_valid;
        h1_age   <= (h0_age == SEQ_AGE_OLD) ? SEQ_AGE_OLD : h0_age + 1'b1;
        h2_valid <= h1_valid;
        h2_age   <= (h1_age == SEQ_AGE_OLD) ? SEQ_AGE_OLD : h1_age + 1'b1;
      end else begin
        if (h0_age != SEQ_AGE_OLD) begin
          h0_age <= h0_age + 1'b1;
        end
        if (h1_age != SEQ_AGE_OLD) begin
          h1_age <= h1_age + 1'b1;
        end
        if (h2_age != SEQ_AGE_OLD) begin
          h2_age <= h2_age + 1'b1;
        end
      end

      // Scrub request, dropped when its line is refilled
      if (scrub_go) begin
        scrub_valid <= 1'b0;
      end
      if (op_take && ctl_sq_op == SEQ_OP_FILL && scrub_line == ctl_sq_line) begin
        scrub_valid <= 1'b0;
      end
      if (scrub_req_s3 && (!scrub_valid || scrub_go)) begin
        scrub_valid <= 1'b1;
        scrub_line  <= line_s3;
      end

      // Start a filled line from its context. CHECKED_OUT already set means the
      // window may be older than what was accepted before, so the line faults.
      // A refetch in place finds the flag it set at the first fetch.
      if (v_s4 && is_fill_s4) begin
        soft_flag[line_s4] <= fill_image[SAC_MUT_STATE_LSB+SK_STB_SOFT_EXPIRED];
        hard_flag[line_s4] <= fill_image[SAC_MUT_STATE_LSB+SK_STB_HARD_EXPIRED];
        poison[line_s4] <= fill_image[SAC_MUT_STATE_LSB+SK_STB_CHECKED_OUT] & ~fill_refetch;
        lim_valid[line_s4] <= 1'b0;
      end

      // Fault the line on an uncorrectable snapshot or a fault from the cache
      if (snap_unc_s3) begin
        poison[line_s3] <= 1'b1;
      end
      if (rf_fault_valid) begin
        poison[rf_fault_line] <= 1'b1;
      end

      // Hold commits of a line from a refetch start or a commit-time error until
      // its fill has passed stage 2, which later commit reads then forward from,
      // or until the cache faults it
      if (v_s2 && kind_s2 == SEQ_KIND_FILL) begin
        held[line_s2] <= 1'b0;
      end
      if (rf_fault_valid) begin
        held[rf_fault_line] <= 1'b0;
      end
      if (rf_hold_valid) begin
        held[rf_hold_line] <= 1'b1;
      end
      if (unc_cm_s3) begin
        held[line_s3] <= 1'b1;
      end
      seq_cm_unc_valid <= unc_cm_s3 & ~rf_hit_s3;
      seq_cm_unc_line  <= line_s3;

      // Rewrite a corrected or unreadable limit row at the next packet of the line
      if (count_lim_s3 || (v_s3 && kind_s3 == SEQ_KIND_COMMIT && unc_lim_s3)) begin
        lim_valid[line_s3] <= 1'b0;
      end
      if (lim_wr) begin
        lim_valid[line_s4] <= 1'b1;
      end

      // First hard and soft expiries
      if (pk_drop_hard) begin
        hard_flag[line_s4] <= 1'b1;
      end
      if (soft_evt_s5) begin
        soft_flag[line_s5] <= 1'b1;
      end

      // Commit verdict and release, after the write has landed
      seq_cv_valid <= verdict_s5;
      seq_cv_ok <= ok_s5 & (kind_s5 == SEQ_KIND_COMMIT);
      seq_cv_fault <= fault_s5 & (kind_s5 == SEQ_KIND_COMMIT);
      seq_rel_valid <= verdict_s5;
      seq_rel_line <= line_s5;

      // Hard events come from operations and soft ones from commits, on
      // cycles of opposite parity, so at most one is raised a cycle
      seq_evt_valid <= hard_out_s5 | soft_evt_s5;
      if (hard_out_s5) begin
        seq_evt_data <= {SK_EVT_HARD_EXPIRY, 4'd0, sa_s5, 40'd0};
      end else begin
        seq_evt_data <= {SK_EVT_SOFT_EXPIRY, 4'd0, sa_s5, 40'd0};
      end

      // A snapshot fails on any fault of its line but counts only its own bad read
      seq_snap_fail <= v_s5 & (kind_s5 == SEQ_KIND_SNAP) & fault_s5;
      seq_snap_unc  <= v_s5 & (kind_s5 == SEQ_KIND_SNAP) & read_unc_s5;
      seq_snap_sa   <= sa_s5;
      seq_ecc_corr  <= count_row_s3 | count_lim_s3;
    end
  end

  // Egress parameters, kept for a common instance
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ok = wr_in_ready | (DIRECTION == 0) | (|LEASE_STEP) | (|LEASE_LOW) |
      (|wr_count) | (|win_dec) | pk_class[2];

endmodule
