// Back editor disposition order

module sk_frm_back_disp #(
    parameter DEPTH = 32,
    parameter CNT_W = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             item_valid,
    input  wire             item_pool,
    input  wire             item_pkt,
    input  wire             item_rec,
    output wire [CNT_W-1:0] item_count,
    input  wire             pkt_end,
    input  wire             rec_take,
    output reg              frm_disp_valid,
    output reg              frm_disp_pool
);

  wire             head_valid;
  wire             head_pool;
  wire             head_pkt;
  wire             head_rec;
  wire             item_in_ready;
  wire             retire;
  reg  [CNT_W-1:0] pkt_owed;
  reg  [CNT_W-1:0] rec_owed;

  // Keep each item's outputs in item order
  sk_fifo #(
      .WIDTH(3),
      .DEPTH(DEPTH),
      .CNT_W(CNT_W)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_valid),
      .in_ready (item_in_ready),
      .in_data  ({item_pool, item_pkt, item_rec}),
      .out_valid(head_valid),
      .out_ready(retire),
      .out_data ({head_pool, head_pkt, head_rec}),
      .count    (item_count)
  );

  // Retire the oldest item once its packet and record are both out. Packets leave in item order
  // and so do records, but a record can pass an earlier packet, so each output is counted ahead
  // and matched to the oldest item that needs it.
  assign retire = head_valid && (!head_pkt || (pkt_owed != {CNT_W{1'b0}})) &&
      (!head_rec || (rec_owed != {CNT_W{1'b0}}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_owed       <= {CNT_W{1'b0}};
      rec_owed       <= {CNT_W{1'b0}};
      frm_disp_valid <= 1'b0;
      frm_disp_pool  <= 1'b0;
    end else begin
      pkt_owed <= pkt_owed + {{(CNT_W - 1) {1'b0}}, pkt_end} -
          {{(CNT_W - 1) {1'b0}}, retire && head_pkt};
      rec_owed <= rec_owed + {{(CNT_W - 1) {1'b0}}, rec_take} -
          {{(CNT_W - 1) {1'b0}}, retire && head_rec};
      frm_disp_valid <= retire;
      frm_disp_pool <= head_pool;
    end
  end

  wire unused_ok = &{1'b0, item_in_ready};

endmodule
