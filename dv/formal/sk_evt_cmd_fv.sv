// Command queue ordering proof harness

module sk_evt_cmd_fv (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_rready,
    input logic        sac_cmd_ready,
    input logic        sac_cmd_done,
    input logic [ 7:0] sac_cmd_done_tag,
    input logic [ 7:0] sac_cmd_done_status,
    input logic [ 3:0] sac_cmd_done_op,
    input logic [11:0] sac_cmd_done_sa,
    input logic        sac_evt_valid,
    input logic [63:0] sac_evt_data,
    input logic [ 2:0] sac_evt_lost,
    input logic        seq_evt_valid,
    input logic [63:0] seq_evt_data,
    input logic [ 1:0] sac_ecc_corr,
    input logic [ 1:0] sac_ecc_uncorr,
    input logic        s_axis_pkt_tvalid,
    input logic        s_axis_pkt_tready,
    input logic [31:0] s_axis_pkt_tkeep,
    input logic        s_axis_pkt_tlast,
    input logic        m_axis_pkt_tvalid,
    input logic        m_axis_pkt_tready,
    input logic [31:0] m_axis_pkt_tkeep,
    input logic        m_axis_pkt_tlast,
    input logic [31:0] m_axis_pkt_tuser,
    input logic        frm_rec_valid,
    input logic [63:0] frm_rec_data,
    input logic        m_axis_rec_tready,
    input logic        pick_first,
    input logic        pick_second,
    input logic [ 5:0] probe_bit
);

  `include "sk_defs.vh"
  `include "sk_regs.vh"

  localparam int QUEUE = SK_CMD_DEPTH;
  localparam logic [13:0] CMD_WORD = SK_REG_CMD_WORD[15:2];

  wire        s_axil_awready;
  wire        s_axil_wready;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_bvalid;
  wire        s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        s_axil_rvalid;
  wire        evt_enable;
  wire [63:0] evt_ctx_base;
  wire [15:0] evt_udp_port;
  wire        evt_ready;
  wire        evt_in_hold;
  wire        evt_cmd_valid;
  wire [ 3:0] evt_cmd_op;
  wire [11:0] evt_cmd_sa;
  wire [ 7:0] evt_cmd_tag;
  wire [31:0] evt_cmd_arg;
  wire [ 7:0] evt_cmd_lai;
  wire        evt_rec_ready;
  wire        m_axis_rec_tvalid;
  wire [63:0] m_axis_rec_tdata;
  wire        m_axis_rec_tlast;
  wire        irq;

  sk_evt #(
      .DIRECTION(0)
  ) u_evt (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .evt_enable         (evt_enable),
      .evt_ctx_base       (evt_ctx_base),
      .evt_udp_port       (evt_udp_port),
      .evt_ready          (evt_ready),
      .evt_in_hold        (evt_in_hold),
      .evt_cmd_valid      (evt_cmd_valid),
      .sac_cmd_ready      (sac_cmd_ready),
      .evt_cmd_op         (evt_cmd_op),
      .evt_cmd_sa         (evt_cmd_sa),
      .evt_cmd_tag        (evt_cmd_tag),
      .evt_cmd_arg        (evt_cmd_arg),
      .evt_cmd_lai        (evt_cmd_lai),
      .sac_cmd_done       (sac_cmd_done),
      .sac_cmd_done_tag   (sac_cmd_done_tag),
      .sac_cmd_done_status(sac_cmd_done_status),
      .sac_cmd_done_op    (sac_cmd_done_op),
      .sac_cmd_done_sa    (sac_cmd_done_sa),
      .sac_evt_valid      (sac_evt_valid),
      .sac_evt_data       (sac_evt_data),
      .sac_evt_lost       (sac_evt_lost),
      .seq_evt_valid      (seq_evt_valid),
      .seq_evt_data       (seq_evt_data),
      .sac_ecc_corr       (sac_ecc_corr),
      .sac_ecc_uncorr     (sac_ecc_uncorr),
      .s_axis_pkt_tvalid  (s_axis_pkt_tvalid),
      .s_axis_pkt_tready  (s_axis_pkt_tready),
      .s_axis_pkt_tkeep   (s_axis_pkt_tkeep),
      .s_axis_pkt_tlast   (s_axis_pkt_tlast),
      .m_axis_pkt_tvalid  (m_axis_pkt_tvalid),
      .m_axis_pkt_tready  (m_axis_pkt_tready),
      .m_axis_pkt_tkeep   (m_axis_pkt_tkeep),
      .m_axis_pkt_tlast   (m_axis_pkt_tlast),
      .m_axis_pkt_tuser   (m_axis_pkt_tuser),
      .frm_rec_valid      (frm_rec_valid),
      .evt_rec_ready      (evt_rec_ready),
      .frm_rec_data       (frm_rec_data),
      .m_axis_rec_tvalid  (m_axis_rec_tvalid),
      .m_axis_rec_tready  (m_axis_rec_tready),
      .m_axis_rec_tdata   (m_axis_rec_tdata),
      .m_axis_rec_tlast   (m_axis_rec_tlast),
      .irq                (irq)
  );

  // Start in reset and stay out of it
  logic started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Hold one bit position of the command word and argument
  logic [5:0] probe_q;

  always @(posedge clk) probe_q <= probe_bit;

  always @(*) begin
    if (started) assume (probe_bit == probe_q);
  end

  // Capture each write as the block does
  logic [15:0] write_addr;
  logic [31:0] write_data;
  logic        bvalid_q;

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) write_addr <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) write_data <= s_axil_wdata;
    bvalid_q <= rst_n & s_axil_bvalid;
  end

  // An OKAY response to a CMD_WORD write follows the push by one cycle
  wire       queued_in = s_axil_bvalid & ~bvalid_q & (s_axil_bresp == 2'b00)
                         & (write_addr[15:2] == CMD_WORD);
  wire start = evt_cmd_valid & sac_cmd_ready;

  // Count queued commands and follow the running one
  logic [3:0] queued;
  logic running;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued  <= '0;
      running <= 1'b0;
    end else begin
      queued <= queued + 4'(queued_in) - 4'(start);
      if (start) running <= ~sac_cmd_done;
      else if (sac_cmd_done) running <= 1'b0;
    end
  end

  // Assume done only for the running command
  always @(*) begin
    if (rst_n && sac_cmd_done) assume (running || start);
  end

  // Follow two commands, the second queued after the first. A position
  // counts the commands still ahead in the queue. One bit of each command is
  // compared, at a position that is free but fixed for the whole run, so the
  // proof covers every bit of the word and the argument.
  wire  [63:0] cmd_sent = {evt_cmd_op, evt_cmd_tag, evt_cmd_lai, evt_cmd_sa, evt_cmd_arg};
  wire  [63:0] cmd_written = {write_data, u_evt.cmd_arg};

  logic        first_in;
  logic        first_out;
  logic [ 3:0] first_ahead;
  logic        first_tag;
  logic        second_in;
  logic [ 3:0] second_ahead;
  logic        second_tag;

  wire         first_take = queued_in & pick_first & ~first_in & ~first_out;
  wire         second_take = queued_in & pick_second & first_in & ~second_in;
  wire         first_here = first_take | first_in;
  wire         second_here = second_take | second_in;
  wire  [ 3:0] first_pos = first_take ? queued : first_ahead;
  wire  [ 3:0] second_pos = second_take ? queued : second_ahead;
  wire         first_expect = first_take ? cmd_written[probe_bit] : first_tag;
  wire         second_expect = second_take ? cmd_written[probe_bit] : second_tag;
  wire         first_start = start & first_here & (first_pos == '0);
  wire         second_start = start & second_here & (second_pos == '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      first_in  <= 1'b0;
      first_out <= 1'b0;
      second_in <= 1'b0;
    end else begin
      first_tag  <= first_expect;
      second_tag <= second_expect;
      if (first_start) begin
        first_in  <= 1'b0;
        first_out <= 1'b1;
      end else if (first_here) begin
        first_in    <= 1'b1;
        first_ahead <= first_pos - 4'(start);
      end
      if (second_start) begin
        second_in <= 1'b0;
      end else if (second_here) begin
        second_in    <= 1'b1;
        second_ahead <= second_pos - 4'(start);
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // Bound the queue and offer its head whenever no command runs
      assert (queued + 4'(queued_in) <= 4'(QUEUE));
      assert (evt_cmd_valid == (!running && (queued + 4'(queued_in) != '0)));

      // Keep every followed command inside the queue
      if (first_here) assert (first_pos < queued + 4'(queued_in));
      if (second_here) assert (second_pos < queued + 4'(queued_in));
      if (first_here && second_here) assert (first_pos < second_pos);

      // Start each followed command once, unchanged and in order
      if (first_start) assert (cmd_sent[probe_bit] == first_expect);
      if (second_start) assert (cmd_sent[probe_bit] == second_expect);
      if (second_start) assert (first_out);
    end
  end

  // Strengthen the induction with the queue state of the block
  logic push_q;

  always @(posedge clk) push_q <= rst_n & u_evt.cmd_push;

  wire [2:0] first_entry = 3'(u_evt.u_cmd_fifo.rd_ptr + first_pos);
  wire [2:0] second_entry = 3'(u_evt.u_cmd_fifo.rd_ptr + second_pos);

  always @(*) begin
    if (rst_n && started) begin
      // The block may load its address and data registers while they are not held
      if (u_evt.aw_held) assert (write_addr == u_evt.aw_addr);
      if (u_evt.w_held) assert (write_data == u_evt.w_data);
      assert (queued_in == push_q);
      if (u_evt.clr_req) begin
        assert (u_evt.aw_word == SK_REG_SA_DROP_COUNT[15:2]);
        assert (u_evt.aw_held && u_evt.w_held && !s_axil_bvalid);
      end
      assert (u_evt.u_cmd_fifo.count == queued + 4'(queued_in));
      assert (3'(u_evt.u_cmd_fifo.wr_ptr - u_evt.u_cmd_fifo.rd_ptr) == 3'(u_evt.u_cmd_fifo.count));
      assert (running == u_evt.cmd_busy);
      if (second_in) assert (first_in || first_out);
      assert (!(first_in && first_out));
      if (first_here) assert (u_evt.u_cmd_fifo.mem[first_entry][probe_bit] == first_expect);
      if (second_here) assert (u_evt.u_cmd_fifo.mem[second_entry][probe_bit] == second_expect);
    end
  end

endmodule
