// Ingress sequence unit checker

module sk_seq_ing_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       op_take,
    input logic [1:0] op,
    input logic       cp_go,
    input logic [7:0] cp_line,
    input logic       cp_held,
    input logic       kill_any,
    input logic       hit_s4,
    input logic       hit_s5,
    input logic [2:0] cq_count,
    input logic [2:0] cq_issued,
    input logic       unc_valid,
    input logic       unc_held,
    input logic       scrub_go,
    input logic       cv_valid,
    input logic       cv_ok,
    input logic       cv_fault,
    input logic       rel_valid,
    input logic [7:0] rel_line,
    input logic       res_valid,
    input logic       snap_fail,
    input logic       snap_unc,
    input logic [2:0] credit_used,
    input logic       wr_valid,
    input logic       wr_ready,
    input logic [1:0] wr_kind,
    input logic [7:0] wr_line,
    input logic       ram_wr,
    input logic [7:0] ram_wr_line,
    input logic       rd_en,
    input logic [7:0] rd_line,
    input logic       lim_wr,
    input logic [7:0] lim_wr_line,
    input logic       lim_rd_en,
    input logic       v_s3,
    input logic       reads_s3,
    input logic       fwd_s3,
    input logic       cpath_s3,
    input logic [7:0] line_s3,
    input logic       fill_s4,
    input logic [7:0] line_s4,
    input logic       hard_evt,
    input logic       soft_evt,
    input logic       cm_accept,
    input logic       cm_bit,
    input logic       cm_ahead
);

  localparam logic [1:0] OP_PKT = 2'd0;
  localparam logic [1:0] OP_FILL = 2'd1;

  // Count cycles since reset, so that history terms look only at sampled cycles
  logic [2:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 3'd0;
    end else if (since_reset != 3'd7) begin
      since_reset <= since_reset + 3'd1;
    end
  end

  // Operations and commit-path requests take alternate cycles
  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) !(op_take && (cp_go || scrub_go)));

  a_op_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) op_take |=> !op_take);

  a_fill_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_take && op == OP_FILL |=> !op_take ##1 !op_take ##1 !op_take);

  // Every issued request that is not taken back gets its verdict six cycles
  // later, and every operation its packet verdict five
  a_cv_rel :
  assert property (@(posedge clk) disable iff (!rst_n) cv_valid == rel_valid);

  a_cv_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_go ##1 !kill_any ##1 !kill_any ##1 !kill_any ##1 !hit_s4 ##1 !hit_s5 |=>
      rel_valid && rel_line == $past(
      cp_line, 6
  ));

  a_cv_only :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid && since_reset == 3'd7 |-> $past(
      cp_go, 6
  ));

  // Commits of a held line never issue, and the queue counts stay in range
  a_held_issue :
  assert property (@(posedge clk) disable iff (!rst_n) cp_go |-> !cp_held);

  a_cq_range :
  assert property (@(posedge clk) disable iff (!rst_n) cq_issued <= cq_count && cq_count <= 3'd4);

  a_unc_held :
  assert property (@(posedge clk) disable iff (!rst_n) unc_valid |-> unc_held);

  // A commit refused for a fault is never also accepted
  a_fault_refused :
  assert property (@(posedge clk) disable iff (!rst_n) cv_valid && cv_fault |-> !cv_ok);

  a_res_timing :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset == 3'd7 |-> res_valid == $past(
      op_take && op == OP_PKT, 5
  ));

  // An uncorrectable snapshot read always loses the snapshot
  a_snap_unc_lost :
  assert property (@(posedge clk) disable iff (!rst_n) snap_unc |-> snap_fail);

  // Write queue credits and a held request
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used <= 3'd4);

  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_kind
  ) && $stable(
      wr_line
  ));

  // A read of the row being written gets its data from the forwarding path,
  // unless the request is taken back before stage 3
  a_collision_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr && rd_en && ram_wr_line == rd_line |-> ##2 (!v_s3 || !reads_s3 || fwd_s3));

  a_lim_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(lim_wr && lim_rd_en));

  // A commit-path request never reads a line one cycle behind its fill
  a_fill_then_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(v_s3 && cpath_s3 && fill_s4 && line_s3 == line_s4));

  // At most one event a cycle
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(hard_evt && soft_evt));

  // An accepted commit behind the top never finds its bit set
  a_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n) cm_accept && !cm_ahead |-> !cm_bit);

endmodule

bind sk_seq_ing sk_seq_ing_sva u_sk_seq_ing_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .op_take    (op_take),
    .op         (ctl_sq_op),
    .cp_go      (cp_go),
    .cp_line    (cp_line),
    .cp_held    (held[cp_line]),
    .kill_any   (kill_any),
    .hit_s4     (rf_hit_s4),
    .hit_s5     (rf_hit_s5),
    .cq_count   (cq_count),
    .cq_issued  (cq_issued),
    .unc_valid  (seq_cm_unc_valid),
    .unc_held   (held[seq_cm_unc_line]),
    .scrub_go   (scrub_go),
    .cv_valid   (seq_cv_valid),
    .cv_ok      (seq_cv_ok),
    .cv_fault   (seq_cv_fault),
    .rel_valid  (seq_rel_valid),
    .rel_line   (seq_rel_line),
    .res_valid  (seq_res_valid),
    .snap_fail  (seq_snap_fail),
    .snap_unc   (seq_snap_unc),
    .credit_used(credit_used),
    .wr_valid   (seq_wr_valid),
    .wr_ready   (mem_wr_ready),
    .wr_kind    (seq_wr_kind),
    .wr_line    (seq_wr_line),
    .ram_wr     (ram_wr),
    .ram_wr_line(h0_line),
    .rd_en      (rd_en),
    .rd_line    (line_s1),
    .lim_wr     (lim_wr_s5),
    .lim_wr_line(line_s5),
    .lim_rd_en  (lim_rd_en),
    .v_s3       (v_s3),
    .reads_s3   (reads_s3),
    .fwd_s3     (fwd_s3),
    .cpath_s3   ((kind_s3 == 3'd4) || (kind_s3 == 3'd6)),
    .line_s3    (line_s3),
    .fill_s4    (v_s4 && is_fill_s4),
    .line_s4    (line_s4),
    .hard_evt   (hard_out_s5),
    .soft_evt   (soft_evt_s5),
    .cm_accept  (cm_accept),
    .cm_bit     (cm_bit),
    .cm_ahead   (cm_ahead)
);
