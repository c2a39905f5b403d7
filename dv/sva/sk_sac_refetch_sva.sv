// SA cache refetch checker

module sk_sac_refetch_sva (
    input logic clk,
    input logic rst_n,
    input logic rpk_valid,
    input logic rpk_full,
    input logic rpk_slot_ok,
    input logic cu_new,
    input logic cu_lost,
    input logic clean_unc,
    input logic slot_free
);

  // A re-parked descriptor always finds its slot with room
  a_rf_front_room :
  assert property (@(posedge clk) disable iff (!rst_n) rpk_valid |-> rpk_slot_ok && !rpk_full);

  // A commit's uncorrectable report is taken before the next one
  a_rf_cu_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cu_new |-> !cu_lost);

  // An uncorrectable read on a clean line always finds a free refetch slot
  a_rf_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) clean_unc |-> slot_free);

endmodule

bind sk_sac_refetch sk_sac_refetch_sva u_sk_sac_refetch_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .rpk_valid  (dsp_rpk_valid),
    .rpk_full   ((rf_start_valid && rf_start_line == dsp_rpk_line) ? 1'b0 :
                 (rf_count[rf_rpk_slot] == 4'd8)),
    .rpk_slot_ok((rf_start_valid && rf_start_line == dsp_rpk_line) || (|rf_rpk_match)),
    .cu_new     (seq_cm_unc_valid),
    .cu_lost    (cu_pend && !cu_take),
    .clean_unc  (dsp_unc_valid && !unc_dirty && !unc_bad && !(|rf_unc_match)),
    .slot_free  (|rf_free)
);
