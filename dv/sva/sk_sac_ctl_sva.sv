// SA cache control checker

module sk_sac_ctl_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        rel_valid,
    input logic [ 8:0] rel_dcnt,
    input logic        pop_valid,
    input logic [ 8:0] pop_pcnt,
    input logic        alloc,
    input logic        alloc_valid,
    input logic [ 1:0] alloc_state,
    input logic [ 8:0] alloc_dcnt,
    input logic [ 8:0] alloc_pcnt,
    input logic        alloc_busy,
    input logic        alloc_pinned,
    input logic        refill,
    input logic [ 1:0] refill_state,
    input logic [ 8:0] refill_dcnt,
    input logic        refill_busy,
    input logic        line_idle_unheld,
    input logic [ 8:0] line_pcnt,
    input logic        fd_take,
    input logic [ 1:0] fd_state,
    input logic        job_valid,
    input logic        job_ready,
    input logic [ 7:0] job_handle,
    input logic [63:0] job_seq,
    input logic [ 1:0] job_kind,
    input logic        cmd_done,
    input logic        sq_valid,
    input logic        rf_start,
    input logic        rf_start_refetching,
    input logic        rf_start_dirty,
    input logic        wr_swallow,
    input logic [ 1:0] wr_kind,
    input logic [  4:0] flt_mark,
    input logic [ 59:0] flt_sa,
    input logic [255:0] line_valid,
    input logic [255:0] line_bad,
    input logic [1535:0] line_tag,
    input logic [  7:0] alloc_line,
    input logic [  5:0] alloc_tag,
    input logic [  7:0] rf_start_line
);

  // Counts never underflow
  a_dcnt_release :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> rel_dcnt != 0);

  a_pcnt_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_pcnt != 0);

  // A victim has no packets, no fill, no lease write and no replay
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> !alloc_valid || (alloc_state == 2'd0 && alloc_dcnt == 0 && alloc_pcnt == 0 &&
                                 !alloc_busy));

  // A command's line is never a victim
  a_victim_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !alloc_pinned);

  // An install refills its line only once the dispatched packets and the lease write are done
  a_refill_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill |-> refill_state == 2'd0 && refill_dcnt == 0 && !refill_busy);

  // Descriptors stay parked only on a busy line or on a line an install holds
  a_parked_busy :
  assert property (@(posedge clk) disable iff (!rst_n) line_idle_unheld |-> line_pcnt == 0);

  // A fill completes only on a filling line
  a_fill_done_line :
  assert property (@(posedge clk) disable iff (!rst_n) fd_take |-> fd_state == 2'd1);

  // Handshakes hold until taken
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(job_handle) && $stable(job_seq) &&
                                  $stable(job_kind));

  // Sequence operations are two cycles apart, which the forwarding relies on
  a_sq_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sq_valid |=> !sq_valid);

  // A refetch starts only on a clean line that is not refetching already
  a_rf_start_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rf_start |-> !rf_start_refetching && !rf_start_dirty);

  // Only lease writes are dropped
  a_rf_swallow_lease :
  assert property (@(posedge clk) disable iff (!rst_n) wr_swallow |-> wr_kind == 2'd0);

  // A fault marks the line of its SA, counting an allocation for the SA in the same cycle
  for (genvar f = 0; f < 5; f++) begin : g_flt
    for (genvar w = 0; w < 4; w++) begin : g_way
      wire [7:0] line = {flt_sa[12*f+:6], 2'(w)};
      wire taken = alloc && alloc_line == line && !(rf_start && rf_start_line == line);
      wire holds = taken ? alloc_tag == flt_sa[12*f+6+:6] :
          line_valid[line] && line_tag[6*line+:6] == flt_sa[12*f+6+:6];
      logic marked_q;
      logic [7:0] line_q;

      // Register the expectation beside the line table, so both see the same cycle
      always_ff @(posedge clk) begin
        marked_q <= flt_mark[f] && holds;
        line_q   <= line;
      end

      a_fault_marks_line :
      assert property (@(posedge clk) disable iff (!rst_n) marked_q |-> line_bad[line_q]);
    end
  end

  // Command completion is a single-cycle pulse
  a_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |=> !cmd_done);

endmodule

bind sk_sac_ctl sk_sac_ctl_sva u_sk_sac_ctl_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rel_valid       (dsp_rel_valid),
    .rel_dcnt        (ln_dcnt[dsp_rel_line]),
    .pop_valid       (dsp_rp_take),
    .pop_pcnt        (ln_pcnt[rp_line]),
    .alloc           (lk_alloc),
    .alloc_valid     (ln_valid[lk_line]),
    .alloc_state     (ln_state[lk_line]),
    .alloc_dcnt      (ln_dcnt[lk_line]),
    .alloc_pcnt      (ln_pcnt[lk_line]),
    .alloc_busy      (ln_wr_busy[lk_line]),
    .alloc_pinned    (cmd_pin_valid && cmd_line == lk_line),
    .refill          (cmd_fill_take),
    .refill_state    (ln_state[cmd_line]),
    .refill_dcnt     (ln_dcnt[cmd_line]),
    .refill_busy     (ln_wr_busy[cmd_line]),
    .line_idle_unheld(ln_valid[lk_line] && ln_state[lk_line] == 2'd0 &&
                      !(cmd_pin_hold && cmd_line == lk_line)),
    .line_pcnt       (ln_pcnt[lk_line]),
    .fd_take         (dsp_fd_take),
    .fd_state        (ln_state[mem_fd_line]),
    .job_valid       (sac_job_valid),
    .job_ready       (sac_job_ready),
    .job_handle      (job_handle),
    .job_seq         (job_seq),
    .job_kind        (job_kind),
    .cmd_done        (sac_cmd_done),
    .sq_valid        (ctl_sq_valid),
    .rf_start        (rf_start_valid),
    .rf_start_refetching(ln_rf[rf_start_line]),
    .rf_start_dirty  (ln_dirty[rf_start_line]),
    .wr_swallow      (ctl_wr_swallow),
    .wr_kind         (seq_wr_kind),
    .flt_mark        (flt_mark),
    .flt_sa          (ctl_flt_sa),
    .line_valid      (ln_valid),
    .line_bad        (ln_bad),
    .line_tag        (ln_tag_all),
    .alloc_line      (lk_line),
    .alloc_tag       (lk_tag),
    .rf_start_line   (rf_start_line)
);
