// CBC/HMAC engine checker

module sk_cbh_eng_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         job_valid,
    input logic         eng_job_ready,
    input logic [255:0] job_rk_pair,
    input logic [  9:0] job_blocks,
    input logic [  7:0] job_tag,
    input logic         in_valid,
    input logic         eng_in_ready,
    input logic [255:0] in_data,
    input logic         eng_out_valid,
    input logic         out_ready,
    input logic [255:0] eng_out_data,
    input logic         eng_done_valid,
    input logic         done_ready,
    input logic [  7:0] eng_done_tag,
    input logic [127:0] eng_done_iv,
    input logic [127:0] eng_done_icv,
    input logic         eng_done_icv_ok,
    input logic [  4:0] ring_used,
    input logic [  1:0] slot_valid,
    input logic         fin,
    input logic [  9:0] fin_count
);

  // Check the job and text inputs are held
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !eng_job_ready |=> job_valid && $stable(
      {job_rk_pair, job_blocks, job_tag}
  ));

  a_job_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> job_blocks >= 10'd1 && job_blocks <= 10'd577);

  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !eng_in_ready |=> in_valid && $stable(
      in_data
  ));

  // Check the result and completion outputs are held
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_out_valid && !out_ready |=> eng_out_valid && $stable(
      eng_out_data
  ));

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_done_valid && !done_ready |=> eng_done_valid && $stable(
      {eng_done_tag, eng_done_iv, eng_done_icv, eng_done_icv_ok}
  ));

  // Check the ring and the slots
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_used <= 5'd16);

  a_no_job_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid == 2'b11 |-> !eng_job_ready);

  a_done_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) eng_done_valid |-> slot_valid != 2'b00);

  a_fin_needs_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fin |-> slot_valid != 2'b00);

  a_fin_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fin_count <= 10'd577);

  // Check nothing is accepted or offered in the first cycle after reset
  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) |-> !eng_job_ready && !eng_in_ready && !eng_out_valid && !eng_done_valid);

endmodule

bind sk_cbh_eng sk_cbh_eng_sva u_sk_cbh_eng_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_valid      (job_valid),
    .eng_job_ready  (eng_job_ready),
    .job_rk_pair    (job_rk_pair),
    .job_blocks     (job_blocks),
    .job_tag        (job_tag),
    .in_valid       (in_valid),
    .eng_in_ready   (eng_in_ready),
    .in_data        (in_data),
    .eng_out_valid  (eng_out_valid),
    .out_ready      (out_ready),
    .eng_out_data   (eng_out_data),
    .eng_done_valid (eng_done_valid),
    .done_ready     (done_ready),
    .eng_done_tag   (eng_done_tag),
    .eng_done_iv    (eng_done_iv),
    .eng_done_icv   (eng_done_icv),
    .eng_done_icv_ok(eng_done_icv_ok),
    .ring_used      (ring_used),
    .slot_valid     (slot_valid),
    .fin            (fin),
    .fin_count      (fin_count)
);
