// SA cache memory side checker

module sk_sac_mem_sva #(
    parameter int DIRECTION = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [ 3:0] m_axi_awid,
    input logic [63:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,

    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,

    input logic [3:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,

    input logic [ 3:0] m_axi_arid,
    input logic [63:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic [ 1:0] m_axi_arburst,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,

    input logic [3:0] m_axi_rid,
    input logic [1:0] m_axi_rresp,
    input logic       m_axi_rlast,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,

    input logic ctl_fill_valid,
    input logic mem_fill_ready,
    input logic ctl_wr_valid,
    input logic mem_wr_ready,

    input logic          mem_fd_valid,
    input logic          ctl_fd_ready,
    input logic [   7:0] mem_fd_line,
    input logic [  11:0] mem_fd_sa,
    input logic          mem_fd_err,
    input logic [1919:0] mem_fd_rk,
    input logic [ 511:0] mem_fd_hk,
    input logic [ 511:0] mem_fd_mut,
    input logic          mem_wd_valid,
    input logic          mem_wd_err,
    input logic          mem_wd_cancel,

    input logic        mem_run_b,
    input logic [ 3:0] mem_wb_busy,
    input logic [ 3:0] mem_wb_cancel,
    input logic [11:0] mem_wb_sa     [4],
    input logic [ 1:0] mem_wb_aw,
    input logic [ 1:0] mem_wb_head,
    input logic [ 1:0] mem_b_slot,
    input logic        mem_b_valid_s1,
    input logic        mem_aw_load,
    input logic        mem_retire,
    input logic [ 4:0] ctl_flt_valid,
    input logic [59:0] ctl_flt_sa
);

  localparam int FILL_LEN = DIRECTION ? 11 : 7;
  localparam int TABLE = 16;

  logic        [15:0] read_open;
  logic        [ 7:0] read_beat                               [   16];
  logic        [ 7:0] aw_len_table                            [TABLE];
  int unsigned        aw_seen;
  int unsigned        w_burst;
  logic        [ 7:0] w_beat;
  logic               aw_hold;
  int                 writes_open;

  wire                aw_take = m_axi_awvalid & m_axi_awready;
  wire                w_take = m_axi_wvalid & m_axi_wready;
  wire                b_take = m_axi_bvalid & m_axi_bready;
  wire                ar_take = m_axi_arvalid & m_axi_arready;
  wire                r_take = m_axi_rvalid & m_axi_rready;
  wire                aw_new = m_axi_awvalid & ~aw_hold;
  wire                b_fail = b_take & (m_axi_bresp != 2'b00);
  wire         [11:0] aw_sa = mem_wb_sa[mem_wb_aw];
  wire         [11:0] b_sa = mem_wb_sa[mem_b_slot];
  wire                head_cancel = mem_wb_cancel[mem_wb_head];
  logic               aw_sa_faulted;

  // Look for the SA of the loaded address on the fault bus
  always_comb begin
    aw_sa_faulted = 1'b0;
    for (int f = 0; f < 5; f++) begin
      if (ctl_flt_valid[f] && ctl_flt_sa[12*f+:12] == aw_sa) aw_sa_faulted = 1'b1;
    end
  end

  // Track bursts in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open   <= '0;
      aw_seen     <= 0;
      w_burst     <= 0;
      w_beat      <= '0;
      aw_hold     <= 1'b0;
      writes_open <= 0;
      for (int i = 0; i < 16; i++) begin
        read_beat[i] <= '0;
      end
    end else begin
      aw_hold <= m_axi_awvalid & ~m_axi_awready;
      if (aw_new) begin
        aw_len_table[aw_seen%TABLE] <= m_axi_awlen;
        aw_seen <= aw_seen + 1;
      end
      if (w_take) begin
        if (m_axi_wlast) begin
          w_beat  <= '0;
          w_burst <= w_burst + 1;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end
      writes_open <= writes_open + (aw_take ? 1 : 0) - (b_take ? 1 : 0);

      if (ar_take) begin
        read_open[m_axi_arid] <= 1'b1;
      end
      if (r_take) begin
        read_beat[m_axi_rid] <= m_axi_rlast ? 8'd0 : read_beat[m_axi_rid] + 1'b1;
        if (m_axi_rlast) begin
          read_open[m_axi_rid] <= 1'b0;
        end
      end
    end
  end

  // Quiet outputs during reset
  // A reset held from time zero has no edge in simulation and acts at the
  // first clock, so the check starts in the second reset cycle.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
                   !m_axi_bready && !m_axi_rready && !mem_fill_ready && !mem_wr_ready &&
                   !mem_fd_valid && !mem_wd_valid);

  // Master channels hold until taken
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  // Slave channels hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready |=>
                   m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=>
                   m_axi_rvalid && $stable(
      {m_axi_rid, m_axi_rresp, m_axi_rlast}
  ));

  // Fill done holds until taken
  a_fd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) mem_fd_valid && !ctl_fd_ready |=>
                   mem_fd_valid && $stable(
      {mem_fd_line, mem_fd_sa, mem_fd_err, mem_fd_rk, mem_fd_hk, mem_fd_mut}
  ));

  // Fixed burst shape
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
                   m_axi_awid == 4'd0 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 &&
                   m_axi_awaddr[8:0] == 9'h0C0 &&
                   (m_axi_awlen == 8'd1 || (DIRECTION != 0 && m_axi_awlen == 8'd5)));
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
                   m_axi_arid < 4'd8 && m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 &&
                   m_axi_araddr[8:0] == 9'h000 && m_axi_arlen == FILL_LEN[7:0]);
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == '1);

  // Write data follows its address, and wlast marks the last beat
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_burst < aw_seen);
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && w_burst < aw_seen |->
                   m_axi_wlast == (w_beat == aw_len_table[w_burst%TABLE]));

  // Read IDs are unique among open reads
  a_arid_unique :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !read_open[m_axi_arid]);

  // Read data belongs to an open read and ends on its last beat
  a_r_open :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> read_open[m_axi_rid]);
  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |->
                   m_axi_rlast == (read_beat[m_axi_rid] == FILL_LEN[7:0]));

  // At most four writes in flight, and B only for an open write
  a_writes_open :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 4 && writes_open >= 0);
  a_b_open :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |->
                   writes_open > 0 && m_axi_bid == 4'd0);

  // A cancelled write sends no address
  a_cancel_no_aw :
  assert property (@(posedge clk) disable iff (!rst_n) mem_aw_load |-> !mem_wb_cancel[mem_wb_aw]);

  // No address is loaded for an SA in the cycle of its failing B response or of its fault
  a_fail_no_aw :
  assert property (@(posedge clk) disable iff (!rst_n) mem_aw_load && b_fail |-> aw_sa != b_sa);
  a_fault_no_aw :
  assert property (@(posedge clk) disable iff (!rst_n) mem_aw_load |-> !aw_sa_faulted);

  // A B response retires a slot that sent its write, and a cancelled slot retires without one
  a_retire_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_retire |-> mem_wb_busy[mem_wb_head] && (mem_wb_cancel[mem_wb_head] == !mem_b_valid_s1));
  a_cancel_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_retire |=> mem_wd_valid && mem_wd_cancel == $past(head_cancel));
  a_cancel_err :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wd_valid && mem_wd_cancel |-> mem_wd_err);

  // B responses are held back only while the slot they would belong to is cancelled
  a_bready_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_run_b && !m_axi_bready |-> mem_wb_busy[mem_b_slot] && mem_wb_cancel[mem_b_slot]);

  // Requests are refused while every slot is busy
  c_fill_full :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_fill_valid && !mem_fill_ready);
  c_wr_full :
  cover property (@(posedge clk) disable iff (!rst_n) ctl_wr_valid && !mem_wr_ready);
  c_wr_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) mem_wd_valid && mem_wd_cancel);

endmodule

bind sk_sac_mem sk_sac_mem_sva #(.DIRECTION(DIRECTION)) u_sk_sac_mem_sva (.*);
