// Parser checker

module sk_frm_parse_sva #(
    parameter DIRECTION = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        buf_tap_valid,
    input logic        buf_tap_last,
    input logic        frm_dsc_valid,
    input logic        sac_dsc_ready,
    input logic [83:0] dsc_out_data,
    input logic [11:0] frm_dsc_sa,
    input logic [ 1:0] frm_dsc_kind,
    input logic [ 7:0] frm_dsc_rsn,
    input logic [31:0] frm_dsc_spi,
    input logic [ 7:0] frm_dsc_lai,
    input logic [31:0] frm_dsc_seq_lo,
    input logic [63:0] frm_dsc_iv,
    input logic        frm_dsc_udp,
    input logic [13:0] frm_dsc_text_len,
    input logic        end_valid_s2,
    input logic        dsc_in_ready,
    input logic [ 4:0] dsc_count,
    input logic [ 5:0] outstanding
);

  localparam [1:0] KIND_PROCESS = 2'd0;
  localparam [1:0] KIND_BYPASS = 2'd3;
  localparam [7:0] RSN_NONE = 8'h00;

  wire [150:0] ing_fields = {
    frm_dsc_spi, frm_dsc_lai, frm_dsc_seq_lo, frm_dsc_iv, frm_dsc_udp, frm_dsc_text_len
  };

  // Hold the descriptor while stalled
  a_dsc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    frm_dsc_valid && !sac_dsc_ready |=> frm_dsc_valid && $stable(
      dsc_out_data
  ) && $stable(
      ing_fields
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

  generate
    if (DIRECTION == 1) begin : g_ingress

      // Leave the SA to the table and give ESP fields only to processed packets
      a_ing_sa_zero :
      assert property (@(posedge clk) disable iff (!rst_n) frm_dsc_valid |-> frm_dsc_sa == 12'd0);
      a_ing_text :
      assert property (@(posedge clk) disable iff (!rst_n)
        frm_dsc_valid && frm_dsc_kind == KIND_PROCESS |->
          frm_dsc_text_len >= 14'd4 && frm_dsc_text_len[1:0] == 2'd0);
      a_ing_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
        frm_dsc_valid && frm_dsc_kind != KIND_PROCESS |->
          {frm_dsc_spi, frm_dsc_seq_lo, frm_dsc_iv, frm_dsc_udp, frm_dsc_text_len} == '0);
      a_ing_bypass_rsn :
      assert property (@(posedge clk) disable iff (!rst_n)
        frm_dsc_valid && frm_dsc_kind == KIND_BYPASS |-> frm_dsc_rsn == RSN_NONE);

    end else begin : g_egress

      // Never bypass, and drive the ingress fields with zero
      a_eg_no_bypass :
      assert property (@(posedge clk) disable iff (!rst_n)
        frm_dsc_valid |-> frm_dsc_kind != KIND_BYPASS);
      a_eg_fields_zero :
      assert property (@(posedge clk) disable iff (!rst_n) ing_fields == '0);

    end
  endgenerate

endmodule

bind sk_frm_parse sk_frm_parse_sva #(
    .DIRECTION(DIRECTION)
) u_sk_frm_parse_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .buf_tap_valid   (buf_tap_valid),
    .buf_tap_last    (buf_tap_last),
    .frm_dsc_valid   (frm_dsc_valid),
    .sac_dsc_ready   (sac_dsc_ready),
    .dsc_out_data    (dsc_out_data),
    .frm_dsc_sa      (frm_dsc_sa),
    .frm_dsc_kind    (frm_dsc_kind),
    .frm_dsc_rsn     (frm_dsc_rsn),
    .frm_dsc_spi     (frm_dsc_spi),
    .frm_dsc_lai     (frm_dsc_lai),
    .frm_dsc_seq_lo  (frm_dsc_seq_lo),
    .frm_dsc_iv      (frm_dsc_iv),
    .frm_dsc_udp     (frm_dsc_udp),
    .frm_dsc_text_len(frm_dsc_text_len),
    .end_valid_s2    (end_valid_s2),
    .dsc_in_ready    (dsc_in_ready),
    .dsc_count       (dsc_count),
    .outstanding     (outstanding)
);
