// SA cache line table

module sk_sac_lines #(
    parameter LINES = 256,
    parameter TAG_W = 6,
    parameter CNT_W = 9
) (
    input wire clk,
    input wire rst_n,

    // Set views
    input  wire [        5:0] lk_probe_set,
    output reg  [        3:0] ln_probe_valid,
    output reg  [4*TAG_W-1:0] ln_probe_tag,
    output reg  [        3:0] ln_probe_free,
    input  wire [        5:0] lk_set,
    output reg  [        3:0] ln_set_valid,
    output reg  [        3:0] ln_set_busy,
    output reg  [        3:0] ln_set_bad,
    output reg  [        3:0] ln_set_parked,
    output reg  [        3:0] ln_set_held,
    output reg  [4*TAG_W-1:0] ln_set_tag,
    input  wire [        5:0] cmd_set,
    output reg  [        3:0] ln_cmd_valid,
    output reg  [4*TAG_W-1:0] ln_cmd_tag,

    // Lookup
    input wire             lk_count,
    input wire             lk_park,
    input wire             lk_alloc,
    input wire [      7:0] lk_line,
    input wire [TAG_W-1:0] lk_tag,

    // Replay and dispatch
    input wire       dsp_rp_take,
    input wire [7:0] rp_line,
    input wire       rp_cache,
    input wire       rp_finish,
    input wire       rp_abandon,
    input wire       dsp_rel_valid,
    input wire [7:0] dsp_rel_line,
    input wire       dsp_dirty_valid,
    input wire [7:0] dsp_dirty_line,

    // Sequence unit
    input wire       seq_rel_valid,
    input wire [7:0] seq_rel_line,
    input wire       seq_cv_ok,
    input wire       seq_renew_valid,
    input wire [7:0] seq_renew_line,

    // Fill and write done
    input wire       fd_take_good,
    input wire       fd_take_bad,
    input wire [7:0] mem_fd_line,
    input wire       mem_fd_err,
    input wire       fd_spoiled,
    input wire       wd_first_lease,
    input wire       wd_lease,
    input wire [7:0] mem_wd_line,
    input wire       mem_wd_err,

    // Commands
    input wire       cmd_pin_valid,
    input wire       cmd_pin_hold,
    input wire [7:0] cmd_line,
    input wire       cmd_fill_take,
    input wire       cmd_drop_valid,
    input wire       cmd_free_valid,
    input wire       snap_clear,

    // Fault bus entries that mark the line of their SA
    input wire [ 4:0] flt_mark,
    input wire [59:0] flt_sa,

    // Refetch
    input wire       rf_start_valid,
    input wire [7:0] rf_start_line,
    input wire       rf_push,
    input wire [7:0] rf_push_line,
    input wire       dsp_fr_take,
    input wire       fr_drop,
    input wire [7:0] fr_line,

    // Table
    output reg  [      LINES-1:0] ln_valid,
    output wire [LINES*TAG_W-1:0] ln_tag_all,
    output wire [    LINES*2-1:0] ln_state_all,
    output wire [LINES*CNT_W-1:0] ln_dcnt_all,
    output wire [LINES*CNT_W-1:0] ln_pcnt_all,
    output reg  [      LINES-1:0] ln_bad,
    output reg  [      LINES-1:0] ln_drop,
    output reg  [      LINES-1:0] ln_drop_flt,
    output reg  [      LINES-1:0] ln_wr_busy,
    output reg  [      LINES-1:0] ln_dirty,
    output reg  [      LINES-1:0] ln_rf,

    // Per-line flags, decoded ahead of the line multiplexers
    output wire [      LINES-1:0] ln_idle,
    output wire [      LINES-1:0] ln_unused,
    output wire [      LINES-1:0] ln_unparked
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  reg [    TAG_W-1:0] ln_tag  [0:LINES-1];
  reg [          1:0] ln_state[0:LINES-1];
  reg [SAC_CNT_W-1:0] ln_dcnt [0:LINES-1];
  reg [SAC_CNT_W-1:0] ln_pcnt [0:LINES-1];
  wire [LINES-1:0] ln_free;

  // Read the four ways of the probed set and of the decided set. A line pinned by a
  // command is never a victim. The held flag leaves out the valid bit, because the lookup
  // reads it only on a valid hit.
  always @(*) begin : p_views
    integer w;
    reg [SK_LINE_W-1:0] line;
    for (w = 0; w < SK_WAYS; w = w + 1) begin
      line = {lk_probe_set, w[1:0]};
      ln_probe_valid[w] = ln_valid[line];
      ln_probe_tag[TAG_W*w+:TAG_W] = ln_tag[line];
      ln_probe_free[w] = !(cmd_pin_valid && cmd_line == line) && ln_free[line];

      line = {lk_set, w[1:0]};
      ln_set_valid[w] = ln_valid[line];
      ln_set_busy[w] = !ln_idle[line];
      ln_set_bad[w] = ln_bad[line];
      ln_set_parked[w] = !ln_unparked[line];
      ln_set_held[w] = cmd_pin_hold && (cmd_line == line);
      ln_set_tag[TAG_W*w+:TAG_W] = ln_tag[line];

      line = {cmd_set, w[1:0]};
      ln_cmd_valid[w] = ln_valid[line];
      ln_cmd_tag[TAG_W*w+:TAG_W] = ln_tag[line];
    end
  end

  // Per-line state
  genvar gw;
  generate
    for (gw = 0; gw < LINES; gw = gw + 1) begin : g_line
      wire ev_count = lk_count && (lk_line == gw);
      wire ev_park = lk_park && (lk_line == gw);
      wire ev_alloc = lk_alloc && (lk_line == gw);
      wire ev_pop = dsp_rp_take && (rp_line == gw);
      wire ev_pop_count = ev_pop && rp_cache;
      wire ev_rel = dsp_rel_valid && (dsp_rel_line == gw);
      wire ev_seq_rel = seq_rel_valid && (seq_rel_line == gw);
      wire ev_fd_good = fd_take_good && (mem_fd_line == gw);
      wire ev_fd_bad = fd_take_bad && (mem_fd_line == gw);
      wire ev_wd_first = wd_first_lease && (mem_wd_line == gw);
      wire ev_wd_lease = wd_lease && (mem_wd_line == gw);
      wire ev_finish = rp_finish && (rp_line == gw);
      wire ev_cmd_line = (cmd_line == gw);
      wire ev_refill = cmd_fill_take && ev_cmd_line;
      wire ev_drop = cmd_drop_valid && ev_cmd_line;
      reg ev_bad;
      wire ev_renew = seq_renew_valid && (seq_renew_line == gw);
      wire ev_cmd_free = cmd_free_valid && ev_cmd_line;
      wire ev_rf_start = rf_start_valid && (rf_start_line == gw);
      wire ev_rf_end = rf_push && (rf_push_line == gw);
      wire ev_fr_drop = dsp_fr_take && fr_drop && (fr_line == gw);
      wire ev_dirty = (dsp_dirty_valid && dsp_dirty_line == gw) ||
          (seq_rel_valid && seq_cv_ok && seq_rel_line == gw);
      // Reap a bad line only once every snapshot has reached the memory side, where the
      // write gate still finds the line marked
      wire reap = ln_valid[gw] && ln_bad[gw] && ln_idle[gw] && ln_unused[gw] &&
          ln_unparked[gw] && !ln_wr_busy[gw] && snap_clear && !ev_count && !ev_park;

      // Mark the line that holds the faulted SA from the next cycle on, which is the SA
      // of an allocation taking effect now
      localparam [SK_LINE_W-1:0] LINE = gw;
      wire alloc_now = ev_alloc && !ev_rf_start;
      wire next_valid = ln_valid[gw] || alloc_now;
      wire [TAG_W-1:0] next_tag = alloc_now ? lk_tag : ln_tag[gw];

      always @(*) begin : p_bad
        integer f;
        ev_bad = 1'b0;
        for (f = 0; f < SAC_FLT_SRC; f = f + 1) begin
          if (flt_mark[f] && next_valid &&
              (flt_sa[SK_SA_W*f+:SK_SA_W] == {next_tag, LINE[SK_LINE_W-1:2]})) begin
            ev_bad = 1'b1;
          end
        end
      end

      // Net count changes, so that each count takes one adder
      wire [1:0] dcnt_up = {1'b0, ev_count} + {1'b0, ev_pop_count};
      wire [1:0] dcnt_down = {1'b0, ev_rel} + {1'b0, ev_seq_rel} + {1'b0, ev_fr_drop};
      wire [2:0] dcnt_step = {1'b0, dcnt_up} - {1'b0, dcnt_down};
      wire pcnt_step = ev_park ^ ev_pop;

      assign ln_idle[gw] = (ln_state[gw] == SAC_LN_IDLE);
      assign ln_unused[gw] = (ln_dcnt[gw] == {SAC_CNT_W{1'b0}});
      assign ln_unparked[gw] = (ln_pcnt[gw] == {SAC_CNT_W{1'b0}});
      assign ln_free[gw] = !ln_valid[gw] ||
          (ln_idle[gw] && ln_unused[gw] && ln_unparked[gw] && !ln_wr_busy[gw]);

      assign ln_tag_all[TAG_W*gw+:TAG_W] = ln_tag[gw];
      assign ln_state_all[2*gw+:2] = ln_state[gw];
      assign ln_dcnt_all[CNT_W*gw+:CNT_W] = ln_dcnt[gw];
      assign ln_pcnt_all[CNT_W*gw+:CNT_W] = ln_pcnt[gw];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ln_valid[gw] <= 1'b0;
          ln_tag[gw] <= {TAG_W{1'b0}};
          ln_state[gw] <= SAC_LN_IDLE;
          ln_dcnt[gw] <= {SAC_CNT_W{1'b0}};
          ln_pcnt[gw] <= {SAC_CNT_W{1'b0}};
          ln_bad[gw] <= 1'b0;
          ln_drop[gw] <= 1'b0;
          ln_drop_flt[gw] <= 1'b0;
          ln_wr_busy[gw] <= 1'b0;
          ln_dirty[gw] <= 1'b0;
          ln_rf[gw] <= 1'b0;
        end else begin
          // Counts
          ln_dcnt[gw] <= ln_dcnt[gw] + {{(SAC_CNT_W - 3) {dcnt_step[2]}}, dcnt_step};
          if (pcnt_step) begin
            ln_pcnt[gw] <= ev_park ? ln_pcnt[gw] + 1'b1 : ln_pcnt[gw] - 1'b1;
          end

          // Line life cycle. A refetch keeps the line busy until its own replay starts.
          if (ev_rf_start) begin
            ln_state[gw] <= SAC_LN_FILLING;
            ln_rf[gw] <= 1'b1;
          end else if (ev_alloc) begin
            ln_valid[gw] <= 1'b1;
            ln_tag[gw] <= lk_tag;
            ln_state[gw] <= SAC_LN_FILLING;
            ln_bad[gw] <= 1'b0;
            ln_drop[gw] <= 1'b0;
            ln_drop_flt[gw] <= 1'b0;
          end else if (ev_fd_good) begin
            ln_state[gw] <= ln_rf[gw] ? SAC_LN_REPLAYING : SAC_LN_LEASING;
          end else if (ev_fd_bad) begin
            ln_state[gw] <= SAC_LN_REPLAYING;
            ln_drop[gw] <= 1'b1;
            ln_drop_flt[gw] <= mem_fd_err || fd_spoiled;
          end else if (ev_wd_first) begin
            ln_state[gw] <= SAC_LN_REPLAYING;
            if (mem_wd_err) begin
              ln_drop[gw] <= 1'b1;
              ln_drop_flt[gw] <= 1'b1;
            end
          end else if (ev_finish && !ln_rf[gw]) begin
            ln_state[gw] <= SAC_LN_IDLE;
            // A failed refetch can leave packets dispatched before its error, so the
            // line then stays as a faulted one until they are done
            if (ln_drop[gw] && !rp_abandon) begin
              if (ln_dcnt[gw] == {SAC_CNT_W{1'b0}}) begin
                ln_valid[gw] <= 1'b0;
              end else begin
                ln_bad[gw] <= 1'b1;
              end
            end
          end else if (ev_refill) begin
            ln_state[gw] <= SAC_LN_FILLING;
            ln_bad[gw] <= 1'b0;
            ln_drop[gw] <= 1'b0;
            ln_drop_flt[gw] <= 1'b0;
          end else if (ev_drop) begin
            ln_state[gw] <= SAC_LN_REPLAYING;
            ln_drop[gw] <= 1'b1;
            ln_drop_flt[gw] <= 1'b1;
          end else if (ev_cmd_free || reap) begin
            ln_valid[gw] <= 1'b0;
            ln_bad[gw]   <= 1'b0;
          end

          if (ev_bad) begin
            ln_bad[gw] <= 1'b1;
          end

          if (ev_rf_end) begin
            ln_rf[gw] <= 1'b0;
          end

          // Dirty from the first change to the mutable state
          if (ev_alloc || ev_refill) begin
            ln_dirty[gw] <= 1'b0;
          end else if (ev_dirty) begin
            ln_dirty[gw] <= 1'b1;
          end

          // Lease write in flight. A refetch sends none, and drops the renewals that
          // packets read after the error ask for.
          if ((ev_fd_good || ev_renew) && !ln_rf[gw]) begin
            ln_wr_busy[gw] <= 1'b1;
          end else if (ev_wd_lease) begin
            ln_wr_busy[gw] <= 1'b0;
          end
        end
      end
    end
  endgenerate

endmodule
