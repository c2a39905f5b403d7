// SA cache refetch slots

module sk_sac_refetch #(
    parameter DIRECTION = 0,
    parameter DSC_W     = 84
) (
    input wire clk,
    input wire rst_n,

    // Uncorrectable read at dispatch
    input wire       dsp_unc_valid,
    input wire [7:0] dsp_unc_line,
    input wire       unc_dirty,
    input wire       unc_bad,

    // Uncorrectable read at a commit
    input  wire       seq_cm_unc_valid,
    input  wire [7:0] seq_cm_unc_line,
    output reg  [7:0] cu_line,
    input  wire       cu_dirty,
    input  wire       cu_bad,
    output wire       cm_flt_valid,

    // Commit verdicts
    input wire       seq_rel_valid,
    input wire [7:0] seq_rel_line,
    input wire       seq_cv_ok,

    // Refetch start
    output wire        rf_start_valid,
    output wire [ 7:0] rf_start_line,
    input  wire [11:0] rf_start_sa,

    // Dispatch faults
    input wire       dsp_flt_valid,
    input wire [7:0] dsp_flt_line,

    // Descriptors re-parked at dispatch
    input wire             dsp_rpk_valid,
    input wire [      7:0] dsp_rpk_line,
    input wire [DSC_W-1:0] dsp_rpk_desc,

    // Cache hits through the lookup queue
    input wire lk_count,
    input wire dsp_lq_take,
    input wire lq_cache,
    input wire dsp_rp_read,

    // Fill request
    output wire        rf_fill_req,
    output wire [11:0] rf_fill_sa,
    output wire [ 7:0] rf_fill_line,
    input  wire        cmd_fill_req,
    input  wire        snap_clear,
    input  wire        mem_fill_ready,

    // Room for the refetches that reads at dispatch can still start
    output reg         rf_room,

    // Fill done
    input  wire       dsp_fd_take,
    input  wire [7:0] mem_fd_line,
    input  wire       fd_refetch,
    output wire       fd_spoiled,
    input  wire       fd_good,
    input  wire       fd_take_bad,

    // Lease writes to drop
    input  wire       seq_renew_valid,
    input  wire [7:0] seq_renew_line,
    input  wire       seq_wr_valid,
    input  wire [1:0] seq_wr_kind,
    input  wire [7:0] seq_wr_line,
    output wire       ctl_wr_swallow,

    // Replay of the re-parked descriptors
    output wire             fr_valid,
    input  wire             dsp_fr_take,
    output wire [      7:0] fr_line,
    input  wire             fr_drop,
    input  wire             fr_drop_flt,
    output reg  [DSC_W-1:0] fr_desc,
    output wire             rf_push,
    output wire [      7:0] rf_push_line,

    // Commit holds, ingress only
    output reg       rf_hold_valid,
    output reg [7:0] rf_hold_line,
    output reg       rf_fault_valid,
    output reg [7:0] rf_fault_line,

    // Monitor points
    output reg        mon_rf_start,
    output reg [11:0] mon_rf_sa
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  // Refetch slots. Each holds one line from the uncorrectable read to the end of its
  // replay, with the descriptors re-parked at dispatch in a short queue of its own. A slot
  // needs a fill slot only for its read, so there are RF_GUARD slots beyond the fill slots.
  // A context read reports its error RF_REPORT cycles after dispatch admits it, at most
  // every other cycle. Dispatch reads freely while RF_GUARD slots are free, which covers
  // four reads in flight and one commit, and one read at a time while two are free.
  localparam RF_GUARD = 5;
  localparam RF_REPORT = 5;
  localparam RF_SLOTS = SK_FILL_SLOTS + RF_GUARD;
  localparam RF_SLOT_W = 4;
  localparam RF_DEPTH = 8;
  localparam RF_PTR_W = 3;
  localparam RF_ADDR_W = RF_SLOT_W + RF_PTR_W;
  localparam RF_FREE_W = 4;
  localparam [RF_FREE_W-1:0] RF_GUARD_COUNT = RF_GUARD;
  localparam [RF_FREE_W-1:0] RF_SINGLE_COUNT = 2;
  localparam [2:0] RF_IDLE = 3'd0;
  localparam [2:0] RF_FETCH = 3'd1;
  localparam [2:0] RF_WAIT = 3'd2;
  localparam [2:0] RF_FRONT = 3'd3;
  localparam [2:0] RF_RELEASE = 3'd4;

  reg  [          2:0] rf_phase         [0:RF_SLOTS-1];
  reg  [SK_LINE_W-1:0] rf_line          [0:RF_SLOTS-1];
  reg  [  SK_SA_W-1:0] rf_sa            [0:RF_SLOTS-1];
  reg  [          2:0] rf_lq_wait       [0:RF_SLOTS-1];
  reg  [          2:0] rf_settle        [0:RF_SLOTS-1];
  reg  [          3:0] rf_swallow       [0:RF_SLOTS-1];
  reg  [ RF_PTR_W-1:0] rf_wp            [0:RF_SLOTS-1];
  reg  [ RF_PTR_W-1:0] rf_rp            [0:RF_SLOTS-1];
  reg  [   RF_PTR_W:0] rf_count         [0:RF_SLOTS-1];
  reg  [ RF_SLOTS-1:0] rf_spoiled;
  reg  [          2:0] lq_hits;
  reg                  cu_pend;
  reg                  df_pend;
  reg  [SK_LINE_W-1:0] df_line;
  reg                  rd_pend;
  reg  [RF_SLOT_W-1:0] rd_slot;
  reg                  hd_valid;
  reg  [RF_SLOT_W-1:0] hd_slot;
  reg  [    DSC_W-1:0] hd_desc;

  reg  [ RF_SLOTS-1:0] rf_active;
  reg  [ RF_SLOTS-1:0] rf_free;
  reg  [ RF_SLOTS-1:0] rf_unc_match;
  reg  [ RF_SLOTS-1:0] rf_cu_match;
  reg  [ RF_SLOTS-1:0] rf_cu_waiting;
  reg  [ RF_SLOTS-1:0] rf_rpk_match;
  reg  [ RF_SLOTS-1:0] rf_fd_match;
  reg  [ RF_SLOTS-1:0] rf_wr_match;
  reg  [ RF_SLOTS-1:0] rf_front_ready;
  reg  [ RF_SLOTS-1:0] rf_out;
  reg  [ RF_SLOTS-1:0] rf_fetch_ready;
  reg  [ RF_SLOTS-1:0] rf_release_ready;
  reg  [RF_SLOT_W-1:0] rf_new_slot;
  reg  [RF_SLOT_W-1:0] rf_fr_slot;
  reg  [RF_SLOT_W-1:0] rf_fetch_slot;
  reg  [RF_SLOT_W-1:0] rf_rel_slot;
  reg  [RF_SLOT_W-1:0] rf_rpk_slot;
  reg  [RF_FREE_W-1:0] rf_free_count;
  reg  [RF_REPORT-1:0] read_recent;
  wire                 read_now;
  wire [          2:0] lq_hits_next;
  wire                 dsp_start;
  wire                 cu_go;
  wire                 cu_clean;
  wire                 cu_start;
  wire                 cu_take;
  wire                 cu_fault;
  wire                 df_go;
  wire                 rf_fill_take;
  wire                 rf_fd_take;
  wire                 rf_fd_fail;
  wire                 rd_go;
  wire [RF_SLOT_W-1:0] rpk_slot;
  wire [RF_SLOT_W-1:0] out_slot;
  wire [    DSC_W-1:0] rd_data;
  wire [    DSC_W-1:0] fr_raw;

  // Refetch slot views
  always @(*) begin : p_rf_views
    integer k;
    rf_new_slot = {RF_SLOT_W{1'b0}};
    rf_fr_slot = {RF_SLOT_W{1'b0}};
    rf_fetch_slot = {RF_SLOT_W{1'b0}};
    rf_rel_slot = {RF_SLOT_W{1'b0}};
    rf_rpk_slot = {RF_SLOT_W{1'b0}};
    rf_free_count = {RF_FREE_W{1'b0}};
    for (k = RF_SLOTS - 1; k >= 0; k = k - 1) begin
      rf_active[k] = (rf_phase[k] != RF_IDLE);
      rf_free[k] = !rf_active[k];
      rf_unc_match[k] = rf_active[k] && (rf_line[k] == dsp_unc_line);
      rf_cu_match[k] = rf_active[k] && (rf_line[k] == cu_line);
      rf_cu_waiting[k] = rf_cu_match[k] && ((rf_phase[k] == RF_FETCH) || (rf_phase[k] == RF_WAIT));
      rf_rpk_match[k] = rf_active[k] && (rf_line[k] == dsp_rpk_line);
      rf_fd_match[k] = (rf_phase[k] == RF_WAIT) && (rf_line[k] == mem_fd_line);
      rf_fetch_ready[k] = (rf_phase[k] == RF_FETCH);
      rf_front_ready[k] = (rf_phase[k] == RF_FRONT) && (rf_lq_wait[k] == 3'd0) &&
          (rf_settle[k] == 3'd0) && (rf_count[k] != {(RF_PTR_W + 1) {1'b0}});
      rf_out[k] = (rd_pend || hd_valid) && (out_slot == k[RF_SLOT_W-1:0]);
      rf_release_ready[k] = (rf_phase[k] == RF_RELEASE) && (rf_swallow[k] == 4'd0);
      rf_free_count = rf_free_count + {{(RF_FREE_W - 1) {1'b0}}, rf_free[k]};
      if (rf_free[k]) begin
        rf_new_slot = k[RF_SLOT_W-1:0];
      end
      if (rf_front_ready[k]) begin
        rf_fr_slot = k[RF_SLOT_W-1:0];
      end
      if (rf_fetch_ready[k]) begin
        rf_fetch_slot = k[RF_SLOT_W-1:0];
      end
      if (rf_release_ready[k]) begin
        rf_rel_slot = k[RF_SLOT_W-1:0];
      end
      if (rf_rpk_match[k]) begin
        rf_rpk_slot = k[RF_SLOT_W-1:0];
      end
    end
  end

  // Start a refetch for an uncorrectable read at dispatch on a clean line. The guard keeps a
  // slot free for it. A line that is still replaying its own refetch faults, and so does a
  // line whose commit is accepted in this cycle, because that makes it dirty.
  assign dsp_start = dsp_unc_valid && !unc_dirty && !unc_bad &&
      !(seq_rel_valid && seq_cv_ok && seq_rel_line == dsp_unc_line) && !(|rf_unc_match) &&
      (|rf_free);

  // A commit's uncorrectable read is taken in a cycle without a dispatch start or a failed
  // refetch. A line whose refetch has not yet been filled needs nothing more. A clean line
  // that finds every slot busy keeps its report until one frees.
  assign cu_go = cu_pend && !dsp_unc_valid && !(rf_fd_take && !fd_good);
  assign cu_clean = !(|rf_cu_match) && !cu_dirty && !cu_bad &&
      !(seq_rel_valid && seq_cv_ok && seq_rel_line == cu_line);
  assign cu_start = cu_go && cu_clean && (|rf_free);
  assign cu_take = cu_go && (!cu_clean || (|rf_free));
  assign cu_fault = cu_take && !(|rf_cu_waiting) && !cu_start;
  assign cm_flt_valid = cu_fault && !cu_bad;

  assign rf_start_valid = dsp_start || cu_start;
  assign rf_start_line = dsp_start ? dsp_unc_line : cu_line;

  // An ingress fault at dispatch refuses the commits still in flight on the line. It is
  // passed on in a cycle without another fault report.
  assign df_go = df_pend && !rf_fd_fail && !cu_fault;

  // Fill done of a refetch. A refetch that saw a commit land while it ran fails like an
  // error.
  assign fd_spoiled = fd_refetch && (|(rf_fd_match & rf_spoiled));
  assign rf_fd_take = dsp_fd_take && fd_refetch;
  assign rf_fd_fail = rf_fd_take && !fd_good;

  // Fill requests yield to a command's refill
  assign rf_fill_req = (|rf_fetch_ready) && !cmd_fill_req && snap_clear;
  assign rf_fill_take = rf_fill_req && mem_fill_ready;
  assign rf_fill_sa = rf_sa[rf_fetch_slot];
  assign rf_fill_line = rf_line[rf_fetch_slot];

  // Drop the lease writes of the refetch's own fill, and the renewals asked for by
  // packets read after the error
  always @(*) begin : p_wr_match
    integer k;
    for (k = 0; k < RF_SLOTS; k = k + 1) begin
      rf_wr_match[k] = rf_active[k] && (rf_line[k] == seq_wr_line) && (rf_swallow[k] != 4'd0);
    end
  end

  assign ctl_wr_swallow = seq_wr_valid && (seq_wr_kind == SAC_WR_LEASE) && (|rf_wr_match);

  // Read the re-parked descriptors of the first ready slot one at a time into the head.
  // Dispatch takes at most every other cycle, so a read after each take keeps up.
  assign rd_go = (|rf_front_ready) && !rd_pend && !hd_valid;
  assign out_slot = hd_valid ? hd_slot : rd_slot;
  assign rpk_slot = (rf_start_valid && rf_start_line == dsp_rpk_line) ? rf_new_slot : rf_rpk_slot;

  sk_ram_1r1w #(
      .DEPTH (RF_SLOTS * RF_DEPTH),
      .WIDTH (DSC_W),
      .ADDR_W(RF_ADDR_W)
  ) u_front_ram (
      .clk    (clk),
      .wr_en  (dsp_rpk_valid),
      .wr_addr({rpk_slot, rf_wp[rpk_slot]}),
      .wr_data(dsp_rpk_desc),
      .rd_en  (rd_go),
      .rd_addr({rf_fr_slot, rf_rp[rf_fr_slot]}),
      .rd_data(rd_data)
  );

  // Replay the head, as a drop when the refetch failed. Drops release their line count at
  // once.
  assign fr_valid = rd_pend || hd_valid;
  assign fr_line = rf_line[out_slot];
  assign fr_raw = hd_valid ? hd_desc : rd_data;

  always @(*) begin
    fr_desc = fr_raw;
    if (fr_drop) begin
      fr_desc[SAC_DSC_KIND_LSB+:2] = SK_KIND_DROP;
      fr_desc[SAC_DSC_RSN_LSB+:8]  = fr_drop_flt ? SK_RSN_SA_FAULTED : SK_RSN_CTX_INVALID;
    end
  end

  // Hand the line to the park list walker once its re-parked descriptors are out
  assign rf_push = (|rf_release_ready) && !(fd_take_bad && !fd_refetch);
  assign rf_push_line = rf_line[rf_rel_slot];

  // Context reads admitted at dispatch, counted whether or not they can start a refetch
  assign read_now = (dsp_lq_take && lq_cache) || dsp_rp_read;

  // Cache hits waiting in the lookup queue
  assign lq_hits_next = lq_hits + {2'd0, lk_count} - {2'd0, dsp_lq_take && lq_cache};

  // Hold the head until dispatch takes it
  always @(posedge clk) begin
    if (rd_pend && !dsp_fr_take) begin
      hd_desc <= rd_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin : p_rf
    integer k;
    if (!rst_n) begin
      for (k = 0; k < RF_SLOTS; k = k + 1) begin
        rf_phase[k] <= RF_IDLE;
        rf_line[k] <= {SK_LINE_W{1'b0}};
        rf_sa[k] <= {SK_SA_W{1'b0}};
        rf_lq_wait[k] <= 3'd0;
        rf_settle[k] <= 3'd0;
        rf_swallow[k] <= 4'd0;
        rf_wp[k] <= {RF_PTR_W{1'b0}};
        rf_rp[k] <= {RF_PTR_W{1'b0}};
        rf_count[k] <= {(RF_PTR_W + 1) {1'b0}};
      end
      rf_spoiled <= {RF_SLOTS{1'b0}};
      lq_hits <= 3'd0;
      cu_pend <= 1'b0;
      cu_line <= {SK_LINE_W{1'b0}};
      df_pend <= 1'b0;
      df_line <= {SK_LINE_W{1'b0}};
      rf_hold_valid <= 1'b0;
      rf_hold_line <= {SK_LINE_W{1'b0}};
      rf_fault_valid <= 1'b0;
      rf_fault_line <= {SK_LINE_W{1'b0}};
      mon_rf_start <= 1'b0;
      mon_rf_sa <= {SK_SA_W{1'b0}};
      rd_pend <= 1'b0;
      rd_slot <= {RF_SLOT_W{1'b0}};
      hd_valid <= 1'b0;
      hd_slot <= {RF_SLOT_W{1'b0}};
      rf_room <= 1'b1;
      read_recent <= {RF_REPORT{1'b0}};
    end else begin
      lq_hits <= lq_hits_next;

      // Let dispatch read freely, one read at a time, or not at all
      read_recent <= {read_recent[RF_REPORT-2:0], read_now};
      rf_room <= (rf_free_count >= RF_GUARD_COUNT) ||
          ((rf_free_count >= RF_SINGLE_COUNT) && !read_now && (read_recent == {RF_REPORT{1'b0}}));

      // Step the head
      rd_pend <= rd_go;
      if (rd_go) begin
        rd_slot <= rf_fr_slot;
      end
      if (rd_pend && !dsp_fr_take) begin
        hd_valid <= 1'b1;
        hd_slot  <= rd_slot;
      end else if (dsp_fr_take) begin
        hd_valid <= 1'b0;
      end

      // Hold a commit's report until it is taken
      if (seq_cm_unc_valid) begin
        cu_pend <= 1'b1;
        cu_line <= seq_cm_unc_line;
      end else if (cu_take) begin
        cu_pend <= 1'b0;
      end

      if (dsp_flt_valid && (DIRECTION != 0)) begin
        df_pend <= 1'b1;
        df_line <= dsp_flt_line;
      end else if (df_go) begin
        df_pend <= 1'b0;
      end

      // Tell the sequence unit about a start and a failure
      rf_hold_valid <= rf_start_valid;
      rf_hold_line <= rf_start_line;
      rf_fault_valid <= rf_fd_fail || cu_fault || df_go;
      rf_fault_line <= rf_fd_fail ? mem_fd_line : (cu_fault ? cu_line : df_line);
      mon_rf_start <= rf_start_valid;
      mon_rf_sa <= rf_start_sa;

      for (k = 0; k < RF_SLOTS; k = k + 1) begin
        // Step the slot
        case (rf_phase[k])
          RF_IDLE: begin
            if (rf_start_valid && rf_new_slot == k[RF_SLOT_W-1:0]) begin
              rf_phase[k] <= RF_FETCH;
              rf_line[k] <= rf_start_line;
              rf_sa[k] <= rf_start_sa;
              rf_spoiled[k] <= 1'b0;
              rf_lq_wait[k] <= lq_hits_next;
              rf_settle[k] <= 3'd5;
              rf_swallow[k] <= 4'd0;
            end
          end
          RF_FETCH: begin
            if (rf_fill_take && rf_fetch_slot == k[RF_SLOT_W-1:0]) begin
              rf_phase[k] <= RF_WAIT;
            end
          end
          RF_WAIT: begin
            if (rf_fd_take && rf_fd_match[k]) begin
              rf_phase[k] <= RF_FRONT;
            end
          end
          RF_FRONT: begin
            if (rf_lq_wait[k] == 3'd0 && rf_settle[k] == 3'd0 &&
                rf_count[k] == {(RF_PTR_W + 1) {1'b0}} && !rf_out[k]) begin
              rf_phase[k] <= RF_RELEASE;
            end
          end
          default: begin
            if (rf_push && rf_rel_slot == k[RF_SLOT_W-1:0]) begin
              rf_phase[k] <= RF_IDLE;
            end
          end
        endcase

        // Wait for the lookup results of the line taken before the start, and for
        // their way through dispatch
        if (rf_active[k]) begin
          if (dsp_lq_take && lq_cache) begin
            if (rf_lq_wait[k] != 3'd0) begin
              rf_lq_wait[k] <= rf_lq_wait[k] - 3'd1;
              rf_settle[k]  <= 3'd5;
            end
          end else if (rf_settle[k] != 3'd0) begin
            rf_settle[k] <= rf_settle[k] - 3'd1;
          end
        end

        // Count the lease writes to drop. The ingress sequence unit sends none for a
        // refetch.
        if (rf_active[k]) begin
          rf_swallow[k] <= rf_swallow[k] +
              {3'd0, seq_renew_valid && seq_renew_line == rf_line[k] &&
                     (rf_phase[k] == RF_FETCH || rf_phase[k] == RF_WAIT)} +
              {3'd0, (DIRECTION == 0) && rf_fd_take && rf_fd_match[k] && fd_good} -
              {3'd0, ctl_wr_swallow && rf_wr_match[k]};
        end

        // A commit that lands before the fill makes the line dirty after all
        if (seq_rel_valid && seq_cv_ok && seq_rel_line == rf_line[k] &&
            (rf_phase[k] == RF_FETCH || rf_phase[k] == RF_WAIT)) begin
          rf_spoiled[k] <= 1'b1;
        end

        // Re-parked descriptor queue, emptied when the slot is released
        if (rf_push && rf_rel_slot == k[RF_SLOT_W-1:0]) begin
          rf_wp[k] <= {RF_PTR_W{1'b0}};
          rf_rp[k] <= {RF_PTR_W{1'b0}};
        end
        if (dsp_rpk_valid && rpk_slot == k[RF_SLOT_W-1:0]) begin
          rf_wp[k] <= rf_wp[k] + 1'b1;
        end
        if (rd_go && rf_fr_slot == k[RF_SLOT_W-1:0]) begin
          rf_rp[k] <= rf_rp[k] + 1'b1;
        end
        rf_count[k] <= rf_count[k] +
            {{RF_PTR_W{1'b0}}, dsp_rpk_valid && rpk_slot == k[RF_SLOT_W-1:0]} -
            {{RF_PTR_W{1'b0}}, rd_go && rf_fr_slot == k[RF_SLOT_W-1:0]};
      end
    end
  end

endmodule
