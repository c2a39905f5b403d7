// Ingress top-level testbench

package sk_tb_ing_pkg;

  `include "sk_defs.vh"
  `include "sk_regs.vh"
  `include "sk_model_dpi.svh"
  `include "sk_tb_ing_dpi.svh"
  `include "sk_tb_util.svh"
  `include "sk_tb_packet.svh"
  `include "sk_tb_context.svh"
  `include "sk_tb_mem.svh"
  `include "sk_tb_axil.svh"
  `include "sk_tb_stream.svh"
  `include "sk_tb_ing_mem.svh"
  `include "sk_tb_ing_sa.svh"
  `include "sk_tb_ing_scoreboard.svh"
  `include "sk_tb_ing_env.svh"
  `include "sk_tb_ing_tests.svh"
  `include "sk_tb_ing_counters.svh"
  `include "sk_tb_ing_recovery.svh"
  `include "sk_tb_ing_perf.svh"
  `include "sk_tb_ing_cbc.svh"
  `include "sk_tb_ing_cover.svh"
  `include "sk_tb_ing_corner.svh"
  `include "sk_tb_ing_fence.svh"
  `include "sk_tb_ing_wbfault.svh"
  `include "sk_tb_ing_wbqueue.svh"

endpackage

`timescale 1ns / 1ps

module tb_ingress;
  import sk_tb_ing_pkg::*;

  logic clk;

  sk_ctl_if ctl (.clk(clk));
  sk_pkt_in_if pkt_in (.clk(clk));
  sk_pkt_out_if pkt_out (.clk(clk));
  sk_rec_if rec (.clk(clk));
  sk_axi_if axi (.clk(clk));
  sk_axil_if axil (.clk(clk));

  sk_ingress_top dut (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .s_axis_pkt_tvalid(pkt_in.tvalid),
      .s_axis_pkt_tready(pkt_in.tready),
      .s_axis_pkt_tdata(pkt_in.tdata),
      .s_axis_pkt_tkeep(pkt_in.tkeep),
      .s_axis_pkt_tlast(pkt_in.tlast),
      .s_axis_pkt_tuser(pkt_in.tuser[7:0]),
      .m_axis_pkt_tvalid(pkt_out.tvalid),
      .m_axis_pkt_tready(pkt_out.tready),
      .m_axis_pkt_tdata(pkt_out.tdata),
      .m_axis_pkt_tkeep(pkt_out.tkeep),
      .m_axis_pkt_tlast(pkt_out.tlast),
      .m_axis_pkt_tuser(pkt_out.tuser),
      .m_axis_rec_tvalid(rec.tvalid),
      .m_axis_rec_tready(rec.tready),
      .m_axis_rec_tdata(rec.tdata),
      .m_axis_rec_tlast(rec.tlast),
      .m_axi_awid(axi.awid),
      .m_axi_awaddr(axi.awaddr),
      .m_axi_awlen(axi.awlen),
      .m_axi_awsize(axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata(axi.wdata),
      .m_axi_wstrb(axi.wstrb),
      .m_axi_wlast(axi.wlast),
      .m_axi_wvalid(axi.wvalid),
      .m_axi_wready(axi.wready),
      .m_axi_bid(axi.bid),
      .m_axi_bresp(axi.bresp),
      .m_axi_bvalid(axi.bvalid),
      .m_axi_bready(axi.bready),
      .m_axi_arid(axi.arid),
      .m_axi_araddr(axi.araddr),
      .m_axi_arlen(axi.arlen),
      .m_axi_arsize(axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid(axi.rid),
      .m_axi_rdata(axi.rdata),
      .m_axi_rresp(axi.rresp),
      .m_axi_rlast(axi.rlast),
      .m_axi_rvalid(axi.rvalid),
      .m_axi_rready(axi.rready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_bresp(axil.bresp),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .irq(ctl.irq)
  );

  `define SK_TB_INGRESS
  `include "sk_tb_sac_probe.svh"

  // Probe calls for the recovery tests in the package
  class sk_probe_access extends sk_sac_probe;
    function int line(int sa);
      return sk_probe_line(sa);
    endfunction
    function bit dirty(int line);
      return sk_probe_dirty(line);
    endfunction
    function bit busy(int line);
      return sk_probe_filling(line) || sk_probe_replaying(line) || sk_probe_refetching(line);
    endfunction
    function bit refetching(int line);
      return sk_probe_refetching(line);
    endfunction
    function void flip(int line, int ram, int word, int bit_index);
      sk_probe_flip(line, ram, word, bit_index);
    endfunction
    function int resume_cycles(int sa);
      return sk_probe_resume_cycles(sa);
    endfunction
    function int fill_cycles(int sa);
      return sk_probe_fill_cycles(sa);
    endfunction
    function int refetches();
      return sk_probe_refetches;
    endfunction
  endclass

  sk_ing_env env;
  sk_ing_tests tests;
  string test_name;
  int seed;
  longint unsigned timeout;

  // Clock, one cycle every 10 ns
  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  // Drive just after the edge and sample just before the next one
  always begin
    @(posedge clk);
    #1;
    if (env != null) env.drive();
    #7;
    if (env != null) env.sample();
  end

  // Give rst_n a falling edge, so asynchronous resets act before the first clock
  initial begin
    ctl.rst_n = 1;
    #1;
    ctl.rst_n = 0;
    pkt_in.tvalid = 0;
    pkt_out.tready = 0;
    rec.tready = 0;
    axi.awready = 0;
    axi.wready = 0;
    axi.arready = 0;
    axi.bvalid = 0;
    axi.rvalid = 0;
    axil.awvalid = 0;
    axil.wvalid = 0;
    axil.arvalid = 0;
    axil.bready = 0;
    axil.rready = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TIMEOUT=%d", timeout)) timeout = 3000000;
    if ($value$plusargs("ERRLIMIT=%d", sk_log::limit)) $display("errors shown: %0d", sk_log::limit);
    void'($urandom(seed));
    $display("%s: seed %0d", test_name, seed);
    env = new(ctl, pkt_in, pkt_out, rec, axi, axil);
    env.axil.idle();
    tests = new(env);
    begin
      sk_probe_access probe = new();
      sk_ing_recovery_tests::probe = probe;
    end
    tests.run(test_name);
    $finish;
  end

  // Stop a hung run with a failing summary
  initial begin
    #1;
    wait (timeout != 0);
    #(timeout * 10);
    sk_log::error($sformatf("watchdog: no end after %0d cycles", timeout));
    $display("%s: %0d passed, %0d failed", test_name, env.sb.passed, sk_log::errors);
    $finish;
  end
endmodule
