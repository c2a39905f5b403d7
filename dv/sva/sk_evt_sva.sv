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
    input logic        sac_cmd_done,
    input logic [63:0] cmd_out_data,
    input logic        cmd_busy,
    input logic        m_axis_rec_tvalid,
    input logic        m_axis_rec_tready,
    input logic [63:0] m_axis_rec_tdata,
    input logic        cmd_push,
    input logic [63:0] cmd_in_data,
    input logic        cmd_in_ready,
    input logic [ 3:0] cmd_count,
    input logic [ 6:0] evq_count,
    input logic [ 4:0] rec_count,
    input logic        evt_ready,
    input logic [11:0] sweep_addr,
    input logic        host_req,
    input logic        host_go,
    input logic        spare_valid,
    input logic        rec_pause,
    input logic        rec_count_sa,
    input logic        ram_wr_en,
    input logic        s3_write,
    input logic [ 1:0] op_s1,
    input logic        rd_wait,
    input logic        ar_pending,
    input logic [ 1:0] irq_status,
    input logic [ 1:0] irq_mask,
    input logic        irq
);

  // Take and offer nothing in reset
  // A reset held from time zero has no edge in simulation and acts at the
  // first clock, so the check starts in the second reset cycle.
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
      && !s_axil_bvalid && !s_axil_rvalid && !m_axis_rec_tvalid && !evt_cmd_valid);
  a_irq_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !irq);

  // Raise irq one cycle after a masked status bit
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> irq == $past(|(irq_status & irq_mask)));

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

  // Run one command at a time
  a_cmd_one :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_busy |-> !evt_cmd_valid);
  a_cmd_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_cmd_valid && sac_cmd_ready && !sac_cmd_done |=> cmd_busy);

  // Count queued commands and follow the running one
  wire        cmd_start = evt_cmd_valid && sac_cmd_ready;
  logic [3:0] cmd_queued;
  logic       cmd_running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_queued  <= '0;
      cmd_running <= 1'b0;
    end else begin
      cmd_queued <= cmd_queued + 4'(cmd_push) - 4'(cmd_start);
      if (cmd_start) cmd_running <= !sac_cmd_done;
      else if (sac_cmd_done) cmd_running <= 1'b0;
    end
  end

  // Bound the queue and offer its head whenever no command runs
  a_cmd_queued :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_queued <= 4'd8);
  a_cmd_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt_cmd_valid == (!cmd_running && cmd_queued != '0));

  // Follow two commands, the second queued after the first. A position
  // counts the commands still ahead in the queue.
  logic        first_in;
  logic [ 3:0] first_ahead;
  logic [63:0] first_word;
  logic        second_in;
  logic [ 3:0] second_ahead;
  logic [63:0] second_word;

  wire         first_start = cmd_start && first_in && first_ahead == '0;
  wire         second_start = cmd_start && second_in && second_ahead == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_in     <= 1'b0;
      first_ahead  <= '0;
      first_word   <= '0;
      second_in    <= 1'b0;
      second_ahead <= '0;
      second_word  <= '0;
    end else begin
      if (cmd_push && !first_in && !second_in) begin
        first_in    <= 1'b1;
        first_ahead <= cmd_queued - 4'(cmd_start);
        first_word  <= cmd_in_data;
      end else if (first_start) begin
        first_in <= 1'b0;
      end else if (first_in && cmd_start) begin
        first_ahead <= first_ahead - 1'b1;
      end

      if (cmd_push && first_in && !second_in) begin
        second_in    <= 1'b1;
        second_ahead <= cmd_queued - 4'(cmd_start);
        second_word  <= cmd_in_data;
      end else if (second_start) begin
        second_in <= 1'b0;
      end else if (second_in && cmd_start) begin
        second_ahead <= second_ahead - 1'b1;
      end
    end
  end

  // Keep every followed command inside the queue
  a_cmd_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n) first_in |-> first_ahead < cmd_queued);
  a_cmd_second_inside :
  assert property (@(posedge clk) disable iff (!rst_n) second_in |-> second_ahead < cmd_queued);
  a_cmd_second_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_in && second_in |-> first_ahead < second_ahead);

  // Start each followed command once, unchanged and in order
  a_cmd_first_word :
  assert property (@(posedge clk) disable iff (!rst_n) first_start |-> cmd_out_data == first_word);
  a_cmd_second_word :
  assert property (@(posedge clk) disable iff (!rst_n) second_start |-> cmd_out_data == second_word);
  a_cmd_second_after :
  assert property (@(posedge clk) disable iff (!rst_n) second_start |-> !first_in);

  // Keep the counter RAM to the sweep until READY, and READY after a full sweep
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !evt_ready |-> !s3_write && op_s1 == 2'd0);
  a_sweep_full :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(evt_ready) |-> sweep_addr == 12'd0);
  a_ram_written :
  assert property (@(posedge clk) disable iff (!rst_n) s3_write |-> ram_wr_en);

  // Never overfill the spare record register
  a_spare_paused :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid && host_req |-> rec_pause);
  a_spare_room :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid && host_go |-> !rec_count_sa);

  // Serve a host request within three cycles once READY
  int host_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) host_wait <= 0;
    else if (host_req && evt_ready && !host_go) host_wait <= host_wait + 1;
    else host_wait <= 0;
  end

  a_host_served :
  assert property (@(posedge clk) disable iff (!rst_n) host_wait < 3);

  // Keep one read in flight
  a_read_one :
  assert property (@(posedge clk) disable iff (!rst_n) rd_wait |-> !ar_pending && !s_axil_arready);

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
    .sac_cmd_done     (sac_cmd_done),
    .cmd_out_data     (cmd_out_data),
    .cmd_busy         (cmd_busy),
    .m_axis_rec_tvalid(m_axis_rec_tvalid),
    .m_axis_rec_tready(m_axis_rec_tready),
    .m_axis_rec_tdata (m_axis_rec_tdata),
    .cmd_push         (cmd_push),
    .cmd_in_data      (cmd_in_data),
    .cmd_in_ready     (cmd_in_ready),
    .cmd_count        (cmd_count),
    .evq_count        (evq_count),
    .rec_count        (rec_count),
    .evt_ready        (evt_ready),
    .sweep_addr       (sweep_addr),
    .host_req         (host_req),
    .host_go          (host_go),
    .spare_valid      (spare_valid),
    .rec_pause        (rec_pause),
    .rec_count_sa     (rec_count_sa),
    .ram_wr_en        (ram_wr_en),
    .s3_write         (s3_write),
    .op_s1            (op_s1),
    .rd_wait          (rd_wait),
    .ar_pending       (ar_pending),
    .irq_status       (irq_status),
    .irq_mask         (irq_mask),
    .irq              (irq)
);
