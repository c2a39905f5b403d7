// SA cache lookup

// The lookup owns the descriptor under decision, the replacement trees and the count of
// victim snapshots that have not yet reached the memory side as writes.
module sk_sac_lookup #(
    parameter DSC_W = 84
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

    // Installed map, and a change to it made by a command on the SA in cmd_sa
    output wire [11:0] lk_query_sa,
    input  wire        map_installed,
    input  wire        map_faulted,
    input  wire        cmd_map_valid,
    input  wire [11:0] cmd_sa,
    input  wire        cmd_map_installed,
    input  wire        cmd_map_faulted,

    // Ways of the probed set
    output wire [ 5:0] lk_probe_set,
    input  wire [ 3:0] ln_probe_valid,
    input  wire [23:0] ln_probe_tag,
    input  wire [ 3:0] ln_probe_free,

    // Ways of the set under decision
    output wire [ 5:0] lk_set,
    input  wire [ 3:0] ln_set_valid,
    input  wire [ 3:0] ln_set_busy,
    input  wire [ 3:0] ln_set_bad,
    input  wire [ 3:0] ln_set_parked,
    input  wire [ 3:0] ln_set_held,
    input  wire [23:0] ln_set_tag,

    // Line actions
    output reg         lk_park,
    output wire        lk_hit_park,
    output wire [ 7:0] lk_hit_line,
    output reg         lk_count,
    output reg         lk_alloc,
    output reg  [ 7:0] lk_line,
    output wire [ 5:0] lk_tag,
    output wire [ 7:0] lk_handle,
    output wire [DSC_W-1:0] lk_park_desc,
    output wire        lk_idle,
    output wire [11:0] lk_sa,

    // Fill request, yielding to a command's refill
    output reg        lk_fill_req,
    input  wire       cmd_fill_req,
    input  wire       mem_fill_ready,
    output wire [7:0] lk_fill_line,

    // Victim snapshot
    output reg         lk_snap_req,
    output wire [ 7:0] lk_snap_line,
    output wire [11:0] lk_snap_sa,
    input  wire        lk_sn_take,
    input  wire        dsp_sn_take,
    input  wire        wr_snap_take,
    input  wire        seq_snap_fail,
    output wire        snap_clear,

    // Results toward dispatch
    output wire        lq_valid,
    input  wire        dsp_lq_take,
    output wire        lq_cache,
    output wire [ 7:0] lq_line,
    output wire [DSC_W-1:0] lq_desc
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  localparam TAG_W = SK_SA_W - SK_SET_W;

  // Lookup phases
  localparam [1:0] LK_EMPTY = 2'd0;
  localparam [1:0] LK_DECIDE = 2'd1;
  localparam [1:0] LK_REREAD = 2'd2;

  integer                 i;

  reg                     run_q;
  reg     [          1:0] lk_phase;
  reg     [    DSC_W-1:0] lk_desc;
  reg     [  SK_WAYS-1:0] lk_hitv;
  reg     [  SK_WAYS-1:0] lk_freev;
  reg     [  SK_WAYS-1:0] lk_validv;
  reg                     lk_inst;
  reg                     lk_flt;
  reg                     lk_snap_done;
  reg     [          3:0] snap_pending;

  wire                    dsc_take;
  wire    [    DSC_W-1:0] in_desc;
  wire                    lk_process;
  wire    [    TAG_W-1:0] probe_tag;
  reg     [  SK_WAYS-1:0] probe_hitv;
  reg     [          1:0] hit_way;
  wire    [SK_LINE_W-1:0] hit_line;
  wire                    lk_any_hit;
  wire                    hit_fresh;
  wire                    hit_bad;
  wire                    hit_parks;
  wire                    probe_map_hit;
  wire                    lk_map_hit;
  wire    [          1:0] plru_way;
  reg     [          1:0] vic_way;
  wire    [SK_LINE_W-1:0] vic_line;
  wire                    vic_wb;
  wire    [          7:0] noinst_rsn;
  reg                     lk_done;
  reg                     lk_reread;
  reg                     lq_push;
  reg                     lq_push_cache;
  reg     [    DSC_W-1:0] lq_push_desc;
  wire                    lq_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [          2:0] lq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptor packing, with the ingress fields above the egress word
  wire [SAC_DSC_W-1:0] eg_desc;

  assign eg_desc = {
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

  generate
    if (DSC_W > SAC_DSC_W) begin : g_ext
      assign in_desc = {frm_dsc_ext[DSC_W-SAC_DSC_W-1:0], eg_desc};
    end else begin : g_no_ext
      assign in_desc = eg_desc;

      wire unused_ext = &{1'b0, frm_dsc_ext};
    end
  endgenerate

  assign lk_sa = lk_desc[SAC_DSC_SA_LSB+:SK_SA_W];
  assign lk_set = lk_sa[SK_SET_W-1:0];
  assign lk_tag = lk_sa[SK_SA_W-1:SK_SET_W];
  assign lk_handle = lk_desc[SAC_DSC_HANDLE_LSB+:SK_HANDLE_W];
  assign lk_process = (lk_desc[SAC_DSC_KIND_LSB+:2] == SK_KIND_PROCESS);
  assign lk_idle = (lk_phase == LK_EMPTY);
  assign lk_query_sa = (lk_phase == LK_REREAD) ? lk_sa : frm_dsc_sa;
  assign probe_map_hit = cmd_map_valid && (cmd_sa == lk_query_sa);
  assign lk_map_hit = cmd_map_valid && (cmd_sa == lk_sa);

  // Probe one set, for a new descriptor or a retry
  assign lk_probe_set = (lk_phase == LK_REREAD) ? lk_set : frm_dsc_sa[SK_SET_W-1:0];
  assign probe_tag = (lk_phase == LK_REREAD) ? lk_tag : frm_dsc_sa[SK_SA_W-1:SK_SET_W];

  always @(*) begin
    for (i = 0; i < SK_WAYS; i = i + 1) begin
      probe_hitv[i] = ln_probe_valid[i] && (ln_probe_tag[TAG_W*i+:TAG_W] == probe_tag);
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
    if (lk_freev[plru_way]) begin
      vic_way = plru_way;
    end
    for (i = SK_WAYS - 1; i >= 0; i = i - 1) begin
      if (lk_freev[i] && !lk_validv[i]) begin
        vic_way = i[1:0];
      end
    end
  end

  sk_sac_plru u_plru (
      .clk        (clk),
      .rst_n      (rst_n),
      .touch_valid(lk_park || lk_count),
      .touch_set  (lk_set),
      .touch_way  (lk_line[1:0]),
      .pick_set   (lk_set),
      .pick_way   (plru_way)
  );

  assign lk_any_hit = |lk_hitv;
  assign hit_line = {lk_set, hit_way};
  assign hit_fresh = ln_set_valid[hit_way];
  assign hit_bad = ln_set_bad[hit_way];
  assign vic_line = {lk_set, vic_way};
  assign vic_wb = ln_set_valid[vic_way] && !ln_set_bad[vic_way];
  assign noinst_rsn = lk_flt ? SK_RSN_SA_FAULTED : SK_RSN_NOT_INSTALLED;

  // A hit parks behind a fill, a replay or earlier parked descriptors, and on a line
  // that an install is settling
  assign hit_parks = ln_set_busy[hit_way] || ln_set_parked[hit_way] || ln_set_held[hit_way];

  // Park on a hit, decided apart from the victim path for the replay walker
  assign lk_hit_park = (lk_phase == LK_DECIDE) && lk_process && lk_any_hit && hit_fresh &&
      hit_parks;
  assign lk_hit_line = hit_line;

  // Lookup decision. A result is pushed only when the queue has room, because a
  // waiting decision can change as the line state moves on.
  always @(*) begin
    lq_push = 1'b0;
    lq_push_cache = 1'b0;
    lq_push_desc = lk_desc;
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
      end else if (lk_any_hit && hit_fresh && hit_parks) begin
        // Park in order, but as a drop when the SA is not installed
        lk_park = 1'b1;
        lk_done = 1'b1;
        if (!lk_inst) begin
          lq_push_desc[SAC_DSC_KIND_LSB+:2] = SK_KIND_DROP;
          lq_push_desc[SAC_DSC_RSN_LSB+:8]  = noinst_rsn;
        end
      end else if (!lk_inst) begin
        lq_push = lq_in_ready;
        lq_push_desc[SAC_DSC_KIND_LSB+:2] = SK_KIND_DROP;
        lq_push_desc[SAC_DSC_RSN_LSB+:8] = noinst_rsn;
        lk_done = lq_in_ready;
      end else if (lk_any_hit && hit_fresh && hit_bad) begin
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
        lk_fill_req = (!vic_wb || lk_snap_done) && (snap_pending == 4'd0) && !cmd_fill_req;
        if (lk_fill_req && mem_fill_ready) begin
          lk_alloc = 1'b1;
          lk_park  = 1'b1;
          lk_done  = 1'b1;
        end
      end
    end
  end

  assign dsc_take = frm_dsc_valid & sac_dsc_ready;
  assign sac_dsc_ready = run_q && (lk_phase == LK_EMPTY);

  assign lk_fill_line = vic_line;
  assign snap_clear = (snap_pending == 4'd0);

  assign lk_park_desc = lq_push_desc;
  assign lk_snap_line = vic_line;
  assign lk_snap_sa = {ln_set_tag[TAG_W*vic_way+:TAG_W], lk_set};

  // Results toward dispatch
  sk_fifo #(
      .WIDTH(1 + SK_LINE_W + DSC_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_lq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lq_push),
      .in_ready (lq_in_ready),
      .in_data  ({lq_push_cache, hit_line, lq_push_desc}),
      .out_valid(lq_valid),
      .out_ready(dsp_lq_take),
      .out_data ({lq_cache, lq_line, lq_desc}),
      .count    (lq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      lk_phase <= LK_EMPTY;
      lk_desc <= {DSC_W{1'b0}};
      lk_hitv <= {SK_WAYS{1'b0}};
      lk_freev <= {SK_WAYS{1'b0}};
      lk_validv <= {SK_WAYS{1'b0}};
      lk_inst <= 1'b0;
      lk_flt <= 1'b0;
      lk_snap_done <= 1'b0;
      snap_pending <= 4'd0;
    end else begin
      run_q <= 1'b1;

      // Step the lookup phase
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

      // Sample the set at acceptance and at every retry, and follow a command's map change
      if (dsc_take || lk_phase == LK_REREAD) begin
        lk_hitv <= probe_hitv;
        lk_freev <= ln_probe_free;
        lk_validv <= ln_probe_valid;
        lk_inst <= probe_map_hit ? cmd_map_installed : map_installed;
        lk_flt <= probe_map_hit ? cmd_map_faulted : map_faulted;
        lk_snap_done <= 1'b0;
      end else begin
        if (lk_map_hit) begin
          lk_inst <= cmd_map_installed;
          lk_flt  <= cmd_map_faulted;
        end
        if (lk_snap_req && lk_sn_take) begin
          lk_snap_done <= 1'b1;
        end
      end

      // Count snapshots not yet handed to the memory side
      snap_pending <= snap_pending + {3'd0, dsp_sn_take} - {3'd0, wr_snap_take} -
          {3'd0, seq_snap_fail};
    end
  end

endmodule
