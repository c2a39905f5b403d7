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
    output wire [ 7:0] evt_cmd_lai,
    input  wire        sac_cmd_done,
    input  wire [ 7:0] sac_cmd_done_tag,
    input  wire [ 7:0] sac_cmd_done_status,
    input  wire [ 3:0] sac_cmd_done_op,
    input  wire [11:0] sac_cmd_done_sa,
    input  wire        sac_evt_valid,
    input  wire [63:0] sac_evt_data,
    input  wire [ 2:0] sac_evt_lost,
    input  wire        seq_evt_valid,
    input  wire [63:0] seq_evt_data,
    input  wire [ 1:0] sac_ecc_corr,
    input  wire [ 1:0] sac_ecc_uncorr,
    input  wire        s_axis_pkt_tvalid,
    input  wire        s_axis_pkt_tready,
    input  wire [31:0] s_axis_pkt_tkeep,
    input  wire        s_axis_pkt_tlast,
    input  wire        m_axis_pkt_tvalid,
    input  wire        m_axis_pkt_tready,
    input  wire [31:0] m_axis_pkt_tkeep,
    input  wire        m_axis_pkt_tlast,
    input  wire [31:0] m_axis_pkt_tuser,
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
  localparam WORD_W = ADDR_W - 2;
  localparam EVT_W = 64;
  localparam EVT_PTR_W = 6;
  localparam EVT_CNT_W = 7;
  localparam [EVT_CNT_W-1:0] EVT_FULL = SK_EVT_DEPTH;
  localparam LOST_W = 4;
  localparam CMD_CNT_W = 4;
  localparam [CMD_CNT_W-1:0] CMD_FULL = SK_CMD_DEPTH;
  localparam CMD_W = SK_CMD_OP_W + 8 + SK_LAI_W + SK_SA_W + 32;
  localparam REC_CNT_W = 5;
  localparam SAT_W = 32;
  localparam [SAT_W-1:0] SAT_MAX = {SAT_W{1'b1}};
  localparam [31:0] ID_VALUE = (DIRECTION != 0) ? SK_ID_INGRESS : SK_ID_EGRESS;

  // Traffic counters and their read windows
  localparam BYTES_W = 6;
  localparam CNT_NUM = SK_CNT_NUM;
  localparam CNT_SEL_W = 4;
  localparam RSN_NUM = SK_RSN_CNT_LAST + 1;
  localparam RSN_SEL_W = 5;
  localparam WINDOW_W = ADDR_W - 7;
  localparam [WINDOW_W-1:0] CNT_WINDOW = SK_REG_CNT_BASE[ADDR_W-1:7];
  localparam [WINDOW_W-1:0] RSN_WINDOW = SK_REG_RSN_BASE[ADDR_W-1:7];

  // Per-SA drop counter operations
  localparam OP_W = 2;
  localparam [OP_W-1:0] OP_NONE = 2'd0;
  localparam [OP_W-1:0] OP_COUNT = 2'd1;
  localparam [OP_W-1:0] OP_READ = 2'd2;
  localparam [OP_W-1:0] OP_CLEAR = 2'd3;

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

  function [BYTES_W-1:0] keep_bytes;
    input [SK_KEEP_W-1:0] keep;
    integer i;
    begin
      keep_bytes = {BYTES_W{1'b0}};
      for (i = 0; i < SK_KEEP_W; i = i + 1) begin
        keep_bytes = keep_bytes + {{(BYTES_W - 1) {1'b0}}, keep[i]};
      end
    end
  endfunction

  function [SAT_W-1:0] sat_inc;
    input [SAT_W-1:0] value;
    begin
      sat_inc = (&value) ? value : value + 1'b1;
    end
  endfunction

  // Capture write address and data
  reg              aw_held;
  reg [ADDR_W-1:0] aw_addr;
  reg              w_held;
  reg [      31:0] w_data;
  reg [       3:0] w_strb;
  reg              clr_req;

  // Gate the readies with the synchronized reset so that an access presented
  // in the first cycle after release is taken
  assign s_axil_awready = rst_n & ~aw_held;
  assign s_axil_wready  = rst_n & ~w_held;

  // Take accesses without the reset term, which keeps the reset net out of the address and
  // data enables. The held flags are in reset themselves, so nothing is taken in reset.
  wire aw_take = s_axil_awvalid & ~aw_held;
  wire w_take = s_axil_wvalid & ~w_held;

  wire wr_exec = aw_held & w_held & ~s_axil_bvalid & ~clr_req;
  wire b_done = s_axil_bvalid & s_axil_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held <= 1'b1;
      end else if (b_done) begin
        aw_held <= 1'b0;
      end
      if (w_take) begin
        w_held <= 1'b1;
      end else if (b_done) begin
        w_held <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
  end

  // Decode the write
  wire [  WORD_W-1:0] aw_word = aw_addr[ADDR_W-1:2];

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
  wire                wr_ecc_unc = wr_exec & (aw_word == SK_REG_ECC_UNCORRECTABLE[ADDR_W-1:2]);
  wire                wr_sa_index = wr_exec & (aw_word == SK_REG_SA_DROP_INDEX[ADDR_W-1:2]);
  wire                wr_sa_count = wr_exec & (aw_word == SK_REG_SA_DROP_COUNT[ADDR_W-1:2]);
  wire                wr_cnt = wr_exec & (aw_addr[ADDR_W-1:7] == CNT_WINDOW);
  wire                wr_rsn = wr_exec & (aw_addr[ADDR_W-1:7] == RSN_WINDOW);

  // Update the read-write registers
  reg                 ctrl_enable;
  reg  [        31:0] ctx_base_lo;
  reg  [        31:0] ctx_base_hi;
  reg  [        15:0] udp_port;
  reg  [SK_IRQ_W-1:0] irq_mask;
  reg  [        31:0] cmd_arg;
  reg  [ SK_SA_W-1:0] sa_index;

  wire [        31:0] base_lo_merged = strb_merge(ctx_base_lo, w_data, w_strb);
  wire [        31:0] base_hi_merged = strb_merge(ctx_base_hi, w_data, w_strb);
  wire [        31:0] udp_merged = strb_merge({16'd0, udp_port}, w_data, w_strb);
  wire [        31:0] arg_merged = strb_merge(cmd_arg, w_data, w_strb);
  wire [        31:0] index_merged = strb_merge({20'd0, sa_index}, w_data, w_strb);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctx_base_lo <= 32'd0;
      ctx_base_hi <= 32'd0;
      udp_port    <= SK_UDP_PORT_RESET;
      irq_mask    <= {SK_IRQ_W{1'b0}};
      cmd_arg     <= 32'd0;
      sa_index    <= {SK_SA_W{1'b0}};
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
      if (wr_sa_index) begin
        sa_index <= index_merged[SK_SA_W-1:0];
      end
    end
  end

  assign evt_enable   = ctrl_enable;
  assign evt_ctx_base = {ctx_base_hi, ctx_base_lo};
  assign evt_udp_port = udp_port;

  // Sweep the per-SA counters once after reset, one word a cycle, and hold
  // the input until the last word is written
  reg [SK_SA_W-1:0] sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= {SK_SA_W{1'b0}};
      evt_ready  <= 1'b0;
    end else begin
      if (!evt_ready) begin
        sweep_addr <= sweep_addr + 1'b1;
      end
      if (&sweep_addr) begin
        evt_ready <= 1'b1;
      end
    end
  end

  assign evt_in_hold = ~(evt_ready & ctrl_enable);

  // Queue commands
  wire [    CMD_W-1:0] cmd_in_data;
  wire [    CMD_W-1:0] cmd_out_data;
  wire                 cmd_in_ready;
  wire                 cmd_out_valid;
  wire [CMD_CNT_W-1:0] cmd_count;
  wire                 cmd_full = (cmd_count == CMD_FULL);
  wire                 cmd_push = wr_cmd_word & ~cmd_full;
  reg                  cmd_busy;

  assign cmd_in_data = {
    w_data[SK_CMDW_OP_LSB+:SK_CMD_OP_W],
    w_data[SK_CMDW_TAG_LSB+:8],
    w_data[SK_CMDW_LAI_LSB+:SK_LAI_W],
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
      .out_valid(cmd_out_valid),
      .out_ready(sac_cmd_ready & ~cmd_busy),
      .out_data (cmd_out_data),
      .count    (cmd_count)
  );

  assign evt_cmd_valid = cmd_out_valid & ~cmd_busy;
  assign {evt_cmd_op, evt_cmd_tag, evt_cmd_lai, evt_cmd_sa, evt_cmd_arg} = cmd_out_data;

  // Hold the next command until the running one reports done
  wire cmd_start = evt_cmd_valid & sac_cmd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy <= 1'b0;
    end else if (cmd_start) begin
      cmd_busy <= ~sac_cmd_done;
    end else if (sac_cmd_done) begin
      cmd_busy <= 1'b0;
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
  wire [LOST_W-1:0] lost = {2'b00, offered - taken} + {1'b0, sac_evt_lost};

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

  wire [ EVT_W-1:0] evq_head = evq_empty ? {EVT_W{1'b0}} : evq_mem[evq_rd_ptr];

  // Count lost events and flag the overflow. The loss count is registered
  // so that the queue decode and the 32-bit saturating add take separate
  // cycles.
  reg  [LOST_W-1:0] lost_q;
  reg  [ SAT_W-1:0] evt_lost;
  reg               irq_overflow;
  wire [   SAT_W:0] evt_lost_sum = {1'b0, evt_lost} + {{(SAT_W - LOST_W + 1) {1'b0}}, lost_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q       <= {LOST_W{1'b0}};
      evt_lost     <= {SAT_W{1'b0}};
      irq_overflow <= 1'b0;
    end else begin
      lost_q <= lost;
      if (wr_evt_lost) begin
        evt_lost <= {{(SAT_W - LOST_W) {1'b0}}, lost_q};
      end else begin
        evt_lost <= evt_lost_sum[SAT_W] ? SAT_MAX : evt_lost_sum[SAT_W-1:0];
      end
      if (lost_q != {LOST_W{1'b0}}) begin
        irq_overflow <= 1'b1;
      end else if (wr_irq_status && w_strb[0] && w_data[SK_IRQ_OVERFLOW]) begin
        irq_overflow <= 1'b0;
      end
    end
  end

  // Count ECC errors, registered at the port and cleared the same way
  reg  [      1:0] ecc_corr_q;
  reg  [      1:0] ecc_unc_q;
  reg  [SAT_W-1:0] ecc_corrected;
  reg  [SAT_W-1:0] ecc_uncorrectable;
  wire [  SAT_W:0] ecc_sum = {1'b0, ecc_corrected} + {{(SAT_W - 1) {1'b0}}, ecc_corr_q};
  wire [  SAT_W:0] ecc_unc_sum = {1'b0, ecc_uncorrectable} + {{(SAT_W - 1) {1'b0}}, ecc_unc_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_q        <= 2'd0;
      ecc_unc_q         <= 2'd0;
      ecc_corrected     <= {SAT_W{1'b0}};
      ecc_uncorrectable <= {SAT_W{1'b0}};
    end else begin
      ecc_corr_q <= sac_ecc_corr;
      ecc_unc_q  <= sac_ecc_uncorr;
      if (wr_ecc) begin
        ecc_corrected <= {{(SAT_W - 2) {1'b0}}, ecc_corr_q};
      end else begin
        ecc_corrected <= ecc_sum[SAT_W] ? SAT_MAX : ecc_sum[SAT_W-1:0];
      end
      if (wr_ecc_unc) begin
        ecc_uncorrectable <= {{(SAT_W - 2) {1'b0}}, ecc_unc_q};
      end else begin
        ecc_uncorrectable <= ecc_unc_sum[SAT_W] ? SAT_MAX : ecc_unc_sum[SAT_W-1:0];
      end
    end
  end

  // Drive the interrupt from a flop
  wire [SK_IRQ_W-1:0] irq_status = {irq_overflow, ~evq_empty};
  reg                 irq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_mask);
    end
  end

  assign irq = irq_q;

  // Buffer the record stream
  wire [REC_CNT_W-1:0] rec_count;
  wire                 rec_out_valid;
  reg                  rec_pause;
  wire                 rec_fire = m_axis_rec_tvalid & m_axis_rec_tready;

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
      .out_valid(rec_out_valid),
      .out_ready(m_axis_rec_tready & ~rec_pause),
      .out_data (m_axis_rec_tdata),
      .count    (rec_count)
  );

  assign m_axis_rec_tvalid = rec_out_valid & ~rec_pause;
  assign m_axis_rec_tlast  = 1'b1;

  // Register the port handshakes for the traffic counters
  reg                  in_beat_s1;
  reg                  in_last_s1;
  reg  [  BYTES_W-1:0] in_bytes_s1;
  reg                  out_beat_s1;
  reg                  out_last_s1;
  reg  [  BYTES_W-1:0] out_bytes_s1;
  reg  [          1:0] out_status_s1;
  reg                  rec_fire_s1;
  reg  [ SK_RSN_W-1:0] rec_rsn_s1;
  reg  [  CNT_NUM-1:0] cnt_clear_s1;
  reg  [  RSN_NUM-1:0] rsn_clear_s1;

  wire                 in_fire = s_axis_pkt_tvalid & s_axis_pkt_tready;
  wire                 out_fire = m_axis_pkt_tvalid & m_axis_pkt_tready;
  wire [CNT_SEL_W-1:0] wr_cnt_sel = aw_addr[3+:CNT_SEL_W];
  wire [RSN_SEL_W-1:0] wr_rsn_sel = aw_addr[2+:RSN_SEL_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_s1   <= 1'b0;
      in_last_s1   <= 1'b0;
      out_beat_s1  <= 1'b0;
      out_last_s1  <= 1'b0;
      rec_fire_s1  <= 1'b0;
      cnt_clear_s1 <= {CNT_NUM{1'b0}};
      rsn_clear_s1 <= {RSN_NUM{1'b0}};
    end else begin
      in_beat_s1   <= in_fire;
      in_last_s1   <= in_fire & s_axis_pkt_tlast;
      out_beat_s1  <= out_fire;
      out_last_s1  <= out_fire & m_axis_pkt_tlast;
      rec_fire_s1  <= rec_fire;
      cnt_clear_s1 <= {CNT_NUM{wr_cnt}} & ({{(CNT_NUM - 1) {1'b0}}, 1'b1} << wr_cnt_sel);
      rsn_clear_s1 <= {RSN_NUM{wr_rsn}} & ({{(RSN_NUM - 1) {1'b0}}, 1'b1} << wr_rsn_sel);
    end
  end

  always @(posedge clk) begin
    in_bytes_s1   <= keep_bytes(s_axis_pkt_tkeep);
    out_bytes_s1  <= keep_bytes(m_axis_pkt_tkeep);
    out_status_s1 <= m_axis_pkt_tuser[SK_OUSER_ST_LSB+:2];
    rec_rsn_s1    <= m_axis_rec_tdata[SK_REC_RSN_LSB+:SK_RSN_W];
  end

  // Pick each 64-bit counter's increment
  wire [        BYTES_W-1:0] inc_one = {{(BYTES_W - 1) {1'b0}}, 1'b1};
  wire [        BYTES_W-1:0] inc_zero = {BYTES_W{1'b0}};
  wire                       out_processed = out_beat_s1 & (out_status_s1 == SK_ST_PROCESSED);
  wire                       out_bypass = out_beat_s1 & (out_status_s1 == SK_ST_BYPASS);
  wire                       out_exception = out_beat_s1 & (out_status_s1 == SK_ST_EXCEPTION);
  wire [BYTES_W*CNT_NUM-1:0] cnt_inc_s1;

  assign cnt_inc_s1[BYTES_W*SK_CNT_IN_PKTS+:BYTES_W] = in_last_s1 ? inc_one : inc_zero;
  assign cnt_inc_s1[BYTES_W*SK_CNT_IN_BYTES+:BYTES_W] = in_beat_s1 ? in_bytes_s1 : inc_zero;
  assign cnt_inc_s1[BYTES_W*SK_CNT_PROCESSED_PKTS+:BYTES_W] =
      (out_processed & out_last_s1) ? inc_one : inc_zero;
  assign cnt_inc_s1[BYTES_W*SK_CNT_PROCESSED_BYTES+:BYTES_W] =
      out_processed ? out_bytes_s1 : inc_zero;
  assign cnt_inc_s1[BYTES_W*SK_CNT_BYPASS_PKTS+:BYTES_W] =
      (out_bypass & out_last_s1) ? inc_one : inc_zero;
  assign cnt_inc_s1[BYTES_W*SK_CNT_BYPASS_BYTES+:BYTES_W] = out_bypass ? out_bytes_s1 : inc_zero;
  assign cnt_inc_s1[BYTES_W*SK_CNT_EXCEPTION_PKTS+:BYTES_W] =
      (out_exception & out_last_s1) ? inc_one : inc_zero;
  assign cnt_inc_s1[BYTES_W*SK_CNT_EXCEPTION_BYTES+:BYTES_W] =
      out_exception ? out_bytes_s1 : inc_zero;
  assign cnt_inc_s1[BYTES_W*SK_CNT_RECORDS+:BYTES_W] = rec_fire_s1 ? inc_one : inc_zero;

  // Count in two 32-bit halves a cycle apart. A read of the low word latches
  // the high word with the carry still in flight folded in, so the pair read
  // is one value.
  wire [ CNT_SEL_W-1:0] rd_cnt_sel;
  wire                  rd_cnt_low;
  wire [32*CNT_NUM-1:0] cnt_low_all;
  wire [32*CNT_NUM-1:0] cnt_snap_all;

  genvar gc;
  generate
    for (gc = 0; gc < CNT_NUM; gc = gc + 1) begin : g_cnt
      reg  [31:0] count_low;
      reg  [31:0] count_high;
      reg         carry;
      reg  [31:0] snap_high;
      wire [32:0] low_sum = {1'b0, count_low} + {27'd0, cnt_inc_s1[BYTES_W*gc+:BYTES_W]};
      wire [31:0] high_sum = count_high + {31'd0, carry};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_low  <= 32'd0;
          count_high <= 32'd0;
          carry      <= 1'b0;
          snap_high  <= 32'd0;
        end else begin
          if (cnt_clear_s1[gc]) begin
            count_low  <= {26'd0, cnt_inc_s1[BYTES_W*gc+:BYTES_W]};
            count_high <= 32'd0;
            carry      <= 1'b0;
          end else begin
            {carry, count_low} <= low_sum;
            count_high <= high_sum;
          end
          if (rd_cnt_low && (rd_cnt_sel == gc)) begin
            snap_high <= high_sum;
          end
        end
      end

      assign cnt_low_all[32*gc+:32]  = count_low;
      assign cnt_snap_all[32*gc+:32] = snap_high;
    end
  endgenerate

  // Count records per reason, saturating
  wire [32*RSN_NUM-1:0] rsn_all;

  genvar gr;
  generate
    for (gr = 0; gr < RSN_NUM; gr = gr + 1) begin : g_rsn
      if (gr >= SK_RSN_CNT_FIRST) begin : g_count
        reg  [SAT_W-1:0] count;
        wire [SAT_W-1:0] count_inc = sat_inc(count);
        wire             hit = rec_fire_s1 & (rec_rsn_s1 == gr);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count <= {SAT_W{1'b0}};
          end else if (rsn_clear_s1[gr]) begin
            count <= {{(SAT_W - 1) {1'b0}}, hit};
          end else if (hit) begin
            count <= count_inc;
          end
        end

        assign rsn_all[32*gr+:32] = count;
      end else begin : g_none
        assign rsn_all[32*gr+:32] = 32'd0;
      end
    end
  endgenerate

  // Decide per-SA host operations. A host operation takes the RAM slot at
  // once, and a record accepted in the same cycle waits in a spare register.
  // rec_pause lowers tvalid only after a transfer or while it is already low,
  // which is always the case while the spare is full, so a record never
  // arrives for a full spare. It also keeps records back during the sweep.
  reg                 rd_req;
  reg  [ SK_SA_W-1:0] rd_sa;
  reg  [ SK_SA_W-1:0] clr_sa;
  reg                 rec_tvalid_q;
  reg                 rec_fire_q;
  reg                 spare_valid;
  reg  [ SK_SA_W-1:0] spare_sa;
  reg  [    OP_W-1:0] op_s1;
  reg  [ SK_SA_W-1:0] sa_s1;

  wire                host_req = clr_req | rd_req;
  wire                host_go = host_req & evt_ready;
  wire                clr_go = host_go & clr_req;
  wire                rd_go = host_go & ~clr_req;
  wire [SK_RSN_W-1:0] rec_rsn = m_axis_rec_tdata[SK_REC_RSN_LSB+:SK_RSN_W];
  wire                rec_is_drop = (m_axis_rec_tdata[SK_REC_TYPE_LSB+:4] == SK_REC_DROP);
  wire                rec_has_sa = (rec_rsn >= SK_SA_DROP_RSN_MIN);
  wire                rec_count_sa = rec_fire & rec_is_drop & rec_has_sa;
  wire [ SK_SA_W-1:0] rec_sa = m_axis_rec_tdata[SK_REC_SA_LSB+:SK_SA_W];
  wire                sa_load_spare = spare_valid & ~host_go;

  always @(*) begin
    rec_pause = (host_req | ~evt_ready) & (rec_fire_q | ~rec_tvalid_q);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_tvalid_q <= 1'b0;
      rec_fire_q   <= 1'b0;
      spare_valid  <= 1'b0;
      op_s1        <= OP_NONE;
    end else begin
      rec_tvalid_q <= m_axis_rec_tvalid;
      rec_fire_q   <= rec_fire;
      if (host_go) begin
        op_s1 <= clr_req ? OP_CLEAR : OP_READ;
      end else if (spare_valid || rec_count_sa) begin
        op_s1 <= OP_COUNT;
      end else begin
        op_s1 <= OP_NONE;
      end
      if (host_go) begin
        spare_valid <= spare_valid | rec_count_sa;
      end else begin
        spare_valid <= spare_valid & rec_count_sa;
      end
    end
  end

  always @(posedge clk) begin
    if (host_go) begin
      sa_s1 <= clr_req ? clr_sa : rd_sa;
    end else if (sa_load_spare) begin
      sa_s1 <= spare_sa;
    end else begin
      sa_s1 <= rec_sa;
    end
    if ((host_go && !spare_valid) || sa_load_spare) begin
      spare_sa <= rec_sa;
    end
  end

  // Read the counter word, with forwarding from the two writes the read
  // cannot see: the one in this cycle and the one in the cycle before
  reg  [   OP_W-1:0] op_s2;
  reg  [SK_SA_W-1:0] sa_s2;
  reg  [   OP_W-1:0] op_s3;
  reg  [SK_SA_W-1:0] sa_s3;
  reg  [  SAT_W-1:0] value_s3;
  reg                last_wr_valid;
  reg  [SK_SA_W-1:0] last_wr_sa;
  reg  [  SAT_W-1:0] last_wr_data;
  wire [  SAT_W-1:0] ram_rd_data;
  wire               s3_write = (op_s3 == OP_COUNT) | (op_s3 == OP_CLEAR);
  wire [  SAT_W-1:0] s3_data = (op_s3 == OP_CLEAR) ? {SAT_W{1'b0}} : sat_inc(value_s3);
  wire               ram_wr_en = s3_write | ~evt_ready;
  wire [SK_SA_W-1:0] ram_wr_addr = evt_ready ? sa_s3 : sweep_addr;
  wire [  SAT_W-1:0] ram_wr_data = evt_ready ? s3_data : {SAT_W{1'b0}};
  wire               ram_rd_en = (op_s1 == OP_COUNT) | (op_s1 == OP_READ);
  reg  [  SAT_W-1:0] value_s2;

  always @(*) begin
    if (s3_write && (sa_s3 == sa_s2)) begin
      value_s2 = s3_data;
    end else if (last_wr_valid && (last_wr_sa == sa_s2)) begin
      value_s2 = last_wr_data;
    end else begin
      value_s2 = ram_rd_data;
    end
  end

  sk_ram_1r1w #(
      .DEPTH (SK_SA_NUM),
      .WIDTH (SAT_W),
      .ADDR_W(SK_SA_W)
  ) u_sa_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(sa_s1),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s2         <= OP_NONE;
      op_s3         <= OP_NONE;
      last_wr_valid <= 1'b0;
    end else begin
      op_s2         <= op_s1;
      op_s3         <= op_s2;
      last_wr_valid <= ram_wr_en;
    end
  end

  always @(posedge clk) begin
    sa_s2        <= sa_s1;
    sa_s3        <= sa_s2;
    value_s3     <= value_s2;
    last_wr_sa   <= ram_wr_addr;
    last_wr_data <= ram_wr_data;
  end

  // Track the host requests and answer the clear
  wire rd_sa_count;
  wire ar_take;
  wire sa_read_done = (op_s3 == OP_READ);
  reg  rd_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_req <= 1'b0;
      rd_req  <= 1'b0;
    end else begin
      if (wr_sa_count) begin
        clr_req <= 1'b1;
      end else if (clr_go) begin
        clr_req <= 1'b0;
      end
      if (rd_sa_count) begin
        rd_req <= 1'b1;
      end else if (rd_go) begin
        rd_req <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_sa_count) begin
      clr_sa <= sa_index;
    end
    if (rd_sa_count) begin
      rd_sa <= sa_index;
    end
  end

  // Answer the write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= SK_AXIL_OKAY;
    end else if (wr_exec && !wr_sa_count) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= (wr_cmd_word && cmd_full) ? SK_AXIL_SLVERR : SK_AXIL_OKAY;
    end else if (clr_go) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= SK_AXIL_OKAY;
    end else if (b_done) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= SK_AXIL_OKAY;
    end
  end

  // Answer reads
  reg                  ar_pending;
  reg  [   ADDR_W-1:0] ar_addr;
  reg  [         31:0] rd_value;
  wire [   WORD_W-1:0] ar_word = ar_addr[ADDR_W-1:2];
  wire                 rd_cnt = ar_pending & (ar_addr[ADDR_W-1:7] == CNT_WINDOW);
  wire [RSN_SEL_W-1:0] rd_rsn_sel = ar_addr[2+:RSN_SEL_W];

  assign rd_sa_count    = ar_pending & (ar_word == SK_REG_SA_DROP_COUNT[ADDR_W-1:2]);
  assign rd_cnt_sel     = ar_addr[3+:CNT_SEL_W];
  assign rd_cnt_low     = rd_cnt & ~ar_addr[2];
  assign s_axil_arready = rst_n & ~ar_pending & ~rd_wait & ~s_axil_rvalid;
  assign ar_take = s_axil_arvalid & ~ar_pending & ~rd_wait & ~s_axil_rvalid;
  assign s_axil_rresp   = SK_AXIL_OKAY;

  always @(*) begin
    rd_value = 32'd0;
    case ({
      ar_word, 2'b00
    })
      SK_REG_ID:                rd_value = ID_VALUE;
      SK_REG_CTRL:              rd_value[SK_CTRL_ENABLE] = ctrl_enable;
      SK_REG_STATUS: begin
        rd_value[SK_STATUS_READY]     = evt_ready;
        rd_value[SK_STATUS_CMD_FULL]  = cmd_full;
        rd_value[SK_STATUS_EVT_EMPTY] = evq_empty;
      end
      SK_REG_CTX_BASE_LO:       rd_value = ctx_base_lo;
      SK_REG_CTX_BASE_HI:       rd_value = ctx_base_hi;
      SK_REG_UDP_PORT:          rd_value[15:0] = udp_port;
      SK_REG_IRQ_STATUS:        rd_value[SK_IRQ_W-1:0] = irq_status;
      SK_REG_IRQ_MASK:          rd_value[SK_IRQ_W-1:0] = irq_mask;
      SK_REG_CMD_ARG:           rd_value = cmd_arg;
      SK_REG_CMD_SPACE:         rd_value[CMD_CNT_W-1:0] = CMD_FULL - cmd_count;
      SK_REG_EVT_LO:            rd_value = evq_head[31:0];
      SK_REG_EVT_HI:            rd_value = evq_head[63:32];
      SK_REG_EVT_COUNT:         rd_value[EVT_CNT_W-1:0] = evq_count;
      SK_REG_EVT_LOST:          rd_value = evt_lost;
      SK_REG_ECC_CORRECTED:     rd_value = ecc_corrected;
      SK_REG_ECC_UNCORRECTABLE: rd_value = ecc_uncorrectable;
      SK_REG_SA_DROP_INDEX:     rd_value[SK_SA_W-1:0] = sa_index;
      default: begin
        if (rd_cnt && (rd_cnt_sel < CNT_NUM)) begin
          rd_value = ar_addr[2] ? cnt_snap_all[32*rd_cnt_sel+:32] : cnt_low_all[32*rd_cnt_sel+:32];
        end else if ((ar_addr[ADDR_W-1:7] == RSN_WINDOW) && (rd_rsn_sel < RSN_NUM)) begin
          rd_value = rsn_all[32*rd_rsn_sel+:32];
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pending    <= 1'b0;
      rd_wait       <= 1'b0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= 32'd0;
    end else begin
      if (ar_pending) begin
        s_axil_rdata <= rd_value;
      end else if (rd_wait && sa_read_done) begin
        s_axil_rdata <= value_s3;
      end
      if (ar_take) begin
        ar_pending <= 1'b1;
      end else if (ar_pending) begin
        ar_pending <= 1'b0;
      end
      if (rd_sa_count) begin
        rd_wait <= 1'b1;
      end else if (sa_read_done) begin
        rd_wait <= 1'b0;
      end
      if ((ar_pending && !rd_sa_count) || (rd_wait && sa_read_done)) begin
        s_axil_rvalid <= 1'b1;
      end else if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      ar_addr <= s_axil_araddr;
    end
  end

  // Sink the bits no register keeps
  wire unused_ok = &{
    1'b0,
    base_lo_merged[SK_CTX_BASE_ALIGN_W-1:0],
    udp_merged[31:16],
    index_merged[31:SK_SA_W],
    aw_addr[1:0],
    ar_addr[1:0],
    cmd_in_ready,
    rec_count,
    rsn_clear_s1[0],
    m_axis_pkt_tuser[SK_OUSER_ST_LSB-1:0],
    m_axis_pkt_tuser[31:SK_OUSER_ST_LSB+2]
  };

endmodule
