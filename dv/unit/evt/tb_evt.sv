// Register block unit test

module tb_evt #(
    parameter DIRECTION = 0
);

  localparam [15:0] REG_ID = 16'h0000;
  localparam [15:0] REG_CTRL = 16'h0004;
  localparam [15:0] REG_STATUS = 16'h0008;
  localparam [15:0] REG_CTX_BASE_LO = 16'h0010;
  localparam [15:0] REG_CTX_BASE_HI = 16'h0014;
  localparam [15:0] REG_UDP_PORT = 16'h0018;
  localparam [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam [15:0] REG_IRQ_MASK = 16'h0024;
  localparam [15:0] REG_CMD_WORD = 16'h0030;
  localparam [15:0] REG_CMD_ARG = 16'h0034;
  localparam [15:0] REG_CMD_SPACE = 16'h0038;
  localparam [15:0] REG_EVT_LO = 16'h0040;
  localparam [15:0] REG_EVT_HI = 16'h0044;
  localparam [15:0] REG_EVT_POP = 16'h0048;
  localparam [15:0] REG_EVT_COUNT = 16'h004C;
  localparam [15:0] REG_EVT_LOST = 16'h0050;
  localparam [15:0] REG_ECC_CORRECTED = 16'h0060;
  localparam [15:0] REG_ECC_UNCORRECTABLE = 16'h0064;
  localparam [15:0] REG_SA_DROP_INDEX = 16'h0070;
  localparam [15:0] REG_SA_DROP_COUNT = 16'h0074;
  localparam [15:0] REG_CNT_BASE = 16'h0200;
  localparam [15:0] REG_RSN_BASE = 16'h0300;
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  // Traffic counters 0 to 8, then reasons 1 to 20 as 9 to 28
  localparam int NUM_TRAFFIC = 9;
  localparam int NUM_COUNTERS = NUM_TRAFFIC + 20;
  localparam int IN_PKTS = 0;
  localparam int IN_BYTES = 1;
  localparam int RECORDS = 8;
  localparam int RELEASE_LIMIT = 4200;
  localparam longint unsigned MAX32 = 64'hFFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Start with a real falling edge so the asynchronous reset acts at once
  initial #1 rst_n = 1'b0;

  // Connect the device under test
  logic [15:0] s_axil_awaddr = '0;
  logic        s_axil_awvalid = 1'b0;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [ 3:0] s_axil_wstrb = '0;
  logic        s_axil_wvalid = 1'b0;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready = 1'b0;
  logic [15:0] s_axil_araddr = '0;
  logic        s_axil_arvalid = 1'b0;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready = 1'b0;
  logic        evt_enable;
  logic [63:0] evt_ctx_base;
  logic [15:0] evt_udp_port;
  logic        evt_ready;
  logic        evt_in_hold;
  logic        evt_cmd_valid;
  logic        sac_cmd_ready = 1'b0;
  logic [ 3:0] evt_cmd_op;
  logic [11:0] evt_cmd_sa;
  logic [ 7:0] evt_cmd_tag;
  logic [31:0] evt_cmd_arg;
  logic [ 7:0] evt_cmd_lai;
  logic        sac_cmd_done = 1'b0;
  logic [ 7:0] sac_cmd_done_tag = '0;
  logic [ 7:0] sac_cmd_done_status = '0;
  logic [ 3:0] sac_cmd_done_op = '0;
  logic [11:0] sac_cmd_done_sa = '0;
  logic        sac_evt_valid = 1'b0;
  logic [63:0] sac_evt_data = '0;
  logic [ 2:0] sac_evt_lost = '0;
  logic        seq_evt_valid = 1'b0;
  logic [63:0] seq_evt_data = '0;
  logic [ 1:0] sac_ecc_corr = '0;
  logic [ 1:0] sac_ecc_uncorr = '0;
  logic        s_axis_pkt_tvalid = 1'b0;
  logic        s_axis_pkt_tready = 1'b0;
  logic [31:0] s_axis_pkt_tkeep = '0;
  logic        s_axis_pkt_tlast = 1'b0;
  logic        m_axis_pkt_tvalid = 1'b0;
  logic        m_axis_pkt_tready = 1'b0;
  logic [31:0] m_axis_pkt_tkeep = '0;
  logic        m_axis_pkt_tlast = 1'b0;
  logic [31:0] m_axis_pkt_tuser = '0;
  logic        frm_rec_valid = 1'b0;
  logic        evt_rec_ready;
  logic [63:0] frm_rec_data = '0;
  logic        m_axis_rec_tvalid;
  logic        m_axis_rec_tready = 1'b0;
  logic [63:0] m_axis_rec_tdata;
  logic        m_axis_rec_tlast;
  logic        irq;

  localparam [31:0] ID_WANT = 32'h534B_0100 | DIRECTION;

  sk_evt #(
      .DIRECTION(DIRECTION)
  ) dut (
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

  int passed = 0;
  int failed = 0;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("  FAIL %s", what);
    end
  endtask

  task automatic check_value(input logic [63:0] got, input logic [63:0] want, input string what);
    check(got === want, $sformatf("%s: got %h, want %h", what, got, want));
  endtask

  // Reference model of the counters, sampled at every rising edge
  int                     cycle = 0;
  int                     release_cycle = 0;
  longint unsigned        total             [NUM_COUNTERS];
  longint unsigned        total_before      [NUM_COUNTERS];
  longint unsigned        base              [NUM_COUNTERS];
  longint unsigned        offset            [NUM_COUNTERS];
  longint unsigned        latched           [NUM_COUNTERS];
  logic            [15:0] model_aw_addr;
  logic            [31:0] model_read;
  bit                     model_read_known;
  bit                     bvalid_before;
  bit                     rvalid_before;
  int                     last_ar_cycle;
  int                     last_aw_cycle;
  int                     last_w_cycle;
  int                     last_b_cycle;
  int                     last_r_cycle;
  int                     rec_fires;
  int                     drop_cycle        [           $];
  int                     drop_sa           [           $];

  // Map an address onto a model counter, -1 for none
  function automatic int counter_of(input logic [15:0] addr, output bit high);
    logic [15:0] word = {addr[15:2], 2'b00};
    high = word[2];
    if (word >= REG_CNT_BASE && word < REG_CNT_BASE + 16'(8 * NUM_TRAFFIC)) begin
      return int'((word - REG_CNT_BASE) >> 3);
    end
    if (word >= REG_RSN_BASE + 16'd4 && word <= REG_RSN_BASE + 16'd80) begin
      high = 0;
      return NUM_TRAFFIC - 1 + int'((word - REG_RSN_BASE) >> 2);
    end
    return -1;
  endfunction

  function automatic longint unsigned model_value(input int k);
    longint unsigned value = offset[k] + (total[k] - base[k]);
    if (k >= NUM_TRAFFIC && value > MAX32) value = MAX32;
    return value;
  endfunction

  function automatic int keep_count(input logic [31:0] keep);
    return $countones(keep);
  endfunction

  always @(posedge clk) begin
    longint unsigned add[NUM_COUNTERS];
    bit high;
    int k;
    for (int i = 0; i < NUM_COUNTERS; i++) add[i] = 0;
    if (!rst_n) begin
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        base[i] = total[i];
        offset[i] = 0;
        latched[i] = 0;
      end
      bvalid_before = 0;
      rvalid_before = 0;
      release_cycle = cycle + 1;
    end else begin
      // Clear from the cycle before BVALID rises
      if (s_axil_bvalid && !bvalid_before) begin
        last_b_cycle = cycle;
        k = counter_of(model_aw_addr, high);
        if (k >= 0) begin
          base[k]   = total_before[k];
          offset[k] = 0;
        end
      end

      // Answer reads of the model from the value before this cycle
      if (s_axil_arvalid && s_axil_arready) begin
        last_ar_cycle = cycle;
        k = counter_of(s_axil_araddr, high);
        model_read_known = (k >= 0);
        if (k >= 0 && k < NUM_TRAFFIC && high) begin
          model_read = latched[k][63:32];
        end else if (k >= 0) begin
          latched[k] = model_value(k);
          model_read = latched[k][31:0];
        end
      end
      if (s_axil_rvalid && !rvalid_before) last_r_cycle = cycle;
      bvalid_before = s_axil_bvalid;
      rvalid_before = s_axil_rvalid;
      if (s_axil_awvalid && s_axil_awready) begin
        model_aw_addr = s_axil_awaddr;
        last_aw_cycle = cycle;
      end
      if (s_axil_wvalid && s_axil_wready) last_w_cycle = cycle;

      // Count the transfers of this cycle
      if (s_axis_pkt_tvalid && s_axis_pkt_tready) begin
        add[IN_BYTES] = keep_count(s_axis_pkt_tkeep);
        add[IN_PKTS]  = s_axis_pkt_tlast;
      end
      if (m_axis_pkt_tvalid && m_axis_pkt_tready && m_axis_pkt_tuser[29:28] != 2'd0) begin
        k = 2 * int'(m_axis_pkt_tuser[29:28]);
        add[k+1] = keep_count(m_axis_pkt_tkeep);
        add[k] = m_axis_pkt_tlast;
      end
      if (m_axis_rec_tvalid && m_axis_rec_tready) begin
        rec_fires++;
        add[RECORDS] = 1;
        if (m_axis_rec_tdata[59:52] >= 8'd1 && m_axis_rec_tdata[59:52] <= 8'd20)
          add[NUM_TRAFFIC-1+int'(m_axis_rec_tdata[59:52])] = 1;
        if (m_axis_rec_tdata[63:60] == 4'h1 && m_axis_rec_tdata[59:52] >= 8'h07) begin
          drop_cycle.push_back(cycle);
          drop_sa.push_back(int'(m_axis_rec_tdata[51:40]));
        end
      end
    end
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      total_before[i] = total[i];
      total[i] += add[i];
    end
    cycle++;
  end

  // Flag a command started while another is running
  bit cmd_open = 0;
  int cmd_overlaps = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_open = 0;
    end else begin
      if (evt_cmd_valid && sac_cmd_ready && cmd_open) cmd_overlaps++;
      if (evt_cmd_valid && sac_cmd_ready) cmd_open = 1;
      else if (sac_cmd_done) cmd_open = 0;
    end
  end

  // Per-SA model: records with a cycle in [first, last] for one SA
  int sa_cleared_to[int];
  int sa_counted_from[int];
  longint unsigned sa_offset[int];

  function automatic int drops_between(input int sa, input int first, input int last);
    int n = 0;
    foreach (drop_cycle[i]) begin
      if (drop_sa[i] == sa && drop_cycle[i] >= first && drop_cycle[i] <= last) n++;
    end
    return n;
  endfunction

  function automatic void sa_forget_all(input int from_cycle);
    sa_cleared_to.delete();
    sa_counted_from.delete();
    sa_offset.delete();
    drop_cycle.delete();
    drop_sa.delete();
  endfunction

  // Least and most a read of one SA may return
  task automatic sa_bounds(input int sa, input int ar_cycle, input int r_cycle,
                           output longint unsigned least, output longint unsigned most);
    int cleared = sa_cleared_to.exists(sa) ? sa_cleared_to[sa] : release_cycle - 1;
    int counted = sa_counted_from.exists(sa) ? sa_counted_from[sa] : release_cycle;
    longint unsigned start = sa_offset.exists(sa) ? sa_offset[sa] : 0;
    least = start + drops_between(sa, counted, ar_cycle);
    most  = start + drops_between(sa, cleared + 1, r_cycle - 1);
    if (least > MAX32) least = MAX32;
    if (most > MAX32) most = MAX32;
  endtask

  // Write over AXI4-Lite, with AW and W in either order or together
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp, input int order = 0);
    bit aw_done = 0;
    bit w_done = 0;
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    s_axil_awvalid = (order != 2);
    s_axil_wvalid  = (order != 1);
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1;
      @(negedge clk);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
      if (aw_done && !w_done) s_axil_wvalid = 1'b1;
      if (w_done && !aw_done) s_axil_awvalid = 1'b1;
    end
    s_axil_bready = 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    check(resp == OKAY, $sformatf("write %h answered %0d", addr, resp));
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    if (s_axil_rresp != OKAY) check(0, $sformatf("read %h answered %0d", addr, s_axil_rresp));
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] data;
    axil_read(addr, data);
    check_value(data, want, what);
  endtask

  // Read a counter and compare it with the model
  task automatic expect_counter(input logic [15:0] addr, input string what);
    logic [31:0] data;
    axil_read(addr, data);
    check(model_read_known, $sformatf("%s: address %h is a counter in the model", what, addr));
    check_value(data, model_read, what);
  endtask

  // Read both words of a 64-bit counter
  task automatic expect_counter64(input int k, input string what);
    expect_counter(REG_CNT_BASE + 16'(8 * k), $sformatf("%s low", what));
    expect_counter(REG_CNT_BASE + 16'(8 * k + 4), $sformatf("%s high", what));
  endtask

  task automatic expect_all_counters(input string what);
    for (int k = 0; k < NUM_TRAFFIC; k++)
      expect_counter64(k, $sformatf("%s, counter %0d", what, k));
    for (int r = 1; r <= 20; r++) begin
      expect_counter(REG_RSN_BASE + 16'(4 * r), $sformatf("%s, reason %02h", what, r));
    end
  endtask

  // Read one SA's drop counter and check it against the model bounds
  task automatic expect_sa(input int sa, input string what);
    logic [31:0] data;
    longint unsigned least;
    longint unsigned most;
    wr(REG_SA_DROP_INDEX, 32'(sa));
    axil_read(REG_SA_DROP_COUNT, data);
    sa_bounds(sa, last_ar_cycle, last_r_cycle, least, most);
    check(data >= least && data <= most, $sformatf(
          "%s: SA %0d read %0d, want %0d to %0d", what, sa, data, least, most));
  endtask

  // Clear one SA's drop counter through the window
  task automatic clear_sa(input int sa);
    wr(REG_SA_DROP_INDEX, 32'(sa));
    wr(REG_SA_DROP_COUNT, 32'd0);
    sa_cleared_to[sa] = (last_aw_cycle > last_w_cycle) ? last_aw_cycle : last_w_cycle;
    sa_counted_from[sa] = last_b_cycle;
    sa_offset[sa] = 0;
  endtask

  // Read and clear one SA's drop counter at the same time
  task automatic read_and_clear_sa(input int sa);
    logic [31:0] data;
    logic [1:0] resp;
    longint unsigned most;
    int cleared = sa_cleared_to.exists(sa) ? sa_cleared_to[sa] : release_cycle - 1;
    longint unsigned start = sa_offset.exists(sa) ? sa_offset[sa] : 0;
    wr(REG_SA_DROP_INDEX, 32'(sa));
    fork
      axil_read(REG_SA_DROP_COUNT, data);
      axil_write(REG_SA_DROP_COUNT, 32'd0, 4'hF, resp);
    join
    most = start + drops_between(sa, cleared + 1, last_r_cycle - 1);
    if (most > MAX32) most = MAX32;
    check(data <= most && resp == OKAY, $sformatf(
          "read with a clear of SA %0d gives %0d, at most %0d", sa, data, most));
    sa_cleared_to[sa] = (last_aw_cycle > last_w_cycle) ? last_aw_cycle : last_w_cycle;
    sa_counted_from[sa] = last_b_cycle;
    sa_offset[sa] = 0;
  endtask

  // Fire the event sources for one cycle
  task automatic fire_events(input bit sac, input logic [63:0] sac_data, input bit seq,
                             input logic [63:0] seq_data, input bit done, input logic [7:0] tag);
    @(negedge clk);
    sac_evt_valid = sac;
    sac_evt_data = sac_data;
    seq_evt_valid = seq;
    seq_evt_data = seq_data;
    sac_cmd_done = done;
    sac_cmd_done_tag = tag;
    sac_cmd_done_status = 8'h01;
    sac_cmd_done_op = 4'h3;
    sac_cmd_done_sa = 12'hABC;
    @(negedge clk);
    sac_evt_valid = 1'b0;
    seq_evt_valid = 1'b0;
    sac_cmd_done  = 1'b0;
  endtask

  function automatic logic [63:0] done_word(input logic [7:0] tag);
    return {8'h04, 4'h0, 12'hABC, tag, 8'h01, 24'h3};
  endfunction

  task automatic pop_event(input logic [63:0] want, input string what);
    logic [31:0] lo;
    logic [31:0] hi;
    axil_read(REG_EVT_LO, lo);
    axil_read(REG_EVT_HI, hi);
    check_value({hi, lo}, want, what);
    wr(REG_EVT_POP, 32'd1);
  endtask

  // Write both channels at once and sample irq after each following edge
  task automatic irq_after_write(input logic [15:0] addr, input logic [31:0] data,
                                 input bit old_level, input bit new_level, input string what);
    bit aw_done = 0;
    bit w_done = 0;
    bit seen[4];
    bit bvalid_seen[4];
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1;
      @(negedge clk);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
    end
    seen[0] = irq;
    bvalid_seen[0] = s_axil_bvalid;
    for (int i = 1; i < 4; i++) begin
      @(negedge clk);
      seen[i] = irq;
      bvalid_seen[i] = s_axil_bvalid;
    end
    s_axil_bready = 1'b0;
    check(!bvalid_seen[0] && bvalid_seen[1], $sformatf("%s: BVALID one edge after handshakes", what));
    check(seen[0] == old_level && seen[1] == old_level, $sformatf(
          "%s: irq %0b until the edge after BVALID, saw %0b %0b", what, old_level, seen[0], seen[1]));
    check(seen[2] == new_level && seen[3] == new_level, $sformatf(
          "%s: irq %0b two edges after handshakes, saw %0b %0b", what, new_level, seen[2], seen[3]));
  endtask

  // Sample irq after each edge following a one-cycle input
  task automatic irq_after_input(input int edges, input bit new_level, input string what);
    bit seen[6];
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      if (i == 0) begin
        sac_evt_valid = 1'b0;
        sac_evt_lost  = 3'd0;
      end
      seen[i] = irq;
    end
    for (int i = 0; i < 6; i++) begin
      check(seen[i] == ((i + 1 >= edges) ? new_level : !new_level), $sformatf(
            "%s: irq %0b after edge %0d, want it from edge %0d", what, seen[i], i + 1, edges));
    end
  endtask

  // Answer one running command
  task automatic pulse_done();
    @(negedge clk);
    sac_cmd_done = 1'b1;
    @(negedge clk);
    sac_cmd_done = 1'b0;
  endtask

  // Release reset and present a read and a write in the first cycle
  task automatic release_with_access();
    bit ar_taken;
    bit aw_taken;
    bit w_taken;
    @(negedge clk);
    check(
        !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid
          && !m_axis_rec_tvalid && !evt_cmd_valid,
        "readies and valids low in reset");
    rst_n = 1'b1;
    s_axil_araddr = REG_ID;
    s_axil_arvalid = 1'b1;
    s_axil_awaddr = REG_CMD_ARG;
    s_axil_wdata = 32'h1234_5678;
    s_axil_wstrb = 4'hF;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    @(posedge clk);
    ar_taken = s_axil_arready;
    aw_taken = s_axil_awready;
    w_taken  = s_axil_wready;
    check(ar_taken && aw_taken && w_taken, "access in the first cycle after reset taken");
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_rready  = 1'b1;
    s_axil_bready  = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    check_value(s_axil_rdata, ID_WANT, "ID read in the first cycle");
    if (!s_axil_bvalid) do @(posedge clk); while (!s_axil_bvalid);
    check(s_axil_bresp == OKAY, "write in the first cycle answered OKAY");
    @(negedge clk);
    s_axil_rready = 1'b0;
    s_axil_bready = 1'b0;
    expect_reg(REG_CMD_ARG, 32'h1234_5678, "CMD_ARG written in the first cycle");
  endtask

  // Wait for READY and check the sweep left every per-SA word at zero
  task automatic wait_ready(input string what);
    int nonzero = 0;
    while (!evt_ready) @(negedge clk);
    check(cycle - release_cycle <= RELEASE_LIMIT, $sformatf(
          "%s: READY %0d cycles after release", what, cycle - release_cycle));
    for (int i = 0; i < 4096; i++) if (dut.u_sa_ram.mem[i] !== 32'd0) nonzero++;
    check(nonzero == 0, $sformatf("%s: %0d per-SA words not swept", what, nonzero));
  endtask

  // Fill the per-SA RAM with random words
  task automatic scramble_sa_ram();
    for (int i = 0; i < 4096; i++) dut.u_sa_ram.mem[i] = $urandom;
  endtask

  // Traffic drivers, each a valid and ready pair driven from this side.
  // They leave the signals alone while drivers_on is clear.
  bit drivers_on = 0;
  bit traffic_on = 0;
  int valid_pct = 70;
  int ready_pct = 70;

  task automatic drive_input();
    int beats = 0;
    forever begin
      @(negedge clk);
      if (!drivers_on) continue;
      if (s_axis_pkt_tvalid && s_axis_pkt_tready) begin
        s_axis_pkt_tvalid = 1'b0;
        beats--;
      end
      if (!s_axis_pkt_tvalid) begin
        if (beats == 0 && traffic_on) beats = 1 + $urandom_range(0, 9);
        if (beats > 0 && $urandom_range(0, 99) < valid_pct) begin
          s_axis_pkt_tvalid = 1'b1;
          s_axis_pkt_tlast  = (beats == 1);
          s_axis_pkt_tkeep  = (beats == 1) ? 32'hFFFF_FFFF >> $urandom_range(0, 31) : 32'hFFFF_FFFF;
        end
      end
      s_axis_pkt_tready = ($urandom_range(0, 99) < ready_pct);
    end
  endtask

  task automatic drive_output();
    int beats = 0;
    logic [1:0] status = 2'd1;
    forever begin
      @(negedge clk);
      if (!drivers_on) continue;
      if (m_axis_pkt_tvalid && m_axis_pkt_tready) begin
        m_axis_pkt_tvalid = 1'b0;
        beats--;
      end
      if (!m_axis_pkt_tvalid) begin
        if (beats == 0 && traffic_on) begin
          beats  = 1 + $urandom_range(0, 9);
          status = 2'($urandom_range(0, 3));
        end
        if (beats > 0 && $urandom_range(0, 99) < valid_pct) begin
          m_axis_pkt_tvalid = 1'b1;
          m_axis_pkt_tlast  = (beats == 1);
          m_axis_pkt_tkeep  = (beats == 1) ? 32'hFFFF_FFFF >> $urandom_range(0, 31) : 32'hFFFF_FFFF;
          m_axis_pkt_tuser  = {2'b00, status, 12'($urandom), 16'($urandom)};
        end
      end
      m_axis_pkt_tready = ($urandom_range(0, 99) < ready_pct);
    end
  endtask

  // Records come from a list of SAs and reasons; a reason of 0 or above
  // 0x14 and a type other than drop must not reach the per-SA counters
  int rec_sas[$];
  int rec_next = 0;
  bit rec_in_order = 0;
  bit rec_random_type = 1;
  bit rec_ready_always = 0;

  function automatic logic [63:0] make_record();
    logic [3:0] kind = 4'h1;
    logic [7:0] reason;
    logic [11:0] sa;
    int pick = $urandom_range(0, 99);
    if (rec_in_order) begin
      sa = 12'(rec_sas[rec_next%rec_sas.size()]);
      rec_next++;
    end else begin
      sa = 12'(rec_sas[$urandom_range(0, rec_sas.size()-1)]);
    end
    reason = (pick < 90) ?
        8'($urandom_range(1, 20)) : (pick < 95) ? 8'd0 : 8'($urandom_range(21, 255));
    if (rec_random_type && $urandom_range(0, 9) == 0) kind = 4'($urandom_range(0, 15));
    return {kind, reason, sa, 16'($urandom), 14'($urandom), 10'd0};
  endfunction

  task automatic drive_records();
    bit taken;
    forever begin
      @(posedge clk);
      taken = frm_rec_valid && evt_rec_ready;
      @(negedge clk);
      if (!drivers_on) continue;
      if (taken) frm_rec_valid = 1'b0;
      if (!frm_rec_valid && traffic_on && rec_sas.size() > 0 && (rec_ready_always || $urandom_range(
              0, 99
          ) < valid_pct)) begin
        frm_rec_valid = 1'b1;
        frm_rec_data  = make_record();
      end
      m_axis_rec_tready = rec_ready_always || ($urandom_range(0, 99) < ready_pct);
    end
  endtask

  // Stop the drivers and let the pipelines settle
  task automatic stop_traffic();
    traffic_on = 0;
    while (s_axis_pkt_tvalid || m_axis_pkt_tvalid || frm_rec_valid || m_axis_rec_tvalid)
      @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  logic [31:0] data;
  logic [ 1:0] resp;
  int          kept_cases;
  int          cleared_cases;

  initial begin
    fork
      drive_input();
      drive_output();
      drive_records();
    join_none

    $display("evt: reset and first-cycle access");
    repeat (3) @(negedge clk);
    begin
      int nonzero = 0;
      for (int i = 0; i < 4096; i++) if (dut.u_sa_ram.mem[i] != 32'd0) nonzero++;
      check(nonzero > 2048, $sformatf(
            "per-SA RAM starts from random contents (%0d non-zero)", nonzero));
    end
    release_with_access();
    expect_reg(REG_STATUS, 32'h4, "STATUS before the sweep ends");
    check(evt_in_hold && !evt_ready, "input held during the sweep");
    wait_ready("first reset");
    expect_reg(REG_STATUS, 32'h5, "STATUS after the sweep (READY, EVT_EMPTY)");

    // Check reset values
    $display("evt: reset values");
    wr(REG_CMD_ARG, 32'd0);
    expect_reg(REG_ID, ID_WANT, "ID");
    expect_reg(REG_CTRL, 32'd0, "CTRL");
    expect_reg(REG_CTX_BASE_LO, 32'd0, "CTX_BASE_LO");
    expect_reg(REG_CTX_BASE_HI, 32'd0, "CTX_BASE_HI");
    expect_reg(REG_UDP_PORT, 32'd4500, "UDP_PORT");
    expect_reg(REG_IRQ_STATUS, 32'd0, "IRQ_STATUS");
    expect_reg(REG_IRQ_MASK, 32'd0, "IRQ_MASK");
    expect_reg(REG_CMD_WORD, 32'd0, "CMD_WORD reads 0");
    expect_reg(REG_CMD_SPACE, 32'd8, "CMD_SPACE");
    expect_reg(REG_EVT_LO, 32'd0, "EVT_LO");
    expect_reg(REG_EVT_HI, 32'd0, "EVT_HI");
    expect_reg(REG_EVT_POP, 32'd0, "EVT_POP reads 0");
    expect_reg(REG_EVT_COUNT, 32'd0, "EVT_COUNT");
    expect_reg(REG_EVT_LOST, 32'd0, "EVT_LOST");
    expect_reg(REG_ECC_CORRECTED, 32'd0, "ECC_CORRECTED");
    expect_reg(REG_ECC_UNCORRECTABLE, 32'd0, "ECC_UNCORRECTABLE");
    expect_reg(REG_SA_DROP_INDEX, 32'd0, "SA_DROP_INDEX");
    expect_reg(REG_SA_DROP_COUNT, 32'd0, "SA_DROP_COUNT of SA 0");
    for (int k = 0; k < NUM_TRAFFIC; k++) begin
      expect_reg(REG_CNT_BASE + 16'(8 * k), 32'd0, $sformatf("counter %0d low", k));
      expect_reg(REG_CNT_BASE + 16'(8 * k + 4), 32'd0, $sformatf("counter %0d high", k));
    end
    for (int r = 1; r <= 20; r++) begin
      expect_reg(REG_RSN_BASE + 16'(4 * r), 32'd0, $sformatf("reason %02h counter", r));
    end
    begin
      logic [15:0] holes[11] = '{
          16'h000C,
          16'h001C,
          16'h0028,
          16'h0058,
          16'h0068,
          16'h0078,
          16'h0100,
          16'h0248,
          16'h0300,
          16'h0354,
          16'hFFFC
      };
      foreach (holes[i]) begin
        wr(holes[i], 32'hFFFF_FFFF);
        expect_reg(holes[i], 32'd0, $sformatf("unlisted %h", holes[i]));
      end
    end
    check(evt_in_hold && !evt_enable && evt_ready, "input held while disabled");

    // Check access types
    $display("evt: access types");
    wr(REG_ID, 32'hFFFF_FFFF);
    expect_reg(REG_ID, ID_WANT, "ID read-only");
    wr(REG_STATUS, 32'hFFFF_FFFF);
    expect_reg(REG_STATUS, 32'h5, "STATUS read-only");
    wr(REG_CTRL, 32'hFFFF_FFFF);
    expect_reg(REG_CTRL, 32'h1, "CTRL");
    check(evt_enable && !evt_in_hold, "enable output and hold released");
    wr(REG_CTX_BASE_LO, 32'hFFFF_FFFF);
    expect_reg(REG_CTX_BASE_LO, 32'hFFFF_FE00, "CTX_BASE_LO low bits");
    wr(REG_CTX_BASE_HI, 32'h8765_4321);
    expect_reg(REG_CTX_BASE_HI, 32'h8765_4321, "CTX_BASE_HI");
    check_value(evt_ctx_base, 64'h8765_4321_FFFF_FE00, "ctx_base output");
    axil_write(REG_CTX_BASE_HI, 32'hAAAA_AAAA, 4'b0010, resp);
    expect_reg(REG_CTX_BASE_HI, 32'h8765_AA21, "CTX_BASE_HI byte strobe");
    wr(REG_UDP_PORT, 32'hFFFF_1194);
    expect_reg(REG_UDP_PORT, 32'h0000_1194, "UDP_PORT width");
    check_value(evt_udp_port, 16'h1194, "udp_port output");
    wr(REG_IRQ_MASK, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_MASK, 32'h3, "IRQ_MASK width");
    wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS not writable");
    wr(REG_CMD_SPACE, 32'd0);
    expect_reg(REG_CMD_SPACE, 32'd8, "CMD_SPACE read-only");
    wr(REG_EVT_COUNT, 32'd5);
    expect_reg(REG_EVT_COUNT, 32'd0, "EVT_COUNT read-only");
    wr(REG_SA_DROP_INDEX, 32'hFFFF_FFFF);
    expect_reg(REG_SA_DROP_INDEX, 32'h0000_0FFF, "SA_DROP_INDEX width");
    axil_write(REG_SA_DROP_INDEX, 32'h0000_0123, 4'b0001, resp);
    expect_reg(REG_SA_DROP_INDEX, 32'h0000_0F23, "SA_DROP_INDEX byte strobe");
    wr(REG_SA_DROP_INDEX, 32'd0);
    wr(REG_IRQ_MASK, 32'd0);
    wr(REG_CTRL, 32'd0);

    // Send AW and W in both orders
    $display("evt: write channel orders");
    axil_write(REG_CMD_ARG, 32'hA5A5_0001, 4'hF, resp, 1);
    expect_reg(REG_CMD_ARG, 32'hA5A5_0001, "AW before W");
    axil_write(REG_CMD_ARG, 32'hA5A5_0002, 4'hF, resp, 2);
    expect_reg(REG_CMD_ARG, 32'hA5A5_0002, "W before AW");

    // Fill the command queue and drain it in order
    $display("evt: command queue");
    for (int i = 0; i < 8; i++) begin
      wr(REG_CMD_ARG, 32'hC0DE_0000 + i);
      wr(REG_CMD_WORD, {4'(i + 1), 8'(8'h10 + i), 8'(8'hE0 + i), 12'(12'h100 + i)});
    end
    expect_reg(REG_CMD_SPACE, 32'd0, "CMD_SPACE full");
    expect_reg(REG_STATUS, 32'h7, "STATUS.CMD_FULL");
    axil_write(REG_CMD_WORD, 32'hF000_0FFF, 4'hF, resp);
    check(resp == SLVERR, "write to a full queue answered SLVERR");
    expect_reg(REG_CMD_SPACE, 32'd0, "rejected command not queued");
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      sac_cmd_ready = 1'b1;
      @(posedge clk);
      check(
          evt_cmd_valid && evt_cmd_op == 4'(i + 1) && evt_cmd_tag == 8'(8'h10 + i)
            && evt_cmd_sa == 12'(12'h100 + i) && evt_cmd_arg == 32'hC0DE_0000 + i
            && evt_cmd_lai == 8'(8'hE0 + i),
          $sformatf("command %0d in order with its LAI and argument", i));
      @(negedge clk);
      sac_cmd_ready = 1'b0;
      pulse_done();
      repeat (2) @(negedge clk);
    end
    expect_reg(REG_CMD_SPACE, 32'd8, "CMD_SPACE after drain");
    check(!evt_cmd_valid, "command queue empty");
    repeat (4) begin
      wr(REG_EVT_POP, 32'd1);
    end
    expect_reg(REG_EVT_COUNT, 32'd4, "eight done events queued");
    for (int i = 0; i < 4; i++) wr(REG_EVT_POP, 32'd1);
    expect_reg(REG_EVT_COUNT, 32'd0, "done events popped");

    // Issue one command at a time with the receiver always ready
    $display("evt: one command at a time");
    begin
      bit early = 0;
      for (int i = 0; i < 4; i++) wr(REG_CMD_WORD, {4'h2, 8'(8'h40 + i), 8'h00, 12'(i)});
      @(negedge clk);
      sac_cmd_ready = 1'b1;
      for (int i = 0; i < 4; i++) begin
        int waited = 0;
        while (!evt_cmd_valid && waited < 10) begin
          @(negedge clk);
          waited++;
        end
        check(evt_cmd_valid && evt_cmd_tag == 8'(8'h40 + i), $sformatf(
              "command %0d presented in order", i));
        repeat (3 + 5 * i) begin
          @(negedge clk);
          if (evt_cmd_valid) early = 1;
        end
        sac_cmd_done = 1'b1;
        @(negedge clk);
        sac_cmd_done = 1'b0;
      end
      check(!early, "next command held until the done pulse");
      check(cmd_overlaps == 0, "no command started while one was running");
      sac_cmd_ready = 1'b0;
      for (int i = 0; i < 4; i++) wr(REG_EVT_POP, 32'd1);
      expect_reg(REG_EVT_COUNT, 32'd0, "done events popped");
    end

    // Queue three events in one cycle
    $display("evt: events and irq");
    wr(REG_IRQ_MASK, 32'h1);
    fire_events(1, 64'h0100_0ABC_0000_0000, 1, 64'h0200_0123_0000_0001, 1, 8'h77);
    expect_reg(REG_EVT_COUNT, 32'd3, "three events in one cycle");
    expect_reg(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS.EVENT");
    check(irq, "irq on event");
    expect_reg(REG_STATUS, 32'h1, "STATUS not empty");
    pop_event(64'h0100_0ABC_0000_0000, "sk_sac event first");
    pop_event(64'h0200_0123_0000_0001, "sk_seq event second");
    pop_event(done_word(8'h77), "command done third");
    expect_reg(REG_EVT_COUNT, 32'd0, "queue empty after pops");
    wr(REG_EVT_POP, 32'd1);
    expect_reg(REG_EVT_COUNT, 32'd0, "pop of an empty queue ignored");
    check(!irq, "irq cleared when empty");

    // Count events that sk_sac could not queue
    $display("evt: losses reported by sk_sac");
    @(negedge clk);
    sac_evt_lost = 3'd5;
    @(negedge clk);
    sac_evt_lost = 3'd7;
    @(negedge clk);
    sac_evt_lost = 3'd0;
    expect_reg(REG_EVT_LOST, 32'd12, "EVT_LOST counts sk_sac losses");
    expect_reg(REG_IRQ_STATUS, 32'h2, "OVERFLOW set by an sk_sac loss");
    expect_reg(REG_EVT_COUNT, 32'd0, "no event queued for a loss");
    wr(REG_IRQ_STATUS, 32'h2);
    wr(REG_EVT_LOST, 32'd0);
    expect_reg(REG_EVT_LOST, 32'd0, "EVT_LOST cleared");
    expect_reg(REG_IRQ_STATUS, 32'h0, "OVERFLOW cleared");

    // Time irq against the status, the mask and the writes
    $display("evt: irq latency");
    wr(REG_IRQ_MASK, 32'h0);
    @(negedge clk);
    sac_evt_valid = 1'b1;
    sac_evt_data  = 64'h0100_0DEF_0000_0000;
    @(negedge clk);
    sac_evt_valid = 1'b0;
    repeat (3) @(negedge clk);
    check(!irq, "irq low for a masked event");
    irq_after_write(REG_IRQ_MASK, 32'h1, 1'b0, 1'b1, "mask write raises irq");
    irq_after_write(REG_EVT_POP, 32'd1, 1'b1, 1'b0, "pop to empty drops irq");
    @(negedge clk);
    sac_evt_valid = 1'b1;
    irq_after_input(2, 1'b1, "event into empty queue");
    irq_after_write(REG_EVT_POP, 32'd1, 1'b1, 1'b0, "second pop to empty drops irq");
    wr(REG_IRQ_MASK, 32'h2);
    @(negedge clk);
    sac_evt_lost = 3'd1;
    irq_after_input(3, 1'b1, "loss raises irq through OVERFLOW");
    irq_after_write(REG_IRQ_STATUS, 32'h2, 1'b1, 1'b0, "OVERFLOW clear drops irq");
    wr(REG_IRQ_MASK, 32'h1);
    wr(REG_EVT_LOST, 32'd0);
    expect_reg(REG_EVT_COUNT, 32'd0, "queue empty after irq latency checks");
    expect_reg(REG_EVT_LOST, 32'd0, "EVT_LOST cleared after irq latency checks");

    // Overflow the event queue
    $display("evt: overflow");
    for (int i = 0; i < 24; i++) begin
      fire_events(1, 64'(3 * i), 1, 64'(3 * i + 1), 1, 8'(3 * i + 2));
    end
    @(negedge clk);
    sac_evt_lost = 3'd3;
    @(negedge clk);
    sac_evt_lost = 3'd0;
    expect_reg(REG_EVT_COUNT, 32'd64, "queue full at 64");
    expect_reg(REG_EVT_LOST, 32'd11, "8 events lost at the queue and 3 in sk_sac");
    expect_reg(REG_IRQ_STATUS, 32'h3, "OVERFLOW set");
    wr(REG_IRQ_MASK, 32'h2);
    check(irq, "irq on overflow");
    wr(REG_IRQ_STATUS, 32'h1);
    expect_reg(REG_IRQ_STATUS, 32'h3, "EVENT not cleared by write");
    axil_write(REG_IRQ_STATUS, 32'h2, 4'h0, resp);
    expect_reg(REG_IRQ_STATUS, 32'h3, "OVERFLOW kept by a write without strobe");
    wr(REG_IRQ_STATUS, 32'h2);
    expect_reg(REG_IRQ_STATUS, 32'h1, "OVERFLOW cleared by W1C");
    check(!irq, "irq low with overflow cleared and event masked");
    wr(REG_EVT_LOST, 32'd0);
    expect_reg(REG_EVT_LOST, 32'd0, "EVT_LOST cleared by write");
    begin
      bit order_ok = 1;
      for (int i = 0; i < 64; i++) begin
        logic [31:0] lo;
        logic [31:0] hi;
        logic [63:0] want;
        axil_read(REG_EVT_LO, lo);
        axil_read(REG_EVT_HI, hi);
        want = (i % 3 == 2) ? done_word(8'(i)) : 64'(i);
        if ({hi, lo} != want) order_ok = 0;
        wr(REG_EVT_POP, 32'd1);
      end
      check(order_ok, "64 oldest events kept in order");
    end
    expect_reg(REG_STATUS, 32'h5, "queue empty after overflow drain");
    wr(REG_IRQ_MASK, 32'd0);

    // Pass records through their FIFO
    $display("evt: record stream");
    begin
      logic [63:0] sent[$];
      int received;
      bit order_ok;
      bit held;
      received = 0;
      order_ok = 1;
      held = 1;
      for (int i = 0; i < 16; i++) begin
        @(negedge clk);
        frm_rec_valid = 1'b1;
        frm_rec_data  = {32'hFEED_0000, 32'(i)};
        do @(posedge clk); while (!evt_rec_ready);
        sent.push_back(frm_rec_data);
      end
      @(negedge clk);
      frm_rec_data = {32'hFEED_0000, 32'd16};
      repeat (5) begin
        @(posedge clk);
        if (evt_rec_ready) held = 0;
      end
      check(held, "record FIFO full at 16");
      sent.push_back(frm_rec_data);
      @(negedge clk);
      m_axis_rec_tready = 1'b1;
      repeat (40) begin
        @(posedge clk);
        if (m_axis_rec_tvalid) begin
          if (sent.size() == 0 || m_axis_rec_tdata != sent.pop_front() || !m_axis_rec_tlast)
            order_ok = 0;
          received++;
        end
        if (frm_rec_valid && evt_rec_ready) begin
          @(negedge clk);
          frm_rec_valid = 1'b0;
        end
      end
      check(order_ok && received == 17, $sformatf(
            "records out in order with tlast, %0d of 17", received));
      @(negedge clk);
      m_axis_rec_tready = 1'b0;
    end

    // Count ECC errors
    $display("evt: ECC counts");
    begin
      int corrected = 0;
      int uncorrectable = 0;
      for (int i = 0; i < 10; i++) begin
        @(negedge clk);
        sac_ecc_corr   = 2'($urandom_range(0, 3));
        sac_ecc_uncorr = 2'($urandom_range(0, 3));
        corrected += sac_ecc_corr;
        uncorrectable += sac_ecc_uncorr;
      end
      @(negedge clk);
      sac_ecc_corr   = 2'd0;
      sac_ecc_uncorr = 2'd0;
      expect_reg(REG_ECC_CORRECTED, 32'(corrected), "ECC_CORRECTED sum");
      expect_reg(REG_ECC_UNCORRECTABLE, 32'(uncorrectable), "ECC_UNCORRECTABLE sum");
      wr(REG_ECC_CORRECTED, 32'd0);
      expect_reg(REG_ECC_CORRECTED, 32'd0, "ECC_CORRECTED cleared");
      expect_reg(REG_ECC_UNCORRECTABLE, 32'(uncorrectable), "ECC_UNCORRECTABLE kept");
    end
    axil_write(REG_ECC_UNCORRECTABLE, 32'd0, 4'h0, resp);
    expect_reg(REG_ECC_UNCORRECTABLE, 32'd0, "ECC_UNCORRECTABLE cleared without strobes");
    @(negedge clk);
    dut.ecc_corrected = 32'hFFFF_FFFE;
    dut.ecc_uncorrectable = 32'hFFFF_FFFD;
    sac_ecc_corr = 2'd3;
    sac_ecc_uncorr = 2'd2;
    @(negedge clk);
    sac_ecc_corr   = 2'd0;
    sac_ecc_uncorr = 2'd0;
    expect_reg(REG_ECC_CORRECTED, 32'hFFFF_FFFF, "ECC_CORRECTED saturates");
    expect_reg(REG_ECC_UNCORRECTABLE, 32'hFFFF_FFFF, "ECC_UNCORRECTABLE saturates");
    wr(REG_ECC_CORRECTED, 32'd0);
    wr(REG_ECC_UNCORRECTABLE, 32'd0);

    // Saturate a reason counter from a preloaded value
    $display("evt: reason counter saturation");
    begin
      int k = NUM_TRAFFIC - 1 + 14;
      @(negedge clk);
      dut.g_rsn[14].g_count.count = 32'hFFFF_FFFD;
      base[k] = total[k];
      offset[k] = 64'hFFFF_FFFD;
      m_axis_rec_tready = 1'b1;
      for (int i = 0; i < 5; i++) begin
        frm_rec_valid = 1'b1;
        frm_rec_data  = {4'h2, 8'h0E, 12'd9, 40'(i)};
        do @(posedge clk); while (!evt_rec_ready);
        @(negedge clk);
        frm_rec_valid = 1'b0;
        if (i == 1) begin
          while (m_axis_rec_tvalid) @(negedge clk);
          repeat (2) @(negedge clk);
          expect_reg(REG_RSN_BASE + 16'h38, 32'hFFFF_FFFF, "RSN_14 reaches 2^32 - 1");
        end
      end
      while (m_axis_rec_tvalid) @(negedge clk);
      repeat (2) @(negedge clk);
      expect_reg(REG_RSN_BASE + 16'h38, 32'hFFFF_FFFF, "RSN_14 stops at 2^32 - 1");
      expect_counter(REG_RSN_BASE + 16'h38, "RSN_14 saturated, model");
      wr(REG_RSN_BASE + 16'h38, 32'd0);
      expect_reg(REG_RSN_BASE + 16'h38, 32'd0, "RSN_14 cleared from saturation");
      m_axis_rec_tready = 1'b0;
    end

    // Saturate EVT_LOST from a preloaded value
    $display("evt: EVT_LOST saturation");
    @(negedge clk);
    dut.evt_lost = 32'hFFFF_FFFB;
    sac_evt_lost = 3'd4;
    @(negedge clk);
    sac_evt_lost = 3'd0;
    expect_reg(REG_EVT_LOST, 32'hFFFF_FFFF, "EVT_LOST reaches 2^32 - 1");
    @(negedge clk);
    sac_evt_lost = 3'd7;
    @(negedge clk);
    sac_evt_lost = 3'd1;
    @(negedge clk);
    sac_evt_lost = 3'd0;
    expect_reg(REG_EVT_LOST, 32'hFFFF_FFFF, "EVT_LOST stops at 2^32 - 1");

    // Clear a saturated EVT_LOST with a loss in each cycle around the write.
    // The write starts three cycles after the first loss position.
    kept_cases = 0;
    cleared_cases = 0;
    for (int delay = 0; delay < 8; delay++) begin
      int loss_cycle;
      int both_cycle;
      @(negedge clk);
      dut.evt_lost = 32'hFFFF_FFFF;
      fork
        begin
          repeat (delay) @(negedge clk);
          sac_evt_lost = 3'd5;
          loss_cycle = cycle;
          @(negedge clk);
          sac_evt_lost = 3'd0;
        end
        begin
          repeat (2) @(negedge clk);
          wr(REG_EVT_LOST, 32'd0);
        end
      join
      both_cycle = (last_aw_cycle > last_w_cycle) ? last_aw_cycle : last_w_cycle;
      repeat (2) @(negedge clk);
      axil_read(REG_EVT_LOST, data);
      if (loss_cycle >= last_b_cycle - 1) begin
        check_value(data, 32'd5, $sformatf("loss %0d cycles from the write start kept", delay - 3));
        kept_cases++;
      end else if (loss_cycle < both_cycle) begin
        check_value(data, 32'd0, $sformatf("loss %0d cycles from the write start cleared",
                                           delay - 3));
        cleared_cases++;
      end else begin
        check(data == 32'd0 || data == 32'd5, $sformatf(
              "loss %0d cycles from the write start gives %0d", delay - 3, data));
      end
    end
    check(kept_cases > 0 && cleared_cases > 0, $sformatf(
          "losses around the clear: %0d kept, %0d cleared", kept_cases, cleared_cases));
    wr(REG_EVT_LOST, 32'd0);
    wr(REG_IRQ_STATUS, 32'h2);
    expect_reg(REG_EVT_LOST, 32'd0, "EVT_LOST cleared after the saturation cases");
    expect_reg(REG_IRQ_STATUS, 32'h0, "OVERFLOW cleared after the saturation cases");

    // Count traffic with reads and clears in flight
    $display("evt: traffic counters");
    rec_sas = '{1, 2, 3, 4000, 4095};
    drivers_on = 1;
    traffic_on = 1;
    for (int i = 0; i < 150; i++) begin
      int k = $urandom_range(0, NUM_COUNTERS - 1);
      int pick = $urandom_range(0, 9);
      logic [15:0] addr;
      addr = (k < NUM_TRAFFIC) ? REG_CNT_BASE + 16'(8 * k) : REG_RSN_BASE + 16'(4 * (k - 8));
      if (pick == 0) begin
        wr(addr + ((k < NUM_TRAFFIC && $urandom_range(0, 1) == 1) ? 16'd4 : 16'd0), 32'd0);
      end else if (k < NUM_TRAFFIC) begin
        expect_counter64(k, $sformatf("counter %0d in traffic", k));
      end else begin
        expect_counter(addr, $sformatf("reason %02h in traffic", k - 8));
      end
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
    stop_traffic();
    expect_all_counters("after traffic");
    begin
      int idle = 0;
      for (int k = 0; k < NUM_COUNTERS; k++) if (total[k] == 0) idle++;
      check(idle == 0, $sformatf(
            "traffic reached every counter (%0d idle, %0d packets, %0d records)",
            idle,
            total[IN_PKTS],
            total[RECORDS]
            ));
    end

    // Carry into the high word with a read pair that sees one value
    $display("evt: 64-bit carry and read pairs");
    @(negedge clk);
    dut.g_cnt[1].count_low = 32'hFFFF_F000;
    dut.g_cnt[1].count_high = 32'h0000_0007;
    base[1] = total[1];
    offset[1] = 64'h0000_0007_FFFF_F000;
    dut.g_cnt[8].count_low = 32'hFFFF_FFF0;
    dut.g_cnt[8].count_high = 32'hFFFF_FFFF;
    base[8] = total[8];
    offset[8] = 64'hFFFF_FFFF_FFFF_FFF0;
    traffic_on = 1;
    valid_pct = 100;
    ready_pct = 100;
    for (int i = 0; i < 40; i++) begin
      expect_counter64(1, "input bytes across 2^35");
      expect_counter64(8, "records across 2^64");
    end
    stop_traffic();
    expect_counter64(1, "input bytes after the carry");
    expect_counter64(8, "records after the wrap");
    check(model_value(1) > 64'h0000_0008_0000_0000, "input bytes crossed into the high word");
    check(model_value(8) < 64'h1_0000_0000, "record count wrapped");
    valid_pct  = 70;
    ready_pct  = 70;

    // Land a carry in every cycle around a read of the low word
    drivers_on = 0;
    for (int delay = 0; delay < 8; delay++) begin
      @(negedge clk);
      s_axis_pkt_tready = 1'b0;
      s_axis_pkt_tvalid = 1'b0;
      dut.g_cnt[1].count_low = 32'hFFFF_FFF8;
      dut.g_cnt[1].count_high = 32'($urandom);
      base[1] = total[1];
      offset[1] = {dut.g_cnt[1].count_high, 32'hFFFF_FFF8};
      fork
        begin
          repeat (delay) @(negedge clk);
          s_axis_pkt_tkeep  = 32'hFFFF_FFFF;
          s_axis_pkt_tlast  = 1'b0;
          s_axis_pkt_tvalid = 1'b1;
          s_axis_pkt_tready = 1'b1;
          @(negedge clk);
          s_axis_pkt_tvalid = 1'b0;
          s_axis_pkt_tready = 1'b0;
        end
        expect_counter64(1, $sformatf("carry %0d cycles after the read starts", delay));
      join
      repeat (4) @(negedge clk);
      expect_counter64(1, $sformatf("carry %0d cycles after the read starts, settled", delay));
    end
    drivers_on = 1;

    // Clear each counter and check the clear keeps later transfers
    $display("evt: clear rules");
    traffic_on = 1;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      logic [15:0] addr;
      if (k < NUM_TRAFFIC) addr = REG_CNT_BASE + 16'(8 * k + 4 * (k % 2));
      else addr = REG_RSN_BASE + 16'(4 * (k - 8));
      axil_write(addr, 32'hFFFF_FFFF, 4'h0, resp);
      check(resp == OKAY, $sformatf("clear of counter %0d answered OKAY", k));
      if (k < NUM_TRAFFIC) expect_counter64(k, $sformatf("counter %0d after clear", k));
      else expect_counter(addr, $sformatf("reason %02h after clear", k - 8));
    end
    stop_traffic();
    expect_all_counters("after the clears");

    // Saturate a reason counter
    @(negedge clk);
    dut.g_rsn[12].g_count.count = 32'hFFFF_FFFE;
    base[20] = total[20];
    offset[20] = 64'hFFFF_FFFE;
    rec_sas = '{7};
    rec_random_type = 0;
    traffic_on = 1;
    while (total[20] - base[20] < 5) @(negedge clk);
    stop_traffic();
    expect_counter(REG_RSN_BASE + 16'h30, "reason 0C saturates");
    wr(REG_RSN_BASE + 16'h30, 32'd0);
    expect_counter(REG_RSN_BASE + 16'h30, "reason 0C cleared from saturation");

    // Update per-SA counters at one record a cycle with forwarding
    $display("evt: per-SA counters at full rate");
    begin
      int first_fire;
      int fires;
      int gap_cycles;
      for (int sa = 10; sa <= 13; sa++) clear_sa(sa);
      rec_random_type = 0;
      rec_ready_always = 1;
      rec_in_order = 1;
      for (int round = 0; round < 6; round++) begin
        case (round)
          0: rec_sas = '{10};
          1: rec_sas = '{10, 11};
          2: rec_sas = '{10, 11, 12};
          3: rec_sas = '{10, 11, 12, 13};
          4: rec_sas = '{10, 10, 11, 10, 10, 12, 12, 10};
          default: rec_sas = '{10, 11, 11, 10, 12, 10, 11, 10, 13};
        endcase
        rec_next = 0;
        fires = rec_fires;
        traffic_on = 1;
        wait (m_axis_rec_tvalid);
        first_fire = cycle;
        repeat (400) @(negedge clk);
        traffic_on = 0;
        gap_cycles = cycle - first_fire;
        stop_traffic();
        check(rec_fires - fires >= gap_cycles - 4, $sformatf(
              "pattern %0d: %0d records in %0d cycles", round, rec_fires - fires, gap_cycles));
        for (int sa = 10; sa <= 13; sa++) expect_sa(sa, $sformatf("pattern %0d", round));
      end

      // Read and clear while records of three SAs flow back to back
      rec_in_order = 0;
      rec_sas = '{20, 21, 22};
      clear_sa(20);
      clear_sa(21);
      clear_sa(22);
      traffic_on = 1;
      for (int i = 0; i < 30; i++) begin
        int sa = 20 + $urandom_range(0, 2);
        expect_sa(sa, "read while records flow");
        if (i % 5 == 4) clear_sa(sa);
      end
      stop_traffic();
      for (int sa = 20; sa <= 22; sa++) expect_sa(sa, "after reads and clears in flight");

      // Let a read and a clear queue behind each other, first at one record
      // a cycle and then with tready dropping at random
      rec_in_order = 1;
      rec_sas = '{20, 21, 20, 20, 22, 20};
      for (int round = 0; round < 2; round++) begin
        rec_ready_always = (round == 0);
        traffic_on = 1;
        for (int i = 0; i < 40; i++) begin
          read_and_clear_sa(20);
          repeat ($urandom_range(0, 6)) @(negedge clk);
        end
        stop_traffic();
        for (int sa = 20; sa <= 22; sa++) expect_sa(sa, "after reads together with clears");
      end
      rec_in_order = 0;
      rec_ready_always = 0;
    end

    // Saturate a per-SA counter and clear it
    $display("evt: per-SA saturation and clear");
    @(negedge clk);
    dut.u_sa_ram.mem[300] = 32'hFFFF_FFFC;
    sa_offset[300] = 64'hFFFF_FFFC;
    sa_cleared_to[300] = cycle;
    sa_counted_from[300] = cycle;
    rec_sas = '{300};
    traffic_on = 1;
    while (drops_between(300, 0, cycle) < 8) @(negedge clk);
    stop_traffic();
    expect_sa(300, "saturated");
    wr(REG_SA_DROP_INDEX, 32'd300);
    expect_reg(REG_SA_DROP_COUNT, 32'hFFFF_FFFF, "SA 300 saturated");
    clear_sa(300);
    expect_reg(REG_SA_DROP_COUNT, 32'd0, "SA 300 cleared");
    rec_random_type = 1;

    // Mixed traffic over many SAs, checked one by one
    $display("evt: per-SA counters under mixed traffic");
    begin
      int list[$];
      for (int i = 0; i < 24; i++) list.push_back($urandom_range(0, 4095));
      foreach (list[i]) clear_sa(list[i]);
      rec_sas = list;
      traffic_on = 1;
      for (int i = 0; i < 20; i++) begin
        expect_sa(list[$urandom_range(0, list.size()-1)], "mixed, in flight");
      end
      stop_traffic();
      foreach (list[i]) expect_sa(list[i], "mixed, settled");
    end

    // Reset in mid-operation from random RAM contents
    $display("evt: reset in mid-operation");
    wr(REG_CTRL, 32'd1);
    wr(REG_CMD_WORD, 32'h1000_0001);
    fire_events(1, 64'h1, 1, 64'h2, 0, 8'h0);
    rec_sas = '{5, 6};
    traffic_on = 1;
    repeat (20) @(negedge clk);
    scramble_sa_ram();
    rst_n = 1'b0;
    traffic_on = 0;
    repeat (2) @(negedge clk);
    check(!evt_ready && evt_in_hold && !irq, "reset clears ready and holds input");
    stop_traffic();
    sa_forget_all(cycle);
    release_with_access();
    expect_reg(REG_CTRL, 32'd0, "CTRL after reset");
    expect_reg(REG_CMD_SPACE, 32'd8, "command queue cleared");
    expect_reg(REG_EVT_COUNT, 32'd0, "event queue cleared");
    check(!m_axis_rec_tvalid, "record FIFO cleared");
    expect_all_counters("after reset");
    wait_ready("reset in mid-operation");

    // Read a per-SA counter issued in the first cycle after reset
    $display("evt: per-SA read across the sweep");
    scramble_sa_ram();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    s_axil_araddr = REG_SA_DROP_COUNT;
    s_axil_arvalid = 1'b1;
    @(posedge clk);
    check(s_axil_arready, "per-SA read taken in the first cycle");
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    check(evt_ready, "per-SA read answered only after the sweep");
    check_value(s_axil_rdata, 32'd0, "SA 0 reads 0 after the sweep");
    @(negedge clk);
    s_axil_rready = 1'b0;
    sa_forget_all(cycle);
    wait_ready("reset with a read waiting");

    // Present a read, a drop record and a packet right after READY
    $display("evt: first cycles after READY");
    drivers_on = 0;
    @(negedge clk);
    s_axis_pkt_tready = 1'b0;
    m_axis_pkt_tready = 1'b0;
    m_axis_rec_tready = 1'b1;
    scramble_sa_ram();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    sa_forget_all(cycle);
    wr(REG_CTRL, 32'd1);
    wr(REG_SA_DROP_INDEX, 32'd77);
    fork
      begin
        wait_ready("first cycles after READY");
      end
      begin
        @(negedge clk);
        frm_rec_valid = 1'b1;
        frm_rec_data  = {4'h1, 8'h0E, 12'd77, 40'd0};
        do @(posedge clk); while (!evt_rec_ready);
        @(negedge clk);
        frm_rec_valid = 1'b0;
      end
      begin
        @(negedge clk);
        s_axis_pkt_tkeep  = 32'h0000_00FF;
        s_axis_pkt_tlast  = 1'b1;
        s_axis_pkt_tvalid = 1'b1;
        while (evt_in_hold) @(negedge clk);
        s_axis_pkt_tready = 1'b1;
        @(negedge clk);
        s_axis_pkt_tvalid = 1'b0;
        s_axis_pkt_tready = 1'b0;
      end
      begin
        logic [31:0] early;
        while (!evt_ready) @(negedge clk);
        axil_read(REG_SA_DROP_COUNT, early);
        check(last_ar_cycle - release_cycle <= RELEASE_LIMIT + 2, "read issued right after READY");
        check(early <= 32'd1, $sformatf("read right after READY gives %0d", early));
      end
    join
    repeat (8) @(negedge clk);
    expect_sa(77, "record right after READY");
    expect_reg(REG_SA_DROP_COUNT, 32'd1, "SA 77 counted the record once");
    expect_counter64(IN_PKTS, "packet right after READY");
    expect_counter64(IN_BYTES, "bytes right after READY");
    expect_counter(REG_RSN_BASE + 16'h38, "reason 0E right after READY");
    check(cmd_overlaps == 0, $sformatf("%0d commands started while one was running", cmd_overlaps));

    $display("evt: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #10000000;
    $display("evt: timeout");
    $display("evt: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
