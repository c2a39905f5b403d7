// Parser checker

module sk_frm_parse_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        buf_tap_valid,
    input logic        buf_tap_last,
    input logic        frm_dsc_valid,
    input logic        sac_dsc_ready,
    input logic [83:0] dsc_out_data,
    input logic        end_valid_s2,
    input logic        dsc_in_ready,
    input logic [ 4:0] dsc_count,
    input logic [ 5:0] outstanding
);

  // Hold the descriptor while stalled
  a_dsc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    frm_dsc_valid && !sac_dsc_ready |=> frm_dsc_valid && $stable(
      dsc_out_data
  ));

  // Bound the descriptor FIFO
  a_dsc_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid_s2 |-> dsc_in_ready);
  a_dsc_count :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_count <= 5'd16);
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 6'd16);

  // Push one descriptor per packet, three cycles after its last beat
  a_one_dsc :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_tap_valid && buf_tap_last |-> ##3 end_valid_s2);
  a_no_extra_dsc :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid_s2 |-> $past(
      buf_tap_valid && buf_tap_last, 3
  ));

endmodule

bind sk_frm_parse sk_frm_parse_sva u_sk_frm_parse_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .buf_tap_valid(buf_tap_valid),
    .buf_tap_last (buf_tap_last),
    .frm_dsc_valid(frm_dsc_valid),
    .sac_dsc_ready(sac_dsc_ready),
    .dsc_out_data (dsc_out_data),
    .end_valid_s2 (end_valid_s2),
    .dsc_in_ready (dsc_in_ready),
    .dsc_count    (dsc_count),
    .outstanding  (outstanding)
);
