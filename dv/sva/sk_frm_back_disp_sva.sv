// Disposition order checker

module sk_frm_back_disp_sva #(
    parameter int DEPTH = 32,
    parameter int CNT_W = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic             item_valid,
    input logic             item_pkt,
    input logic             item_rec,
    input logic [CNT_W-1:0] item_count,
    input logic             pkt_end,
    input logic             rec_take,
    input logic             frm_disp_valid,
    input logic [CNT_W-1:0] pkt_owed,
    input logic [CNT_W-1:0] rec_owed,
    input logic             retire,
    input logic             head_pkt,
    input logic             head_rec
);

  // Check that no item is lost and every item leaves somewhere
  a_item_room :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> int'(item_count) < DEPTH);

  a_item_output :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> item_pkt || item_rec);

  // Check that every output belongs to a waiting item
  a_pkt_owed :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pkt_owed) <= int'(item_count));

  a_rec_owed :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rec_owed) <= int'(item_count));

  a_pkt_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_end |-> int'(pkt_owed) < int'(item_count));

  a_rec_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_take |-> int'(rec_owed) < int'(item_count));

  // Check one report per retired item
  a_report :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> frm_disp_valid == $past(
      retire
  ));

  c_retire_both :
  cover property (@(posedge clk) disable iff (!rst_n) retire && head_pkt && head_rec);

endmodule

bind sk_frm_back_disp sk_frm_back_disp_sva #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_sk_frm_back_disp_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .item_valid    (item_valid),
    .item_pkt      (item_pkt),
    .item_rec      (item_rec),
    .item_count    (item_count),
    .pkt_end       (pkt_end),
    .rec_take      (rec_take),
    .frm_disp_valid(frm_disp_valid),
    .pkt_owed      (pkt_owed),
    .rec_owed      (rec_owed),
    .retire        (retire),
    .head_pkt      (head_pkt),
    .head_rec      (head_rec)
);
