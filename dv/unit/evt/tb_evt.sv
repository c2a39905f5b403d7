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
  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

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
  logic        sac_cmd_done = 1'b0;
  logic [ 7:0] sac_cmd_done_tag = '0;
  logic [ 7:0] sac_cmd_done_status = '0;
  logic [ 3:0] sac_cmd_done_op = '0;
  logic [11:0] sac_cmd_done_sa = '0;
  logic        sac_evt_valid = 1'b0;
  logic [63:0] sac_evt_data = '0;
  logic        seq_evt_valid = 1'b0;
  logic [63:0] seq_evt_data = '0;
  logic [ 1:0] sac_ecc_corr = '0;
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
      .sac_cmd_done       (sac_cmd_done),
      .sac_cmd_done_tag   (sac_cmd_done_tag),
      .sac_cmd_done_status(sac_cmd_done_status),
      .sac_cmd_done_op    (sac_cmd_done_op),
      .sac_cmd_done_sa    (sac_cmd_done_sa),
      .sac_evt_valid      (sac_evt_valid),
      .sac_evt_data       (sac_evt_data),
      .seq_evt_valid      (seq_evt_valid),
      .seq_evt_data       (seq_evt_data),
      .sac_ecc_corr       (sac_ecc_corr),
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

  logic [31:0] data;
  logic [ 1:0] resp;

  initial begin
    $display("evt: reset and first-cycle access");
    repeat (3) @(negedge clk);
    release_with_access();

    // Check reset values
    $display("evt: reset values");
    wr(REG_CMD_ARG, 32'd0);
    expect_reg(REG_ID, ID_WANT, "ID");
    expect_reg(REG_CTRL, 32'd0, "CTRL");
    expect_reg(REG_STATUS, 32'h5, "STATUS (READY, EVT_EMPTY)");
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
    begin
      logic [15:0] holes[6] = '{16'h000C, 16'h001C, 16'h0028, 16'h0058, 16'h0100, 16'hFFFC};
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
      wr(REG_CMD_WORD, {4'(i + 1), 8'(8'h10 + i), 8'h00, 12'(12'h100 + i)});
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
          evt_cmd_valid && evt_cmd_op == 4'(i + 1) && evt_cmd_tag == 8'(8'h10 + i) && evt_cmd_sa == 12'(12'h100 + i)
            && evt_cmd_arg == 32'hC0DE_0000 + i,
          $sformatf("command %0d in order", i));
      @(negedge clk);
      sac_cmd_ready = 1'b0;
    end
    expect_reg(REG_CMD_SPACE, 32'd8, "CMD_SPACE after drain");
    check(!evt_cmd_valid, "command queue empty");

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

    // Overflow the event queue
    $display("evt: overflow");
    for (int i = 0; i < 24; i++) begin
      fire_events(1, 64'(3 * i), 1, 64'(3 * i + 1), 1, 8'(3 * i + 2));
    end
    expect_reg(REG_EVT_COUNT, 32'd64, "queue full at 64");
    expect_reg(REG_EVT_LOST, 32'd8, "8 events lost");
    expect_reg(REG_IRQ_STATUS, 32'h3, "OVERFLOW set");
    wr(REG_IRQ_MASK, 32'h2);
    check(irq, "irq on overflow");
    wr(REG_IRQ_STATUS, 32'h1);
    expect_reg(REG_IRQ_STATUS, 32'h3, "EVENT not cleared by write");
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

    // Count corrected ECC errors
    $display("evt: ECC count");
    for (int i = 0; i < 10; i++) begin
      @(negedge clk);
      sac_ecc_corr = 2'(i % 4);
    end
    @(negedge clk);
    sac_ecc_corr = 2'd0;
    expect_reg(REG_ECC_CORRECTED, 32'd13, "ECC_CORRECTED sum");
    wr(REG_ECC_CORRECTED, 32'd0);
    expect_reg(REG_ECC_CORRECTED, 32'd0, "ECC_CORRECTED cleared");

    // Reset in mid-operation
    $display("evt: reset in mid-operation");
    wr(REG_CTRL, 32'd1);
    wr(REG_CMD_WORD, 32'h1000_0001);
    fire_events(1, 64'h1, 1, 64'h2, 0, 8'h0);
    @(negedge clk);
    frm_rec_valid = 1'b1;
    @(negedge clk);
    frm_rec_valid = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check(!evt_ready && evt_in_hold && !irq, "reset clears ready and holds input");
    release_with_access();
    expect_reg(REG_CTRL, 32'd0, "CTRL after reset");
    expect_reg(REG_CMD_SPACE, 32'd8, "command queue cleared");
    expect_reg(REG_EVT_COUNT, 32'd0, "event queue cleared");
    check(!m_axis_rec_tvalid, "record FIFO cleared");

    $display("evt: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $display("evt: timeout");
    $display("evt: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
