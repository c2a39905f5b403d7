// SA cache dispatch

module sk_sac_dispatch #(
    parameter DIRECTION = 0,
    parameter DSC_W     = 84
) (
    input wire clk,
    input wire rst_n,

    // Descriptor re-parked by a refetch, replayed ahead of the line's park list
    input  wire             fr_valid,
    output wire             dsp_fr_take,
    input  wire             fr_cache,
    input  wire             fr_bad,
    input  wire [      7:0] fr_line,
    input  wire [DSC_W-1:0] fr_desc,

    // Replayed descriptor
    input  wire             rp_valid,
    output wire             dsp_rp_take,
    input  wire             rp_cache,
    input  wire             rp_bad,
    input  wire             rp_rf,
    input  wire [      7:0] rp_line,
    input  wire [DSC_W-1:0] rp_desc,

    // Lookup result
    input  wire             lq_valid,
    output wire             dsp_lq_take,
    input  wire             lq_cache,
    input  wire             lq_bad,
    input  wire             lq_rf,
    input  wire [      7:0] lq_line,
    input  wire [DSC_W-1:0] lq_desc,
    input  wire             rf_room,

    // Snapshot request, as an eviction or a flush, and a key wipe for an invalidate
    input  wire        sn_valid,
    output wire        dsp_sn_take,
    input  wire [ 7:0] sn_line,
    input  wire [11:0] sn_sa,
    input  wire        sn_flush,
    input  wire        sn_zero,

    // Fill done
    input  wire          mem_fd_valid,
    output wire          dsp_fd_take,
    input  wire [   7:0] mem_fd_line,
    input  wire [  11:0] mem_fd_sa,
    input  wire          mem_fd_good,
    input  wire          mem_fd_refetch,
    input  wire [  31:0] mem_fd_flags,
    input  wire [  31:0] mem_fd_spi,
    input  wire [  31:0] mem_fd_salt,
    input  wire [  15:0] mem_fd_nat,
    input  wire [ 255:0] mem_fd_limits,
    input  wire [1919:0] mem_fd_rk,
    input  wire [ 511:0] mem_fd_hk,
    input  wire [ 511:0] mem_fd_tpl,
    input  wire [ 511:0] mem_fd_mut,

    // Sequence unit
    output wire         ctl_sq_valid,
    input  wire         seq_sq_ready,
    output wire [  1:0] ctl_sq_op,
    output wire [  7:0] ctl_sq_line,
    output wire [ 11:0] ctl_sq_sa,
    output wire [ 13:0] ctl_sq_len,
    output reg  [511:0] ctl_sq_mut,
    output wire [ 31:0] ctl_sq_seq_lo,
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

    // Uncorrectable read at the verdict, and the refetch that the control starts for it
    output wire        dsp_unc_valid,
    output wire [ 7:0] dsp_unc_line,
    input  wire        rf_start_valid,
    input  wire [ 7:0] rf_start_line,
    output wire        dsp_rpk_valid,
    output wire [ 7:0] dsp_rpk_line,
    output wire [DSC_W-1:0] dsp_rpk_desc,

    // Line release, fault, dirty and ECC reports
    output wire        dsp_rel_valid,
    output wire [ 7:0] dsp_rel_line,
    output reg         dsp_flt_valid,
    output reg  [11:0] dsp_flt_sa,
    output reg  [ 7:0] dsp_flt_line,
    output reg         dsp_dirty_valid,
    output reg  [ 7:0] dsp_dirty_line,
    output reg         dsp_ecc_corr,
    output reg         dsp_ecc_unc,

    // Verdict monitor
    output wire        dsp_mon_valid,
    output wire [11:0] dsp_mon_sa,
    output wire        dsp_mon_replay
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  localparam KEY_W = SAC_KEY_WORDS * 64;
  localparam HK_W = SAC_HK_WORDS * 64;
  localparam PRM_W = SAC_PRM_WORDS * 64;
  localparam TPL_W = SAC_TPL_WORDS * 64;
  localparam KEY_ROW = SAC_KEY_WORDS * SAC_ECC_W;
  localparam HK_ROW = SAC_HK_WORDS * SAC_ECC_W;
  localparam PRM_ROW = SAC_PRM_WORDS * SAC_ECC_W;
  localparam TPL_ROW = SAC_TPL_WORDS * SAC_ECC_W;
  localparam ALL_WORDS = SAC_KEY_WORDS + SAC_HK_WORDS + SAC_PRM_WORDS + SAC_TPL_WORDS;
  localparam ALL_W = ALL_WORDS * 64;
  localparam ALL_ROW = ALL_WORDS * SAC_ECC_W;
  localparam CREDITS = 4;

  // Packed job word
  localparam JW_SMALL = 1 + 2 + 8 + 8 + 14 + 14 + 8 + 8 + 1 + 7 + 8 + 12 + 16 + 5 + 32 + 64 + 32 +
      1;
  localparam JOB_W = 1 + SK_LINE_W + JW_SMALL + 512 + 1920 + HK_W;

  // Admission state
  reg                  run_q;
  reg                  slot_busy;
  reg  [          2:0] credit_used;

  // Pipeline registers
  reg  [          5:1] v_d;
  reg  [          5:1] rd_d;
  reg  [          5:1] cache_d;
  reg  [          5:1] replay_d;
  reg  [          5:1] kill_d;
  reg                  bad_d1;
  reg                  bad_d2;
  reg                  bad_d3;
  reg                  bad_d4;
  reg                  bad_d5;
  reg  [SK_LINE_W-1:0] line_d1;
  reg  [SK_LINE_W-1:0] line_d2;
  reg  [SK_LINE_W-1:0] line_d3;
  reg  [SK_LINE_W-1:0] line_d4;
  reg  [SK_LINE_W-1:0] line_d5;
  reg  [    DSC_W-1:0] desc_d1;
  reg  [    DSC_W-1:0] desc_d2;
  reg  [    DSC_W-1:0] desc_d3;
  reg  [    DSC_W-1:0] desc_d4;
  reg  [    DSC_W-1:0] desc_d5;
  reg  [  ALL_ROW-1:0] row_d2;
  reg  [    ALL_W-1:0] ctx_d3;
  reg  [          3:0] corr_d3;
  reg                  unc_d3;
  reg  [    ALL_W-1:0] ctx_d4;
  reg                  unc_d4;
  /* verilator lint_off UNUSEDSIGNAL */
  // The limits are used up by stage 3.
  reg  [    ALL_W-1:0] ctx_d5;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                  unc_d5;
  reg  [ SK_LEN_W-1:0] plain_d5;
  reg  [          7:0] nh_d5;
  wire [ SK_LEN_W-1:0] cbc_text_d5;
  wire                 cbc_short_d5;
  wire                 cbc_short_d3;

  // RAM ports
  wire                 ram_en;
  wire                 ram_we;
  wire [SK_LINE_W-1:0] ram_addr;
  wire [    ALL_W-1:0] ram_plain;
  wire [  ALL_ROW-1:0] ram_wdata;
  wire [  ALL_ROW-1:0] ram_rdata;
  wire [    ALL_W-1:0] fill_plain;
  wire [          3:0] scrub_ram;
  wire                 scrub_now;
  wire                 zero_now;

  // Decode
  wire [    ALL_W-1:0] dec_data;
  wire [ALL_WORDS-1:0] dec_corr;
  wire [ALL_WORDS-1:0] dec_unc;
  wire [          3:0] dec_ram_corr;

  // Admission
  wire                 can_admit;
  wire                 credit_ok;
  wire                 fd_go;
  wire                 sn_go;
  wire                 fr_go;
  wire                 rp_go;
  wire                 lq_go;
  wire                 pick_rp;
  wire                 take_job;
  wire                 pick_cache;
  wire                 pick_bad;
  wire                 pick_rf;
  wire                 pick_kill;
  wire [          5:1] line_hit;
  wire [SK_LINE_W-1:0] pick_line;
  wire [    DSC_W-1:0] pick_desc;
  wire                 pick_read;

  // Context fields at stage 3
  wire [         31:0] flags_d3;
  wire                 skip_d3;

  // Final job fields
  wire [         31:0] flags_d5;
  wire [          1:0] kind_d5;
  wire [          7:0] rsn_d5;
  wire [          3:0] pad_d5;
  wire                 cbc_d5;
  wire                 cbc_drop_d5;
  wire                 cbc_job_d5;
  wire [ SK_LEN_W-1:0] text_d5;
  wire                 fault_d5;
  wire                 unc_d5_now;
  wire                 lost_d5;
  wire                 repark_d5;
  wire                 verdict_d5;
  wire                 dirty_d5;
  wire                 flt_now;
  wire [          4:1] flt_hit;
  wire                 dsc_process_d5;
  wire [    JOB_W-1:0] job_in;
  wire [    JOB_W-1:0] job_out;
  wire                 job_push;
  wire                 job_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 job_in_ready;
  wire [          2:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 out_cache;
  wire [SK_LINE_W-1:0] out_line;

  // Admit one request every other cycle, and never while a scrub holds the RAMs
  assign can_admit = run_q & ~slot_busy & ~scrub_now;
  assign credit_ok = (credit_used < CREDITS[2:0]);

  assign fd_go = can_admit & mem_fd_valid & (~mem_fd_good | seq_sq_ready);
  assign sn_go = can_admit & ~mem_fd_valid & sn_valid & seq_sq_ready;

  // Re-parked descriptors go first, then the park lists, then lookup results. A blocked
  // replay holds everything behind it, and so does a shortage of refetch slots.
  assign ctl_sq_qline[SK_LINE_W*SAC_QL_FR+:SK_LINE_W] = fr_line;
  assign ctl_sq_qline[SK_LINE_W*SAC_QL_RP+:SK_LINE_W] = rp_line;
  assign ctl_sq_qline[SK_LINE_W*SAC_QL_LQ+:SK_LINE_W] = lq_line;
  assign fr_go = can_admit & ~mem_fd_valid & ~sn_valid & fr_valid & credit_ok &
      (~fr_cache | fr_bad | (seq_sq_ready & ~seq_sq_blocked[SAC_QL_FR]));
  assign rp_go = can_admit & ~mem_fd_valid & ~sn_valid & ~fr_valid & rp_valid & credit_ok &
      (~rp_cache | rp_bad | (seq_sq_ready & ~seq_sq_blocked[SAC_QL_RP] & (rf_room | rp_rf)));
  assign lq_go = can_admit & ~mem_fd_valid & ~sn_valid & ~fr_valid & ~rp_valid & lq_valid &
      credit_ok & (~lq_cache | lq_bad |
                   (seq_sq_ready & ~seq_sq_blocked[SAC_QL_LQ] & (rf_room | lq_rf)));

  assign dsp_fd_take = fd_go;
  assign dsp_sn_take = sn_go;
  assign dsp_fr_take = fr_go;
  assign dsp_rp_take = rp_go;
  assign dsp_lq_take = lq_go;

  assign pick_rp = rp_valid;
  assign take_job = fr_go | rp_go | lq_go;
  assign pick_cache = fr_valid ? fr_cache : (pick_rp ? rp_cache : lq_cache);
  assign pick_bad = fr_valid ? fr_bad : (pick_rp ? rp_bad : lq_bad);
  assign pick_rf = ~fr_valid & (pick_rp ? rp_rf : lq_rf);
  assign pick_line = fr_valid ? fr_line : (pick_rp ? rp_line : lq_line);
  assign pick_desc = fr_valid ? fr_desc : (pick_rp ? rp_desc : lq_desc);
  assign pick_read = take_job & pick_cache & ~pick_bad;

  // A packet of a line that starts a refetch, or already runs one, is re-parked at its
  // verdict. Packets already in the pipeline are marked by line in the start cycle.
  assign pick_kill = pick_cache & (pick_rf | (rf_start_valid & (pick_line == rf_start_line)));
  assign line_hit = {
    line_d5 == rf_start_line,
    line_d4 == rf_start_line,
    line_d3 == rf_start_line,
    line_d2 == rf_start_line,
    line_d1 == rf_start_line
  };

  // Sequence operation
  assign ctl_sq_valid = (fd_go & mem_fd_good) | sn_go | pick_read;
  assign ctl_sq_op = fd_go ? SEQ_OP_FILL :
      (sn_go ? (sn_flush ? SEQ_OP_FLUSH : SEQ_OP_SNAP) : SEQ_OP_PKT);
  assign ctl_sq_line = fd_go ? mem_fd_line : (sn_go ? sn_line : pick_line);
  assign ctl_sq_sa = fd_go ? mem_fd_sa : (sn_go ? sn_sa : pick_desc[SAC_DSC_SA_LSB+:SK_SA_W]);
  assign ctl_sq_len = pick_desc[SAC_DSC_LEN_LSB+:SK_LEN_W];

  // A refetch clears CHECKED_OUT in the image, so the sequence unit takes the stored
  // state as exact and an ingress line is not refused for its own lease
  always @(*) begin
    ctl_sq_mut = mem_fd_mut;
    if (mem_fd_refetch) begin
      ctl_sq_mut[SAC_MUT_STATE_LSB+SK_STB_CHECKED_OUT] = 1'b0;
    end
  end

  // Context RAM port, shared by scrub, fill, key wipe and dispatch reads. A snapshot uses
  // no context RAM, so an invalidate's wipe of the key and hash-key rows rides along.
  assign fill_plain = {
    mem_fd_tpl,
    mem_fd_limits,
    16'd0,
    mem_fd_nat,
    mem_fd_salt,
    mem_fd_spi,
    mem_fd_flags,
    mem_fd_hk,
    mem_fd_rk
  };
  assign zero_now = sn_go & sn_zero;
  assign ram_plain = scrub_now ? ctx_d3 : (zero_now ? {ALL_W{1'b0}} : fill_plain);
  assign ram_en = scrub_now | (fd_go & mem_fd_good) | pick_read | zero_now;
  assign ram_we = scrub_now | fd_go | zero_now;
  assign ram_addr = scrub_now ? line_d3 : (fd_go ? mem_fd_line : (zero_now ? sn_line : pick_line));

  // Encode, store and decode every 64-bit word
  genvar gw;
  generate
    for (gw = 0; gw < ALL_WORDS; gw = gw + 1) begin : g_word
      sk_secded_enc u_enc (
          .data(ram_plain[64*gw+:64]),
          .code(ram_wdata[SAC_ECC_W*gw+:SAC_ECC_W])
      );

      sk_secded_dec u_dec (
          .code         (row_d2[SAC_ECC_W*gw+:SAC_ECC_W]),
          .data         (dec_data[64*gw+:64]),
          .corrected    (dec_corr[gw]),
          .uncorrectable(dec_unc[gw])
      );
    end
  endgenerate

  assign dec_ram_corr = {
    |dec_corr[ALL_WORDS-1-:SAC_TPL_WORDS],
    |dec_corr[SAC_KEY_WORDS+SAC_HK_WORDS+:SAC_PRM_WORDS],
    |dec_corr[SAC_KEY_WORDS+:SAC_HK_WORDS],
    |dec_corr[0+:SAC_KEY_WORDS]
  };

  // Key RAM
  sk_ram_sp #(
      .DEPTH (SK_LINES),
      .WIDTH (KEY_ROW),
      .ADDR_W(SK_LINE_W)
  ) u_key_ram (
      .clk  (clk),
      .en   (ram_en & (~scrub_now | scrub_ram[0])),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata[0+:KEY_ROW]),
      .rdata(ram_rdata[0+:KEY_ROW])
  );

  // Hash-key RAM
  sk_ram_sp #(
      .DEPTH (SK_LINES),
      .WIDTH (HK_ROW),
      .ADDR_W(SK_LINE_W)
  ) u_hk_ram (
      .clk  (clk),
      .en   (ram_en & (~scrub_now | scrub_ram[1])),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata[KEY_ROW+:HK_ROW]),
      .rdata(ram_rdata[KEY_ROW+:HK_ROW])
  );

  // Parameter RAM
  sk_ram_sp #(
      .DEPTH (SK_LINES),
      .WIDTH (PRM_ROW),
      .ADDR_W(SK_LINE_W)
  ) u_prm_ram (
      .clk  (clk),
      .en   (ram_en & (~scrub_now | scrub_ram[2]) & ~zero_now),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata[KEY_ROW+HK_ROW+:PRM_ROW]),
      .rdata(ram_rdata[KEY_ROW+HK_ROW+:PRM_ROW])
  );

  // Template RAM
  sk_ram_sp #(
      .DEPTH (SK_LINES),
      .WIDTH (TPL_ROW),
      .ADDR_W(SK_LINE_W)
  ) u_tpl_ram (
      .clk  (clk),
      .en   (ram_en & (~scrub_now | scrub_ram[3]) & ~zero_now),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata[KEY_ROW+HK_ROW+PRM_ROW+:TPL_ROW]),
      .rdata(ram_rdata[KEY_ROW+HK_ROW+PRM_ROW+:TPL_ROW])
  );

  // Scrub a corrected row when the packet that found it reaches stage 3
  assign scrub_ram = (v_d[3] & rd_d[3] & ~unc_d3) ? corr_d3 : 4'd0;
  assign scrub_now = |scrub_ram;

  // Stage 3 facts for the sequence unit
  assign flags_d3 = ctx_d3[KEY_W+HK_W+SAC_PRM_FLAGS_LSB+:32];
  // A packet that will be re-parked or dropped behind a fault of its line is skipped too,
  // because the state it reads may come from the failing read
  // A CBC length drop skips it as well, so it leaves no lifetime event or dirty line behind
  assign skip_d3 = unc_d3 | bad_d3 | kill_d[3] |
      (rf_start_valid & line_hit[3]) | (flt_now & flt_hit[3]) |
      (flags_d3[SK_FLG_CBC] & cbc_short_d3);
  assign ctl_sq_skip_s3 = skip_d3;
  assign ctl_sq_esn_s3 = flags_d3[SK_FLG_ESN];
  assign ctl_sq_lim_s3 = ctx_d3[KEY_W+HK_W+SAC_PRM_LIMITS_LSB+:256];

  // Pipeline data
  always @(posedge clk) begin
    line_d1 <= pick_line;
    desc_d1 <= pick_desc;
    bad_d1  <= pick_bad | (flt_now & (pick_line == line_d5));

    line_d2 <= line_d1;
    desc_d2 <= desc_d1;
    bad_d2  <= bad_d1 | (flt_now & flt_hit[1]);
    row_d2  <= ram_rdata;

    line_d3 <= line_d2;
    desc_d3 <= desc_d2;
    bad_d3  <= bad_d2 | (flt_now & flt_hit[2]);
    ctx_d3  <= dec_data;
    corr_d3 <= dec_ram_corr;
    unc_d3  <= rd_d[2] & (|dec_unc);

    line_d4 <= line_d3;
    desc_d4 <= desc_d3;
    bad_d4  <= bad_d3 | (flt_now & flt_hit[3]);
    ctx_d4  <= ctx_d3;
    unc_d4  <= unc_d3;

    line_d5 <= line_d4;
    desc_d5 <= desc_d4;
    bad_d5  <= bad_d4 | (flt_now & flt_hit[4]);
    ctx_d5  <= ctx_d4;
    unc_d5  <= unc_d4;

    // Payload length and trailer next header
    if (ctx_d4[KEY_W+HK_W+SK_FLG_TUNNEL]) begin
      plain_d5 <= desc_d4[SAC_DSC_LEN_LSB+:SK_LEN_W];
      nh_d5 <= desc_d4[SAC_DSC_V6_BIT] ? 8'd41 : 8'd4;
    end else begin
      plain_d5 <= desc_d4[SAC_DSC_LEN_LSB+:SK_LEN_W] - {7'd0, desc_d4[SAC_DSC_HLEN_LSB+:7]};
      nh_d5 <= desc_d4[SAC_DSC_PROTO_LSB+:8];
    end
  end

  // Stage 5, the verdict
  assign flags_d5 = ctx_d5[KEY_W+HK_W+SAC_PRM_FLAGS_LSB+:32];
  assign dsc_process_d5 = (desc_d5[SAC_DSC_KIND_LSB+:2] == SK_KIND_PROCESS);
  // An uncorrectable read can be repaired by a refetch. A sequence fault without one is a
  // line the sequence unit has already refused, and it faults the SA.
  assign unc_d5_now = v_d[5] & rd_d[5] & ~kill_d[5] & ~bad_d5 &
      (unc_d5 | (seq_res_valid & seq_res_fault & seq_res_unc));
  assign lost_d5 = v_d[5] & rd_d[5] & ~kill_d[5] & ~bad_d5 & seq_res_valid & seq_res_fault &
      ~seq_res_unc;
  assign repark_d5 = v_d[5] & cache_d[5] & (kill_d[5] | (rf_start_valid & line_hit[5]));
  assign fault_d5 = (unc_d5_now | lost_d5) & ~repark_d5;
  assign verdict_d5 = v_d[5] & ~repark_d5;

  // Packets behind a fault on the same line drop with it
  assign flt_now = fault_d5 & ~bad_d5;
  assign flt_hit = {
    line_d4 == line_d5, line_d3 == line_d5, line_d2 == line_d5, line_d1 == line_d5
  };
  assign dsp_unc_valid = unc_d5_now & ~lost_d5;
  assign dsp_unc_line = line_d5;
  assign dsp_rpk_valid = repark_d5;
  assign dsp_rpk_line = line_d5;
  assign dsp_rpk_desc = desc_d5;

  // Pad to 4 bytes for GCM and to 16 for CBC
  assign cbc_d5 = flags_d5[SK_FLG_CBC];
  assign pad_d5 = cbc_d5 ? (4'd14 - plain_d5[3:0]) : {2'd0, 2'd2 - plain_d5[1:0]};
  wire [SK_LEN_W-1:0] eg_text_d5 = plain_d5 + {10'd0, pad_d5} + 14'd2;
  wire                udp_d5;

  // Drop short or ragged CBC ciphertext ahead of the window verdict
  assign cbc_drop_d5 = (DIRECTION != 0) & cbc_d5 & cbc_short_d5;

  assign kind_d5 = (!cache_d[5]) ? desc_d5[SAC_DSC_KIND_LSB+:2] :
      (bad_d5 | fault_d5 | cbc_drop_d5 | seq_res_drop) ? SK_KIND_DROP :
      SK_KIND_PROCESS;
  assign rsn_d5 = (!cache_d[5]) ? desc_d5[SAC_DSC_RSN_LSB+:8] :
      (bad_d5 | fault_d5) ? SK_RSN_SA_FAULTED :
      cbc_drop_d5 ? SK_RSN_MALFORMED :
      seq_res_drop ? seq_res_rsn : SK_RSN_NONE;
  assign cbc_job_d5 = cache_d[5] & cbc_d5 & (kind_d5 == SK_KIND_PROCESS);

  assign job_in = {
    cache_d[5],
    line_d5,
    cbc_job_d5,
    kind_d5,
    rsn_d5,
    desc_d5[SAC_DSC_HANDLE_LSB+:8],
    desc_d5[SAC_DSC_LEN_LSB+:SK_LEN_W],
    text_d5,
    {4'd0, pad_d5},
    nh_d5,
    desc_d5[SAC_DSC_V6_BIT],
    desc_d5[SAC_DSC_HLEN_LSB+:7],
    desc_d5[SAC_DSC_TOS_LSB+:8],
    desc_d5[SAC_DSC_SA_LSB+:SK_SA_W],
    desc_d5[SAC_DSC_ORD_LSB+:SK_ORD_W],
    flags_d5[SK_FLG_TUNNEL],
    flags_d5[SK_FLG_OUTER_V6],
    udp_d5,
    flags_d5[SK_FLG_ESN],
    flags_d5[SK_FLG_DSCP_SET],
    ctx_d5[KEY_W+HK_W+SAC_PRM_SPI_LSB+:32],
    seq_res_seq & {64{seq_res_valid}},
    ctx_d5[KEY_W+HK_W+SAC_PRM_SALT_LSB+:32],
    flags_d5[SK_FLG_KEY256],
    ctx_d5[KEY_W+HK_W+PRM_W+:TPL_W],
    ctx_d5[0+:KEY_W],
    ctx_d5[KEY_W+:HK_W]
  };

  assign job_push = verdict_d5;

  assign dsp_mon_valid = job_push;
  assign dsp_mon_sa = desc_d5[SAC_DSC_SA_LSB+:SK_SA_W];
  assign dsp_mon_replay = replay_d[5];

  // Job queue, sized by the admission credit
  sk_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(CREDITS),
      .CNT_W(3)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(sac_job_valid),
      .out_ready(sac_job_ready),
      .out_data (job_out),
      .count    (job_count)
  );

  assign {
    out_cache,
    out_line,
    job_cbc,
    job_kind,
    job_rsn,
    job_handle,
    job_len,
    job_text_len,
    job_pad_len,
    job_next_hdr,
    job_v6,
    job_hlen,
    job_tos,
    job_sa,
    job_ord,
    job_tunnel,
    job_outer_v6,
    job_udp,
    job_esn,
    job_dscp_set,
    job_spi,
    job_seq,
    job_salt,
    job_key256,
    job_tpl,
    job_rk,
    job_hk
  } = job_out;

  assign job_pop = sac_job_valid & sac_job_ready;

  // In egress a job carries its keys, template and number, so the packet needs
  // nothing more from its line once the job is taken, and the line is released here.
  // In ingress a processed packet counts on its line until its commit is written, and
  // sk_seq_ing releases it.
  // Egress CBC jobs are released by the back editor once the pool has finished them
  assign dsp_rel_valid = job_pop & out_cache & (((DIRECTION == 0) & ~job_cbc) |
      (job_kind != SK_KIND_PROCESS));
  assign dsp_rel_line = out_line;
  assign job_line = out_line;

  // Ingress job fields, queued beside the job
  generate
    if (DIRECTION != 0) begin : g_ing_job
      assign ctl_sq_seq_lo = pick_desc[SAC_DSC_SEQLO_LSB+:32];
      assign dirty_d5 = rd_d[5] & ~bad_d5 & ~unc_d5 & seq_res_valid & ~seq_res_skip &
          ~seq_res_fault & seq_res_drop & (seq_res_rsn == SK_RSN_HARD_LIFETIME);
      assign text_d5 = cbc_d5 ? cbc_text_d5 : desc_d5[SAC_DSC_TLEN_LSB+:SK_LEN_W];
      assign udp_d5 = desc_d5[SAC_DSC_UDP_BIT];

      reg  [SK_LEN_W-1:0] ing_cbc_text;
      reg                 ing_cbc_short_d4;
      reg                 ing_cbc_short;

      // Check the CBC length in stage 3, ahead of the sequence operation
      assign cbc_short_d3 = (desc_d3[SAC_DSC_TLEN_LSB+:SK_LEN_W] < 14'd24) |
          (desc_d3[SAC_DSC_TLEN_LSB+:4] != 4'd8);

      // Remove the 8-byte IV that the parser assumed
      always @(posedge clk) begin
        ing_cbc_text     <= desc_d4[SAC_DSC_TLEN_LSB+:SK_LEN_W] - 14'd8;
        ing_cbc_short_d4 <= cbc_short_d3;
        ing_cbc_short    <= ing_cbc_short_d4;
      end

      assign cbc_text_d5  = ing_cbc_text;
      assign cbc_short_d5 = ing_cbc_short;

      wire [2:0] ext_count;
      wire       ext_in_ready;
      wire       ext_valid;

      sk_fifo #(
          .WIDTH(64 + 16),
          .DEPTH(CREDITS),
          .CNT_W(3)
      ) u_ext_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (job_push),
          .in_ready (ext_in_ready),
          .in_data  ({desc_d5[SAC_DSC_IV_LSB+:64], ctx_d5[KEY_W+HK_W+SAC_PRM_NAT_LSB+:16]}),
          .out_valid(ext_valid),
          .out_ready(job_pop),
          .out_data ({job_iv, job_nat_adj}),
          .count    (ext_count)
      );

      wire unused_ext = &{1'b0, ext_count, ext_in_ready, ext_valid};
      wire unused_eg = &{1'b0, eg_text_d5};
    end else begin : g_eg_job
      assign ctl_sq_seq_lo = 32'd0;
      assign dirty_d5 = rd_d[5] & ~bad_d5 & ~unc_d5 & seq_res_valid & ~seq_res_skip &
          ~seq_res_fault;
      assign text_d5       = eg_text_d5;
      assign udp_d5        = flags_d5[SK_FLG_UDP];
      assign job_iv        = job_seq;
      assign job_nat_adj   = 16'd0;
      assign cbc_text_d5   = {SK_LEN_W{1'b0}};
      assign cbc_short_d5  = 1'b0;
      assign cbc_short_d3  = 1'b0;

      wire unused_cbc = &{1'b0, cbc_text_d5};
    end
  endgenerate

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      slot_busy <= 1'b0;
      credit_used <= 3'd0;
      v_d <= 5'd0;
      rd_d <= 5'd0;
      cache_d <= 5'd0;
      replay_d <= 5'd0;
      kill_d <= 5'd0;
      dsp_flt_valid <= 1'b0;
      dsp_flt_sa <= {SK_SA_W{1'b0}};
      dsp_flt_line <= {SK_LINE_W{1'b0}};
      dsp_dirty_valid <= 1'b0;
      dsp_dirty_line <= {SK_LINE_W{1'b0}};
      dsp_ecc_corr <= 1'b0;
      dsp_ecc_unc <= 1'b0;
    end else begin
      run_q <= 1'b1;
      slot_busy <= fd_go | sn_go | take_job;
      credit_used <= credit_used + {2'd0, take_job} - {2'd0, job_pop} - {2'd0, repark_d5};
      v_d <= {v_d[4:1], take_job};
      rd_d <= {rd_d[4:1], pick_read};
      cache_d <= {cache_d[4:1], take_job & pick_cache};
      replay_d <= {replay_d[4:1], fr_go | rp_go};
      kill_d <= {kill_d[4:1] | (line_hit[4:1] & {4{rf_start_valid}}), take_job & pick_kill};

      // Report a fault once, when the packet takes its verdict
      dsp_flt_valid <= fault_d5 & ~bad_d5;
      dsp_flt_sa <= desc_d5[SAC_DSC_SA_LSB+:SK_SA_W];
      dsp_flt_line <= line_d5;
      dsp_dirty_valid <= verdict_d5 & dirty_d5;
      dsp_dirty_line <= line_d5;
      dsp_ecc_corr <= v_d[3] & rd_d[3] & (|corr_d3);
      dsp_ecc_unc <= unc_d5_now;
    end
  end

  // Unused in the egress build
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ok = seq_res_skip | dsc_process_d5 | (DIRECTION != 0);

endmodule
