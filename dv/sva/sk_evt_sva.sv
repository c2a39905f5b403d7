// Register and queue checker

module sk_evt_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic        evt_cmd_valid,
    input logic        sac_cmd_ready,
    input logic [55:0] cmd_out_data,
    input logic        m_axis_rec_tvalid,
    input logic        m_axis_rec_tready,
    input logic [63:0] m_axis_rec_tdata,
    input logic        cmd_push,
    input logic        cmd_in_ready,
    input logic [ 3:0] cmd_count,
    input logic [ 6:0] evq_count,
    input logic [ 4:0] rec_count
);

  // Take and offer nothing in reset
  // A reset held from time zero has no edge in simulation and acts at the
  // first clock, so the check starts in the second reset cycle.
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid && !m_axis_rec_tvalid && !evt_cmd_valid);

  // Hold responses and streams while stalled
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_cmd_valid && !sac_cmd_ready |=> evt_cmd_valid && $stable(
      cmd_out_data
  ));
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_rec_tvalid && !m_axis_rec_tready |=> m_axis_rec_tvalid && $stable(
      m_axis_rec_tdata
  ));

  // Bound the queues
  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> cmd_in_ready);
  a_cmd_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_count <= 4'd8);
  a_evq_count :
  assert property (@(posedge clk) disable iff (!rst_n) evq_count <= 7'd64);
  a_rec_count :
  assert property (@(posedge clk) disable iff (!rst_n) rec_count <= 5'd16);

endmodule

bind sk_evt sk_evt_sva u_sk_evt_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wready    (s_axil_wready),
    .s_axil_arready   (s_axil_arready),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .evt_cmd_valid    (evt_cmd_valid),
    .sac_cmd_ready    (sac_cmd_ready),
    .cmd_out_data     (cmd_out_data),
    .m_axis_rec_tvalid(m_axis_rec_tvalid),
    .m_axis_rec_tready(m_axis_rec_tready),
    .m_axis_rec_tdata (m_axis_rec_tdata),
    .cmd_push         (cmd_push),
    .cmd_in_ready     (cmd_in_ready),
    .cmd_count        (cmd_count),
    .evq_count        (evq_count),
    .rec_count        (rec_count)
);
