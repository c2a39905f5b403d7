// SA cache lookup checker

module sk_sac_lookup_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        fill_valid,
    input logic        fill_ready,
    input logic [19:0] fill_data,
    input logic        dsc_valid,
    input logic        dsc_ready,
    input logic [ 3:0] snap_pending,
    input logic [ 7:0] wait_valid,
    input logic        wait_push,
    input logic        wait_pop,
    input logic        wait_taken_valid
);

  // A fill request holds until taken
  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_data
  ));

  // Lookup accepts at most every other cycle
  a_dsc_rate :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_valid && dsc_ready |=> !dsc_ready);

  // Snapshots in the sequence unit's write queue never pass its depth
  a_snap_count :
  assert property (@(posedge clk) disable iff (!rst_n) snap_pending <= 4'd8);

  // Waiting descriptors are packed from entry 0 up
  a_wait_packed :
  assert property (@(posedge clk) disable iff (!rst_n) ((wait_valid + 8'd1) & wait_valid) == 8'd0);

  // A descriptor joins the wait queue only with room, and leaves it only from a valid entry
  a_wait_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) wait_push |-> !wait_valid[7]);

  a_wait_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wait_pop |-> wait_taken_valid);

endmodule

bind sk_sac_lookup sk_sac_lookup_sva u_sk_sac_lookup_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_valid  (lk_fill_req),
    .fill_ready  (mem_fill_ready),
    .fill_data   ({lk_sa, lk_fill_line}),
    .dsc_valid   (frm_dsc_valid),
    .dsc_ready   (sac_dsc_ready),
    .snap_pending(snap_pending),
    .wait_valid  (wq_valid),
    .wait_push   (wq_push),
    .wait_pop    (wq_pop),
    .wait_taken_valid (wq_valid[lk_wait_idx])
);
