// SA cache lookup

// The lookup owns the descriptor under decision, the replacement trees and the count of
// victim snapshots that have not yet reached the memory side as writes.
module sk_sac_lookup #(
    parameter DSC_W      = 84,
    parameter WAIT_DEPTH = 8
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

    // Free lines, for the descriptors waiting for a way
    input  wire [255:0] ln_free_all,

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
    input  wire [ 4:0] flt_valid,
    input  wire [59:0] flt_sa,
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
  reg                     probe_flt_hit;
  reg                     lk_flt_hit;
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

  // Descriptors waiting for a way, oldest first
  localparam WAIT_W = $clog2(WAIT_DEPTH);
  localparam SETS = 1 << SK_SET_W;
  localparam [WAIT_DEPTH-1:0] WAIT_ONE = 1;

  reg     [ WAIT_DEPTH-1:0] wq_valid;
  reg     [ WAIT_DEPTH-1:0] wq_hit;
  reg     [      DSC_W-1:0] wq_desc       [0:WAIT_DEPTH-1];
  reg     [   SETS-1:0] set_free_q;
  reg                       wq_last;
  reg                       lk_from_wait;
  reg     [     WAIT_W-1:0] lk_wait_idx;
  reg     [ WAIT_DEPTH-1:0] wq_ready;
  reg     [ WAIT_DEPTH-1:0] wq_sa_match;
  reg     [ WAIT_DEPTH-1:0] wq_set_match;
  reg     [     WAIT_W-1:0] wq_pick;
  reg                       wq_push;
  reg                       wq_return;
  wire    [ WAIT_DEPTH-1:0] wq_tail;
  wire    [ WAIT_DEPTH-1:0] wq_shift;
  wire                      wq_full;
  wire                      wq_any_ready;
  wire                      wq_take;
  wire                      wq_pop;
  wire    [    SK_SA_W-1:0] wq_pick_sa;
  wire                      lk_wait_needed;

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
  assign lk_query_sa = (lk_phase == LK_REREAD) ? lk_sa : (wq_take ? wq_pick_sa : frm_dsc_sa);
  assign probe_map_hit = cmd_map_valid && (cmd_sa == lk_query_sa);
  assign lk_map_hit = cmd_map_valid && (cmd_sa == lk_sa);

  // Follow faults of the SA being sampled or decided, which win over a command's map change
  always @(*) begin : p_flt_hit
    integer f;
    probe_flt_hit = 1'b0;
    lk_flt_hit = 1'b0;
    for (f = 0; f < SAC_FLT_SRC; f = f + 1) begin
      if (flt_valid[f] && (flt_sa[SK_SA_W*f+:SK_SA_W] == lk_query_sa)) begin
        probe_flt_hit = 1'b1;
      end
      if (flt_valid[f] && (flt_sa[SK_SA_W*f+:SK_SA_W] == lk_sa)) begin
        lk_flt_hit = 1'b1;
      end
    end
  end

  // Probe one set, for a new descriptor, a waiting one or a retry
  assign lk_probe_set = lk_query_sa[SK_SET_W-1:0];
  assign probe_tag = lk_query_sa[SK_SA_W-1:SK_SET_W];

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

  // Sets with a free way, a cycle late. A waiting descriptor that finds its way taken again
  // stays where it is.
  always @(posedge clk or negedge rst_n) begin : p_set_free
    integer set;
    if (!rst_n) begin
      set_free_q <= {SETS{1'b0}};
    end else begin
      for (set = 0; set < SETS; set = set + 1) begin
        set_free_q[set] <= |ln_free_all[SK_WAYS*set+:SK_WAYS];
      end
    end
  end

  // Take the oldest waiting descriptor whose set has a free way or whose SA has been
  // allocated since it joined. A descriptor never passes an older one of its SA.
  always @(*) begin : p_wait_views
    integer k;
    integer j;
    wq_pick = {WAIT_W{1'b0}};
    for (k = WAIT_DEPTH - 1; k >= 0; k = k - 1) begin
      wq_sa_match[k] = wq_valid[k] && (wq_desc[k][SAC_DSC_SA_LSB+:SK_SA_W] == lk_sa);
      wq_set_match[k] = wq_valid[k] && (wq_desc[k][SAC_DSC_SA_LSB+:SK_SET_W] == lk_set);
      wq_ready[k] = wq_valid[k] &&
          (set_free_q[wq_desc[k][SAC_DSC_SA_LSB+:SK_SET_W]] || wq_hit[k]);
      for (j = 0; j < k; j = j + 1) begin
        if (wq_valid[j] && (wq_desc[j][SAC_DSC_SA_LSB+:SK_SA_W] ==
                            wq_desc[k][SAC_DSC_SA_LSB+:SK_SA_W])) begin
          wq_ready[k] = 1'b0;
        end
      end
      if (wq_ready[k]) begin
        wq_pick = k[WAIT_W-1:0];
      end
    end
  end

  assign wq_full = wq_valid[WAIT_DEPTH-1];
  assign wq_any_ready = |wq_ready;
  assign wq_pick_sa = wq_desc[wq_pick][SAC_DSC_SA_LSB+:SK_SA_W];

  // Alternate between the wait queue and new descriptors while both are ready
  assign wq_take = run_q && (lk_phase == LK_EMPTY) && wq_any_ready && !wq_last;

  // A new descriptor waits behind any waiting one of its SA, and a miss behind any of its
  // set. A waiting descriptor that misses again with no free way returns to its place.
  assign lk_wait_needed = lk_process && !lk_from_wait &&
      ((|wq_sa_match) || (!lk_any_hit && ((|wq_set_match) || !(|lk_freev))));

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
    wq_push = 1'b0;
    wq_return = 1'b0;
    if (lk_phase == LK_DECIDE) begin
      if (lk_wait_needed) begin
        wq_push = 1'b1;
        lk_done = 1'b1;
      end else if (!lk_process) begin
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
      end else if (lk_any_hit) begin
        lk_reread = 1'b1;
      end else if (!(|lk_freev)) begin
        wq_return = 1'b1;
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
  // Take a new descriptor only while the wait queue has room for it
  assign sac_dsc_ready = run_q && (lk_phase == LK_EMPTY) && !wq_take && !wq_full;
  assign wq_pop = lk_from_wait && lk_done;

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
      wq_last <= 1'b0;
      lk_from_wait <= 1'b0;
      lk_wait_idx <= {WAIT_W{1'b0}};
    end else begin
      run_q <= 1'b1;

      // Step the lookup phase
      case (lk_phase)
        LK_EMPTY: begin
          if (wq_take) begin
            lk_desc  <= wq_desc[wq_pick];
            lk_phase <= LK_DECIDE;
          end else if (dsc_take) begin
            lk_desc  <= in_desc;
            lk_phase <= LK_DECIDE;
          end
        end
        LK_DECIDE: begin
          if (lk_done || wq_return) begin
            lk_phase <= LK_EMPTY;
          end else if (lk_reread) begin
            lk_phase <= LK_REREAD;
          end
        end
        default: begin
          lk_phase <= LK_DECIDE;
        end
      endcase

      // Note where the descriptor came from, and give new descriptors the next turn
      if (lk_phase == LK_EMPTY) begin
        wq_last <= wq_take;
      end
      if (wq_take) begin
        lk_from_wait <= 1'b1;
        lk_wait_idx  <= wq_pick;
      end else if (dsc_take) begin
        lk_from_wait <= 1'b0;
      end

      // Sample the set at acceptance and at every retry, and follow a command's map change
      if (dsc_take || wq_take || lk_phase == LK_REREAD) begin
        lk_hitv <= probe_hitv;
        lk_freev <= ln_probe_free;
        lk_validv <= ln_probe_valid;
        lk_inst <= !probe_flt_hit && (probe_map_hit ? cmd_map_installed : map_installed);
        lk_flt <= probe_flt_hit || (probe_map_hit ? cmd_map_faulted : map_faulted);
        lk_snap_done <= 1'b0;
      end else begin
        if (lk_flt_hit) begin
          lk_inst <= 1'b0;
          lk_flt  <= 1'b1;
        end else if (lk_map_hit) begin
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

  // Append at the tail, or close the gap behind a descriptor that has left
  assign wq_tail = {wq_valid[WAIT_DEPTH-2:0], 1'b1} & ~wq_valid;
  assign wq_shift = {WAIT_DEPTH{wq_pop}} & ~((WAIT_ONE << lk_wait_idx) - WAIT_ONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_valid <= {WAIT_DEPTH{1'b0}};
      wq_hit   <= {WAIT_DEPTH{1'b0}};
    end else if (wq_push) begin
      wq_valid <= wq_valid | wq_tail;
      wq_hit   <= wq_hit & ~wq_tail;
    end else if (wq_pop) begin
      wq_valid <= (wq_valid & ~wq_shift) | ({1'b0, wq_valid[WAIT_DEPTH-1:1]} & wq_shift);
      wq_hit <= (wq_hit & ~wq_shift) | ({1'b0, wq_hit[WAIT_DEPTH-1:1]} & wq_shift) |
          ({WAIT_DEPTH{lk_alloc}} & wq_sa_match & ~wq_shift) |
          ({1'b0, {(WAIT_DEPTH - 1) {lk_alloc}} & wq_sa_match[WAIT_DEPTH-1:1]} & wq_shift);
    end else if (wq_return) begin
      wq_hit[lk_wait_idx] <= 1'b0;
    end else if (lk_alloc) begin
      wq_hit <= wq_hit | wq_sa_match;
    end
  end

  genvar gk;
  generate
    for (gk = 0; gk < WAIT_DEPTH; gk = gk + 1) begin : g_wait
      wire [DSC_W-1:0] next_desc;

      if (gk == WAIT_DEPTH - 1) begin : g_last
        assign next_desc = lk_desc;
      end else begin : g_inner
        assign next_desc = wq_desc[gk+1];
      end

      always @(posedge clk) begin
        if (wq_push && wq_tail[gk]) begin
          wq_desc[gk] <= lk_desc;
        end else if (wq_shift[gk]) begin
          wq_desc[gk] <= next_desc;
        end
      end
    end
  endgenerate

endmodule
