// Sequence unit checker

module sk_seq_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        process,
    input logic [63:0] seq_old,
    input logic [63:0] seq_new,
    input logic        counted,
    input logic [63:0] seq_now,
    input logic [63:0] lease_now,
    input logic [ 3:0] credit_used,
    input logic        op_take,
    input logic        wr_valid,
    input logic        wr_ready,
    input logic [ 1:0] wr_kind,
    input logic [11:0] wr_sa,
    input logic [255:0] block,
    input logic [255:0] bump,
    input logic [255:0] pending,
    input logic        lease_err,
    input logic [ 7:0] lease_err_line,
    input logic        fill_take,
    input logic        snap_take,
    input logic [ 7:0] op_line,
    input logic        renew_valid,
    input logic [ 7:0] renew_line
);

  // Every number is one above the last on its line, so none repeats
  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n) process |-> seq_new == seq_old + 64'd1);

  // A number never passes the cached lease
  a_under_lease :
  assert property (@(posedge clk) disable iff (!rst_n) counted |-> seq_now <= lease_now);

  // Write queue credits
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used <= 4'd8);

  a_op_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) op_take |=> !op_take);

  // A blocked line always waits for a renewal that can still release it
  a_block_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (block & ~pending) == '0);

  a_block_no_bump :
  assert property (@(posedge clk) disable iff (!rst_n) (block & bump) == '0);

  // Write requests hold until taken
  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(wr_kind) && $stable(wr_sa));

  // Track lines whose lease write failed, until their next fill
  logic [255:0] faulted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faulted <= '0;
    end else begin
      if (fill_take) faulted[op_line] <= 1'b0;
      if (lease_err) faulted[lease_err_line] <= 1'b1;
    end
  end

  // A faulted line asks for no renewal, snapshot or flush
  a_no_renew_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) renew_valid |-> !faulted[renew_line]);

  a_no_snap_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) snap_take |-> !faulted[op_line]);

endmodule

bind sk_seq sk_seq_sva u_sk_seq_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .process       (process_s4),
    .seq_old       (st_s4[63:0]),
    .seq_new       (seq_next),
    .counted       (counted_s5),
    .seq_now       (st_s5[63:0]),
    .lease_now     (st_s5[127:64]),
    .credit_used   (credit_used),
    .op_take       (op_take),
    .wr_valid      (seq_wr_valid),
    .wr_ready      (mem_wr_ready),
    .wr_kind       (seq_wr_kind),
    .wr_sa         (seq_wr_sa),
    .block         (lease_block),
    .bump          (lease_bump),
    .pending       (renew_pending),
    .lease_err     (mem_wd_valid && mem_wd_err && mem_wd_kind == SAC_WR_LEASE),
    .lease_err_line(mem_wd_line),
    .fill_take     (op_take && ctl_sq_op == SEQ_OP_FILL),
    .snap_take     (op_take && (ctl_sq_op == SEQ_OP_SNAP || ctl_sq_op == SEQ_OP_FLUSH)),
    .op_line       (ctl_sq_line),
    .renew_valid   (seq_renew_valid),
    .renew_line    (seq_renew_line)
);
