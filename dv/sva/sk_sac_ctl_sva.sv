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
    input logic        fd_take,
    input logic [ 1:0] fd_state,
    input logic        job_valid,
    input logic        job_ready,
    input logic [ 7:0] job_handle,
    input logic [63:0] job_seq,
    input logic [ 1:0] job_kind,
    input logic        fill_valid,
    input logic        fill_ready,
    input logic [19:0] fill_data,
    input logic        dsc_valid,
    input logic        dsc_ready,
    input logic        cmd_done,
    input logic        sq_valid,
    input logic [ 3:0] snap_pending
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

  // A fill completes only on a filling line
  a_fill_done_line :
  assert property (@(posedge clk) disable iff (!rst_n) fd_take |-> fd_state == 2'd1);

  // Handshakes hold until taken
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(job_handle) && $stable(job_seq) &&
                                  $stable(job_kind));

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && !fill_ready |=> fill_valid && $stable(fill_data));

  // Lookup accepts at most every other cycle
  a_dsc_rate :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_valid && dsc_ready |=> !dsc_ready);

  // Sequence operations are two cycles apart, which the forwarding relies on
  a_sq_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) sq_valid |=> !sq_valid);

  a_snap_count :
  assert property (@(posedge clk) disable iff (!rst_n) snap_pending <= 4'd8);

  // Command completion is a single-cycle pulse
  a_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |=> !cmd_done);

endmodule

bind sk_sac_ctl sk_sac_ctl_sva u_sk_sac_ctl_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .rel_valid   (dsp_rel_valid),
    .rel_dcnt    (ln_dcnt[dsp_rel_line]),
    .pop_valid   (dsp_rp_take),
    .pop_pcnt    (ln_pcnt[rp_line]),
    .alloc       (lk_alloc),
    .alloc_valid (ln_valid[lk_line]),
    .alloc_state (ln_state[lk_line]),
    .alloc_dcnt  (ln_dcnt[lk_line]),
    .alloc_pcnt  (ln_pcnt[lk_line]),
    .alloc_busy  (ln_wr_busy[lk_line]),
    .fd_take     (dsp_fd_take),
    .fd_state    (ln_state[mem_fd_line]),
    .job_valid   (sac_job_valid),
    .job_ready   (sac_job_ready),
    .job_handle  (job_handle),
    .job_seq     (job_seq),
    .job_kind    (job_kind),
    .fill_valid  (ctl_fill_valid),
    .fill_ready  (mem_fill_ready),
    .fill_data   ({ctl_fill_sa, ctl_fill_line}),
    .dsc_valid   (frm_dsc_valid),
    .dsc_ready   (sac_dsc_ready),
    .cmd_done    (sac_cmd_done),
    .sq_valid    (ctl_sq_valid),
    .snap_pending(snap_pending)
);
