// Registers, commands, events and records

module sk_evt #(
    parameter DIRECTION = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output reg  [ 1:0] s_axil_bresp,
    output reg         s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output reg  [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output reg         s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire        evt_enable,
    output wire [63:0] evt_ctx_base,
    output wire [15:0] evt_udp_port,
    output reg         evt_ready,
    output wire        evt_in_hold,
    output wire        evt_cmd_valid,
    input  wire        sac_cmd_ready,
    output wire [ 3:0] evt_cmd_op,
    output wire [11:0] evt_cmd_sa,
    output wire [ 7:0] evt_cmd_tag,
    output wire [31:0] evt_cmd_arg,
    input  wire        sac_cmd_done,
    input  wire [ 7:0] sac_cmd_done_tag,
    input  wire [ 7:0] sac_cmd_done_status,
    input  wire [ 3:0] sac_cmd_done_op,
    input  wire [11:0] sac_cmd_done_sa,
    input  wire        sac_evt_valid,
    input  wire [63:0] sac_evt_data,
    input  wire        seq_evt_valid,
    input  wire [63:0] seq_evt_data,
    input  wire [ 1:0] sac_ecc_corr,
    input  wire        frm_rec_valid,
    output wire        evt_rec_ready,
    input  wire [63:0] frm_rec_data,
    output wire        m_axis_rec_tvalid,
    input  wire        m_axis_rec_tready,
    output wire [63:0] m_axis_rec_tdata,
    output wire        m_axis_rec_tlast,
    output wire        irq
);

  `include "sk_defs.vh"
  `include "sk_regs.vh"

  localparam ADDR_W = SK_AXIL_ADDR_W;
  localparam EVT_W = 64;
  localparam EVT_PTR_W = 6;
  localparam EVT_CNT_W = 7;
  localparam [EVT_CNT_W-1:0] EVT_FULL = SK_EVT_DEPTH;
  localparam CMD_CNT_W = 4;
  localparam [CMD_CNT_W-1:0] CMD_FULL = SK_CMD_DEPTH;
  localparam CMD_W = SK_CMD_OP_W + 8 + SK_SA_W + 32;
  localparam REC_CNT_W = 5;
  localparam SAT_W = 32;
  localparam [SAT_W-1:0] SAT_MAX = {SAT_W{1'b1}};
  localparam [31:0] ID_VALUE = (DIRECTION != 0) ? SK_ID_INGRESS : SK_ID_EGRESS;

  // Hold READY low for a short start-up count after reset
  localparam START_W = 2;

  function [31:0] strb_merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strb;
    integer i;
    begin
      for (i = 0; i < 4; i = i + 1) begin
        strb_merge[8*i+:8] = strb[i] ? new_value[8*i+:8] : old_value[8*i+:8];
      end
    end
  endfunction

  // Capture write address and data
  reg              aw_held;
  reg [ADDR_W-1:0] aw_addr;
  reg              w_held;
  reg [      31:0] w_data;
  reg [       3:0] w_strb;

  // Gate the readies with the synchronized reset so that an access presented
  // in the first cycle after release is taken
  assign s_axil_awready = rst_n & ~aw_held;
  assign s_axil_wready  = rst_n & ~w_held;

  wire wr_exec = aw_held & w_held & ~s_axil_bvalid;
  wire b_done = s_axil_bvalid & s_axil_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end else if (b_done) begin
        aw_held <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end else if (b_done) begin
        w_held <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // Decode the write
  wire [  ADDR_W-3:0] aw_word = aw_addr[ADDR_W-1:2];

  wire                wr_ctrl = wr_exec & (aw_word == SK_REG_CTRL[ADDR_W-1:2]);
  wire                wr_base_lo = wr_exec & (aw_word == SK_REG_CTX_BASE_LO[ADDR_W-1:2]);
  wire                wr_base_hi = wr_exec & (aw_word == SK_REG_CTX_BASE_HI[ADDR_W-1:2]);
  wire                wr_udp_port = wr_exec & (aw_word == SK_REG_UDP_PORT[ADDR_W-1:2]);
  wire                wr_irq_status = wr_exec & (aw_word == SK_REG_IRQ_STATUS[ADDR_W-1:2]);
  wire                wr_irq_mask = wr_exec & (aw_word == SK_REG_IRQ_MASK[ADDR_W-1:2]);
  wire                wr_cmd_word = wr_exec & (aw_word == SK_REG_CMD_WORD[ADDR_W-1:2]);
  wire                wr_cmd_arg = wr_exec & (aw_word == SK_REG_CMD_ARG[ADDR_W-1:2]);
  wire                wr_evt_pop = wr_exec & (aw_word == SK_REG_EVT_POP[ADDR_W-1:2]);
  wire                wr_evt_lost = wr_exec & (aw_word == SK_REG_EVT_LOST[ADDR_W-1:2]);
  wire                wr_ecc = wr_exec & (aw_word == SK_REG_ECC_CORRECTED[ADDR_W-1:2]);

  // Update the read-write registers
  reg                 ctrl_enable;
  reg  [        31:0] ctx_base_lo;
  reg  [        31:0] ctx_base_hi;
  reg  [        15:0] udp_port;
  reg  [SK_IRQ_W-1:0] irq_mask;
  reg  [        31:0] cmd_arg;

  wire [        31:0] base_lo_merged = strb_merge(ctx_base_lo, w_data, w_strb);
  wire [        31:0] base_hi_merged = strb_merge(ctx_base_hi, w_data, w_strb);
  wire [        31:0] udp_merged = strb_merge({16'd0, udp_port}, w_data, w_strb);
  wire [        31:0] arg_merged = strb_merge(cmd_arg, w_data, w_strb);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctx_base_lo <= 32'd0;
      ctx_base_hi <= 32'd0;
      udp_port    <= SK_UDP_PORT_RESET;
      irq_mask    <= {SK_IRQ_W{1'b0}};
      cmd_arg     <= 32'd0;
    end else begin
      if (wr_ctrl && w_strb[0]) begin
        ctrl_enable <= w_data[SK_CTRL_ENABLE];
      end
      if (wr_base_lo) begin
        ctx_base_lo <= {base_lo_merged[31:SK_CTX_BASE_ALIGN_W], {SK_CTX_BASE_ALIGN_W{1'b0}}};
      end
      if (wr_base_hi) begin
        ctx_base_hi <= base_hi_merged;
      end
      if (wr_udp_port) begin
        udp_port <= udp_merged[15:0];
      end
      if (wr_irq_mask && w_strb[0]) begin
        irq_mask <= w_data[SK_IRQ_W-1:0];
      end
      if (wr_cmd_arg) begin
        cmd_arg <= arg_merged;
      end
    end
  end

  assign evt_enable   = ctrl_enable;
  assign evt_ctx_base = {ctx_base_hi, ctx_base_lo};
  assign evt_udp_port = udp_port;

  // Count the start-up cycles
  reg [START_W-1:0] start_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_count <= {START_W{1'b0}};
      evt_ready   <= 1'b0;
    end else begin
      if (!evt_ready) begin
        start_count <= start_count + 1'b1;
      end
      if (&start_count) begin
        evt_ready <= 1'b1;
      end
    end
  end

  assign evt_in_hold = ~(evt_ready & ctrl_enable);

  // Queue commands
  wire [    CMD_W-1:0] cmd_in_data;
  wire [    CMD_W-1:0] cmd_out_data;
  wire                 cmd_in_ready;
  wire [CMD_CNT_W-1:0] cmd_count;
  wire                 cmd_full = (cmd_count == CMD_FULL);
  wire                 cmd_push = wr_cmd_word & ~cmd_full;

  assign cmd_in_data = {
    w_data[SK_CMDW_OP_LSB+:SK_CMD_OP_W],
    w_data[SK_CMDW_TAG_LSB+:8],
    w_data[SK_CMDW_SA_LSB+:SK_SA_W],
    cmd_arg
  };

  sk_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(SK_CMD_DEPTH),
      .CNT_W(CMD_CNT_W)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_push),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_in_data),
      .out_valid(evt_cmd_valid),
      .out_ready(sac_cmd_ready),
      .out_data (cmd_out_data),
      .count    (cmd_count)
  );

  assign {evt_cmd_op, evt_cmd_tag, evt_cmd_sa, evt_cmd_arg} = cmd_out_data;

  // Answer the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= SK_AXIL_OKAY;
    end else if (wr_exec) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= (wr_cmd_word && cmd_full) ? SK_AXIL_SLVERR : SK_AXIL_OKAY;
    end else if (b_done) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= SK_AXIL_OKAY;
    end
  end

  // Form the command-done event
  wire [EVT_W-1:0] cmd_evt_data;

  assign cmd_evt_data = {
    SK_EVT_CMD_DONE,
    4'd0,
    sac_cmd_done_sa,
    sac_cmd_done_tag,
    sac_cmd_done_status,
    20'd0,
    sac_cmd_done_op
  };

  // Queue events in flops. Up to three arrive in a cycle and are taken in the
  // fixed order sk_sac, sk_seq, command done.
  reg [EVT_W-1:0] evq_mem[0:SK_EVT_DEPTH-1];
  reg [EVT_PTR_W-1:0] evq_wr_ptr;
  reg [EVT_PTR_W-1:0] evq_rd_ptr;
  reg [EVT_CNT_W-1:0] evq_count;

  wire evq_empty = (evq_count == {EVT_CNT_W{1'b0}});
  wire evq_pop = wr_evt_pop & ~evq_empty;

  wire [1:0] slot_seq = {1'b0, sac_evt_valid};
  wire [1:0] slot_cmd = {1'b0, sac_evt_valid} + {1'b0, seq_evt_valid};
  wire [EVT_CNT_W-1:0] evq_space = (EVT_FULL - evq_count) + {{(EVT_CNT_W - 1) {1'b0}}, evq_pop};
  wire take_sac = sac_evt_valid & (evq_space > 7'd0);
  wire take_seq = seq_evt_valid & (evq_space > {5'd0, slot_seq});
  wire take_cmd = sac_cmd_done & (evq_space > {5'd0, slot_cmd});
  wire [1:0] taken = {1'b0, take_sac} + {1'b0, take_seq} + {1'b0, take_cmd};
  wire [1:0] offered = {1'b0, sac_evt_valid} + {1'b0, seq_evt_valid} + {1'b0, sac_cmd_done};
  wire [1:0] lost = offered - taken;

  always @(posedge clk) begin
    if (take_sac) begin
      evq_mem[evq_wr_ptr] <= sac_evt_data;
    end
    if (take_seq) begin
      evq_mem[evq_wr_ptr+{4'd0, slot_seq}] <= seq_evt_data;
    end
    if (take_cmd) begin
      evq_mem[evq_wr_ptr+{4'd0, slot_cmd}] <= cmd_evt_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_wr_ptr <= {EVT_PTR_W{1'b0}};
      evq_rd_ptr <= {EVT_PTR_W{1'b0}};
      evq_count  <= {EVT_CNT_W{1'b0}};
    end else begin
      evq_wr_ptr <= evq_wr_ptr + {4'd0, taken};
      evq_rd_ptr <= evq_rd_ptr + {{(EVT_PTR_W - 1) {1'b0}}, evq_pop};
      evq_count  <= evq_count + {5'd0, taken} - {{(EVT_CNT_W - 1) {1'b0}}, evq_pop};
    end
  end

  wire [EVT_W-1:0] evq_head = evq_empty ? {EVT_W{1'b0}} : evq_mem[evq_rd_ptr];

  // Count lost events and flag the overflow. The loss count is registered
  // so that the queue decode and the 32-bit saturating add take separate
  // cycles.
  reg  [      1:0] lost_q;
  reg  [SAT_W-1:0] evt_lost;
  reg              irq_overflow;
  wire [  SAT_W:0] evt_lost_sum = {1'b0, evt_lost} + {{(SAT_W - 1) {1'b0}}, lost_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q       <= 2'd0;
      evt_lost     <= {SAT_W{1'b0}};
      irq_overflow <= 1'b0;
    end else begin
      lost_q <= lost;
      if (wr_evt_lost) begin
        evt_lost <= {{(SAT_W - 2) {1'b0}}, lost_q};
      end else begin
        evt_lost <= evt_lost_sum[SAT_W] ? SAT_MAX : evt_lost_sum[SAT_W-1:0];
      end
      if (lost_q != 2'd0) begin
        irq_overflow <= 1'b1;
      end else if (wr_irq_status && w_strb[0] && w_data[SK_IRQ_OVERFLOW]) begin
        irq_overflow <= 1'b0;
      end
    end
  end

  // Count corrected ECC errors, registered at the port and cleared the same way
  reg  [      1:0] ecc_corr_q;
  reg  [SAT_W-1:0] ecc_corrected;
  wire [  SAT_W:0] ecc_sum = {1'b0, ecc_corrected} + {{(SAT_W - 1) {1'b0}}, ecc_corr_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_q    <= 2'd0;
      ecc_corrected <= {SAT_W{1'b0}};
    end else begin
      ecc_corr_q <= sac_ecc_corr;
      if (wr_ecc) begin
        ecc_corrected <= {{(SAT_W - 2) {1'b0}}, ecc_corr_q};
      end else begin
        ecc_corrected <= ecc_sum[SAT_W] ? SAT_MAX : ecc_sum[SAT_W-1:0];
      end
    end
  end

  // Drive the interrupt
  wire [SK_IRQ_W-1:0] irq_status = {irq_overflow, ~evq_empty};

  assign irq = |(irq_status & irq_mask);

  // Answer reads
  reg              ar_pending;
  reg [ADDR_W-1:0] ar_addr;
  reg [      31:0] rd_value;

  assign s_axil_arready = rst_n & ~ar_pending & ~s_axil_rvalid;
  assign s_axil_rresp   = SK_AXIL_OKAY;

  always @(*) begin
    rd_value = 32'd0;
    case ({
      ar_addr[ADDR_W-1:2], 2'b00
    })
      SK_REG_ID:            rd_value = ID_VALUE;
      SK_REG_CTRL:          rd_value[SK_CTRL_ENABLE] = ctrl_enable;
      SK_REG_STATUS: begin
        rd_value[SK_STATUS_READY]     = evt_ready;
        rd_value[SK_STATUS_CMD_FULL]  = cmd_full;
        rd_value[SK_STATUS_EVT_EMPTY] = evq_empty;
      end
      SK_REG_CTX_BASE_LO:   rd_value = ctx_base_lo;
      SK_REG_CTX_BASE_HI:   rd_value = ctx_base_hi;
      SK_REG_UDP_PORT:      rd_value[15:0] = udp_port;
      SK_REG_IRQ_STATUS:    rd_value[SK_IRQ_W-1:0] = irq_status;
      SK_REG_IRQ_MASK:      rd_value[SK_IRQ_W-1:0] = irq_mask;
      SK_REG_CMD_ARG:       rd_value = cmd_arg;
      SK_REG_CMD_SPACE:     rd_value[CMD_CNT_W-1:0] = CMD_FULL - cmd_count;
      SK_REG_EVT_LO:        rd_value = evq_head[31:0];
      SK_REG_EVT_HI:        rd_value = evq_head[63:32];
      SK_REG_EVT_COUNT:     rd_value[EVT_CNT_W-1:0] = evq_count;
      SK_REG_EVT_LOST:      rd_value = evt_lost;
      SK_REG_ECC_CORRECTED: rd_value = ecc_corrected;
      default:              rd_value = 32'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pending    <= 1'b0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= 32'd0;
    end else begin
      if (ar_pending) begin
        s_axil_rdata <= rd_value;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_pending <= 1'b1;
      end else if (ar_pending) begin
        ar_pending <= 1'b0;
      end
      if (ar_pending) begin
        s_axil_rvalid <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr;
    end
  end

  // Buffer the record stream
  wire [REC_CNT_W-1:0] rec_count;

  sk_fifo #(
      .WIDTH(64),
      .DEPTH(SK_REC_DEPTH),
      .CNT_W(REC_CNT_W)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frm_rec_valid),
      .in_ready (evt_rec_ready),
      .in_data  (frm_rec_data),
      .out_valid(m_axis_rec_tvalid),
      .out_ready(m_axis_rec_tready),
      .out_data (m_axis_rec_tdata),
      .count    (rec_count)
  );

  assign m_axis_rec_tlast = 1'b1;

  // Sink the bits no register keeps
  wire unused_ok = &{
    1'b0,
    base_lo_merged[SK_CTX_BASE_ALIGN_W-1:0],
    udp_merged[31:16],
    aw_addr[1:0],
    ar_addr[1:0],
    cmd_in_ready,
    rec_count
  };

endmodule
