// Gate-level testbench

`timescale 1ns / 1ps

module sk_gls_tb;

`ifdef SK_GLS_INGRESS
  `define SK_GLS_TOP sk_ingress_top
  localparam TUSER_W = 8;
  localparam [31:0] ID_VALUE = 32'h534B_0101;
  localparam INGRESS = 1;
`else
  `define SK_GLS_TOP sk_egress_top
  localparam TUSER_W = 12;
  localparam [31:0] ID_VALUE = 32'h534B_0100;
  localparam INGRESS = 0;
`endif

  // Host memory holds every context, 16 beats each
  localparam [63:0] CTX_BASE = 64'h0000_0001_0040_0000;
  localparam CTX_BEATS = 16;
  localparam MEM_BEATS = 4096 * CTX_BEATS;
  localparam MEM_LATENCY = 12;
  localparam B_LATENCY = 4;
  localparam QUEUE_DEPTH = 32;

  localparam MAX_PACKETS = 64;
  localparam MAX_BEATS = 4096;
  localparam MAX_OUT_BEATS = 320;
  localparam RESET_CYCLES = 16;
  localparam IDLE_CYCLES = 64;
  localparam READY_LIMIT = 4400;
  localparam EVENT_LIMIT = 3000;
  localparam TRAFFIC_LIMIT = 10000;
  localparam QUIET_CYCLES = 200;
  localparam MAX_MESSAGES = 30;

  // Register addresses
  localparam [15:0] REG_ID = 16'h0000;
  localparam [15:0] REG_CTRL = 16'h0004;
  localparam [15:0] REG_STATUS = 16'h0008;
  localparam [15:0] REG_CTX_BASE_LO = 16'h0010;
  localparam [15:0] REG_CTX_BASE_HI = 16'h0014;
  localparam [15:0] REG_CMD_WORD = 16'h0030;
  localparam [15:0] REG_CMD_ARG = 16'h0034;
  localparam [15:0] REG_EVT_LO = 16'h0040;
  localparam [15:0] REG_EVT_HI = 16'h0044;
  localparam [15:0] REG_EVT_POP = 16'h0048;
  localparam [15:0] REG_EVT_COUNT = 16'h004C;
  localparam [15:0] REG_EVT_LOST = 16'h0050;
  localparam [15:0] REG_IN_PKTS = 16'h0200;
  localparam [15:0] REG_PROCESSED_PKTS = 16'h0210;
  localparam [15:0] REG_BYPASS_PKTS = 16'h0220;
  localparam [15:0] REG_RECORDS = 16'h0240;

  localparam [7:0] EVT_CMD_DONE = 8'd4;

  reg clk;
  reg rst_n;

  reg s_axis_pkt_tvalid;
  wire s_axis_pkt_tready;
  reg [255:0] s_axis_pkt_tdata;
  reg [31:0] s_axis_pkt_tkeep;
  reg s_axis_pkt_tlast;
  reg [TUSER_W-1:0] s_axis_pkt_tuser;

  wire m_axis_pkt_tvalid;
  reg m_axis_pkt_tready;
  wire [255:0] m_axis_pkt_tdata;
  wire [31:0] m_axis_pkt_tkeep;
  wire m_axis_pkt_tlast;
  wire [31:0] m_axis_pkt_tuser;

  wire m_axis_rec_tvalid;
  reg m_axis_rec_tready;
  wire [63:0] m_axis_rec_tdata;
  wire m_axis_rec_tlast;

  wire [3:0] m_axi_awid;
  wire [63:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awvalid;
  reg m_axi_awready;
  wire [255:0] m_axi_wdata;
  wire [31:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  reg m_axi_wready;
  reg [3:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  reg m_axi_bvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_arid;
  wire [63:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arvalid;
  reg m_axi_arready;
  reg [3:0] m_axi_rid;
  reg [255:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;
  wire m_axi_rready;

  reg [15:0] s_axil_awaddr;
  reg s_axil_awvalid;
  wire s_axil_awready;
  reg [31:0] s_axil_wdata;
  reg [3:0] s_axil_wstrb;
  reg s_axil_wvalid;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  reg s_axil_bready;
  reg [15:0] s_axil_araddr;
  reg s_axil_arvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  reg s_axil_rready;

  wire irq;

  `SK_GLS_TOP dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_pkt_tvalid(s_axis_pkt_tvalid),
      .s_axis_pkt_tready(s_axis_pkt_tready),
      .s_axis_pkt_tdata (s_axis_pkt_tdata),
      .s_axis_pkt_tkeep (s_axis_pkt_tkeep),
      .s_axis_pkt_tlast (s_axis_pkt_tlast),
      .s_axis_pkt_tuser (s_axis_pkt_tuser),
      .m_axis_pkt_tvalid(m_axis_pkt_tvalid),
      .m_axis_pkt_tready(m_axis_pkt_tready),
      .m_axis_pkt_tdata (m_axis_pkt_tdata),
      .m_axis_pkt_tkeep (m_axis_pkt_tkeep),
      .m_axis_pkt_tlast (m_axis_pkt_tlast),
      .m_axis_pkt_tuser (m_axis_pkt_tuser),
      .m_axis_rec_tvalid(m_axis_rec_tvalid),
      .m_axis_rec_tready(m_axis_rec_tready),
      .m_axis_rec_tdata (m_axis_rec_tdata),
      .m_axis_rec_tlast (m_axis_rec_tlast),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq              (irq)
  );

  // Progress and error accounting
  integer errors;
  integer messages;
  integer cycle;
  integer release_cycle;
  integer reset_samples;
  integer known_samples;
  integer started;
  reg in_traffic;
  reg trace;
  reg [8*512-1:0] vcd_path;
  integer traffic_limit;

  task fail;
    input [8*96-1:0] text;
    begin
      errors = errors + 1;
      if (messages < MAX_MESSAGES) $display("gls: ERROR cycle %0d: %0s", cycle, text);
      messages = messages + 1;
    end
  endtask

  // Clock, 10 ns a cycle. The testbench drives 1 ns after each rising edge
  // and samples 2 ns before the next one.
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus files
  reg [8*512-1:0] stim_dir;
  reg [8*512-1:0] out_path;
  integer out_fd;

  // Host memory, and the context images as loaded for the output dump
  reg [255:0] host_mem[0:MEM_BEATS-1];
  reg [255:0] ctx_image[0:MEM_BEATS-1];

  // Input packets
  reg [255:0] in_beat[0:MAX_BEATS-1];
  integer pkt_first[0:MAX_PACKETS-1];
  integer pkt_bytes[0:MAX_PACKETS-1];
  reg [TUSER_W-1:0] pkt_tuser[0:MAX_PACKETS-1];
  integer num_packets;
  integer num_beats;

  // Commands
  reg [3:0] cmd_op[0:MAX_PACKETS-1];
  reg [11:0] cmd_sa[0:MAX_PACKETS-1];
  reg [7:0] cmd_lai[0:MAX_PACKETS-1];
  reg [31:0] cmd_arg[0:MAX_PACKETS-1];
  integer num_cmds;

  // Expected totals
  integer want_pkts;
  integer want_processed;
  integer want_bypass;
  integer want_records;

  // Read the stimulus, failing on anything it cannot parse
  task load_stimulus;
    integer fd;
    integer count;
    integer beats;
    integer beat;
    reg [8*16-1:0] word;
    begin
      num_packets = 0;
      num_beats = 0;
      num_cmds = 0;
      want_pkts = -1;
      $readmemh({stim_dir, "/mem.hex"}, host_mem);
      $readmemh({stim_dir, "/mem.hex"}, ctx_image);
      fd = $fopen({stim_dir, "/stim.txt"}, "r");
      if (fd == 0) begin
        fail("cannot open stim.txt");
      end else begin
        while (!$feof(
            fd
        )) begin
          count = $fscanf(fd, "%s", word);
          if (count != 1) begin
            // End of file after the last token
          end else if (word == "expect") begin
            count =
                $fscanf(fd, "%d %d %d %d", want_pkts, want_processed, want_bypass, want_records);
            if (count != 4) fail("bad expect line in stim.txt");
          end else if (word == "cmd") begin
            count = $fscanf(
                fd,
                "%d %d %d %h",
                cmd_op[num_cmds],
                cmd_sa[num_cmds],
                cmd_lai[num_cmds],
                cmd_arg[num_cmds]
            );
            if (count != 4) fail("bad cmd line in stim.txt");
            num_cmds = num_cmds + 1;
          end else if (word == "pkt") begin
            count = $fscanf(fd, "%d %d", pkt_tuser[num_packets], pkt_bytes[num_packets]);
            if (count != 2 || pkt_bytes[num_packets] < 1) fail("bad pkt line in stim.txt");
            pkt_first[num_packets] = num_beats;
            beats = (pkt_bytes[num_packets] + 31) / 32;
            for (beat = 0; beat < beats; beat = beat + 1) begin
              count = $fscanf(fd, "%h", in_beat[num_beats]);
              if (count != 1) fail("bad packet beat in stim.txt");
              num_beats = num_beats + 1;
            end
            num_packets = num_packets + 1;
          end else begin
            fail("unknown line in stim.txt");
          end
        end
        $fclose(fd);
      end
      if (want_pkts != num_packets) fail("stim.txt expects another packet count");
      $display("gls: stimulus: %0d packets in %0d beats, %0d commands", num_packets, num_beats,
               num_cmds);
    end
  endtask

  // Idle values of every input
  task idle_inputs;
    begin
      s_axis_pkt_tvalid = 1'b0;
      s_axis_pkt_tdata = 256'd0;
      s_axis_pkt_tkeep = 32'd0;
      s_axis_pkt_tlast = 1'b0;
      s_axis_pkt_tuser = {TUSER_W{1'b0}};
      m_axis_pkt_tready = 1'b1;
      m_axis_rec_tready = 1'b1;
      m_axi_awready = 1'b1;
      m_axi_wready = 1'b1;
      m_axi_bid = 4'd0;
      m_axi_bresp = 2'd0;
      m_axi_bvalid = 1'b0;
      m_axi_arready = 1'b1;
      m_axi_rid = 4'd0;
      m_axi_rdata = 256'd0;
      m_axi_rresp = 2'd0;
      m_axi_rlast = 1'b0;
      m_axi_rvalid = 1'b0;
      s_axil_awaddr = 16'd0;
      s_axil_awvalid = 1'b0;
      s_axil_wdata = 32'd0;
      s_axil_wstrb = 4'd0;
      s_axil_wvalid = 1'b0;
      s_axil_bready = 1'b0;
      s_axil_araddr = 16'd0;
      s_axil_arvalid = 1'b0;
      s_axil_rready = 1'b0;
    end
  endtask

  // Wait for the next drive point, 1 ns after a rising edge
  task next_cycle;
    begin
      @(posedge clk);
      #1;
    end
  endtask

  task wait_cycles;
    input integer count;
    integer index;
    begin
      for (index = 0; index < count; index = index + 1) next_cycle;
    end
  endtask

  // Output checks at every sample point
  task expect_low;
    input [8*24-1:0] name;
    input value;
    begin
      if (value !== 1'b0) fail({name, " not low in reset"});
    end
  endtask

  task expect_known;
    input [8*24-1:0] name;
    input value;
    begin
      if (value === 1'bx) fail({name, " unknown"});
    end
  endtask

  // Every ready and valid the block drives is low while its internal reset
  // is asserted, which lasts two edges past the release of rst_n
  task check_reset_outputs;
    begin
      expect_low("s_axis_pkt_tready", s_axis_pkt_tready);
      expect_low("m_axis_pkt_tvalid", m_axis_pkt_tvalid);
      expect_low("m_axis_rec_tvalid", m_axis_rec_tvalid);
      expect_low("m_axi_awvalid", m_axi_awvalid);
      expect_low("m_axi_wvalid", m_axi_wvalid);
      expect_low("m_axi_arvalid", m_axi_arvalid);
      expect_low("m_axi_bready", m_axi_bready);
      expect_low("m_axi_rready", m_axi_rready);
      expect_low("s_axil_awready", s_axil_awready);
      expect_low("s_axil_wready", s_axil_wready);
      expect_low("s_axil_arready", s_axil_arready);
      expect_low("s_axil_bvalid", s_axil_bvalid);
      expect_low("s_axil_rvalid", s_axil_rvalid);
      expect_low("irq", irq);
      reset_samples = reset_samples + 1;
    end
  endtask

  // Every control output is known from the release of rst_n on. A Z counts
  // as unknown, because the reduction of a Z bit is X.
  task check_control_outputs;
    begin
      expect_known("s_axis_pkt_tready", ^s_axis_pkt_tready);
      expect_known("m_axis_pkt_tvalid", ^m_axis_pkt_tvalid);
      expect_known("m_axis_pkt_tlast", ^m_axis_pkt_tlast);
      expect_known("m_axis_rec_tvalid", ^m_axis_rec_tvalid);
      expect_known("m_axis_rec_tlast", ^m_axis_rec_tlast);
      expect_known("m_axi_awvalid", ^m_axi_awvalid);
      expect_known("m_axi_wvalid", ^m_axi_wvalid);
      expect_known("m_axi_wlast", ^m_axi_wlast);
      expect_known("m_axi_bready", ^m_axi_bready);
      expect_known("m_axi_arvalid", ^m_axi_arvalid);
      expect_known("m_axi_rready", ^m_axi_rready);
      expect_known("s_axil_awready", ^s_axil_awready);
      expect_known("s_axil_wready", ^s_axil_wready);
      expect_known("s_axil_bvalid", ^s_axil_bvalid);
      expect_known("s_axil_bresp", ^s_axil_bresp);
      expect_known("s_axil_arready", ^s_axil_arready);
      expect_known("s_axil_rvalid", ^s_axil_rvalid);
      expect_known("s_axil_rresp", ^s_axil_rresp);
      expect_known("irq", ^irq);
      known_samples = known_samples + 1;
    end
  endtask

  // Payload that goes with a valid is known
  function bytes_known;
    input [255:0] data;
    input [31:0] enables;
    integer lane;
    begin
      bytes_known = 1'b1;
      for (lane = 0; lane < 32; lane = lane + 1) begin
        if (enables[lane] && ^data[8*lane+:8] === 1'bx) bytes_known = 1'b0;
      end
    end
  endfunction

  task check_payloads;
    begin
      if (m_axis_pkt_tvalid === 1'b1 && (^{m_axis_pkt_tkeep, m_axis_pkt_tuser} === 1'bx ||
                                         !bytes_known(
              m_axis_pkt_tdata, m_axis_pkt_tkeep
          )))
        fail("m_axis_pkt payload unknown while valid");
      if (m_axis_rec_tvalid === 1'b1 && ^m_axis_rec_tdata === 1'bx)
        fail("m_axis_rec_tdata unknown while valid");
      if (m_axi_arvalid === 1'b1 &&
          ^{m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst} === 1'bx)
        fail("m_axi AR payload unknown while valid");
      if (m_axi_awvalid === 1'b1 &&
          ^{m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst} === 1'bx)
        fail("m_axi AW payload unknown while valid");
      if (m_axi_wvalid === 1'b1 && (^m_axi_wstrb === 1'bx || !bytes_known(
              m_axi_wdata, m_axi_wstrb
          )))
        fail("m_axi W payload unknown while valid");
      if (s_axil_rvalid === 1'b1 && ^s_axil_rdata === 1'bx)
        fail("s_axil_rdata unknown while valid");
    end
  endtask

  always @(posedge clk) begin
    #8;
    if (started) begin
      if (rst_n !== 1'b1 || cycle - release_cycle < 2) check_reset_outputs;
      if (rst_n === 1'b1) begin
        check_control_outputs;
        check_payloads;
      end
    end
  end

  // Host memory: reads and writes of contexts
  reg [63:0] rd_addr_q[0:QUEUE_DEPTH-1];
  reg [7:0] rd_len_q[0:QUEUE_DEPTH-1];
  reg [3:0] rd_id_q[0:QUEUE_DEPTH-1];
  integer rd_due_q[0:QUEUE_DEPTH-1];
  integer rd_head;
  integer rd_tail;
  integer rd_beat;
  reg [63:0] wr_addr_q[0:QUEUE_DEPTH-1];
  reg [7:0] wr_len_q[0:QUEUE_DEPTH-1];
  reg [3:0] wr_id_q[0:QUEUE_DEPTH-1];
  integer wr_head;
  integer wr_tail;
  integer wr_beat;
  reg [3:0] b_id_q[0:QUEUE_DEPTH-1];
  integer b_due_q[0:QUEUE_DEPTH-1];
  integer b_head;
  integer b_tail;
  integer mem_reads;
  integer mem_writes;

  function in_context_area;
    input [63:0] addr;
    begin
      in_context_area = addr >= CTX_BASE && addr < CTX_BASE + 64'd512 * 64'd4096;
    end
  endfunction

  function integer beat_index;
    input [63:0] addr;
    begin
      beat_index = (addr - CTX_BASE) >> 5;
    end
  endfunction

  // Apply the responses decided at the last sample point
  always @(posedge clk) begin
    #1;
    if (rst_n === 1'b1) begin
      if (rd_head != rd_tail && cycle >= rd_due_q[rd_head%QUEUE_DEPTH]) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid <= rd_id_q[rd_head%QUEUE_DEPTH];
        m_axi_rdata <= host_mem[beat_index(rd_addr_q[rd_head%QUEUE_DEPTH])+rd_beat];
        m_axi_rlast <= rd_beat == rd_len_q[rd_head%QUEUE_DEPTH];
        m_axi_rresp <= 2'd0;
      end else begin
        m_axi_rvalid <= 1'b0;
        m_axi_rlast  <= 1'b0;
      end
      if (b_head != b_tail && cycle >= b_due_q[b_head%QUEUE_DEPTH]) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= b_id_q[b_head%QUEUE_DEPTH];
        m_axi_bresp <= 2'd0;
      end else begin
        m_axi_bvalid <= 1'b0;
      end
    end
  end

  // Take requests and data at the sample point
  always @(posedge clk) begin
    #8;
    if (rst_n === 1'b1) begin
      if (m_axi_arvalid === 1'b1 && m_axi_arready) begin
        if (!in_context_area(
                m_axi_araddr
            ) || m_axi_araddr[4:0] != 5'd0 || m_axi_arsize != 3'd5 || m_axi_arburst != 2'd1)
          fail("AR outside the contexts or not a 32-byte incrementing burst");
        else if (rd_tail - rd_head >= QUEUE_DEPTH)
          fail("more reads outstanding than the model holds");
        else begin
          rd_addr_q[rd_tail%QUEUE_DEPTH] = m_axi_araddr;
          rd_len_q[rd_tail%QUEUE_DEPTH] = m_axi_arlen;
          rd_id_q[rd_tail%QUEUE_DEPTH] = m_axi_arid;
          rd_due_q[rd_tail%QUEUE_DEPTH] = cycle + MEM_LATENCY;
          rd_tail = rd_tail + 1;
          mem_reads = mem_reads + 1;
          $display("gls: cycle %0d: fetch of context %0d", cycle, beat_index(m_axi_araddr
                   ) / CTX_BEATS);
        end
      end

      if (m_axi_rvalid && m_axi_rready === 1'b1) begin
        if (^m_axi_rdata === 1'bx) fail("read of host memory that no context image covers");
        if (m_axi_rlast) begin
          rd_head = rd_head + 1;
          rd_beat = 0;
        end else begin
          rd_beat = rd_beat + 1;
        end
      end

      if (m_axi_awvalid === 1'b1 && m_axi_awready) begin
        if (!in_context_area(
                m_axi_awaddr
            ) || m_axi_awaddr[4:0] != 5'd0 || m_axi_awsize != 3'd5 || m_axi_awburst != 2'd1)
          fail("AW outside the contexts or not a 32-byte incrementing burst");
        else if (wr_tail - wr_head >= QUEUE_DEPTH)
          fail("more writes outstanding than the model holds");
        else begin
          wr_addr_q[wr_tail%QUEUE_DEPTH] = m_axi_awaddr;
          wr_len_q[wr_tail%QUEUE_DEPTH] = m_axi_awlen;
          wr_id_q[wr_tail%QUEUE_DEPTH] = m_axi_awid;
          wr_tail = wr_tail + 1;
        end
      end

      // Data beats follow their addresses, which this block issues first
      if (m_axi_wvalid === 1'b1 && m_axi_wready) begin
        if (wr_head == wr_tail) begin
          fail("W beat before its write address");
        end else begin
          write_beat(beat_index(wr_addr_q[wr_head%QUEUE_DEPTH]) + wr_beat, m_axi_wdata,
                     m_axi_wstrb);
          if (m_axi_wlast !== (wr_beat == wr_len_q[wr_head%QUEUE_DEPTH]))
            fail("WLAST does not match AWLEN");
          if (wr_beat == wr_len_q[wr_head%QUEUE_DEPTH]) begin
            b_id_q[b_tail%QUEUE_DEPTH] = wr_id_q[wr_head%QUEUE_DEPTH];
            b_due_q[b_tail%QUEUE_DEPTH] = cycle + B_LATENCY;
            b_tail = b_tail + 1;
            wr_head = wr_head + 1;
            wr_beat = 0;
            mem_writes = mem_writes + 1;
          end else begin
            wr_beat = wr_beat + 1;
          end
        end
      end

      if (m_axi_bvalid && m_axi_bready === 1'b1) begin
        b_head = b_head + 1;
        if (trace) $display("gls: cycle %0d: B response", cycle);
      end
      if (trace && m_axi_rvalid && m_axi_rready === 1'b1 && m_axi_rlast)
        $display("gls: cycle %0d: read done", cycle);
      if (trace && m_axi_awvalid === 1'b1 && m_axi_awready)
        $display("gls: cycle %0d: write of 0x%0h, %0d beats", cycle, m_axi_awaddr, m_axi_awlen + 1);
    end
  end

  task write_beat;
    input integer index;
    input [255:0] data;
    input [31:0] strobes;
    integer lane;
    reg [255:0] word;
    begin
      word = host_mem[index];
      for (lane = 0; lane < 32; lane = lane + 1) begin
        if (strobes[lane]) word[8*lane+:8] = data[8*lane+:8];
      end
      host_mem[index] = word;
    end
  endtask

  // Packet input, one beat per cycle once enabled
  reg send_enable;
  integer send_packet;
  integer send_beat;

  function [31:0] last_keep;
    input integer bytes;
    integer rest;
    begin
      rest = bytes - 32 * ((bytes - 1) / 32);
      last_keep = (rest == 32) ? 32'hFFFF_FFFF : ((32'd1 << rest) - 32'd1);
    end
  endfunction

  always @(posedge clk) begin
    #1;
    if (send_enable && send_packet < num_packets) begin
      s_axis_pkt_tvalid <= 1'b1;
      s_axis_pkt_tdata  <= in_beat[pkt_first[send_packet]+send_beat];
      s_axis_pkt_tuser  <= pkt_tuser[send_packet];
      if (send_beat == (pkt_bytes[send_packet] - 1) / 32) begin
        s_axis_pkt_tlast <= 1'b1;
        s_axis_pkt_tkeep <= last_keep(pkt_bytes[send_packet]);
      end else begin
        s_axis_pkt_tlast <= 1'b0;
        s_axis_pkt_tkeep <= 32'hFFFF_FFFF;
      end
    end else begin
      s_axis_pkt_tvalid <= 1'b0;
      s_axis_pkt_tlast  <= 1'b0;
      s_axis_pkt_tkeep  <= 32'd0;
    end
  end

  always @(posedge clk) begin
    #8;
    if (s_axis_pkt_tvalid && s_axis_pkt_tready === 1'b1) begin
      if (s_axis_pkt_tlast) begin
        send_packet = send_packet + 1;
        send_beat   = 0;
      end else begin
        send_beat = send_beat + 1;
      end
    end
  end

  // Packet and record output. The sink holds tready low one cycle in four
  // while traffic runs.
  reg [255:0] out_beat[0:MAX_OUT_BEATS-1];
  integer out_bytes;
  integer out_count;
  integer out_processed;
  integer out_bypass;
  integer rec_count;
  reg [31:0] out_tuser;
  reg [MAX_PACKETS-1:0] ordinal_seen;

  always @(posedge clk) begin
    #1;
    m_axis_pkt_tready <= !in_traffic || (cycle % 4 != 3);
  end

  always @(posedge clk) begin
    #8;
    if (rst_n === 1'b1 && m_axis_pkt_tvalid === 1'b1 && m_axis_pkt_tready) take_beat;
    if (rst_n === 1'b1 && m_axis_rec_tvalid === 1'b1 && m_axis_rec_tready) take_record;
  end

  task take_beat;
    integer lane;
    begin
      if (out_bytes == 0) out_tuser = m_axis_pkt_tuser;
      else if (m_axis_pkt_tuser !== out_tuser) fail("m_axis_pkt_tuser changes inside a packet");
      if (out_bytes / 32 >= MAX_OUT_BEATS) fail("output packet longer than the sink holds");
      else out_beat[out_bytes/32] = m_axis_pkt_tdata;
      if (m_axis_pkt_tlast) begin
        if (m_axis_pkt_tkeep == 32'd0 || (m_axis_pkt_tkeep & (m_axis_pkt_tkeep + 32'd1)) != 0)
          fail("last tkeep not contiguous from byte 0");
        for (lane = 0; lane < 32; lane = lane + 1) begin
          if (m_axis_pkt_tkeep[lane]) out_bytes = out_bytes + 1;
        end
        finish_packet;
        out_bytes = 0;
      end else begin
        if (m_axis_pkt_tkeep != 32'hFFFF_FFFF) fail("tkeep not all ones before the last beat");
        out_bytes = out_bytes + 32;
      end
    end
  endtask

  task write_bytes;
    input integer which;
    input integer first;
    input integer bytes;
    integer index;
    reg [255:0] word;
    begin
      for (index = 0; index < bytes; index = index + 1) begin
        case (which)
          0: word = ctx_image[first+index/32];
          1: word = in_beat[first+index/32];
          default: word = out_beat[index/32];
        endcase
        $fwrite(out_fd, "%02x", word[8*(index%32)+:8]);
      end
    end
  endtask

  // Write one output packet. Egress lines follow the dump format of the
  // ESP check: ordinal, SA index, context, input and output in hex.
  task finish_packet;
    integer ordinal;
    integer sa;
    begin
      ordinal = out_tuser[15:0];
      sa = out_tuser[27:16];
      out_count = out_count + 1;
      if (out_tuser[29:28] == 2'd1) out_processed = out_processed + 1;
      if (out_tuser[29:28] == 2'd2) out_bypass = out_bypass + 1;
      $display("gls: cycle %0d: packet out, ordinal %0d, SA %0d, status %0d, %0d bytes", cycle,
               ordinal, sa, out_tuser[29:28], out_bytes);
      if (ordinal >= num_packets) begin
        fail("output ordinal beyond the packets sent");
      end else if (ordinal_seen[ordinal]) begin
        fail("second output packet for one ordinal");
      end else begin
        ordinal_seen[ordinal] = 1'b1;
        if (INGRESS) begin
          $fwrite(out_fd, "pkt %0d %0d %0d ", ordinal, sa, out_tuser[29:28]);
          write_bytes(2, 0, out_bytes);
          $fwrite(out_fd, "\n");
        end else begin
          if (out_tuser[29:28] != 2'd1) fail("egress packet without status processed");
          if (sa != pkt_tuser[ordinal]) fail("egress SA index differs from the input tuser");
          $fwrite(out_fd, "%0d %0d ", ordinal, sa);
          write_bytes(0, sa * CTX_BEATS, 512);
          $fwrite(out_fd, " ");
          write_bytes(1, pkt_first[ordinal], pkt_bytes[ordinal]);
          $fwrite(out_fd, " ");
          write_bytes(2, 0, out_bytes);
          $fwrite(out_fd, "\n");
        end
      end
    end
  endtask

  task take_record;
    begin
      rec_count = rec_count + 1;
      $display("gls: cycle %0d: record 0x%016h", cycle, m_axis_rec_tdata);
      if (m_axis_rec_tlast !== 1'b1) fail("record without tlast");
      if (INGRESS) $fwrite(out_fd, "rec %016h\n", m_axis_rec_tdata);
    end
  endtask

  // AXI4-Lite master
  task reg_write;
    input [15:0] addr;
    input [31:0] data;
    reg aw_done;
    reg w_done;
    reg aw_now;
    reg w_now;
    reg b_now;
    integer waited;
    begin
      s_axil_awaddr = addr;
      s_axil_awvalid = 1'b1;
      s_axil_wdata = data;
      s_axil_wstrb = 4'hF;
      s_axil_wvalid = 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      waited = 0;
      while (!(aw_done && w_done) && waited < 1000) begin
        #7;
        aw_now = s_axil_awvalid && s_axil_awready === 1'b1;
        w_now  = s_axil_wvalid && s_axil_wready === 1'b1;
        next_cycle;
        if (aw_now) begin
          aw_done = 1'b1;
          s_axil_awvalid = 1'b0;
        end
        if (w_now) begin
          w_done = 1'b1;
          s_axil_wvalid = 1'b0;
        end
        waited = waited + 1;
      end
      s_axil_bready = 1'b1;
      b_now = 1'b0;
      while (!b_now && waited < 1000) begin
        #7;
        b_now = s_axil_bvalid === 1'b1;
        if (b_now && s_axil_bresp !== 2'd0) fail("AXI4-Lite write not answered OKAY");
        next_cycle;
        waited = waited + 1;
      end
      s_axil_bready  = 1'b0;
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      if (waited >= 1000) fail("AXI4-Lite write not answered");
    end
  endtask

  task reg_read;
    input [15:0] addr;
    output [31:0] data;
    reg ar_now;
    reg r_now;
    integer waited;
    begin
      s_axil_araddr = addr;
      s_axil_arvalid = 1'b1;
      ar_now = 1'b0;
      waited = 0;
      while (!ar_now && waited < 1000) begin
        #7;
        ar_now = s_axil_arready === 1'b1;
        next_cycle;
        waited = waited + 1;
      end
      s_axil_arvalid = 1'b0;
      s_axil_rready = 1'b1;
      r_now = 1'b0;
      data = 32'hxxxx_xxxx;
      while (!r_now && waited < 1000) begin
        #7;
        r_now = s_axil_rvalid === 1'b1;
        if (r_now) begin
          data = s_axil_rdata;
          if (s_axil_rresp !== 2'd0) fail("AXI4-Lite read not answered OKAY");
        end
        next_cycle;
        waited = waited + 1;
      end
      s_axil_rready = 1'b0;
      if (waited >= 1000) fail("AXI4-Lite read not answered");
    end
  endtask

  task reg_expect;
    input [15:0] addr;
    input [31:0] want;
    input [8*24-1:0] name;
    reg [31:0] data;
    begin
      reg_read(addr, data);
      $display("gls: %0s reads 0x%08h", name, data);
      if (data !== want) fail({name, " does not read as expected"});
    end
  endtask

  // Bring the block up as a driver does
  task bring_up;
    reg [31:0] data;
    reg ready;
    begin
      reg_expect(REG_ID, ID_VALUE, "ID");
      reg_write(REG_CTX_BASE_LO, CTX_BASE[31:0]);
      reg_write(REG_CTX_BASE_HI, CTX_BASE[63:32]);
      reg_expect(REG_CTX_BASE_LO, CTX_BASE[31:0], "CTX_BASE_LO");
      reg_expect(REG_CTX_BASE_HI, CTX_BASE[63:32], "CTX_BASE_HI");
      reg_write(REG_CTRL, 32'h1);
      ready = 1'b0;
      while (!ready && cycle - release_cycle < READY_LIMIT) begin
        reg_read(REG_STATUS, data);
        ready = data[0] === 1'b1;
        if (!ready) wait_cycles(64);
      end
      if (!ready) fail("STATUS.READY not set in time");
      else $display("gls: STATUS.READY after %0d cycles", cycle - release_cycle);
    end
  endtask

  // Queue one command and wait for its done event
  task command;
    input [3:0] op;
    input [11:0] sa;
    input [7:0] lai;
    input [31:0] arg;
    input [7:0] tag;
    reg [31:0] count;
    reg [31:0] low;
    reg [31:0] high;
    integer limit;
    begin
      reg_write(REG_CMD_ARG, arg);
      reg_write(REG_CMD_WORD, {op, tag, lai, sa});
      limit = cycle + EVENT_LIMIT;
      count = 0;
      while (count == 0 && cycle < limit) begin
        reg_read(REG_EVT_COUNT, count);
        if (count == 0) wait_cycles(16);
      end
      if (count == 0) begin
        fail("no event for a command");
      end else begin
        reg_read(REG_EVT_LO, low);
        reg_read(REG_EVT_HI, high);
        reg_write(REG_EVT_POP, 32'd0);
        $display("gls: command %0d on SA %0d done, event 0x%08h%08h", op, sa, high, low);
        if ({high, low} !== {EVT_CMD_DONE, 4'd0, sa, tag, 8'd0, 20'd0, op})
          fail("command event differs from done with status 0");
      end
    end
  endtask

  // Read a 64-bit traffic counter, low word first
  task counter_expect;
    input [15:0] addr;
    input integer want;
    input [8*24-1:0] name;
    reg [31:0] low;
    reg [31:0] high;
    begin
      reg_read(addr, low);
      reg_read(addr + 16'd4, high);
      $display("gls: %0s counts %0d", name, low);
      if (high !== 32'd0 || low !== want) fail({name, " count differs"});
    end
  endtask

  integer index;
  integer limit;
  integer traffic_start;

  initial begin
    errors = 0;
    messages = 0;
    cycle = 0;
    release_cycle = 1 << 30;
    reset_samples = 0;
    known_samples = 0;
    started = 0;
    in_traffic = 1'b0;
    send_enable = 1'b0;
    send_packet = 0;
    send_beat = 0;
    rd_head = 0;
    rd_tail = 0;
    rd_beat = 0;
    wr_head = 0;
    wr_tail = 0;
    wr_beat = 0;
    b_head = 0;
    b_tail = 0;
    mem_reads = 0;
    mem_writes = 0;
    out_bytes = 0;
    out_count = 0;
    out_processed = 0;
    out_bypass = 0;
    rec_count = 0;
    ordinal_seen = {MAX_PACKETS{1'b0}};
    idle_inputs;
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("TRAFFIC_LIMIT=%d", traffic_limit)) traffic_limit = TRAFFIC_LIMIT;

    if (!$value$plusargs("STIM=%s", stim_dir)) stim_dir = "build/gls/stim";
    if (!$value$plusargs("OUT=%s", out_path)) out_path = "build/gls/out.txt";
    load_stimulus;
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) fail("cannot open the output file");

    // Hold rst_n low from power-up, with every flop and RAM word unknown
    #1;
    rst_n   = 1'b0;
    started = 1;
    wait_cycles(RESET_CYCLES);
    rst_n = 1'b1;
    release_cycle = cycle;
    wait_cycles(IDLE_CYCLES);
    $display("gls: reset check: 14 outputs low at %0d samples in reset, 19 control outputs known",
             reset_samples);
    $display("gls: reset check: %0d samples after the release of rst_n, %0d errors", known_samples,
             errors);

    // Configure, install and send
    bring_up;
    for (index = 0; index < num_cmds; index = index + 1) begin
      command(cmd_op[index], cmd_sa[index], cmd_lai[index], cmd_arg[index], index + 1);
    end
    // Record the signals between the units while traffic runs
    if ($value$plusargs("VCD=%s", vcd_path)) begin
      $dumpfile(vcd_path);
      $dumpvars(1, dut);
    end

    traffic_start = cycle;
    in_traffic = 1'b1;
    send_enable = 1'b1;
    limit = cycle + traffic_limit;
    while (out_count + rec_count < want_processed + want_bypass + want_records && cycle < limit)
    wait_cycles(16);
    if (out_count + rec_count < want_processed + want_bypass + want_records)
      fail("traffic did not finish in time");
    $display("gls: traffic: %0d packets in, %0d out, %0d records after %0d cycles", send_packet,
             out_count, rec_count, cycle - traffic_start);
    wait_cycles(QUIET_CYCLES);
    in_traffic = 1'b0;

    // Compare totals and the block's own counters
    if (out_processed != want_processed || out_bypass != want_bypass || rec_count != want_records)
      fail("output totals differ from the stimulus");
    counter_expect(REG_IN_PKTS, want_pkts, "IN_PKTS");
    counter_expect(REG_PROCESSED_PKTS, want_processed, "PROCESSED_PKTS");
    counter_expect(REG_BYPASS_PKTS, want_bypass, "BYPASS_PKTS");
    counter_expect(REG_RECORDS, want_records, "RECORDS");
    reg_expect(REG_EVT_COUNT, 32'd0, "EVT_COUNT");
    reg_expect(REG_EVT_LOST, 32'd0, "EVT_LOST");
    $fclose(out_fd);

    $display("gls: %0d fetches, %0d writes to host memory", mem_reads, mem_writes);
    $display("gls: control outputs checked at %0d samples after the release of rst_n",
             known_samples);
    $display("gls: %0d cycles, %0d errors", cycle, errors);
    $finish;
  end

endmodule
