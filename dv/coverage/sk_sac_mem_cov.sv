// SA cache memory cover points

module sk_sac_mem_cov (
    input logic clk,
    input logic rst_n,

    input logic ctl_fill_valid,
    input logic mem_fill_ready,
    input logic ctl_wr_valid,
    input logic mem_wr_ready,
    input logic mem_wd_valid,
    input logic mem_wd_cancel
);

  // Catch every fill or write-back slot taken
  c_fill_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_fill_valid && !mem_fill_ready);
  c_wb_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_wr_valid && !mem_wr_ready);

  // Catch a write discarded after its SA faulted
  c_wb_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) mem_wd_valid && mem_wd_cancel);

endmodule

bind sk_sac_mem sk_sac_mem_cov u_sk_sac_mem_cov (.*);
