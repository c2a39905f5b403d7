// SA cache memory side

module sk_sac_mem #(
    parameter DIRECTION = 0
) (
    input wire        clk,
    input wire        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The context base is a multiple of 512, so its low nine bits are ignored.
    input wire [63:0] evt_ctx_base,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write address
    output wire [ 3:0] m_axi_awid,
    output reg  [63:0] m_axi_awaddr,
    output reg  [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output reg         m_axi_awvalid,
    input  wire        m_axi_awready,

    // Write data
    output reg  [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output reg          m_axi_wlast,
    output reg          m_axi_wvalid,
    input  wire         m_axi_wready,

    // Write response
    /* verilator lint_off UNUSEDSIGNAL */
    // Every write uses ID 0, so the B ID carries no information here.
    input  wire [3:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [1:0] m_axi_bresp,
    input  wire       m_axi_bvalid,
    output wire       m_axi_bready,

    // Read address
    output reg  [ 3:0] m_axi_arid,
    output reg  [63:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output reg         m_axi_arvalid,
    input  wire        m_axi_arready,

    // Read data
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    /* verilator lint_off UNUSEDSIGNAL */
    // The burst end comes from the slot beat count, and the checker compares it with rlast.
    input  wire         m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         m_axi_rvalid,
    output reg          m_axi_rready,

    // Fill request
    input  wire        ctl_fill_valid,
    output wire        mem_fill_ready,
    input  wire [11:0] ctl_fill_sa,
    input  wire [ 7:0] ctl_fill_line,

    // Fill done
    output wire          mem_fd_valid,
    input  wire          ctl_fd_ready,
    output wire [   7:0] mem_fd_line,
    output wire [  11:0] mem_fd_sa,
    output wire          mem_fd_err,
    output wire [  31:0] mem_fd_flags,
    output wire [  31:0] mem_fd_spi,
    output wire [  31:0] mem_fd_salt,
    output wire [  15:0] mem_fd_nat,
    output wire [ 255:0] mem_fd_limits,
    output wire [1919:0] mem_fd_rk,
    output wire [ 511:0] mem_fd_hk,
    output wire [ 511:0] mem_fd_tpl,
    output wire [ 511:0] mem_fd_mut,
    output wire [1023:0] mem_fd_win,

    // Write request
    input  wire          ctl_wr_valid,
    output wire          mem_wr_ready,
    input  wire [  11:0] ctl_wr_sa,
    input  wire [   7:0] ctl_wr_line,
    input  wire [   1:0] ctl_wr_kind,
    input  wire [ 511:0] ctl_wr_mut,
    /* verilator lint_off UNUSEDSIGNAL */
    // The egress build writes no window.
    input  wire [1023:0] ctl_wr_win,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          ctl_wr_win_en,
    input  wire          ctl_wr_faulted,

    // Fault bus, one SA per source
    input wire [ 4:0] ctl_flt_valid,
    input wire [59:0] ctl_flt_sa,

    // Write done
    output reg        mem_wd_valid,
    output reg [ 7:0] mem_wd_line,
    output reg [11:0] mem_wd_sa,
    output reg [ 1:0] mem_wd_kind,
    output reg        mem_wd_err,
    output reg        mem_wd_cancel,

    // Read issue, for monitors
    output wire        mem_ar_issue,
    output wire [11:0] mem_ar_sa
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  // Fill slots and receive buffer
  localparam SLOTS = SK_FILL_SLOTS;
  localparam SLOT_W = 3;
  localparam FILL_BEATS = DIRECTION ? SK_CTX_IG_FILL_BEATS : SK_CTX_EG_FILL_BEATS;
  localparam BEAT_W = 4;
  localparam RX_BEAT_W = DIRECTION ? 4 : 3;
  localparam RX_ADDR_W = SLOT_W + RX_BEAT_W;
  localparam RX_DEPTH = 1 << RX_ADDR_W;
  localparam [BEAT_W-1:0] LAST_BEAT = FILL_BEATS - 1;

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_WAIT = 2'd1;
  localparam [1:0] SLOT_READ = 2'd2;
  localparam [1:0] SLOT_DONE = 2'd3;

  // Write-back slots and write buffer
  localparam WB_SLOTS = SK_WB_SLOTS;
  localparam WB_W = 2;
  localparam WB_BEATS = DIRECTION ? 6 : 2;
  localparam WB_WIDTH = WB_BEATS * SK_DATA_W;
  localparam [2:0] WB_LAST_SHORT = 3'd1;
  localparam [2:0] WB_LAST_LONG = 3'd5;

  // Context address split
  localparam BASE_LO_LSB = SK_CTX_STRIDE_LOG2;
  localparam BASE_HI_LSB = SK_CTX_STRIDE_LOG2 + SK_SA_W;
  localparam BASE_HI_W = SK_AXI_ADDR_W - BASE_HI_LSB;
  localparam INC_LOW_W = 22;

  localparam [2:0] AXI_SIZE_32 = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'b01;

  integer                 slot;
  integer                 wb;

  reg                     mem_run_s1;
  reg                     mem_run_q;

  reg     [  SK_SA_W-1:0] mem_base_lo_s1;
  reg     [BASE_HI_W-1:0] mem_base_hi_s1;
  reg     [  INC_LOW_W:0] mem_inc_low_s1;
  reg     [  SK_SA_W-1:0] mem_base_lo;
  reg     [BASE_HI_W-1:0] mem_base_hi;
  reg     [BASE_HI_W-1:0] mem_base_hi_inc;

  reg     [          1:0] mem_slot_state     [   0:SLOTS-1];
  reg     [  SK_SA_W-1:0] mem_slot_sa        [   0:SLOTS-1];
  reg     [    SK_SA_W:0] mem_slot_sum       [   0:SLOTS-1];
  reg     [SK_LINE_W-1:0] mem_slot_line      [   0:SLOTS-1];
  reg     [ WB_SLOTS-1:0] mem_slot_wait      [   0:SLOTS-1];
  reg     [   BEAT_W-1:0] mem_slot_beat      [   0:SLOTS-1];
  reg     [    SLOTS-1:0] mem_slot_err;
  reg     [   SLOT_W-1:0] mem_ar_ptr;

  reg                     mem_r_valid_s1;
  reg     [   SLOT_W-1:0] mem_r_slot_s1;
  reg     [SK_DATA_W-1:0] mem_r_data_s1;
  reg                     mem_r_err_s1;
  reg                     mem_r_id_ok_s1;

  reg     [ WB_SLOTS-1:0] mem_wb_busy;
  reg     [ WB_SLOTS-1:0] mem_wb_aw_done;
  reg     [ WB_SLOTS-1:0] mem_wb_w_done;
  reg     [ WB_SLOTS-1:0] mem_wb_cancel;
  reg     [  SK_SA_W-1:0] mem_wb_sa          [0:WB_SLOTS-1];
  reg     [    SK_SA_W:0] mem_wb_sum         [0:WB_SLOTS-1];
  reg     [SK_LINE_W-1:0] mem_wb_line        [0:WB_SLOTS-1];
  reg     [          1:0] mem_wb_kind        [0:WB_SLOTS-1];
  reg     [ WB_SLOTS-1:0] mem_wb_long;
  reg     [     WB_W-1:0] mem_wb_tail;
  reg     [     WB_W-1:0] mem_wb_aw;
  reg     [     WB_W-1:0] mem_wb_w;
  reg     [     WB_W-1:0] mem_wb_head;
  reg     [          2:0] mem_w_beat;
  reg                     mem_w_rd_ok_s1;
  reg     [     WB_W-1:0] mem_w_rd_slot_s1;

  reg                     mem_b_valid_s1;
  reg                     mem_b_err_s1;
  reg                     mem_run_b;

  wire    [    SLOTS-1:0] mem_slot_free;
  wire    [    SLOTS-1:0] mem_ar_eligible;
  wire    [    SLOTS-1:0] mem_ar_rotated;
  wire    [   SLOT_W-1:0] mem_ar_offset;
  wire    [   SLOT_W-1:0] mem_ar_pick;
  wire                    mem_ar_load;
  wire    [    SK_SA_W:0] mem_ar_sum;
  wire    [   SLOT_W-1:0] mem_fill_pick;
  wire                    mem_fill_take;
  wire    [ WB_SLOTS-1:0] mem_fill_wait;

  wire                    mem_r_last;
  wire    [   BEAT_W-1:0] mem_r_beat;
  wire                    mem_r_write;
  wire    [RX_ADDR_W-1:0] mem_rx_wr_addr;
  wire    [RX_ADDR_W-1:0] mem_rx_rd_addr;
  wire                    fill_buf_rd_en;
  /* verilator lint_off UNUSEDSIGNAL */
  // The egress receive buffer holds eight beats a slot, so beat bit 3 is always zero.
  wire    [          6:0] fill_buf_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [SK_DATA_W-1:0] mem_rx_rd_data;

  wire                    mem_done_valid;
  wire                    fill_slot_ready;
  wire    [   SLOT_W-1:0] mem_done_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // At most eight slots are ever queued, so the queue never fills.
  wire                    mem_done_in_ready;
  wire    [          3:0] mem_done_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                    fill_release_valid;
  wire    [   SLOT_W-1:0] fill_release_slot;

  wire                    mem_wr_take;
  wire    [ WB_SLOTS-1:0] mem_b_clear;
  wire                    mem_retire;
  wire                    mem_retire_cancel;
  wire    [     WB_W-1:0] mem_b_slot;
  wire                    mem_b_fail;
  wire    [  SK_SA_W-1:0] mem_b_fail_sa;
  wire                    mem_b_fail_s1;
  wire                    mem_flt_any;
  wire                    mem_take_flt;
  wire                    mem_take_cancel;
  reg     [ WB_SLOTS-1:0] mem_slot_cancel;
  wire                    mem_aw_load;
  wire                    mem_aw_skip;
  wire                    mem_w_skip;
  wire    [    SK_SA_W:0] mem_aw_sum;
  wire                    mem_w_load;
  wire    [          2:0] mem_w_last_beat;
  wire    [ WB_WIDTH-1:0] mem_wb_wr_data;
  wire    [ WB_WIDTH-1:0] mem_wb_rd_data;

  // Find the lowest set bit of eight
  function [2:0] mem_first;
    input [7:0] value;
    integer i;
    begin
      mem_first = 3'd0;
      for (i = 7; i >= 0; i = i - 1) begin
        if (value[i]) begin
          mem_first = i[2:0];
        end
      end
    end
  endfunction

  // Match an SA against every entry of the fault bus
  function mem_flt_hit;
    input [SK_SA_W-1:0] sa;
    integer i;
    begin
      mem_flt_hit = 1'b0;
      for (i = 0; i < SAC_FLT_SRC; i = i + 1) begin
        if (ctl_flt_valid[i] && (ctl_flt_sa[SK_SA_W*i+:SK_SA_W] == sa)) begin
          mem_flt_hit = 1'b1;
        end
      end
    end
  endfunction

  assign m_axi_awid = SK_AXI_WR_ID;
  assign m_axi_awsize = AXI_SIZE_32;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_wstrb = {SK_KEEP_W{1'b1}};
  assign m_axi_arlen = FILL_BEATS - 1;
  assign m_axi_arsize = AXI_SIZE_32;
  assign m_axi_arburst = AXI_BURST_INCR;

  // Leave reset with every ready low for two cycles, until the context base is registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_run_s1   <= 1'b0;
      mem_run_q    <= 1'b0;
      m_axi_rready <= 1'b0;
      mem_run_b    <= 1'b0;
    end else begin
      mem_run_s1   <= 1'b1;
      mem_run_q    <= mem_run_s1;
      m_axi_rready <= mem_run_s1;
      mem_run_b    <= mem_run_s1;
    end
  end

  // Register the context base, with the upper part pre-incremented for the carry.
  // The increment is split over two stages because the upper part is 43 bits wide.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_base_lo_s1  <= {SK_SA_W{1'b0}};
      mem_base_hi_s1  <= {BASE_HI_W{1'b0}};
      mem_inc_low_s1  <= {(INC_LOW_W + 1) {1'b0}};
      mem_base_lo     <= {SK_SA_W{1'b0}};
      mem_base_hi     <= {BASE_HI_W{1'b0}};
      mem_base_hi_inc <= {BASE_HI_W{1'b0}};
    end else begin
      mem_base_lo_s1 <= evt_ctx_base[BASE_LO_LSB+:SK_SA_W];
      mem_base_hi_s1 <= evt_ctx_base[BASE_HI_LSB+:BASE_HI_W];
      mem_inc_low_s1 <= {1'b0, evt_ctx_base[BASE_HI_LSB+:INC_LOW_W]} + 1'b1;
      mem_base_lo <= mem_base_lo_s1;
      mem_base_hi <= mem_base_hi_s1;
      mem_base_hi_inc <= {
        mem_base_hi_s1[BASE_HI_W-1:INC_LOW_W] + mem_inc_low_s1[INC_LOW_W],
        mem_inc_low_s1[INC_LOW_W-1:0]
      };
    end
  end

  // Allocate the lowest free fill slot
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      assign mem_slot_free[g] = (mem_slot_state[g] == SLOT_FREE);
      assign mem_ar_eligible[g] = (mem_slot_state[g] == SLOT_WAIT) & (mem_slot_wait[g] == {WB_SLOTS{1'b0}});
    end
  endgenerate

  assign mem_fill_pick  = mem_first(mem_slot_free);
  assign mem_fill_ready = mem_run_q & (|mem_slot_free);
  assign mem_fill_take  = ctl_fill_valid & mem_fill_ready;

  // Collect the earlier writes of the same SA, counting one accepted in this cycle
  genvar w;
  generate
    for (w = 0; w < WB_SLOTS; w = w + 1) begin : g_fill_wait
      assign mem_fill_wait[w] = ((mem_wb_busy[w] & (mem_wb_sa[w] == ctl_fill_sa)) |
                                 (mem_wr_take & (mem_wb_tail == w[WB_W-1:0]) & (ctl_wr_sa == ctl_fill_sa))) &
                                ~mem_b_clear[w];
    end
  endgenerate

  // Arbitrate read addresses round robin over ready slots
  assign mem_ar_rotated = (mem_ar_eligible >> mem_ar_ptr) | (mem_ar_eligible << (SLOTS - mem_ar_ptr));
  assign mem_ar_offset = mem_first(mem_ar_rotated);
  assign mem_ar_pick = mem_ar_ptr + mem_ar_offset;
  assign mem_ar_load = mem_run_q & (|mem_ar_eligible) & (~m_axi_arvalid | m_axi_arready);
  assign mem_ar_sum = mem_slot_sum[mem_ar_pick];
  assign mem_ar_issue = mem_ar_load;
  assign mem_ar_sa = mem_slot_sa[mem_ar_pick];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_arid    <= 4'd0;
      m_axi_araddr  <= {SK_AXI_ADDR_W{1'b0}};
      mem_ar_ptr    <= {SLOT_W{1'b0}};
    end else if (mem_ar_load) begin
      m_axi_arvalid <= 1'b1;
      m_axi_arid <= {1'b0, mem_ar_pick};
      m_axi_araddr <= {
        (mem_ar_sum[SK_SA_W] ? mem_base_hi_inc : mem_base_hi),
        mem_ar_sum[SK_SA_W-1:0],
        {SK_CTX_STRIDE_LOG2{1'b0}}
      };
      mem_ar_ptr <= mem_ar_pick + 1'b1;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  // Register read data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_r_valid_s1 <= 1'b0;
    end else begin
      mem_r_valid_s1 <= m_axi_rvalid & m_axi_rready;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid & m_axi_rready) begin
      mem_r_slot_s1  <= m_axi_rid[SLOT_W-1:0];
      mem_r_data_s1  <= m_axi_rdata;
      mem_r_err_s1   <= (m_axi_rresp == SK_AXI_RESP_SLVERR) | (m_axi_rresp == SK_AXI_RESP_DECERR);
      mem_r_id_ok_s1 <= (m_axi_rid[SK_AXI_ID_W-1:SLOT_W] == {(SK_AXI_ID_W - SLOT_W) {1'b0}});
    end
  end

  assign mem_r_beat = mem_slot_beat[mem_r_slot_s1];
  assign mem_r_write = mem_r_valid_s1 & mem_r_id_ok_s1 & (mem_slot_state[mem_r_slot_s1] == SLOT_READ);
  assign mem_r_last = mem_r_write & (mem_r_beat == LAST_BEAT);
  assign mem_rx_wr_addr = {mem_r_slot_s1, mem_r_beat[RX_BEAT_W-1:0]};

  // Step each fill slot through wait, read and done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        mem_slot_state[slot] <= SLOT_FREE;
        mem_slot_wait[slot]  <= {WB_SLOTS{1'b0}};
        mem_slot_beat[slot]  <= {BEAT_W{1'b0}};
      end
      mem_slot_err <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        mem_slot_wait[slot] <= mem_slot_wait[slot] & ~mem_b_clear;

        if (mem_fill_take && (mem_fill_pick == slot[SLOT_W-1:0])) begin
          mem_slot_state[slot] <= SLOT_WAIT;
          mem_slot_wait[slot]  <= mem_fill_wait;
          mem_slot_beat[slot]  <= {BEAT_W{1'b0}};
          mem_slot_err[slot]   <= 1'b0;
        end

        if (mem_ar_load && (mem_ar_pick == slot[SLOT_W-1:0])) begin
          mem_slot_state[slot] <= SLOT_READ;
        end

        if (mem_r_write && (mem_r_slot_s1 == slot[SLOT_W-1:0])) begin
          mem_slot_err[slot] <= mem_slot_err[slot] | mem_r_err_s1;
          if (mem_r_last) begin
            mem_slot_state[slot] <= SLOT_DONE;
            mem_slot_beat[slot]  <= {BEAT_W{1'b0}};
          end else begin
            mem_slot_beat[slot] <= mem_slot_beat[slot] + 1'b1;
          end
        end

        if (fill_release_valid && (fill_release_slot == slot[SLOT_W-1:0])) begin
          mem_slot_state[slot] <= SLOT_FREE;
        end
      end
    end
  end

  // Form the low address sum at request time, which keeps the adder off the arbitration path
  always @(posedge clk) begin
    if (mem_fill_take) begin
      mem_slot_sa[mem_fill_pick]   <= ctl_fill_sa;
      mem_slot_sum[mem_fill_pick]  <= {1'b0, mem_base_lo} + {1'b0, ctl_fill_sa};
      mem_slot_line[mem_fill_pick] <= ctl_fill_line;
    end
  end

  // Buffer read beats, one region per slot
  sk_ram_1r1w #(
      .DEPTH (RX_DEPTH),
      .WIDTH (SK_DATA_W),
      .ADDR_W(RX_ADDR_W)
  ) u_rx_buf (
      .clk    (clk),
      .wr_en  (mem_r_write),
      .wr_addr(mem_rx_wr_addr),
      .wr_data(mem_r_data_s1),
      .rd_en  (fill_buf_rd_en),
      .rd_addr(mem_rx_rd_addr),
      .rd_data(mem_rx_rd_data)
  );

  assign mem_rx_rd_addr = {fill_buf_rd_addr[6:4], fill_buf_rd_addr[RX_BEAT_W-1:0]};

  // Queue completed slots in completion order
  sk_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(SLOTS),
      .CNT_W(4)
  ) u_done_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mem_r_last),
      .in_ready (mem_done_in_ready),
      .in_data  (mem_r_slot_s1),
      .out_valid(mem_done_valid),
      .out_ready(fill_slot_ready),
      .out_data (mem_done_slot),
      .count    (mem_done_count)
  );

  sk_sac_fill #(
      .DIRECTION(DIRECTION)
  ) u_fill (
      .clk               (clk),
      .rst_n             (rst_n),
      .mem_slot_valid    (mem_done_valid),
      .fill_slot_ready   (fill_slot_ready),
      .mem_slot_index    (mem_done_slot),
      .mem_slot_line     (mem_slot_line[mem_done_slot]),
      .mem_slot_sa       (mem_slot_sa[mem_done_slot]),
      .mem_slot_err      (mem_slot_err[mem_done_slot]),
      .fill_buf_rd_en    (fill_buf_rd_en),
      .fill_buf_rd_addr  (fill_buf_rd_addr),
      .mem_buf_rd_data   (mem_rx_rd_data),
      .fill_release_valid(fill_release_valid),
      .fill_release_slot (fill_release_slot),
      .mem_fd_valid      (mem_fd_valid),
      .ctl_fd_ready      (ctl_fd_ready),
      .mem_fd_line       (mem_fd_line),
      .mem_fd_sa         (mem_fd_sa),
      .mem_fd_err        (mem_fd_err),
      .mem_fd_flags      (mem_fd_flags),
      .mem_fd_spi        (mem_fd_spi),
      .mem_fd_salt       (mem_fd_salt),
      .mem_fd_nat        (mem_fd_nat),
      .mem_fd_limits     (mem_fd_limits),
      .mem_fd_rk         (mem_fd_rk),
      .mem_fd_hk         (mem_fd_hk),
      .mem_fd_tpl        (mem_fd_tpl),
      .mem_fd_mut        (mem_fd_mut),
      .mem_fd_win        (mem_fd_win)
  );

  // Allocate write-back slots in issue order
  assign mem_wr_ready = mem_run_q & ~mem_wb_busy[mem_wb_tail];
  assign mem_wr_take = ctl_wr_valid & mem_wr_ready;

  // Retire the head slot on its B response, or without one once a cancelled slot is passed by
  assign mem_retire_cancel = mem_wb_busy[mem_wb_head] & mem_wb_cancel[mem_wb_head] &
      mem_wb_w_done[mem_wb_head] & ~mem_b_valid_s1;
  assign mem_retire = mem_b_valid_s1 | mem_retire_cancel;
  assign mem_b_clear = mem_retire ? ({{(WB_SLOTS - 1) {1'b0}}, 1'b1} << mem_wb_head) : {WB_SLOTS{1'b0}};

  // Find the slot of a B response in this cycle, past the one being retired
  assign mem_b_slot = mem_wb_head + {{(WB_W - 1) {1'b0}}, mem_b_valid_s1};
  assign mem_b_fail = m_axi_bvalid & m_axi_bready & (m_axi_bresp != SK_AXI_RESP_OKAY);
  assign mem_b_fail_sa = mem_wb_sa[mem_b_slot];
  assign mem_b_fail_s1 = mem_b_valid_s1 & mem_b_err_s1;
  assign mem_flt_any = |ctl_flt_valid;

  // Cancel a write taken for an SA that has faulted. The B response of the cycle before is
  // checked here because it reaches the fault bus only one cycle later.
  assign mem_take_flt = mem_flt_hit(ctl_wr_sa);
  assign mem_take_cancel = ctl_wr_faulted | mem_take_flt |
      (mem_b_fail & (ctl_wr_sa == mem_b_fail_sa)) |
      (mem_b_fail_s1 & (ctl_wr_sa == mem_wb_sa[mem_wb_head]));

  // Cancel a waiting write when its SA faults, up to the cycle its address is loaded
  always @(*) begin
    for (wb = 0; wb < WB_SLOTS; wb = wb + 1) begin
      mem_slot_cancel[wb] = mem_wb_busy[wb] & ~mem_wb_aw_done[wb] &
          (mem_flt_hit(mem_wb_sa[wb]) | (mem_b_fail & (mem_wb_sa[wb] == mem_b_fail_sa)));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_wb_busy    <= {WB_SLOTS{1'b0}};
      mem_wb_aw_done <= {WB_SLOTS{1'b0}};
      mem_wb_w_done  <= {WB_SLOTS{1'b0}};
      mem_wb_cancel  <= {WB_SLOTS{1'b0}};
      mem_wb_tail    <= {WB_W{1'b0}};
      mem_wb_head    <= {WB_W{1'b0}};
    end else begin
      mem_wb_cancel <= mem_wb_cancel | mem_slot_cancel;
      if (mem_wr_take) begin
        mem_wb_busy[mem_wb_tail]   <= 1'b1;
        mem_wb_cancel[mem_wb_tail] <= mem_take_cancel;
        mem_wb_tail                <= mem_wb_tail + 1'b1;
      end
      if (mem_aw_load || mem_aw_skip) begin
        mem_wb_aw_done[mem_wb_aw] <= 1'b1;
      end
      if ((mem_w_load && (mem_w_beat == mem_w_last_beat)) || mem_w_skip) begin
        mem_wb_w_done[mem_wb_w] <= 1'b1;
      end
      if (mem_retire) begin
        mem_wb_busy[mem_wb_head]    <= 1'b0;
        mem_wb_aw_done[mem_wb_head] <= 1'b0;
        mem_wb_w_done[mem_wb_head]  <= 1'b0;
        mem_wb_cancel[mem_wb_head]  <= 1'b0;
        mem_wb_head                 <= mem_wb_head + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (mem_wr_take) begin
      mem_wb_sa[mem_wb_tail]   <= ctl_wr_sa;
      mem_wb_sum[mem_wb_tail]  <= {1'b0, mem_base_lo} + {1'b0, ctl_wr_sa};
      mem_wb_line[mem_wb_tail] <= ctl_wr_line;
      mem_wb_kind[mem_wb_tail] <= ctl_wr_kind;
      mem_wb_long[mem_wb_tail] <= (DIRECTION != 0) & ctl_wr_win_en;
    end
  end

  generate
    if (DIRECTION != 0) begin : g_wb_win
      assign mem_wb_wr_data = {ctl_wr_win, ctl_wr_mut};
    end else begin : g_wb_mut
      assign mem_wb_wr_data = ctl_wr_mut;
    end
  endgenerate

  // Keep the four slots in flops. In register files they would use 4 of 32 rows, and the
  // slot pointer and the take would drive one address and enable pin per 46 bits.
  sk_ram_1r1w #(
      .DEPTH (WB_SLOTS),
      .WIDTH (WB_WIDTH),
      .ADDR_W(WB_W),
      .FLOPS (1)
  ) u_wb_buf (
      .clk    (clk),
      .wr_en  (mem_wr_take),
      .wr_addr(mem_wb_tail),
      .wr_data(mem_wb_wr_data),
      .rd_en  (mem_run_q),
      .rd_addr(mem_wb_w),
      .rd_data(mem_wb_rd_data)
  );

  // Issue one write address per slot in order, and pass over a cancelled slot. No address
  // is loaded in a cycle with a fault or a failing B response, so a write of that SA
  // never raises AWVALID after it.
  assign mem_aw_load = mem_run_q & mem_wb_busy[mem_wb_aw] & ~mem_wb_aw_done[mem_wb_aw] &
      ~mem_wb_cancel[mem_wb_aw] & ~mem_flt_any & ~mem_b_fail & (~m_axi_awvalid | m_axi_awready);
  assign mem_aw_skip = mem_wb_busy[mem_wb_aw] & ~mem_wb_aw_done[mem_wb_aw] & mem_wb_cancel[mem_wb_aw];
  assign mem_aw_sum = mem_wb_sum[mem_wb_aw];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= {SK_AXI_ADDR_W{1'b0}};
      m_axi_awlen   <= 8'd0;
      mem_wb_aw     <= {WB_W{1'b0}};
    end else if (mem_aw_load) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awaddr <= {
        (mem_aw_sum[SK_SA_W] ? mem_base_hi_inc : mem_base_hi), mem_aw_sum[SK_SA_W-1:0], SK_CTX_SEQ
      };
      m_axi_awlen <= {5'd0, (mem_wb_long[mem_wb_aw] ? WB_LAST_LONG : WB_LAST_SHORT)};
      mem_wb_aw <= mem_wb_aw + 1'b1;
    end else begin
      if (m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
      if (mem_aw_skip) begin
        mem_wb_aw <= mem_wb_aw + 1'b1;
      end
    end
  end

  // Send write data once the slot's address is out
  assign mem_w_last_beat = mem_wb_long[mem_wb_w] ? WB_LAST_LONG : WB_LAST_SHORT;
  assign mem_w_load = mem_w_rd_ok_s1 & (mem_w_rd_slot_s1 == mem_wb_w) & (~m_axi_wvalid | m_axi_wready);
  assign mem_w_skip = mem_wb_busy[mem_wb_w] & mem_wb_aw_done[mem_wb_w] & ~mem_wb_w_done[mem_wb_w] &
      mem_wb_cancel[mem_wb_w];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_w_rd_ok_s1   <= 1'b0;
      mem_w_rd_slot_s1 <= {WB_W{1'b0}};
      mem_w_beat       <= 3'd0;
      mem_wb_w         <= {WB_W{1'b0}};
      m_axi_wvalid     <= 1'b0;
      m_axi_wlast      <= 1'b0;
    end else begin
      mem_w_rd_ok_s1   <= mem_wb_busy[mem_wb_w] & mem_wb_aw_done[mem_wb_w] & ~mem_wb_w_done[mem_wb_w] &
          ~mem_wb_cancel[mem_wb_w] & ~(mem_w_load & (mem_w_beat == mem_w_last_beat));
      mem_w_rd_slot_s1 <= mem_wb_w;

      if (mem_w_load) begin
        m_axi_wvalid <= 1'b1;
        m_axi_wlast  <= (mem_w_beat == mem_w_last_beat);
        if (mem_w_beat == mem_w_last_beat) begin
          mem_w_beat <= 3'd0;
          mem_wb_w   <= mem_wb_w + 1'b1;
        end else begin
          mem_w_beat <= mem_w_beat + 1'b1;
        end
      end else begin
        if (m_axi_wready) begin
          m_axi_wvalid <= 1'b0;
          m_axi_wlast  <= 1'b0;
        end
        if (mem_w_skip) begin
          mem_wb_w <= mem_wb_w + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mem_w_load) begin
      m_axi_wdata <= mem_wb_rd_data[SK_DATA_W*mem_w_beat+:SK_DATA_W];
    end
  end

  // Hold B responses back while the slot they would belong to is cancelled
  assign m_axi_bready = mem_run_b & ~(mem_wb_busy[mem_b_slot] & mem_wb_cancel[mem_b_slot]);

  // Report write responses in issue order, a cancelled write as a failed one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_b_valid_s1 <= 1'b0;
      mem_b_err_s1   <= 1'b0;
      mem_wd_valid   <= 1'b0;
    end else begin
      mem_b_valid_s1 <= m_axi_bvalid & m_axi_bready;
      mem_b_err_s1   <= m_axi_bresp != SK_AXI_RESP_OKAY;
      mem_wd_valid   <= mem_retire;
    end
  end

  always @(posedge clk) begin
    if (mem_retire) begin
      mem_wd_line   <= mem_wb_line[mem_wb_head];
      mem_wd_sa     <= mem_wb_sa[mem_wb_head];
      mem_wd_kind   <= mem_wb_kind[mem_wb_head];
      mem_wd_err    <= mem_b_err_s1 | ~mem_b_valid_s1;
      mem_wd_cancel <= ~mem_b_valid_s1;
    end
  end

endmodule
