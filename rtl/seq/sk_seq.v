// Sequence and lifetime unit

module sk_seq #(
    parameter        DIRECTION  = 0,
    parameter [63:0] LEASE_STEP = 64'd65536,
    parameter [63:0] LEASE_LOW  = 64'd32768
) (
    input wire clk,
    input wire rst_n,

    // Operation from the cache control
    input  wire         ctl_sq_valid,
    output wire         seq_sq_ready,
    input  wire [  1:0] ctl_sq_op,
    input  wire [  7:0] ctl_sq_line,
    input  wire [ 11:0] ctl_sq_sa,
    input  wire [ 13:0] ctl_sq_len,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the first 36 bytes of the mutable image are kept in egress.
    input  wire [511:0] ctl_sq_mut,
    /* verilator lint_on UNUSEDSIGNAL */

    // Context facts three cycles after the operation
    input wire         ctl_sq_skip_s3,
    input wire         ctl_sq_esn_s3,
    input wire [255:0] ctl_sq_lim_s3,

    // Lease block queries, one per dispatch candidate
    input  wire [23:0] ctl_sq_qline,
    output wire [ 2:0] seq_sq_blocked,

    // Packet verdict, five cycles after the operation
    output wire        seq_res_valid,
    output wire        seq_res_skip,
    output wire        seq_res_drop,
    output wire [ 7:0] seq_res_rsn,
    output wire        seq_res_fault,
    output wire [63:0] seq_res_seq,

    // Snapshot lost to an uncorrectable error
    output reg        seq_snap_fail,
    output reg [11:0] seq_snap_sa,

    // State write request
    output wire         seq_wr_valid,
    input  wire         mem_wr_ready,
    output wire [ 11:0] seq_wr_sa,
    output wire [  7:0] seq_wr_line,
    output wire [  1:0] seq_wr_kind,
    output wire [511:0] seq_wr_mut,
    output reg          seq_renew_valid,
    output reg  [  7:0] seq_renew_line,

    // Write done
    input wire       mem_wd_valid,
    input wire [7:0] mem_wd_line,
    input wire [1:0] mem_wd_kind,
    input wire       mem_wd_err,

    // Events and ECC
    output reg        seq_evt_valid,
    output reg [63:0] seq_evt_data,
    output reg        seq_ecc_corr
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  localparam STATE_W = 256;
  localparam WORDS = 4;
  localparam ROW_W = WORDS * SAC_ECC_W;
  localparam MUT_W = 288;
  localparam WR_W = SK_SA_W + SK_LINE_W + 2 + MUT_W;
  localparam WR_DEPTH = 8;
  localparam CREDIT_W = 4;
  localparam [63:0] BLOCK_MARGIN = 64'd8;

  // State word fields
  localparam SEQ_LSB = 0;
  localparam LEASE_LSB = 64;
  localparam BYTES_LSB = 128;
  localparam PKTS_LSB = 192;

  // Run flag and per-line flags
  reg                  run_q;
  reg  [ SK_LINES-1:0] soft_flag;
  reg  [ SK_LINES-1:0] hard_flag;
  reg  [ SK_LINES-1:0] renew_pending;
  reg  [ SK_LINES-1:0] lease_bump;
  reg  [ SK_LINES-1:0] lease_block;
  reg  [ CREDIT_W-1:0] credit_used;

  // Stage 1
  reg                  v_s1;
  reg  [          1:0] op_s1;
  reg  [SK_LINE_W-1:0] line_s1;
  reg  [  SK_SA_W-1:0] sa_s1;
  reg  [ SK_LEN_W-1:0] len_s1;
  reg  [    MUT_W-1:0] mut_s1;

  // Stage 2
  reg                  v_s2;
  reg  [          1:0] op_s2;
  reg  [SK_LINE_W-1:0] line_s2;
  reg  [  SK_SA_W-1:0] sa_s2;
  reg  [ SK_LEN_W-1:0] len_s2;
  reg  [    MUT_W-1:0] mut_s2;
  wire [    ROW_W-1:0] row_s2;

  // Stage 3
  reg                  v_s3;
  reg  [          1:0] op_s3;
  reg  [SK_LINE_W-1:0] line_s3;
  reg  [  SK_SA_W-1:0] sa_s3;
  reg  [ SK_LEN_W-1:0] len_s3;
  reg  [    MUT_W-1:0] mut_s3;
  reg  [  STATE_W-1:0] st_s3;
  reg                  corr_s3;
  reg                  unc_s3;

  // Stage 4
  reg                  v_s4;
  reg  [          1:0] op_s4;
  reg  [SK_LINE_W-1:0] line_s4;
  reg  [  SK_SA_W-1:0] sa_s4;
  reg  [  STATE_W-1:0] st_s4;
  reg  [         31:0] stb_s4;
  reg                  skip_s4;
  reg                  fault_s4;
  reg                  bump_s4;
  reg                  ovf_s4;
  reg  [         32:0] seq_lo_s4;
  reg  [         32:0] bytes_lo_s4;
  reg  [         32:0] pkts_lo_s4;
  reg  [         32:0] lplus_lo_s4;
  reg  [         32:0] diff_lo_s4;
  reg  [         31:0] lbase_hi_s4;
  reg                  hb_nz_s4;
  reg                  hp_nz_s4;
  reg  [          2:0] hb_cmp_s4;
  reg  [          2:0] hp_cmp_s4;
  reg  [        127:0] soft_lim_s4;

  // Stage 5
  reg                  v_s5;
  reg  [          1:0] op_s5;
  reg  [SK_LINE_W-1:0] line_s5;
  reg  [  SK_SA_W-1:0] sa_s5;
  reg  [  STATE_W-1:0] st_s5;
  reg  [         63:0] lplus_s5;
  reg  [         63:0] diff_s5;
  reg                  skip_s5;
  reg                  fault_s5;
  reg                  drop_s5;
  reg  [          7:0] rsn_s5;
  reg                  bump_s5;
  reg                  hard_evt_s5;
  reg                  ovf_evt_s5;
  reg  [        127:0] soft_lim_s5;

  // Stage 6
  reg                  v_s6;
  reg  [          1:0] op_s6;
  reg  [SK_LINE_W-1:0] line_s6;
  reg  [  SK_SA_W-1:0] sa_s6;
  reg  [  STATE_W-1:0] st_s6;
  reg  [         63:0] lplus_s6;
  reg                  fault_s6;
  reg                  fault_s7;
  reg                  counted_s6;
  reg                  renew_s6;
  reg                  sb_nz_s6;
  reg                  sp_nz_s6;
  reg  [          2:0] sb_cmp_s6;
  reg  [          2:0] sp_cmp_s6;

  // Forwarding history
  reg                  v_s7;
  reg  [SK_LINE_W-1:0] line_s7;
  reg  [  STATE_W-1:0] st_s7;

  wire [    ROW_W-1:0] ram_wr_data;
  reg  [  STATE_W-1:0] dec_state;
  reg                  dec_corr;
  reg                  dec_unc;
  wire [    WORDS-1:0] word_corr;
  wire [    WORDS-1:0] word_unc;
  wire [  STATE_W-1:0] word_data;

  reg  [  STATE_W-1:0] cur_s3;
  reg                  fwd_s3;
  wire [         63:0] cur_seq;
  wire [         63:0] cur_lease;
  wire [         63:0] cur_bytes;
  wire [         63:0] cur_pkts;
  wire [         31:0] mut_stb;
  wire [         63:0] fill_base;
  wire [         63:0] lease_base;
  wire                 bump_now;
  wire                 is_pkt_s3;
  wire                 is_fill_s3;

  wire [         31:0] seq_hi_sum;
  wire [         31:0] bytes_hi_sum;
  wire [         31:0] pkts_hi_sum;
  wire [         32:0] lplus_hi_sum;
  wire [         31:0] diff_hi_sum;
  wire [         63:0] seq_next;
  wire [         63:0] bytes_next;
  wire [         63:0] pkts_next;
  wire [         63:0] lplus_next;
  wire [         63:0] diff_next;
  wire                 hard_hit;
  wire                 pkt_live_s4;
  wire                 process_s4;
  wire                 drop_hard_s4;
  wire                 drop_ovf_s4;
  reg  [  STATE_W-1:0] st_next_s4;

  wire                 counted_s5;
  wire                 low_diff;
  wire                 block_diff;
  wire                 renew_s5;
  wire                 soft_hit;
  wire                 soft_evt_s6;
  wire [         31:0] stb_out;
  reg  [    MUT_W-1:0] wr_mut_s6;
  wire                 snap_s6;
  wire [          1:0] wr_kind_s6;
  wire                 push_s6;
  wire                 release_s6;
  wire                 wr_in_ready;
  wire [     WR_W-1:0] wr_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          3:0] wr_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 wr_pop;
  wire                 op_take;

  assign op_take = ctl_sq_valid & seq_sq_ready;
  assign seq_sq_ready = run_q && (credit_used < WR_DEPTH[CREDIT_W-1:0]);
  // Read the flag of each candidate, so that the choice among them comes after the read
  assign seq_sq_blocked[SAC_QL_FR] = lease_block[ctl_sq_qline[SK_LINE_W*SAC_QL_FR+:SK_LINE_W]];
  assign seq_sq_blocked[SAC_QL_RP] = lease_block[ctl_sq_qline[SK_LINE_W*SAC_QL_RP+:SK_LINE_W]];
  assign seq_sq_blocked[SAC_QL_LQ] = lease_block[ctl_sq_qline[SK_LINE_W*SAC_QL_LQ+:SK_LINE_W]];

  // Read the state RAM at stage 1 from the registered operation, because the
  // handshake and line arrive late and fan out to every macro. The row is
  // decoded straight from the macro outputs at stage 2.
  sk_ram_1r1w #(
      .DEPTH (SK_LINES),
      .WIDTH (ROW_W),
      .ADDR_W(SK_LINE_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (v_s5 & ~fault_s5),
      .wr_addr(line_s5),
      .wr_data(ram_wr_data),
      .rd_en  (v_s1),
      .rd_addr(line_s1),
      .rd_data(row_s2)
  );

  // Encode and decode every state word
  genvar gw;
  generate
    for (gw = 0; gw < WORDS; gw = gw + 1) begin : g_word
      sk_secded_enc u_enc (
          .data(st_s5[64*gw+:64]),
          .code(ram_wr_data[SAC_ECC_W*gw+:SAC_ECC_W])
      );

      sk_secded_dec u_dec (
          .code         (row_s2[SAC_ECC_W*gw+:SAC_ECC_W]),
          .data         (word_data[64*gw+:64]),
          .corrected    (word_corr[gw]),
          .uncorrectable(word_unc[gw])
      );
    end
  endgenerate

  always @(*) begin
    dec_state = word_data;
    dec_corr  = |word_corr;
    dec_unc   = |word_unc;
  end

  // Stages 1 to 3, datapath only
  always @(posedge clk) begin
    op_s1   <= ctl_sq_op;
    line_s1 <= ctl_sq_line;
    sa_s1   <= ctl_sq_sa;
    len_s1  <= ctl_sq_len;
    mut_s1  <= ctl_sq_mut[MUT_W-1:0];

    op_s2   <= op_s1;
    line_s2 <= line_s1;
    sa_s2   <= sa_s1;
    len_s2  <= len_s1;
    mut_s2  <= mut_s1;

    op_s3   <= op_s2;
    line_s3 <= line_s2;
    sa_s3   <= sa_s2;
    len_s3  <= len_s2;
    mut_s3  <= mut_s2;
    st_s3   <= dec_state;
    corr_s3 <= dec_corr;
    unc_s3  <= dec_unc;
  end

  // Forward the newest state of the same line from the writes the stage 1
  // read could not see. A faulted operation writes nothing and is not
  // forwarded, so a later packet of its line reads the broken word again and
  // faults as well instead of taking the garbage state.
  always @(*) begin
    fwd_s3 = 1'b1;
    if (v_s5 && !fault_s5 && line_s5 == line_s3) begin
      cur_s3 = st_s5;
    end else if (v_s6 && !fault_s6 && line_s6 == line_s3) begin
      cur_s3 = st_s6;
    end else if (v_s7 && !fault_s7 && line_s7 == line_s3) begin
      cur_s3 = st_s7;
    end else begin
      cur_s3 = st_s3;
      fwd_s3 = 1'b0;
    end
  end

  assign is_pkt_s3 = (op_s3 == SEQ_OP_PKT);
  assign is_fill_s3 = (op_s3 == SEQ_OP_FILL);
  assign cur_seq = cur_s3[SEQ_LSB+:64];
  assign cur_lease = cur_s3[LEASE_LSB+:64];
  assign cur_bytes = is_fill_s3 ? mut_s3[SAC_MUT_BYTES_LSB+:64] : cur_s3[BYTES_LSB+:64];
  assign cur_pkts = is_fill_s3 ? mut_s3[SAC_MUT_PKTS_LSB+:64] : cur_s3[PKTS_LSB+:64];
  assign mut_stb = mut_s3[SAC_MUT_STATE_LSB+:32];

  // A fill starts at the stored lease when the context was checked out
  assign fill_base = mut_stb[SK_STB_CHECKED_OUT] ? mut_s3[SAC_MUT_LEASE_LSB+:64] :
      mut_s3[SAC_MUT_SEQ_LSB+:64];
  assign bump_now = ~is_fill_s3 & lease_bump[line_s3];
  assign lease_base = is_fill_s3 ? fill_base : cur_lease;

  // Stage 3, low halves and partial compares
  always @(posedge clk) begin
    sa_s4 <= sa_s3;
    st_s4 <= is_fill_s3 ? {cur_pkts, cur_bytes, fill_base, fill_base} : cur_s3;
    stb_s4 <= mut_stb;
    seq_lo_s4 <= {1'b0, cur_seq[31:0]} + 33'd1;
    bytes_lo_s4 <= {1'b0, cur_bytes[31:0]} + {19'd0, len_s3};
    pkts_lo_s4 <= {1'b0, cur_pkts[31:0]} + 33'd1;
    lplus_lo_s4 <= {1'b0, lease_base[31:0]} + {1'b0, LEASE_STEP[31:0]};
    diff_lo_s4 <= {1'b0, cur_lease[31:0]} - {1'b0, cur_seq[31:0]};
    lbase_hi_s4 <= lease_base[63:32];
    hb_nz_s4 <= |ctl_sq_lim_s3[SAC_LIM_HARD_BYTES_LSB+:64];
    hp_nz_s4 <= |ctl_sq_lim_s3[SAC_LIM_HARD_PKTS_LSB+:64];
    hb_cmp_s4 <= {
      cur_bytes[63:32] > ctl_sq_lim_s3[SAC_LIM_HARD_BYTES_LSB+32+:32],
      cur_bytes[63:32] == ctl_sq_lim_s3[SAC_LIM_HARD_BYTES_LSB+32+:32],
      cur_bytes[31:0] >= ctl_sq_lim_s3[SAC_LIM_HARD_BYTES_LSB+:32]
    };
    hp_cmp_s4 <= {
      cur_pkts[63:32] > ctl_sq_lim_s3[SAC_LIM_HARD_PKTS_LSB+32+:32],
      cur_pkts[63:32] == ctl_sq_lim_s3[SAC_LIM_HARD_PKTS_LSB+32+:32],
      cur_pkts[31:0] >= ctl_sq_lim_s3[SAC_LIM_HARD_PKTS_LSB+:32]
    };
    ovf_s4 <= ctl_sq_esn_s3 ? (&cur_seq) : ((|cur_seq[63:32]) | (&cur_seq[31:0]));
    soft_lim_s4 <= {
      ctl_sq_lim_s3[SAC_LIM_SOFT_PKTS_LSB+:64], ctl_sq_lim_s3[SAC_LIM_SOFT_BYTES_LSB+:64]
    };
    skip_s4 <= is_pkt_s3 & ctl_sq_skip_s3;
    fault_s4 <= ~is_fill_s3 & unc_s3 & ~fwd_s3;
    bump_s4 <= bump_now;
  end

  // Stage 4, high halves and the verdict
  assign seq_hi_sum = st_s4[SEQ_LSB+32+:32] + {31'd0, seq_lo_s4[32]};
  assign bytes_hi_sum = st_s4[BYTES_LSB+32+:32] + {31'd0, bytes_lo_s4[32]};
  assign pkts_hi_sum = st_s4[PKTS_LSB+32+:32] + {31'd0, pkts_lo_s4[32]};
  assign lplus_hi_sum = {1'b0, lbase_hi_s4} + {1'b0, LEASE_STEP[63:32]} + {32'd0, lplus_lo_s4[32]};
  assign diff_hi_sum = st_s4[LEASE_LSB+32+:32] - st_s4[SEQ_LSB+32+:32] - {31'd0, diff_lo_s4[32]};

  assign seq_next = {seq_hi_sum, seq_lo_s4[31:0]};
  assign bytes_next = {bytes_hi_sum, bytes_lo_s4[31:0]};
  assign pkts_next = {pkts_hi_sum, pkts_lo_s4[31:0]};
  assign lplus_next = lplus_hi_sum[32] ? {64{1'b1}} : {lplus_hi_sum[31:0], lplus_lo_s4[31:0]};
  assign diff_next = {diff_hi_sum, diff_lo_s4[31:0]};

  assign hard_hit = (hb_nz_s4 & (hb_cmp_s4[2] | (hb_cmp_s4[1] & hb_cmp_s4[0]))) |
      (hp_nz_s4 & (hp_cmp_s4[2] | (hp_cmp_s4[1] & hp_cmp_s4[0])));
  assign pkt_live_s4 = v_s4 & (op_s4 == SEQ_OP_PKT) & ~skip_s4 & ~fault_s4;
  assign drop_hard_s4 = pkt_live_s4 & hard_hit;
  assign drop_ovf_s4 = pkt_live_s4 & ~hard_hit & ovf_s4;
  assign process_s4 = pkt_live_s4 & ~hard_hit & ~ovf_s4;

  always @(*) begin
    st_next_s4 = st_s4;
    if (op_s4 == SEQ_OP_FILL) begin
      st_next_s4[LEASE_LSB+:64] = lplus_next;
    end else if (bump_s4) begin
      st_next_s4[LEASE_LSB+:64] = lplus_next;
    end
    if (process_s4) begin
      st_next_s4[SEQ_LSB+:64]   = seq_next;
      st_next_s4[BYTES_LSB+:64] = bytes_next;
      st_next_s4[PKTS_LSB+:64]  = pkts_next;
    end
  end

  always @(posedge clk) begin
    op_s5       <= op_s4;
    line_s5     <= line_s4;
    sa_s5       <= sa_s4;
    st_s5       <= st_next_s4;
    lplus_s5    <= lplus_next;
    diff_s5     <= diff_next;
    skip_s5     <= skip_s4;
    fault_s5    <= fault_s4;
    drop_s5     <= drop_hard_s4 | drop_ovf_s4;
    rsn_s5      <= drop_hard_s4 ? SK_RSN_HARD_LIFETIME : SK_RSN_SEQ_OVERFLOW;
    bump_s5     <= bump_s4;
    hard_evt_s5 <= (drop_hard_s4 | drop_ovf_s4) & ~hard_flag[line_s4];
    ovf_evt_s5  <= drop_ovf_s4;
    soft_lim_s5 <= soft_lim_s4;
  end

  // Stage 5, verdict out, RAM write, lease bookkeeping
  assign seq_res_valid = v_s5 & (op_s5 == SEQ_OP_PKT);
  assign seq_res_skip = skip_s5;
  assign seq_res_drop = drop_s5;
  assign seq_res_rsn = rsn_s5;
  assign seq_res_fault = fault_s5;
  assign seq_res_seq = st_s5[SEQ_LSB+:64];

  assign counted_s5 = v_s5 & (op_s5 == SEQ_OP_PKT) & ~skip_s5 & ~fault_s5 & ~drop_s5;
  assign low_diff = (diff_s5[63:32] == 32'd0) && (diff_s5[31:0] <= LEASE_LOW[31:0]);
  assign block_diff = (diff_s5[63:32] == 32'd0) && (diff_s5[31:0] <= BLOCK_MARGIN[31:0]);
  assign renew_s5 = counted_s5 & ~bump_s5 & low_diff & ~renew_pending[line_s5];

  always @(posedge clk) begin
    op_s6 <= op_s5;
    line_s6 <= line_s5;
    sa_s6 <= sa_s5;
    st_s6 <= st_s5;
    lplus_s6 <= lplus_s5;
    fault_s6 <= fault_s5;
    counted_s6 <= counted_s5;
    renew_s6 <= renew_s5;
    sb_nz_s6 <= |soft_lim_s5[63:0];
    sp_nz_s6 <= |soft_lim_s5[127:64];
    sb_cmp_s6 <= {
      st_s5[BYTES_LSB+32+:32] > soft_lim_s5[63:32],
      st_s5[BYTES_LSB+32+:32] == soft_lim_s5[63:32],
      st_s5[BYTES_LSB+:32] >= soft_lim_s5[31:0]
    };
    sp_cmp_s6 <= {
      st_s5[PKTS_LSB+32+:32] > soft_lim_s5[127:96],
      st_s5[PKTS_LSB+32+:32] == soft_lim_s5[127:96],
      st_s5[PKTS_LSB+:32] >= soft_lim_s5[95:64]
    };
    line_s7 <= line_s6;
    st_s7 <= st_s6;
    fault_s7 <= fault_s6;
  end

  // Stage 6, soft lifetime and the write request
  assign soft_hit = (sb_nz_s6 & (sb_cmp_s6[2] | (sb_cmp_s6[1] & sb_cmp_s6[0]))) |
      (sp_nz_s6 & (sp_cmp_s6[2] | (sp_cmp_s6[1] & sp_cmp_s6[0])));
  assign soft_evt_s6 = v_s6 & counted_s6 & soft_hit & ~soft_flag[line_s6];

  assign stb_out = {
    29'd0, hard_flag[line_s6], soft_flag[line_s6] | soft_evt_s6, op_s6 != SEQ_OP_SNAP
  };

  always @(*) begin
    wr_mut_s6 = {MUT_W{1'b0}};
    wr_mut_s6[SAC_MUT_SEQ_LSB+:64] = st_s6[SEQ_LSB+:64];
    wr_mut_s6[SAC_MUT_LEASE_LSB+:64] = renew_s6 ? lplus_s6 : st_s6[LEASE_LSB+:64];
    wr_mut_s6[SAC_MUT_BYTES_LSB+:64] = st_s6[BYTES_LSB+:64];
    wr_mut_s6[SAC_MUT_PKTS_LSB+:64] = st_s6[PKTS_LSB+:64];
    wr_mut_s6[SAC_MUT_STATE_LSB+:32] = stb_out;
  end

  assign snap_s6 = (op_s6 == SEQ_OP_SNAP) | (op_s6 == SEQ_OP_FLUSH);
  assign wr_kind_s6 = (op_s6 == SEQ_OP_SNAP) ? SAC_WR_EVICT :
      ((op_s6 == SEQ_OP_FLUSH) ? SAC_WR_FLUSH : SAC_WR_LEASE);
  assign push_s6 = v_s6 & ((op_s6 == SEQ_OP_FILL) | (snap_s6 & ~fault_s6) |
                           ((op_s6 == SEQ_OP_PKT) & renew_s6));
  assign release_s6 = v_s6 & ~push_s6;

  // Write request queue, sized by the credit so it never overflows
  sk_fifo #(
      .WIDTH(WR_W),
      .DEPTH(WR_DEPTH),
      .CNT_W(4)
  ) u_wr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_s6),
      .in_ready (wr_in_ready),
      .in_data  ({sa_s6, line_s6, wr_kind_s6, wr_mut_s6}),
      .out_valid(seq_wr_valid),
      .out_ready(mem_wr_ready),
      .out_data (wr_out_data),
      .count    (wr_count)
  );

  assign wr_pop = seq_wr_valid & mem_wr_ready;
  assign seq_wr_sa = wr_out_data[WR_W-1-:SK_SA_W];
  assign seq_wr_line = wr_out_data[MUT_W+2+:SK_LINE_W];
  assign seq_wr_kind = wr_out_data[MUT_W+:2];
  assign seq_wr_mut = {{(512 - MUT_W) {1'b0}}, wr_out_data[MUT_W-1:0]};

  // Valid bits, credits and per-line flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      v_s1 <= 1'b0;
      v_s2 <= 1'b0;
      v_s3 <= 1'b0;
      v_s4 <= 1'b0;
      v_s5 <= 1'b0;
      v_s6 <= 1'b0;
      v_s7 <= 1'b0;
      line_s4 <= {SK_LINE_W{1'b0}};
      op_s4 <= SEQ_OP_PKT;
      credit_used <= {CREDIT_W{1'b0}};
      soft_flag <= {SK_LINES{1'b0}};
      hard_flag <= {SK_LINES{1'b0}};
      renew_pending <= {SK_LINES{1'b0}};
      lease_bump <= {SK_LINES{1'b0}};
      lease_block <= {SK_LINES{1'b0}};
      seq_renew_valid <= 1'b0;
      seq_renew_line <= {SK_LINE_W{1'b0}};
      seq_snap_fail <= 1'b0;
      seq_snap_sa <= {SK_SA_W{1'b0}};
      seq_evt_valid <= 1'b0;
      seq_evt_data <= 64'd0;
      seq_ecc_corr <= 1'b0;
    end else begin
      run_q <= 1'b1;
      v_s1 <= op_take;
      v_s2 <= v_s1;
      v_s3 <= v_s2;
      v_s4 <= v_s3;
      v_s5 <= v_s4;
      v_s6 <= v_s5;
      v_s7 <= v_s6;
      line_s4 <= line_s3;
      op_s4 <= op_s3;

      // Reserve a queue entry per operation and free it when unused or sent
      credit_used <= credit_used + {{(CREDIT_W - 1) {1'b0}}, op_take} -
          {{(CREDIT_W - 1) {1'b0}}, release_s6} - {{(CREDIT_W - 1) {1'b0}}, wr_pop};

      // Consume the bump
      if (v_s3 && bump_now) begin
        lease_bump[line_s3] <= 1'b0;
        renew_pending[line_s3] <= 1'b0;
      end

      // Start a filled line from its context
      if (v_s4 && op_s4 == SEQ_OP_FILL) begin
        soft_flag[line_s4] <= stb_s4[SK_STB_SOFT_EXPIRED];
        hard_flag[line_s4] <= stb_s4[SK_STB_HARD_EXPIRED];
        renew_pending[line_s4] <= 1'b0;
        lease_bump[line_s4] <= 1'b0;
        lease_block[line_s4] <= 1'b0;
      end

      // Record the first hard expiry
      if (v_s4 && (drop_hard_s4 || drop_ovf_s4)) begin
        hard_flag[line_s4] <= 1'b1;
      end

      // Ask for the next lease, and hold dispatch when it is nearly spent
      if (renew_s5) begin
        renew_pending[line_s5] <= 1'b1;
      end
      if (counted_s5 && !bump_s5 && block_diff && !lease_bump[line_s5]) begin
        lease_block[line_s5] <= 1'b1;
      end
      seq_renew_valid <= renew_s5;
      seq_renew_line  <= line_s5;

      // Take a finished renewal into the cached lease at the next operation. The
      // renewal stays pending until then, so an older operation still in flight
      // cannot ask for the same lease again. A failed renewal stays pending until
      // the next fill, because its SA has faulted and the packets still in flight
      // must not write its state again. This comes after the block above so that
      // a renewal landing in the same cycle releases the line.
      if (mem_wd_valid && mem_wd_kind == SAC_WR_LEASE && renew_pending[mem_wd_line]) begin
        lease_block[mem_wd_line] <= 1'b0;
        if (!mem_wd_err) begin
          lease_bump[mem_wd_line] <= 1'b1;
        end
      end

      // Record the first soft expiry
      if (soft_evt_s6) begin
        soft_flag[line_s6] <= 1'b1;
      end

      // Raise at most one event a cycle, since the two kinds are a cycle apart
      seq_evt_valid <= (v_s5 & hard_evt_s5) | soft_evt_s6;
      if (v_s5 && hard_evt_s5) begin
        seq_evt_data <= {SK_EVT_HARD_EXPIRY, 4'd0, sa_s5, 40'd0} | {40'd0, 23'd0, ovf_evt_s5};
      end else begin
        seq_evt_data <= {SK_EVT_SOFT_EXPIRY, 4'd0, sa_s6, 40'd0};
      end

      seq_snap_fail <= v_s6 & snap_s6 & fault_s6;
      seq_snap_sa   <= sa_s6;
      seq_ecc_corr  <= v_s3 & ~is_fill_s3 & corr_s3 & ~fwd_s3;
    end
  end

  // Unused in the egress build
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ok = wr_in_ready | (DIRECTION != 0);

endmodule
