// SA cache unit testbench

module tb_sac;

  import sac_tb_pkg::*;

  localparam logic [63:0] STEP = 64'd64;
  localparam logic [63:0] LOW = 64'd32;

  logic clk;

  sac_if vif (.clk(clk));

  HostMem host;
  SacModel model;
  AxiMem axi;
  Pkt send_q[$];
  bit handle_busy[256];
  int ready_pct;
  int gap_pct;
  bit [15:0] next_ord;
  int passed_tests;
  int failed_tests;
  int sac_events;
  bit async_done;
  string only;
  bit [7:0] async_status;
  int last_fault_sa = -1;
  int seq_soft;
  int seq_hard;
  int seq_hard_info;
  int ecc_count;
  int unc_count;
  bit [7:0] cmd_tag;
  bit [7:0] last_status;
  bit cmd_done_seen;
  longint unsigned cycles;
  bit [7:0] pool_q[$];

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sk_sac #(
      .DIRECTION (0),
      .LEASE_STEP(STEP),
      .LEASE_LOW (LOW)
  ) u_dut (
      .clk                (clk),
      .rst_n              (vif.rst_n),
      .frm_dsc_valid      (vif.frm_dsc_valid),
      .sac_dsc_ready      (vif.sac_dsc_ready),
      .frm_dsc_handle     (vif.frm_dsc_handle),
      .frm_dsc_len        (vif.frm_dsc_len),
      .frm_dsc_sa         (vif.frm_dsc_sa),
      .frm_dsc_ord        (vif.frm_dsc_ord),
      .frm_dsc_v6         (vif.frm_dsc_v6),
      .frm_dsc_hlen       (vif.frm_dsc_hlen),
      .frm_dsc_proto      (vif.frm_dsc_proto),
      .frm_dsc_tos        (vif.frm_dsc_tos),
      .frm_dsc_kind       (vif.frm_dsc_kind),
      .frm_dsc_rsn        (vif.frm_dsc_rsn),
      .sac_job_valid      (vif.sac_job_valid),
      .sac_job_ready      (vif.sac_job_ready),
      .job_kind           (vif.job_kind),
      .job_rsn            (vif.job_rsn),
      .job_handle         (vif.job_handle),
      .job_len            (vif.job_len),
      .job_text_len       (vif.job_text_len),
      .job_pad_len        (vif.job_pad_len),
      .job_next_hdr       (vif.job_next_hdr),
      .job_v6             (vif.job_v6),
      .job_hlen           (vif.job_hlen),
      .job_tos            (vif.job_tos),
      .job_sa             (vif.job_sa),
      .job_ord            (vif.job_ord),
      .job_tunnel         (vif.job_tunnel),
      .job_outer_v6       (vif.job_outer_v6),
      .job_udp            (vif.job_udp),
      .job_esn            (vif.job_esn),
      .job_dscp_set       (vif.job_dscp_set),
      .job_spi            (vif.job_spi),
      .job_seq            (vif.job_seq),
      .job_tpl            (vif.job_tpl),
      .job_key256         (vif.job_key256),
      .job_rk             (vif.job_rk),
      .job_hk             (vif.job_hk),
      .job_cbc            (vif.job_cbc),
      .job_line           (vif.job_line),
      .frm_disp_valid     (vif.frm_disp_valid),
      .frm_disp_pool      (vif.frm_disp_pool),
      .frm_rel_valid      (vif.frm_rel_valid),
      .frm_rel_line       (vif.frm_rel_line),
      .job_salt           (vif.job_salt),
      .m_axi_awid         (vif.m_axi_awid),
      .m_axi_awaddr       (vif.m_axi_awaddr),
      .m_axi_awlen        (vif.m_axi_awlen),
      .m_axi_awsize       (vif.m_axi_awsize),
      .m_axi_awburst      (vif.m_axi_awburst),
      .m_axi_awvalid      (vif.m_axi_awvalid),
      .m_axi_awready      (vif.m_axi_awready),
      .m_axi_wdata        (vif.m_axi_wdata),
      .m_axi_wstrb        (vif.m_axi_wstrb),
      .m_axi_wlast        (vif.m_axi_wlast),
      .m_axi_wvalid       (vif.m_axi_wvalid),
      .m_axi_wready       (vif.m_axi_wready),
      .m_axi_bid          (vif.m_axi_bid),
      .m_axi_bresp        (vif.m_axi_bresp),
      .m_axi_bvalid       (vif.m_axi_bvalid),
      .m_axi_bready       (vif.m_axi_bready),
      .m_axi_arid         (vif.m_axi_arid),
      .m_axi_araddr       (vif.m_axi_araddr),
      .m_axi_arlen        (vif.m_axi_arlen),
      .m_axi_arsize       (vif.m_axi_arsize),
      .m_axi_arburst      (vif.m_axi_arburst),
      .m_axi_arvalid      (vif.m_axi_arvalid),
      .m_axi_arready      (vif.m_axi_arready),
      .m_axi_rid          (vif.m_axi_rid),
      .m_axi_rdata        (vif.m_axi_rdata),
      .m_axi_rresp        (vif.m_axi_rresp),
      .m_axi_rlast        (vif.m_axi_rlast),
      .m_axi_rvalid       (vif.m_axi_rvalid),
      .m_axi_rready       (vif.m_axi_rready),
      .evt_ctx_base       (vif.evt_ctx_base),
      .evt_cmd_valid      (vif.evt_cmd_valid),
      .sac_cmd_ready      (vif.sac_cmd_ready),
      .evt_cmd_op         (vif.evt_cmd_op),
      .evt_cmd_sa         (vif.evt_cmd_sa),
      .evt_cmd_tag        (vif.evt_cmd_tag),
      .sac_cmd_done       (vif.sac_cmd_done),
      .sac_cmd_done_tag   (vif.sac_cmd_done_tag),
      .sac_cmd_done_status(vif.sac_cmd_done_status),
      .sac_cmd_done_op    (vif.sac_cmd_done_op),
      .sac_cmd_done_sa    (vif.sac_cmd_done_sa),
      .sac_evt_valid      (vif.sac_evt_valid),
      .sac_evt_data       (vif.sac_evt_data),
      .sac_evt_lost       (vif.sac_evt_lost),
      .seq_evt_valid      (vif.seq_evt_valid),
      .seq_evt_data       (vif.seq_evt_data),
      .sac_ecc_corr       (vif.sac_ecc_corr),
      .sac_ecc_uncorr     (vif.sac_ecc_uncorr),
      .seq_cv_fault       (vif.seq_cv_fault)
  );

  // Event queue and its registers. Commands go straight to the cache, so the
  // queue's own command port is left idle.
  sk_evt #(
      .DIRECTION(0)
  ) u_evt (
      .clk                (clk),
      .rst_n              (vif.rst_n),
      .s_axil_awaddr      (vif.s_axil_awaddr),
      .s_axil_awvalid     (vif.s_axil_awvalid),
      .s_axil_awready     (vif.s_axil_awready),
      .s_axil_wdata       (vif.s_axil_wdata),
      .s_axil_wstrb       (vif.s_axil_wstrb),
      .s_axil_wvalid      (vif.s_axil_wvalid),
      .s_axil_wready      (vif.s_axil_wready),
      .s_axil_bresp       (vif.s_axil_bresp),
      .s_axil_bvalid      (vif.s_axil_bvalid),
      .s_axil_bready      (vif.s_axil_bready),
      .s_axil_araddr      (vif.s_axil_araddr),
      .s_axil_arvalid     (vif.s_axil_arvalid),
      .s_axil_arready     (vif.s_axil_arready),
      .s_axil_rdata       (vif.s_axil_rdata),
      .s_axil_rresp       (vif.s_axil_rresp),
      .s_axil_rvalid      (vif.s_axil_rvalid),
      .s_axil_rready      (vif.s_axil_rready),
      .evt_enable         (),
      .evt_ctx_base       (),
      .evt_udp_port       (),
      .evt_ready          (),
      .evt_in_hold        (),
      .evt_cmd_valid      (),
      .sac_cmd_ready      (1'b0),
      .evt_cmd_op         (),
      .evt_cmd_sa         (),
      .evt_cmd_tag        (),
      .evt_cmd_arg        (),
      .sac_cmd_done       (vif.sac_cmd_done),
      .sac_cmd_done_tag   (vif.sac_cmd_done_tag),
      .sac_cmd_done_status(vif.sac_cmd_done_status),
      .sac_cmd_done_op    (vif.sac_cmd_done_op),
      .sac_cmd_done_sa    (vif.sac_cmd_done_sa),
      .sac_evt_valid      (vif.sac_evt_valid),
      .sac_evt_data       (vif.sac_evt_data),
      .sac_evt_lost       (vif.sac_evt_lost),
      .seq_evt_valid      (vif.seq_evt_valid),
      .seq_evt_data       (vif.seq_evt_data),
      .sac_ecc_corr       (vif.sac_ecc_corr),
      .sac_ecc_uncorr     (vif.sac_ecc_uncorr),
      .frm_rec_valid      (1'b0),
      .evt_rec_ready      (),
      .frm_rec_data       (64'd0),
      .m_axis_rec_tvalid  (),
      .m_axis_rec_tready  (1'b1),
      .m_axis_rec_tdata   (),
      .m_axis_rec_tlast   (),
      .irq                ()
  );

  // Descriptor driver
  initial begin
    Pkt p;
    vif.frm_dsc_valid = 0;
    forever begin
      @(posedge clk);
      if (vif.frm_dsc_valid && vif.sac_dsc_ready) begin
        void'(send_q.pop_front());
        vif.frm_dsc_valid <= 0;
      end
      if (!vif.rst_n) begin
        vif.frm_dsc_valid <= 0;
      end else if ((!vif.frm_dsc_valid || vif.sac_dsc_ready) && send_q.size() > 0 &&
                   ($urandom % 100) >= gap_pct) begin
        p = send_q[0];
        vif.frm_dsc_valid <= 1;
        vif.frm_dsc_handle <= p.handle;
        vif.frm_dsc_len <= p.len;
        vif.frm_dsc_sa <= p.sa;
        vif.frm_dsc_ord <= p.ord;
        vif.frm_dsc_v6 <= p.v6;
        vif.frm_dsc_hlen <= p.hlen;
        vif.frm_dsc_proto <= p.proto;
        vif.frm_dsc_tos <= p.tos;
        vif.frm_dsc_kind <= p.kind;
        vif.frm_dsc_rsn <= p.rsn;
      end
    end
  end

  // Dispose of every job one cycle after it is taken
  always @(posedge clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      vif.frm_disp_valid <= 1'b0;
      vif.frm_disp_pool  <= 1'b0;
    end else begin
      vif.frm_disp_valid <= vif.sac_job_valid && vif.sac_job_ready;
      vif.frm_disp_pool  <= vif.job_cbc && (vif.job_kind == 2'(KIND_PROCESS));
    end
  end

  // Job sink and monitor
  initial begin
    vif.sac_job_ready = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (vif.rst_n && vif.sac_job_valid && vif.sac_job_ready) begin
        handle_busy[vif.job_handle] = 0;
        if (vif.job_cbc) pool_q.push_back(vif.job_line);
        model.job(vif);
      end
      vif.sac_job_ready <= vif.rst_n && (($urandom % 100) < ready_pct);
    end
  end

  // Release CBC jobs in order after a pool delay
  initial begin
    vif.frm_rel_valid = 0;
    vif.frm_rel_line = 0;
    forever begin
      @(posedge clk);
      vif.frm_rel_valid <= 0;
      if (!vif.rst_n) begin
        pool_q.delete();
      end else if (pool_q.size() > 0 && ($urandom % 100) < 5) begin
        vif.frm_rel_valid <= 1;
        vif.frm_rel_line <= pool_q.pop_front();
      end
    end
  end

  // Event monitor
  initial begin
    forever begin
      @(posedge clk);
      if (vif.rst_n) begin
        if (vif.sac_evt_valid) begin
          sac_events++;
          last_fault_sa = int'(vif.sac_evt_data[51:40]);
          check(vif.sac_evt_data[63:56] == 8'h03, "SA event type");
          check(vif.sac_evt_data[39:0] == 40'd0, "SA event tag, status and info zero");
        end
        if (vif.seq_evt_valid) begin
          if (vif.seq_evt_data[63:56] == 8'h01) seq_soft++;
          if (vif.seq_evt_data[63:56] == 8'h02) begin
            seq_hard++;
            seq_hard_info += int'(vif.seq_evt_data[23:0]);
          end
        end
        ecc_count += int'(vif.sac_ecc_corr);
        unc_count += int'(vif.sac_ecc_uncorr);
        if (vif.sac_cmd_done) begin
          cmd_done_seen = 1;
          last_status = vif.sac_cmd_done_status;
          check(vif.sac_cmd_done_tag == cmd_tag, "command tag");
        end
      end
    end
  end

  // Queue one descriptor
  task automatic send(int sa, int kind = KIND_PROCESS, int rsn = 0, bit loose = 0);
    Pkt p = new();
    int h;
    do begin
      h = $urandom % 256;
      if (handle_busy[h]) @(posedge clk);
    end while (handle_busy[h]);
    handle_busy[h] = 1;
    p.handle = 8'(h);
    p.sa = 12'(sa);
    p.v6 = $urandom % 2;
    p.hlen = p.v6 ? 40 : 20;
    p.len = 14'(p.hlen + 8 + $urandom % 1500);
    p.ord = next_ord++;
    p.proto = 8'($urandom);
    p.tos = 8'($urandom);
    p.kind = 2'(kind);
    p.rsn = 8'(rsn);
    p.loose = loose;
    model.predict(p);
    model.sent(p);
    send_q.push_back(p);
  endtask

  // Print the cache control state after a stall
  task automatic show_state();
    $display("sac: lookup phase %0d, replay phase %0d line %0d, replay queue %0d",
             u_dut.u_ctl.u_lookup.lk_phase, u_dut.u_ctl.u_park.rp_phase, u_dut.u_ctl.rp_line,
             u_dut.u_ctl.u_park.rq_count);
    $display("sac: snapshots pending %0d, fill valid %0d ready %0d, fill done valid %0d",
             u_dut.u_ctl.u_lookup.snap_pending, u_dut.ctl_fill_valid, u_dut.mem_fill_ready,
             u_dut.mem_fd_valid);
    $display("sac: lookup queue valid %0d, sequence ready %0d, write valid %0d ready %0d",
             u_dut.u_ctl.lq_valid, u_dut.seq_sq_ready, u_dut.ctl_wr_valid, u_dut.mem_wr_ready);
    for (int l = 0; l < 256; l++) begin
      if (u_dut.u_ctl.ln_valid[l] && (u_dut.u_ctl.ln_state[l] != 0 || u_dut.u_ctl.ln_pcnt[l] != 0 ||
                                      u_dut.u_ctl.ln_dcnt[l] != 0 || u_dut.u_ctl.ln_wr_busy[l]))
        $display("sac: line %0d tag %0d state %0d dcnt %0d pcnt %0d busy %0d bad %0d", l,
                 u_dut.u_ctl.ln_tag[l], u_dut.u_ctl.ln_state[l], u_dut.u_ctl.ln_dcnt[l],
                 u_dut.u_ctl.ln_pcnt[l], u_dut.u_ctl.ln_wr_busy[l], u_dut.u_ctl.ln_bad[l]);
    end
  endtask

  // Wait until every descriptor has its job
  task automatic drain(string name);
    int guard = 0;
    while ((send_q.size() > 0 || model.outstanding.size() > 0) && guard < 400000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 400000, $sformatf("%s: %0d descriptors never produced a job", name,
                                    model.outstanding.size()));
    if (guard >= 400000) show_state();
    repeat (20) @(posedge clk);
  endtask

  // Run one command and return its status
  task automatic command(int op, int sa, output bit [7:0] status);
    int guard = 0;
    cmd_tag++;
    cmd_done_seen = 0;
    while (!vif.sac_cmd_ready) @(posedge clk);
    if (op == CMD_INSTALL) axi.gate[sa] = 0;
    vif.evt_cmd_valid <= 1;
    vif.evt_cmd_op <= 4'(op);
    vif.evt_cmd_sa <= 12'(sa);
    vif.evt_cmd_tag <= cmd_tag;
    @(posedge clk);
    while (!vif.sac_cmd_ready) @(posedge clk);
    vif.evt_cmd_valid <= 0;
    while (!cmd_done_seen && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    check(cmd_done_seen, $sformatf("command %0d on SA %0d never completed", op, sa));
    status = last_status;
    if (op == CMD_INSTALL) begin
      model.installed[sa] = 1;
      model.faulted[sa] = 0;
      model.resync(sa);
    end else if (op == CMD_UNINSTALL) begin
      model.installed[sa] = 0;
    end
  endtask

  task automatic install(int sa, SaCtx c = null);
    bit [7:0] status;
    if (c == null) c = new(sa);
    model.set_ctx(sa, c);
    command(CMD_INSTALL, sa, status);
    check(status == 0, $sformatf("install of SA %0d status %02h", sa, status));
  endtask

  // Record a test result
  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed_tests++;
      $display("sac: %s passed (%0d jobs so far)", name, model.jobs);
    end else begin
      failed_tests++;
      $display("sac: %s FAILED with %0d errors", name, errors - errors_before);
    end
  endtask

  // Find the line that caches an SA
  function automatic int line_of(int sa);
    for (int w = 0; w < 4; w++) begin
      int line = (sa % 64) * 4 + w;
      if (u_dut.u_ctl.ln_valid[line] && u_dut.u_ctl.ln_tag[line] == 6'(sa / 64)) return line;
    end
    return -1;
  endfunction

  // Make one word of a context row uncorrectable
  task automatic break_word(int line, int ram, int word);
    int pos = 72 * word;
    case (ram)
      0: begin
        u_dut.u_ctl.u_dispatch.u_key_ram.mem[line][pos+5] ^= 1'b1;
        u_dut.u_ctl.u_dispatch.u_key_ram.mem[line][pos+40] ^= 1'b1;
      end
      1: begin
        u_dut.u_ctl.u_dispatch.u_hk_ram.mem[line][pos+7] ^= 1'b1;
        u_dut.u_ctl.u_dispatch.u_hk_ram.mem[line][pos+60] ^= 1'b1;
      end
      2: begin
        u_dut.u_ctl.u_dispatch.u_prm_ram.mem[line][pos+3] ^= 1'b1;
        u_dut.u_ctl.u_dispatch.u_prm_ram.mem[line][pos+9] ^= 1'b1;
      end
      3: begin
        u_dut.u_ctl.u_dispatch.u_tpl_ram.mem[line][pos+11] ^= 1'b1;
        u_dut.u_ctl.u_dispatch.u_tpl_ram.mem[line][pos+70] ^= 1'b1;
      end
      default: begin
        u_dut.g_seq_eg.u_seq.u_state_ram.mem[line][pos+2] ^= 1'b1;
        u_dut.g_seq_eg.u_seq.u_state_ram.mem[line][pos+33] ^= 1'b1;
      end
    endcase
  endtask

  // Resume measurement: read issue to first verdict for a fill, refetch start to the
  // first replayed verdict for a refetch
  longint fill_issue_at[int];
  longint rf_start_at[int];
  int fill_cycles[int];
  int resume_cycles[int];
  int rf_starts;

  always @(posedge clk) begin
    if (vif.rst_n) begin
      if (u_dut.mon_rf_start) begin
        rf_start_at[int'(u_dut.mon_rf_sa)] = cycles;
        rf_starts++;
      end
      if (u_dut.mon_fill_issue && !rf_start_at.exists(int'(u_dut.mon_fill_sa))) begin
        fill_issue_at[int'(u_dut.mon_fill_sa)] = cycles;
      end
      if (u_dut.mon_dsp_valid) begin
        int sa;
        sa = int'(u_dut.mon_dsp_sa);
        if (rf_start_at.exists(sa) && u_dut.mon_dsp_replay) begin
          resume_cycles[sa] = int'(cycles - rf_start_at[sa]);
          rf_start_at.delete(sa);
        end else if (fill_issue_at.exists(sa)) begin
          fill_cycles[sa] = int'(cycles - fill_issue_at[sa]);
          fill_issue_at.delete(sa);
        end
      end
    end
  end

  // Hold the first lease write of a new line, break a word and let the replay find it
  task automatic clean_error(int sa, int ram, int word, int parked);
    int line;
    axi.b_hold = 1;
    for (int i = 0; i < parked; i++) send(sa);
    wait_line_state(sa, 2, 5000, $sformatf("SA %0d reaches its lease write", sa));

    // Let the fill's own state write land first
    repeat (20) @(posedge clk);
    line = line_of(sa);
    check(line >= 0 && !u_dut.u_ctl.ln_dirty[line], $sformatf("SA %0d has a clean line", sa));
    if (line >= 0) break_word(line, ram, word);
  endtask

  task automatic test_refetch();
    int e = errors;
    int ev0 = sac_events;
    int u0 = unc_count;
    int r0 = rf_starts;
    int reads0;
    int line;
    int guard;
    $display("sac: uncorrectable errors on clean lines refetch them in place");
    for (int k = 0; k < 5; k++) install(2700 + k);

    // Key word, with parked packets and more arriving during the refetch
    for (int ram = 0; ram < 5; ram++) begin
      reads0 = axi.reads;
      clean_error(2700 + ram, ram, ram == 4 ? 1 : 2, 8);
      axi.b_hold = 0;
      guard = 0;
      while (rf_starts == r0 + ram && guard++ < 5000) @(posedge clk);
      check(rf_starts == r0 + ram + 1, $sformatf("RAM %0d: the error starts a refetch", ram));
      line = line_of(2700 + ram);
      check(line >= 0 && u_dut.u_ctl.ln_rf[line], $sformatf("RAM %0d: line refetching", ram));
      for (int i = 0; i < 8; i++) send(2700 + ram);
      drain($sformatf("refetch of RAM %0d", ram));
      check(axi.reads - reads0 == 2, $sformatf("RAM %0d: one fill and one refetch read, saw %0d",
                                               ram, axi.reads - reads0));
      for (int i = 0; i < 8; i++) send(2700 + ram);
      drain($sformatf("after the refetch of RAM %0d", ram));
    end
    check(sac_events == ev0, "no fault event for a clean line");
    check(unc_count - u0 == 5, $sformatf("uncorrectable count %0d, expected 5", unc_count - u0));
    finish_test("refetch", e);
  endtask

  task automatic test_refetch_hits();
    int e = errors;
    int ev0 = sac_events;
    int line;
    SaCtx c;
    $display("sac: a refetch re-parks the hits between lookup and dispatch");
    c = new(2720);
    install(2720, c);
    install(2721);

    // Break a word while the lease write holds the first packets, so the line is clean
    axi.b_hold = 1;
    for (int i = 0; i < 4; i++) send(2720);
    for (int i = 0; i < 5000; i++) begin
      line = line_of(2720);
      if (line >= 0 && u_dut.u_ctl.ln_state[line] == 2'd2) break;
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    line = line_of(2720);
    check(line >= 0 && !u_dut.u_ctl.ln_dirty[line], "the line is clean before its first packet");
    if (line >= 0) break_word(line, 3, 5);
    axi.b_hold = 0;
    for (int i = 0; i < 60; i++) send(i % 3 == 2 ? 2721 : 2720);
    drain("hits behind a refetch");
    check(sac_events == ev0, "no fault event for a clean line");
    finish_test("refetch_hits", e);
  endtask

  task automatic test_refetch_two();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    int both;
    int line0, line1;
    $display("sac: two refetches at once");
    install(2730);
    install(2731);
    axi.b_hold = 1;
    for (int i = 0; i < 6; i++) send(2730);
    for (int i = 0; i < 6; i++) send(2731);
    wait_line_state(2730, 2, 5000, "SA 2730 reaches its lease write");
    wait_line_state(2731, 2, 5000, "SA 2731 reaches its lease write");
    repeat (20) @(posedge clk);
    line0 = line_of(2730);
    line1 = line_of(2731);
    if (line0 >= 0) break_word(line0, 0, 7);
    if (line1 >= 0) break_word(line1, 4, 0);
    axi.b_hold = 0;
    both = 0;
    for (int i = 0; i < 3000 && rf_starts < r0 + 2; i++) @(posedge clk);
    for (int i = 0; i < 3000; i++) begin
      if (u_dut.u_ctl.u_refetch.rf_phase[0] != 0 && u_dut.u_ctl.u_refetch.rf_phase[1] != 0) begin
        both = 1;
      end
      @(posedge clk);
    end
    check(rf_starts == r0 + 2, $sformatf("two refetches, saw %0d", rf_starts - r0));
    check(both == 1, "both refetch slots in use at once");
    for (int i = 0; i < 20; i++) send(2730 + i % 2);
    drain("two refetches");
    check(sac_events == ev0, "no fault event for clean lines");
    finish_test("refetch_two", e);
  endtask

  task automatic test_refetch_many();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    int lat_min0 = axi.lat_min;
    int lat_max0 = axi.lat_max;
    int most;
    int line;
    $display("sac: ten refetches at once against a 500-cycle memory, more than the fill slots");
    for (int k = 0; k < 10; k++) install(2760 + k);
    axi.lat_min = 500;
    axi.lat_max = 500;

    // Keep ten lines clean behind their lease writes, then break one word in each
    axi.b_hold = 1;
    for (int k = 0; k < 10; k++) for (int i = 0; i < 4; i++) send(2760 + k);
    for (int k = 0; k < 10; k++) begin
      wait_line_state(2760 + k, 2, 20000, $sformatf("SA %0d reaches its lease write", 2760 + k));
    end
    repeat (20) @(posedge clk);
    for (int k = 0; k < 10; k++) begin
      line = line_of(2760 + k);
      check(line >= 0 && !u_dut.u_ctl.ln_dirty[line], $sformatf("SA %0d has a clean line",
                                                               2760 + k));
      if (line >= 0) break_word(line, k % 5, 1);
    end
    axi.b_hold = 0;

    // Count the refetch slots in use while more packets arrive
    most = 0;
    for (int i = 0; i < 8000 && (i < 3000 || rf_starts < r0 + 10); i++) begin
      int busy = 0;
      for (int s = 0; s < 13; s++) if (u_dut.u_ctl.u_refetch.rf_phase[s] != 0) busy++;
      if (busy > most) most = busy;
      if (i % 100 == 50) send(2760 + (i / 100) % 10);
      @(posedge clk);
    end
    $display("sac: %0d refetches, at most %0d at once", rf_starts - r0, most);
    check(rf_starts - r0 == 10, $sformatf("ten refetches, saw %0d", rf_starts - r0));
    check(most >= 3, "a third refetch runs beside two others");
    drain("ten refetches");
    check(sac_events == ev0, "no fault event for clean lines");
    for (int i = 0; i < 40; i++) send(2760 + i % 10);
    drain("after ten refetches");
    axi.lat_min = lat_min0;
    axi.lat_max = lat_max0;
    finish_test("refetch_many", e);
  endtask

  task automatic test_refetch_resume();
    int e = errors;
    int lat_min0 = axi.lat_min;
    int lat_max0 = axi.lat_max;
    int b_max0 = axi.b_max;
    $display("sac: resume time after a refetch against a 500-cycle memory");
    axi.lat_min = 500;
    axi.lat_max = 500;
    axi.b_max = 1;
    install(2740);
    install(2741);
    send(2741);
    drain("ordinary fill");
    clean_error(2740, 0, 1, 4);
    axi.b_hold = 0;
    drain("resume");
    check(fill_cycles.exists(2741) && resume_cycles.exists(2740), "fill and resume measured");
    if (fill_cycles.exists(2741) && resume_cycles.exists(2740)) begin
      $display("sac: fill latency %0d cycles, resume %0d cycles", fill_cycles[2741],
               resume_cycles[2740]);
      check(resume_cycles[2740] <= fill_cycles[2741] + 64, "resume within fill latency plus 64");
    end
    axi.lat_min = lat_min0;
    axi.lat_max = lat_max0;
    axi.b_max = b_max0;
    finish_test("refetch_resume", e);
  endtask

  task automatic test_ecc_dirty();
    int e = errors;
    int ev0 = sac_events;
    int u0 = unc_count;
    int r0 = rf_starts;
    int line;
    $display("sac: an uncorrectable sequence word on a dirty line faults the SA");
    install(2750);
    for (int i = 0; i < 10; i++) send(2750);
    drain("dirty warm");
    line = line_of(2750);
    check(line >= 0 && u_dut.u_ctl.ln_dirty[line], "the line is dirty");
    if (line >= 0) break_word(line, 4, 0);
    for (int i = 0; i < 10; i++) send(2750, KIND_PROCESS, 0, 1);
    model.installed[2750] = 0;
    model.faulted[2750] = 1;
    drain("dirty uncorrectable");
    check(sac_events - ev0 == 1, "one fault event");
    check(rf_starts == r0, "no refetch for a dirty line");
    // Count the read of every packet taken before the line shows its fault, because the
    // broken word stays in the state RAM and each such read finds it again
    check(unc_count - u0 >= 1 && unc_count - u0 <= 2, $sformatf(
          "uncorrectable count %0d, expected 1 or 2", unc_count - u0));
    for (int i = 0; i < 5; i++) send(2750);
    drain("dirty faulted");
    install(2750, model.ctx[2750]);
    for (int i = 0; i < 20; i++) send(2750);
    drain("dirty reinstalled");
    finish_test("ecc_dirty", e);
  endtask

  task automatic test_refetch_error();
    int e = errors;
    int ev0 = sac_events;
    int u0 = unc_count;
    int r0 = rf_starts;
    $display("sac: a refetch whose read returns SLVERR faults the SA");
    install(2760);
    clean_error(2760, 0, 3, 8);

    // Every parked packet drops as faulted
    axi.read_error[2760] = 1;
    foreach (model.order_q[2760][i]) begin
      model.order_q[2760][i].exp_kind = KIND_DROP;
      model.order_q[2760][i].exp_rsn = RSN_SA_FAULTED;
    end
    model.installed[2760] = 0;
    model.faulted[2760] = 1;
    axi.b_hold = 0;
    drain("refetch read error");
    check(rf_starts - r0 == 1, $sformatf("refetches %0d, expected 1", rf_starts - r0));
    check(sac_events - ev0 == 1 && last_fault_sa == 2760, $sformatf(
          "fault events %0d, expected 1 for SA 2760", sac_events - ev0));
    check(unc_count - u0 == 1, $sformatf("uncorrectable count %0d, expected 1", unc_count - u0));
    for (int i = 0; i < 4; i++) send(2760);
    drain("after the refetch read error");

    // A new install resumes at the lease in host memory
    install(2760, model.ctx[2760]);
    for (int i = 0; i < 10; i++) send(2760);
    drain("reinstalled after the refetch read error");
    check(sac_events - ev0 == 1, "no further event");
    finish_test("refetch_error", e);
  endtask

  // Tests
  task automatic test_hits();
    int e = errors;
    $display("sac: hits and misses on 16 SAs");
    for (int sa = 0; sa < 16; sa++) install(100 + sa);
    for (int i = 0; i < 1500; i++) send(100 + $urandom % 16);
    drain("hits");
    finish_test("hits", e);
  endtask

  task automatic test_evict();
    int e = errors;
    $display("sac: eviction with 48 SAs on 4 sets");
    for (int k = 0; k < 12; k++) for (int s = 0; s < 4; s++) install(1024 + 64 * k + s);
    for (int i = 0; i < 2500; i++) send(1024 + 64 * ($urandom % 12) + $urandom % 4);
    drain("evict");
    finish_test("evict", e);
  endtask

  task automatic test_kinds();
    int e = errors;
    SaCtx c;
    $display("sac: parser kinds, uninstalled, invalid, ingress and CBC contexts");
    c = new(200);
    c.flags[FLG_VALID] = 0;
    install(200, c);
    c = new(201);
    c.flags[FLG_INGRESS] = 1;
    install(201, c);
    c = new(202);
    c.flags[FLG_CBC] = 1;
    install(202, c);
    install(203);
    for (int i = 0; i < 400; i++) begin
      case ($urandom % 6)
        0: send(200);
        1: send(201);
        2: send(202);
        3: send(203);
        4: send(300 + $urandom % 8);
        default: send(203, 1 + $urandom % 2, 1 + $urandom % 5);
      endcase
    end
    drain("kinds");
    finish_test("kinds", e);
  endtask

  task automatic test_cbc();
    int e = errors;
    int cbc0 = model.cbc_jobs;
    SaCtx c;
    $display("sac: CBC SAs are numbered like GCM, padded to 16 bytes and carry pad states");
    for (int sa = 210; sa < 214; sa++) begin
      c = new(sa);
      c.flags[FLG_CBC] = 1;
      c.flags[FLG_KEY256] = sa[0];
      c.flags[FLG_TUNNEL] = sa[1];
      install(sa, c);
    end
    install(214);
    for (int i = 0; i < 600; i++) send(210 + $urandom % 5);
    drain("cbc");
    $display("sac: %0d CBC jobs checked", model.cbc_jobs - cbc0);
    check(model.cbc_jobs - cbc0 > 300, "CBC jobs processed");
    finish_test("cbc", e);
  endtask

  task automatic test_lifetime();
    int e = errors;
    SaCtx c;
    int soft0 = seq_soft;
    int hard0 = seq_hard;
    int info0 = seq_hard_info;
    $display("sac: lifetimes and sequence overflow");
    c = new(400);
    c.limits[2] = 3;
    c.limits[3] = 5;
    install(400, c);
    c = new(401);
    c.flags[FLG_ESN] = 0;
    c.seq = 64'hFFFF_FFF0;
    install(401, c);
    c = new(402);
    c.flags[FLG_ESN] = 1;
    c.seq = 64'hFFFF_FFF0;
    install(402, c);
    c = new(403);
    c.limits[0] = 3000;
    c.limits[1] = 6000;
    install(403, c);
    for (int i = 0; i < 120; i++) send(400 + $urandom % 4);
    drain("lifetime");
    check(seq_soft - soft0 == 2, $sformatf("soft events %0d, expected 2", seq_soft - soft0));
    check(seq_hard - hard0 == 3, $sformatf("hard events %0d, expected 3", seq_hard - hard0));
    check(seq_hard_info - info0 == 1, "one hard event for overflow");

    // Saturate the lease near the end of the 64-bit space
    c = new(404);
    c.flags[FLG_ESN] = 1;
    c.seq = 64'hFFFF_FFFF_FFFF_FFD8;
    install(404, c);
    for (int i = 0; i < 30; i++) send(404);
    drain("lease end");
    check(host.lease(404) == '1, $sformatf("lease at the top of the space %0h", host.lease(404)));
    finish_test("lifetime", e);
  endtask

  task automatic test_fill_error();
    int e = errors;
    int ev0 = sac_events;
    $display("sac: SLVERR on a fill faults the SA, install recovers it");
    install(500);
    axi.read_error[500] = 1;
    model.fail_read[500] = 1;
    for (int i = 0; i < 40; i++) send(500);
    drain("fill error");
    check(sac_events - ev0 == 1, $sformatf("fault events %0d, expected 1", sac_events - ev0));
    check(last_fault_sa == 500, $sformatf("fault event SA %0d", last_fault_sa));
    install(500, model.ctx[500]);
    for (int i = 0; i < 40; i++) send(500);
    drain("fill error recovery");
    finish_test("fill_error", e);
  endtask

  task automatic test_uninstall();
    int e = errors;
    bit [7:0] status;
    int ev0;
    $display("sac: uninstall writes back, install resumes");
    install(600);
    for (int i = 0; i < 100; i++) send(600);
    drain("uninstall traffic");
    command(CMD_UNINSTALL, 600, status);
    check(status == 0, $sformatf("uninstall status %02h", status));
    repeat (700) @(posedge clk);
    check(host.state(600)[0] == 0 && host.seq(600) == model.true_seq[600],
          "uninstall left the exact number with CHECKED_OUT clear");
    for (int i = 0; i < 20; i++) send(600);
    drain("uninstalled traffic");
    command(CMD_INSTALL, 600, status);
    for (int i = 0; i < 100; i++) send(600);
    drain("reinstalled traffic");

    // A failed write-back faults the SA and the next fill starts at the lease
    $display("sac: SLVERR on an uninstall write-back");
    ev0 = sac_events;
    repeat (400) @(posedge clk);
    axi.write_error[600] = 1;
    command(CMD_UNINSTALL, 600, status);
    check(status == 8'h04, $sformatf("failed write-back status %02h", status));
    check(sac_events - ev0 == 1, "one fault event for the failed write-back");
    check(last_fault_sa == 600, $sformatf("fault event SA %0d", last_fault_sa));
    command(CMD_INSTALL, 600, status);
    check(host.state(600)[0] == 1, "the failed write-back left the SA checked out");
    for (int i = 0; i < 100; i++) send(600);
    drain("after failed write-back");

    // Unsupported operations
    command(7, 600, status);
    check(status == 8'h01, "op 7 is unsupported");
    finish_test("uninstall", e);
  endtask

  task automatic test_ecc();
    int e = errors;
    int ev0;
    int line;
    int e0 = ecc_count;
    logic [30*72-1:0] key_row;
    $display("sac: corrected and uncorrectable context errors");
    install(700);
    for (int i = 0; i < 10; i++) send(700);
    drain("ecc warm");
    line = line_of(700);
    check(line >= 0, "SA 700 is cached");
    if (line >= 0) begin
      key_row = u_dut.u_ctl.u_dispatch.u_key_ram.mem[line];
      u_dut.u_ctl.u_dispatch.u_key_ram.mem[line][5] ^= 1'b1;
      u_dut.u_ctl.u_dispatch.u_tpl_ram.mem[line][100] ^= 1'b1;
      for (int i = 0; i < 10; i++) send(700);
      drain("ecc corrected");
      check(ecc_count > e0, "corrected errors are counted");
      check(u_dut.u_ctl.u_dispatch.u_key_ram.mem[line] == key_row, "corrected row scrubbed");

      // A corrected sequence word keeps the numbering exact
      e0 = ecc_count;
      u_dut.g_seq_eg.u_seq.u_state_ram.mem[line][70] ^= 1'b1;
      for (int i = 0; i < 10; i++) send(700);
      drain("ecc sequence word");
      check(ecc_count > e0, "corrected sequence word is counted");
      ev0 = sac_events;
      u_dut.u_ctl.u_dispatch.u_prm_ram.mem[line][3] ^= 1'b1;
      u_dut.u_ctl.u_dispatch.u_prm_ram.mem[line][9] ^= 1'b1;
      for (int i = 0; i < 10; i++) send(700, KIND_PROCESS, 0, 1);
      model.installed[700] = 0;
      model.faulted[700] = 1;
      drain("ecc uncorrectable");
      check(sac_events - ev0 == 1, "one fault event for the double-bit error");
      check(last_fault_sa == 700, $sformatf("fault event SA %0d", last_fault_sa));
      for (int i = 0; i < 5; i++) send(700);
      drain("ecc faulted");
    end
    finish_test("ecc", e);
  endtask

  task automatic test_renew_error();
    int e = errors;
    int ev0;
    bit [7:0] status;
    $display("sac: SLVERR on a lease renewal faults the SA");
    install(1000);
    for (int i = 0; i < 100; i++) send(1000);
    drain("renewal warm");
    ev0 = sac_events;
    axi.write_error[1000] = 1;
    for (int i = 0; i < 100; i++) send(1000, KIND_PROCESS, 0, 1);
    drain("renewal error");
    check(sac_events - ev0 == 1, $sformatf("fault events %0d, expected 1", sac_events - ev0));
    check(host.state(1000)[0] == 1, "the SA stays checked out");
    model.installed[1000] = 0;
    model.faulted[1000] = 1;
    for (int i = 0; i < 10; i++) send(1000);
    drain("renewal faulted");
    command(CMD_INSTALL, 1000, status);
    for (int i = 0; i < 100; i++) send(1000);
    drain("renewal recovered");
    finish_test("renew_error", e);
  endtask

  // Fail one lease renewal of an SA while its packets stream through
  task automatic renew_fault(int sa, bit [1:0] resp, string name);
    bit [7:0] status;
    bit [63:0] lease_ok;
    int ev0;
    int errors0;
    int aw_after;
    int guard = 0;
    install(sa);
    for (int i = 0; i < 4; i++) send(sa);
    drain({name, " first lease"});
    check(host.state(sa)[0] == 1, $sformatf("%s: SA %0d checked out", name, sa));
    lease_ok = host.lease(sa);

    // Answer the renewal quickly, so later packets are still in the pipeline
    ev0 = sac_events;
    errors0 = axi.b_error_count.exists(sa) ? axi.b_error_count[sa] : 0;
    axi.b_max = 8;
    axi.write_error_resp = resp;
    axi.write_error[sa] = 1;
    for (int i = 0; i < 120; i++) send(sa, KIND_PROCESS, 0, 1);
    while (!(axi.b_error_count.exists(sa) && axi.b_error_count[sa] > errors0) && guard < 20000)
    begin
      @(posedge clk);
      guard++;
    end
    check(guard < 20000, $sformatf("%s: the renewal write of SA %0d got its error", name, sa));

    // Count the writes of the SA after the failing B
    aw_after = axi.aw_count[sa];
    repeat (400) @(posedge clk);
    check(axi.aw_count[sa] == aw_after, $sformatf(
          "%s: %0d writes of SA %0d after the failed renewal", name, axi.aw_count[sa] - aw_after,
          sa));
    drain({name, " stream"});
    model.installed[sa] = 0;
    model.faulted[sa] = 1;
    axi.b_max = 300;
    axi.write_error_resp = 2'b10;
    check(sac_events - ev0 == 1, $sformatf("%s: fault events %0d, expected 1", name,
                                           sac_events - ev0));
    check(last_fault_sa == sa, $sformatf("%s: fault event SA %0d", name, last_fault_sa));
    check(host.state(sa)[0] == 1 && host.lease(sa) == lease_ok, $sformatf(
          "%s: memory LEASE %0d CHECKED_OUT %0d, expected %0d and 1", name, host.lease(sa),
          host.state(sa)[0], lease_ok));
    for (int i = 0; i < 10; i++) send(sa);
    drain({name, " faulted"});

    // Restart at the last lease written without error
    command(CMD_INSTALL, sa, status);
    check(status == 0, $sformatf("%s: install status %02h", name, status));
    model.true_seq[sa] = lease_ok;
    model.pred_seq[sa] = lease_ok;
    send(sa);
    drain({name, " reinstalled"});
    check(model.true_seq[sa] == lease_ok + 1, $sformatf(
          "%s: first number after the install %0d, expected %0d", name, model.true_seq[sa],
          lease_ok + 1));
    for (int i = 0; i < 100; i++) send(sa);
    drain({name, " reinstalled traffic"});
  endtask

  task automatic test_renew_fault();
    int e = errors;
    int ready0 = ready_pct;
    int gap0 = gap_pct;
    $display("sac: no state write after a failed lease renewal, SLVERR and DECERR");
    ready_pct = 100;
    gap_pct = 0;
    renew_fault(1010, 2'b10, "renewal SLVERR");
    renew_fault(1011, 2'b11, "renewal DECERR");
    ready_pct = ready0;
    gap_pct = gap0;
    finish_test("renew_fault", e);
  endtask

  task automatic test_rate();
    int e = errors;
    longint unsigned first;
    int jobs0;
    real per_job;
    $display("sac: dispatch rate on cached SAs");
    for (int sa = 0; sa < 8; sa++) install(900 + sa);
    for (int i = 0; i < 64; i++) send(900 + i % 8);
    drain("rate warm");
    // Quick write responses, so the small test lease never holds dispatch
    axi.b_max = 20;
    jobs0 = model.jobs;
    first = cycles;
    for (int i = 0; i < 600; i++) send(900 + $urandom % 8);
    drain("rate");
    per_job = real'(cycles - first - 20) / real'(model.jobs - jobs0);
    $display("sac: %0.2f cycles per job", per_job);
    check(per_job <= 2.2, "one job every two cycles");
    axi.b_max = 300;
    finish_test("rate", e);
  endtask

  // Five SAs of set 30 miss at once beside cached SAs of other sets, then the fifth SA
  // fills the wait queue
  task automatic test_set_wait();
    int e = errors;
    int lat_min0 = axi.lat_min;
    int lat_max0 = axi.lat_max;
    int set_sa[5];
    int most;
    int others;
    int jobs0;
    $display("sac: misses on a set with every way busy wait beside other traffic");
    for (int k = 0; k < 5; k++) begin
      set_sa[k] = 30 + 64 * (40 + k);
      install(set_sa[k]);
    end
    for (int sa = 0; sa < 8; sa++) install(3000 + sa);
    for (int i = 0; i < 32; i++) send(3000 + i % 8);
    drain("set wait warm");
    axi.lat_min = 500;
    axi.lat_max = 500;

    // Cached SAs keep their jobs coming while the fifth SA waits
    for (int k = 0; k < 5; k++) for (int i = 0; i < 2; i++) send(set_sa[k]);
    most = 0;
    others = 0;
    for (int i = 0; i < 1500; i++) begin
      int waiting = $countones(u_dut.u_ctl.u_lookup.wq_valid);
      if (waiting > most) most = waiting;
      if (waiting > 0 && u_dut.mon_dsp_valid && u_dut.mon_dsp_sa >= 3000) others++;
      if (i % 4 == 0 && i < 1200) send(3000 + (i / 4) % 8);
      @(posedge clk);
    end
    $display("sac: at most %0d descriptors waited, %0d cached jobs meanwhile", most, others);
    check(most >= 2, "both descriptors of the fifth SA wait for a way");
    check(others >= 100, "cached SAs pass the waiting descriptors");
    drain("set wait");

    // Fill the wait queue from five new SAs of the set, so that the lookup stalls until a
    // way frees
    for (int k = 0; k < 5; k++) begin
      set_sa[k] = 30 + 64 * (45 + k);
      install(set_sa[k]);
    end
    jobs0 = model.jobs;
    for (int k = 0; k < 4; k++) for (int i = 0; i < 2; i++) send(set_sa[k]);
    for (int i = 0; i < 12; i++) send(set_sa[4]);
    for (int i = 0; i < 16; i++) send(3000 + i % 8);
    most = 0;
    for (int i = 0; i < 3000 && model.jobs - jobs0 < 36; i++) begin
      int waiting = $countones(u_dut.u_ctl.u_lookup.wq_valid);
      if (waiting > most) most = waiting;
      @(posedge clk);
    end
    $display("sac: at most %0d descriptors waited with the queue full", most);
    check(most == 8, "the wait queue fills");
    drain("set wait full");
    axi.lat_min = lat_min0;
    axi.lat_max = lat_max0;
    finish_test("set_wait", e);
  endtask

  task automatic test_stall();
    int e = errors;
    $display("sac: job output held, then released");
    for (int sa = 0; sa < 4; sa++) install(1100 + sa);
    for (int i = 0; i < 16; i++) send(1100 + i % 4);
    drain("stall warm");

    // Hold the job output until every credit is used
    ready_pct = 0;
    for (int i = 0; i < 64; i++) send(1100 + $urandom % 4);
    repeat (400) @(posedge clk);
    ready_pct = 100;
    drain("stall");
    finish_test("stall", e);
  endtask

  task automatic test_cmd_traffic();
    int e = errors;
    bit [7:0] status;
    bit done = 0;
    $display("sac: uninstall and install under traffic");
    for (int sa = 0; sa < 8; sa++) install(1900 + sa);
    fork
      begin
        for (int i = 0; i < 1500; i++) begin
          int sa = 1900 + $urandom % 8;
          send(sa, KIND_PROCESS, 0, sa == 1901);
          if ($urandom % 4 == 0) @(posedge clk);
        end
        done = 1;
      end
      begin
        repeat (300) @(posedge clk);
        while (!done) begin
          command(CMD_UNINSTALL, 1901, status);
          check(status == 0, "uninstall under traffic");
          repeat ($urandom % 300) @(posedge clk);
          command(CMD_INSTALL, 1901, status);
          check(status == 0, "install under traffic");
          repeat ($urandom % 300) @(posedge clk);
        end
      end
    join
    drain("commands under traffic");
    finish_test("cmd_traffic", e);
  endtask

  // Read one register of the event queue. Readies and valids are sampled at the
  // falling edge, where they hold their value for the next rising edge.
  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    int guard = 0;
    @(negedge clk);
    vif.s_axil_araddr = addr;
    vif.s_axil_arvalid = 1;
    while (!vif.s_axil_arready && guard++ < 100) @(negedge clk);
    @(negedge clk);
    vif.s_axil_arvalid = 0;
    vif.s_axil_rready = 1;
    while (!vif.s_axil_rvalid && guard++ < 100) @(negedge clk);
    data = vif.s_axil_rdata;
    @(negedge clk);
    vif.s_axil_rready = 0;
    check(guard < 100, $sformatf("register read of %04h answered", addr));
  endtask

  // Write one register of the event queue
  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    int guard = 0;
    @(negedge clk);
    vif.s_axil_awaddr = addr;
    vif.s_axil_awvalid = 1;
    vif.s_axil_wdata = data;
    vif.s_axil_wstrb = 4'hF;
    vif.s_axil_wvalid = 1;
    while (!(vif.s_axil_awready && vif.s_axil_wready) && guard++ < 100) @(negedge clk);
    @(negedge clk);
    vif.s_axil_awvalid = 0;
    vif.s_axil_wvalid = 0;
    vif.s_axil_bready = 1;
    while (!vif.s_axil_bvalid && guard++ < 100) @(negedge clk);
    @(negedge clk);
    vif.s_axil_bready = 0;
    check(guard < 100, $sformatf("register write of %04h answered", addr));
  endtask

  // Bring the event queue to a given number of entries, without reading them
  task automatic evt_fill_to(int target);
    logic [31:0] count;
    bit [7:0] status;
    reg_read(REG_EVT_COUNT, count);
    while (count > target) begin
      reg_write(REG_EVT_POP, 0);
      count--;
    end
    while (count < target) begin
      command(7, 0, status);
      count++;
    end
    repeat (4) @(posedge clk);
    reg_read(REG_EVT_COUNT, count);
    check(count == target, $sformatf("event queue at %0d entries, expected %0d", count, target));
  endtask

  // Wait for a line state, or give up after a bound
  task automatic wait_line_state(int sa, int state, int bound, string what);
    int guard = 0;
    while ((line_of(sa) < 0 || u_dut.u_ctl.ln_state[line_of(sa)] != 2'(state)) && guard < bound) begin
      @(posedge clk);
      guard++;
    end
    check(guard < bound, what);
  endtask

  // Wait until the job count has grown by a number, or give up after a bound
  task automatic wait_jobs(int jobs0, int count, int bound, string what);
    int guard = 0;
    while (model.jobs - jobs0 < count && guard < bound) begin
      @(posedge clk);
      guard++;
    end
    check(model.jobs - jobs0 >= count, $sformatf("%s: %0d of %0d jobs", what, model.jobs - jobs0,
                                                 count));
  endtask

  task automatic test_cmd_nonblock();
    int e = errors;
    bit [7:0] status;
    bit done;
    int jobs0;
    $display("sac: other SAs pass while an install waits for its line");
    for (int sa = 0; sa < 4; sa++) install(2100 + sa);
    install(2110);
    for (int i = 0; i < 40; i++) send(2100 + i % 4);
    drain("nonblock warm");

    // Hold write responses so that the new line waits for its first lease
    axi.b_hold = 1;
    send(2110);
    wait_line_state(2110, 2, 5000, "SA 2110 reaches its lease write");
    done = 0;
    fork
      begin
        command(CMD_INSTALL, 2110, status);
        done = 1;
      end
    join_none
    repeat (20) @(posedge clk);
    for (int i = 0; i < 3; i++) send(2110);
    jobs0 = model.jobs;
    for (int i = 0; i < 40; i++) send(2100 + i % 4);
    wait_jobs(jobs0, 40, 4000, "other SAs during an install");
    check(!done, "the install waits for the lease write");
    axi.b_hold = 0;
    wait (done);
    check(status == 0, $sformatf("install status %02h", status));
    drain("install settled");

    // An uninstall drops later packets at lookup while other SAs pass
    $display("sac: other SAs pass while an uninstall waits for its line");
    axi.b_hold = 1;
    for (int k = 0; k < 20 && !(line_of(2110) >= 0 && u_dut.u_ctl.ln_wr_busy[line_of(2110)]); k++)
    begin
      for (int i = 0; i < 4; i++) send(2110);
      drain("renewal held");
    end
    check(line_of(2110) >= 0 && u_dut.u_ctl.ln_wr_busy[line_of(2110)],
          "SA 2110 has a renewal in flight");
    done = 0;
    fork
      begin
        command(CMD_UNINSTALL, 2110, status);
        done = 1;
      end
    join_none
    repeat (20) @(posedge clk);
    model.installed[2110] = 0;
    jobs0 = model.jobs;
    for (int i = 0; i < 10; i++) send(2110);
    for (int i = 0; i < 40; i++) send(2100 + i % 4);
    wait_jobs(jobs0, 50, 4000, "packets during an uninstall");
    check(!done, "the uninstall waits for the renewal");
    axi.b_hold = 0;
    wait (done);
    check(status == 0, $sformatf("uninstall status %02h", status));
    repeat (700) @(posedge clk);
    check(line_of(2110) < 0, "the uninstall freed the line");
    check(host.state(2110)[0] == 0 && host.seq(2110) == model.true_seq[2110],
          "uninstall left the exact number with CHECKED_OUT clear");
    finish_test("cmd_nonblock", e);
  endtask

  task automatic test_fault_burst();
    int e = errors;
    logic [31:0] count0, lost0, count1, lost1, irq_status;
    $display("sac: 32 SAs fault on their fills while nothing drains the event queue");
    for (int k = 0; k < 32; k++) install(2200 + k);
    evt_fill_to(EVT_DEPTH - 16);
    reg_read(REG_EVT_COUNT, count0);
    reg_read(REG_EVT_LOST, lost0);
    for (int k = 0; k < 32; k++) begin
      axi.read_error[2200+k] = 1;
      model.fail_read[2200+k] = 1;
    end
    for (int k = 0; k < 32; k++) send(2200 + k);
    drain("fault burst");
    reg_read(REG_EVT_COUNT, count1);
    reg_read(REG_EVT_LOST, lost1);
    reg_read(REG_IRQ_STATUS, irq_status);
    $display("sac: %0d events queued and %0d lost", count1 - count0, lost1 - lost0);
    check((count1 - count0) + (lost1 - lost0) == 32, "every fault event queued or counted lost");
    check(count1 == EVT_DEPTH && lost1 - lost0 == 16, "the queue filled and the rest were lost");
    check(irq_status[1], "overflow flagged");
    for (int k = 0; k < 32; k++) send(2200 + k);
    drain("faulted after the burst");
    finish_test("fault_burst", e);
  endtask

  // Issue a command without waiting for it
  task automatic command_async(int op, int sa);
    async_done = 0;
    fork
      begin
        bit [7:0] result;
        command(op, sa, result);
        async_status = result;
        async_done = 1;
      end
    join_none
  endtask

  // Send packets of an SA until its line has a lease renewal in flight
  task automatic renew_in_flight(int sa);
    for (int k = 0; k < 40 && !(line_of(sa) >= 0 && u_dut.u_ctl.ln_wr_busy[line_of(sa)]); k++)
    begin
      for (int i = 0; i < 4; i++) send(sa);
      drain("renewal in flight");
    end
    check(line_of(sa) >= 0 && u_dut.u_ctl.ln_wr_busy[line_of(sa)], $sformatf(
          "SA %0d has a renewal in flight", sa));
  endtask

  task automatic test_flush();
    int e = errors;
    bit [7:0] status;
    int reads0;
    bit [63:0] lease0;
    $display("sac: flush writes the exact number and keeps the SA checked out");
    install(2400);
    for (int i = 0; i < 50; i++) send(2400);
    drain("flush warm");
    reads0 = axi.reads;
    command(CMD_FLUSH, 2400, status);
    check(status == 0, $sformatf("flush status %02h", status));
    check(host.seq(2400) == model.true_seq[2400] && host.state(2400)[0] == 1,
          "flush left the exact number with CHECKED_OUT set");
    for (int i = 0; i < 20; i++) send(2400);
    drain("after the flush");
    check(axi.reads == reads0, "the SA stayed cached through the flush");

    // A flush waits for a lease renewal in flight, so memory keeps the newer lease
    $display("sac: flush during a lease renewal");
    axi.b_hold = 1;
    lease0 = host.lease(2400);
    renew_in_flight(2400);
    command_async(CMD_FLUSH, 2400);
    repeat (100) @(posedge clk);
    check(!async_done, "the flush waits for the renewal");
    axi.b_hold = 0;
    wait (async_done);
    check(async_status == 0, $sformatf("flush status %02h", async_status));
    check(host.lease(2400) == lease0 + STEP, $sformatf(
          "lease after the flush %0d, renewed from %0d", host.lease(2400), lease0));
    check(host.seq(2400) == model.true_seq[2400], "flush left the exact number");

    // An SA that is not cached has nothing to flush
    command(CMD_FLUSH, 2401, status);
    check(status == 0, $sformatf("flush of an uncached SA, status %02h", status));
    finish_test("flush", e);
  endtask

  task automatic test_invalidate();
    int e = errors;
    bit [7:0] status;
    bit stop;
    int line;
    int jobs0;
    $display("sac: invalidate writes back, wipes the keys and frees the line");
    for (int sa = 0; sa < 4; sa++) install(2600 + sa);
    install(2500);
    for (int i = 0; i < 40; i++) send(2500);
    for (int i = 0; i < 8; i++) send(2600 + i % 4);
    drain("invalidate warm");
    line = line_of(2500);
    command(CMD_INVALIDATE, 2500, status);
    check(status == 0, $sformatf("invalidate status %02h", status));
    check(line_of(2500) < 0, "the invalidate freed the line");
    check(host.seq(2500) == model.true_seq[2500] && host.state(2500)[0] == 0,
          "invalidate left the exact number with CHECKED_OUT clear");
    if (line >= 0) begin
      check(u_dut.u_ctl.u_dispatch.u_key_ram.mem[line] == '0 &&
            u_dut.u_ctl.u_dispatch.u_hk_ram.mem[line] == '0, "key and hash-key rows wiped");
    end
    for (int i = 0; i < 40; i++) send(2500);
    drain("after the invalidate");

    // Packets that arrive meanwhile park and move to a fill after the write-back
    $display("sac: packets of the SA park during an invalidate, others pass");
    axi.b_hold = 1;
    command_async(CMD_INVALIDATE, 2500);
    repeat (50) @(posedge clk);
    for (int i = 0; i < 10; i++) send(2500);
    jobs0 = model.jobs;
    for (int i = 0; i < 40; i++) send(2600 + i % 4);
    wait_jobs(jobs0, 40, 4000, "other SAs during an invalidate");
    check(!async_done, "the invalidate waits for its write-back");
    axi.b_hold = 0;
    wait (async_done);
    check(async_status == 0, $sformatf("invalidate status %02h", async_status));
    drain("parked packets after the invalidate");

    // Invalidates under sustained traffic of the same SA never wait for its parked packets
    $display("sac: invalidates under traffic of the same SA");
    stop = 0;
    fork
      begin
        for (int i = 0; i < 800; i++) begin
          send(2500);
          if ($urandom % 3 == 0) @(posedge clk);
        end
        stop = 1;
      end
      begin
        while (!stop) begin
          command(CMD_INVALIDATE, 2500, status);
          check(status == 0, "invalidate under traffic");
          repeat ($urandom % 200) @(posedge clk);
        end
      end
    join
    drain("invalidates under traffic");
    finish_test("invalidate", e);
  endtask

  task automatic test_reset();
    int e = errors;
    $display("sac: reset in mid-traffic");
    for (int sa = 0; sa < 8; sa++) install(800 + sa);
    for (int i = 0; i < 300; i++) send(800 + $urandom % 8);
    repeat (400) @(posedge clk);
    vif.rst_n <= 0;
    repeat (3) @(posedge clk);
    send_q.delete();
    model.outstanding.delete();
    foreach (handle_busy[i]) handle_busy[i] = 0;
    model.order_q.delete();
    foreach (model.installed[i]) model.installed[i] = 0;
    foreach (model.faulted[i]) model.faulted[i] = 0;
    foreach (model.seq_known[i]) model.seq_known[i] = 0;
    vif.rst_n <= 1;
    @(posedge clk);
    check(!vif.sac_job_valid && !vif.m_axi_arvalid && !vif.m_axi_awvalid, "quiet after reset");

    // Expect no memory traffic while nothing is installed
    for (int i = 0; i < 10; i++) send(800);
    repeat (60) begin
      @(posedge clk);
      check(!vif.m_axi_awvalid && !vif.m_axi_arvalid, "no memory request with nothing installed");
    end
    drain("uninstalled after reset");
    for (int sa = 0; sa < 8; sa++) begin
      bit [7:0] status;
      command(CMD_INSTALL, 800 + sa, status);
      model.seq_known[800+sa] = 0;
    end
    for (int i = 0; i < 300; i++) send(800 + $urandom % 8);
    drain("after reset");
    finish_test("reset", e);
  endtask

  // Record the kind of every write address raised, and when each flush write is taken. The
  // kind is read from the slot inside the memory side, because the address does not carry it.
  localparam int WR_LEASE = 0;
  localparam int WR_FLUSH = 2;
  int flush_take_cycle[int];
  int renew_at[int];

  always @(posedge clk) begin
    if (axi != null && vif.rst_n) begin
      if (u_dut.u_mem.mem_aw_load) begin
        axi.aw_kind_q.push_back(int'(u_dut.u_mem.mem_wb_kind[u_dut.u_mem.mem_wb_aw]));
      end
      if (u_dut.ctl_wr_valid && u_dut.mem_wr_ready && u_dut.ctl_wr_kind == 2'(WR_FLUSH)) begin
        flush_take_cycle[int'(u_dut.ctl_wr_sa)] = axi.cycle;
      end
      if (u_dut.seq_renew_valid) renew_at[int'(u_dut.seq_renew_line)] = axi.cycle;
    end
  end

  function automatic int late_writes(int sa);
    return axi.late.exists(sa) ? axi.late[sa] : 0;
  endfunction

  function automatic int new_writes(int sa);
    return axi.aw_new.exists(sa) ? axi.aw_new[sa] : 0;
  endfunction

  function automatic bit [511:0] host_mut(int sa);
    return {host.get(sa * 16 + 7), host.get(sa * 16 + 6)};
  endfunction

  // Check that an SA faulted on a failed write left host memory at its lease
  task automatic check_left_at_lease(int sa, bit [63:0] start, string name);
    check(late_writes(sa) == 0, $sformatf(
          "%s: %0d writes of SA %0d raised after its failing B, the first after %0d cycles",
          name, late_writes(sa), sa, axi.late_cycle.exists(sa) ? axi.late_cycle[sa] : 0));
    check(host.seq(sa) == start && host.lease(sa) == start + STEP && host.state(sa)[0] == 1,
          $sformatf("%s: memory SEQ %0d LEASE %0d CHECKED_OUT %0d, expected %0d %0d 1", name,
                    host.seq(sa), host.lease(sa), host.state(sa)[0], start, start + STEP));
    check(line_of(sa) < 0, $sformatf("%s: the faulted line of SA %0d left the cache", name, sa));
  endtask

  // Reinstall an SA and check that its numbers continue above the lease
  task automatic reinstall_at_lease(int sa, bit [63:0] start, string name);
    bit [7:0] status;
    $display("sac: %s: reinstall SA %0d", name, sa);
    command(CMD_INSTALL, sa, status);
    check(status == 0, $sformatf("%s: install status %02h", name, status));
    for (int i = 0; i < 4; i++) send(sa);
    drain({name, " reinstalled"});
    check(model.true_seq[sa] == start + STEP + 4, $sformatf(
          "%s: last number after the install %0d, expected %0d", name, model.true_seq[sa],
          start + STEP + 4));
  endtask

  // Press the set of an SA with three rounds of three packets of four other SAs
  task automatic press_set(int sa, string name);
    $display("sac: %s: packets of four other SAs of the set", name);
    for (int round = 0; round < 3; round++) begin
      for (int k = 1; k <= 4; k++) for (int i = 0; i < 3; i++) send((sa + 64 * k) % 4096);
      drain({name, " set pressed"});
    end
  endtask

  // Warm a dirty SA, then fail the B response of its flush write
  task automatic flush_fail(int sa, bit [1:0] resp, string name, output bit [63:0] start,
                            output int ev0);
    SaCtx c;
    bit [7:0] status;
    int berr0;
    c = new(sa);
    install(sa, c);
    start = c.seq;
    for (int i = 0; i < 10; i++) send(sa);
    drain({name, " warm"});
    check(host.seq(sa) == start && host.lease(sa) == start + STEP && host.state(sa)[0] == 1,
          $sformatf("%s: lease write of SA %0d", name, sa));

    $display("sac: %s: flush of SA %0d answered with response %0d", name, sa, resp);
    ev0 = sac_events;
    berr0 = axi.b_error_count.exists(sa) ? axi.b_error_count[sa] : 0;
    axi.write_error_resp = resp;
    axi.write_error[sa] = 1;
    command(CMD_FLUSH, sa, status);
    check(status == 8'h04, $sformatf("%s: flush status %02h, expected 04", name, status));
    check(axi.b_error_count[sa] == berr0 + 1, $sformatf("%s: the flush write failed", name));
    axi.write_error_resp = 2'b10;
    repeat (20) @(posedge clk);
    check(sac_events - ev0 == 1 && last_fault_sa == sa, $sformatf(
          "%s: fault events %0d, expected 1 for SA %0d", name, sac_events - ev0, sa));
    model.installed[sa] = 0;
    model.faulted[sa] = 1;
    for (int i = 0; i < 3; i++) send(sa);
    drain({name, " faulted"});
  endtask

  task automatic test_flush_fail_evict();
    int e = errors;
    int sa = 3400;
    int ev0;
    bit [63:0] start;
    $display("sac: a failed flush write, then evictions in the set");
    for (int k = 1; k <= 4; k++) install(sa + 64 * k);
    flush_fail(sa, 2'b10, "flush_fail_evict", start, ev0);
    press_set(sa, "flush_fail_evict");
    repeat (200) @(posedge clk);
    check_left_at_lease(sa, start, "flush_fail_evict");
    check(sac_events - ev0 == 1, "flush_fail_evict: no further fault event");
    reinstall_at_lease(sa, start, "flush_fail_evict");
    finish_test("flush_fail_evict", e);
  endtask

  task automatic test_flush_fail_uninstall();
    int e = errors;
    int sa = 3410;
    int ev0;
    bit [7:0] status;
    bit [63:0] start;
    $display("sac: a failed flush write, then an uninstall");
    flush_fail(sa, 2'b11, "flush_fail_uninstall", start, ev0);
    command(CMD_UNINSTALL, sa, status);
    check(status == 8'h00, $sformatf("flush_fail_uninstall: uninstall status %02h, expected 00",
                                     status));
    repeat (300) @(posedge clk);
    check_left_at_lease(sa, start, "flush_fail_uninstall");
    check(sac_events - ev0 == 1, "flush_fail_uninstall: no further fault event");
    reinstall_at_lease(sa, start, "flush_fail_uninstall");
    finish_test("flush_fail_uninstall", e);
  endtask

  task automatic test_flush_fail_invalidate();
    int e = errors;
    int sa = 3420;
    int ev0;
    bit [7:0] status;
    bit [63:0] start;
    $display("sac: a failed flush write, then an invalidate");
    flush_fail(sa, 2'b10, "flush_fail_invalidate", start, ev0);
    command(CMD_INVALIDATE, sa, status);
    check(status == 8'h00, $sformatf("flush_fail_invalidate: invalidate status %02h, expected 00",
                                     status));
    repeat (300) @(posedge clk);
    check_left_at_lease(sa, start, "flush_fail_invalidate");
    check(sac_events - ev0 == 1, "flush_fail_invalidate: no further fault event");
    reinstall_at_lease(sa, start, "flush_fail_invalidate");
    finish_test("flush_fail_invalidate", e);
  endtask

  // Install an ESN SA whose lease saturates with fewer than LOW numbers left, so that
  // every processed packet asks for a renewal
  task automatic install_saturated(int sa, int left);
    SaCtx c = new(sa);
    c.flags[FLG_ESN] = 1;
    c.seq = 64'hFFFF_FFFF_FFFF_FFFF - 64'(left);
    install(sa, c);
  endtask

  task automatic test_flush_fail_renew();
    int e = errors;
    int ready0 = ready_pct;
    int gap0 = gap_pct;
    int b_max0 = axi.b_max;
    int lat_min0 = axi.lat_min;
    int lat_max0 = axi.lat_max;
    int failed = 0;
    int asked = 0;
    int written = 0;
    $display("sac: renewals asked by packets in flight when the flush write fails");
    ready_pct = 100;
    axi.b_max = 30;
    axi.lat_min = 20;
    axi.lat_max = 60;
    for (int trial = 0; trial < 12; trial++) begin
      int sa = 3730 + trial;
      int ev0;
      int line;
      int guard = 0;
      bit [7:0] status;
      install_saturated(sa, 62);
      gap_pct = 0;
      for (int i = 0; i < 30; i++) send(sa);
      drain("flush_fail_renew warm");
      repeat (100) @(posedge clk);
      line = line_of(sa);
      ev0 = sac_events;

      // Fail the flush write of the SA, wherever it falls among the renewals
      axi.write_error_resp = 2'b11;
      axi.kind_error_sa = sa;
      axi.kind_error_kind = WR_FLUSH;
      axi.kind_error_stop = -1;
      // Spread the packets, so that some pass lookup after the flush write fails
      gap_pct = 75;
      for (int i = 0; i < 28; i++) send(sa, KIND_PROCESS, 0, 1);
      repeat (10 + 3 * trial) @(posedge clk);
      command_async(CMD_FLUSH, sa);
      while (!async_done && guard++ < 20000) @(posedge clk);
      check(async_done, "flush_fail_renew: flush completes");
      check(async_status == 8'h04, $sformatf("flush_fail_renew trial %0d: flush status %02h", trial,
                                             async_status));
      drain("flush_fail_renew stream");
      repeat (300) @(posedge clk);
      axi.write_error_resp = 2'b10;
      axi.kind_error_sa = -1;
      model.installed[sa] = 0;
      model.faulted[sa] = 1;
      check(axi.b_err_cycle.exists(sa), $sformatf("flush_fail_renew trial %0d: the flush write failed",
                                                  trial));
      if (axi.b_err_cycle.exists(sa)) failed++;
      if (axi.b_err_cycle.exists(sa) && line >= 0 && renew_at.exists(line) &&
          renew_at[line] > axi.b_err_cycle[sa]) begin
        asked++;
      end
      check(late_writes(sa) == 0, $sformatf(
            "flush_fail_renew trial %0d: %0d writes of SA %0d raised after its failing B, the first of kind %0d after %0d cycles",
            trial, late_writes(sa), sa, axi.late_kind.exists(sa) ? axi.late_kind[sa] : -1,
            axi.late_cycle.exists(sa) ? axi.late_cycle[sa] : 0));
      check(sac_events - ev0 == 1 && last_fault_sa == sa, $sformatf(
            "flush_fail_renew trial %0d: fault events %0d, expected 1", trial, sac_events - ev0));
      if (late_writes(sa) > 0) written++;
      for (int i = 0; i < 3; i++) send(sa);
      drain("flush_fail_renew faulted");
    end
    $display("sac: %0d flush writes failed, %0d with a renewal asked after the failing B, %0d with a write raised after it",
             failed, asked, written);
    ready_pct = ready0;
    gap_pct = gap0;
    axi.b_max = b_max0;
    axi.lat_min = lat_min0;
    axi.lat_max = lat_max0;
    finish_test("flush_fail_renew", e);
  endtask

  task automatic test_queued_write_cancel();
    int e = errors;
    int ready0 = ready_pct;
    int gap0 = gap_pct;
    int b_max0 = axi.b_max;
    int lat_min0 = axi.lat_min;
    int lat_max0 = axi.lat_max;
    int clean = 0;
    int raised = 0;
    int queued = 0;
    int after = 0;
    int sas = 2;
    $display("sac: a flush write queued behind a failing renewal of its SA");
    ready_pct = 100;
    gap_pct = 0;
    axi.b_max = 8;
    axi.lat_min = 20;
    axi.lat_max = 60;
    for (int trial = 0; trial < 48; trial++) begin
      int sa = 3800 + sas * trial;
      int ev0;
      int guard = 0;
      int berr;
      int issue;
      int oks;
      for (int k = 0; k < sas; k++) install_saturated(sa + k, 60);
      for (int i = 0; i < 30; i++) for (int k = 0; k < sas; k++) send(sa + k);
      drain("queued_write_cancel warm");
      repeat (100) @(posedge clk);
      ev0 = sac_events;

      // Fail the next renewal raised ahead of the flush write and hold AWREADY after it, so
      // that a write of the other SA stalls between the two
      for (int i = 0; i < 24; i++) begin
        send(sa, KIND_PROCESS, 0, 1);
        for (int k = 1; k < sas; k++) send(sa + k);
      end
      repeat (10 + 8 * (trial / 8)) @(posedge clk);

      // Issue the flush a few cycles after a renewal of the SA completes
      oks = axi.lease_ok.exists(sa) ? axi.lease_ok[sa] : 0;
      while ((axi.lease_ok.exists(sa) ? axi.lease_ok[sa] : 0) == oks && guard++ < 5000) begin
        @(posedge clk);
      end
      guard = 0;
      repeat (trial % 8) @(posedge clk);
      axi.write_error_resp = 2'b10;
      axi.kind_error_kind = WR_LEASE;
      axi.kind_error_stop = WR_FLUSH;
      axi.hold_aw_on_err = 1;
      axi.kind_error_sa = sa;
      issue = axi.cycle;
      command_async(CMD_FLUSH, sa);
      while (!async_done && guard++ < 20000) @(posedge clk);
      check(async_done, "queued_write_cancel: flush completes");
      drain("queued_write_cancel stream");
      repeat (300) @(posedge clk);
      axi.kind_error_sa = -1;
      axi.hold_aw_on_err = 0;

      $display("sac: trial %0d: flush write taken %0d, raised %0d, failing B %0d cycles after the command",
               trial, flush_take_cycle.exists(sa) ? flush_take_cycle[sa] - issue : -1,
               axi.flush_aw_cycle.exists(sa) ? axi.flush_aw_cycle[sa] - issue : -1,
               axi.b_err_cycle.exists(sa) ? axi.b_err_cycle[sa] - issue : -1);
      // Sort the trial by where the flush write was when the renewal failed
      if (!axi.b_err_cycle.exists(sa)) begin
        clean++;
        check(async_status == 8'h00, $sformatf("queued_write_cancel trial %0d: flush status %02h",
                                               trial, async_status));
        continue;
      end
      berr = axi.b_err_cycle[sa];
      model.installed[sa] = 0;
      model.faulted[sa] = 1;
      if (axi.flush_aw_cycle.exists(sa) && axi.flush_aw_cycle[sa] <= berr) begin
        raised++;
      end else if (flush_take_cycle.exists(sa) && flush_take_cycle[sa] < berr) begin
        queued++;
        $display("sac: trial %0d: flush write queued %0d cycles before the failing B", trial,
                 berr - flush_take_cycle[sa]);
        check(async_status == 8'h04, $sformatf(
              "queued_write_cancel trial %0d: queued flush status %02h, expected 04", trial,
              async_status));
      end else begin
        after++;
        check(async_status == 8'h04, $sformatf(
              "queued_write_cancel trial %0d: flush after the fault, status %02h, expected 04",
              trial, async_status));
      end
      check(late_writes(sa) == 0, $sformatf(
            "queued_write_cancel trial %0d: %0d writes of SA %0d raised after its failing B, the first of kind %0d after %0d cycles",
            trial, late_writes(sa), sa, axi.late_kind.exists(sa) ? axi.late_kind[sa] : -1,
            axi.late_cycle.exists(sa) ? axi.late_cycle[sa] : 0));
      check(sac_events - ev0 == 1 && last_fault_sa == sa, $sformatf(
            "queued_write_cancel trial %0d: fault events %0d, expected 1", trial,
            sac_events - ev0));
    end
    $display("sac: renewal not failed %0d, flush raised before the failing B %0d, queued %0d, taken after %0d",
             clean, raised, queued, after);
    check(queued > 0, "a flush write waits in the write slots when the renewal fails");
    axi.write_error_resp = 2'b10;
    ready_pct = ready0;
    gap_pct = gap0;
    axi.b_max = b_max0;
    axi.lat_min = lat_min0;
    axi.lat_max = lat_max0;
    finish_test("queued_write_cancel", e);
  endtask

  task automatic test_snap_unc_evict();
    int e = errors;
    int sa = 3450;
    int ev0 = sac_events;
    int u0 = unc_count;
    int aw0;
    int line;
    bit [7:0] status;
    bit [63:0] start;
    SaCtx c;
    $display("sac: a flush snapshot that reads an uncorrectable sequence word, then evictions");
    for (int k = 1; k <= 4; k++) install(sa + 64 * k);
    c = new(sa);
    install(sa, c);
    start = c.seq;
    for (int i = 0; i < 10; i++) send(sa);
    drain("snap_unc_evict warm");
    line = line_of(sa);
    check(line >= 0 && u_dut.u_ctl.ln_dirty[line], "snap_unc_evict: the line is dirty");
    if (line >= 0) break_word(line, 4, 0);

    $display("sac: snap_unc_evict: flush of SA %0d", sa);
    aw0 = new_writes(sa);
    command(CMD_FLUSH, sa, status);
    check(status == 8'h04, $sformatf("snap_unc_evict: flush status %02h, expected 04", status));
    repeat (20) @(posedge clk);
    check(sac_events - ev0 == 1 && last_fault_sa == sa, $sformatf(
          "snap_unc_evict: fault events %0d, expected 1 for SA %0d", sac_events - ev0, sa));
    model.installed[sa] = 0;
    model.faulted[sa] = 1;
    for (int i = 0; i < 3; i++) send(sa);
    drain("snap_unc_evict faulted");
    press_set(sa, "snap_unc_evict");
    command(CMD_UNINSTALL, sa, status);
    check(status == 8'h00, $sformatf("snap_unc_evict: uninstall status %02h, expected 00", status));
    repeat (300) @(posedge clk);
    check(new_writes(sa) == aw0, $sformatf("snap_unc_evict: %0d writes of SA %0d after the flush",
                                           new_writes(sa) - aw0, sa));

    // A discarded line is not read again, so the word is counted once
    check(unc_count - u0 == 1, $sformatf("snap_unc_evict: uncorrectable count %0d, expected 1",
                                         unc_count - u0));
    check_left_at_lease(sa, start, "snap_unc_evict");
    check(sac_events - ev0 == 1, "snap_unc_evict: no further fault event");
    reinstall_at_lease(sa, start, "snap_unc_evict");
    finish_test("snap_unc_evict", e);
  endtask

  // Main sequence
  initial begin
    host = new();
    host.lease_step = int'(STEP);
    model = new(host);
    axi = new(vif, host, model);
    ready_pct = 80;
    gap_pct = 20;
    vif.rst_n = 1;
    vif.evt_ctx_base = CTX_BASE;
    vif.evt_cmd_valid = 0;
    vif.evt_cmd_op = 0;
    vif.evt_cmd_sa = 0;
    vif.evt_cmd_tag = 0;
    vif.s_axil_awvalid = 0;
    vif.s_axil_wvalid = 0;
    vif.s_axil_bready = 0;
    vif.s_axil_arvalid = 0;
    vif.s_axil_rready = 0;
    fork
      axi.run();
    join_none

    // Give the reset a falling edge, since the checkers start from one
    #1 vif.rst_n = 0;
    repeat (5) @(posedge clk);
    vif.rst_n <= 1;
    @(posedge clk);

    if ($value$plusargs("ONLY=%s", only)) begin
      ready_pct = 70;
      gap_pct = 10;
      case (only)
        "cmd_nonblock": test_cmd_nonblock();
        "fault_burst": test_fault_burst();
        "flush": test_flush();
        "invalidate": test_invalidate();
        "refetch": test_refetch();
        "refetch_hits": test_refetch_hits();
        "refetch_two": test_refetch_two();
        "refetch_many": test_refetch_many();
        "set_wait": test_set_wait();
        "refetch_resume": test_refetch_resume();
        "ecc_dirty": test_ecc_dirty();
        "refetch_error": test_refetch_error();
        "cbc": test_cbc();
        "renew_fault": test_renew_fault();
        "flush_fail_evict": test_flush_fail_evict();
        "flush_fail_uninstall": test_flush_fail_uninstall();
        "flush_fail_invalidate": test_flush_fail_invalidate();
        "flush_fail_renew": test_flush_fail_renew();
        "queued_write_cancel": test_queued_write_cancel();
        "snap_unc_evict": test_snap_unc_evict();
        default: $display("sac: no test %s", only);
      endcase
      if (errors != 0 && failed_tests == 0) failed_tests = 1;
      $display("sac: %0d passed, %0d failed", passed_tests, failed_tests);
      $finish;
    end

    test_hits();
    test_evict();
    test_kinds();
    test_cbc();
    test_lifetime();
    test_fill_error();
    test_uninstall();
    test_renew_error();
    ready_pct = 100;
    gap_pct = 0;
    test_evict();
    test_rate();
    test_stall();
    test_set_wait();
    ready_pct = 70;
    gap_pct = 10;
    test_cmd_traffic();
    test_cmd_nonblock();
    test_fault_burst();
    test_flush();
    test_invalidate();
    ready_pct = 60;
    test_ecc();
    test_ecc_dirty();
    test_refetch();
    test_refetch_two();
    test_refetch_many();
    test_refetch_resume();
    test_refetch_error();
    ready_pct = 100;
    gap_pct = 0;
    test_refetch_hits();
    ready_pct = 60;
    gap_pct = 10;
    test_reset();
    test_renew_fault();
    test_flush_fail_evict();
    test_flush_fail_uninstall();
    test_flush_fail_invalidate();
    test_flush_fail_renew();
    test_queued_write_cancel();
    test_snap_unc_evict();

    $display("sac: %0d jobs, %0d processed, %0d dropped, %0d reads, %0d writes, %0d checks",
             model.jobs, model.processed, model.dropped, axi.reads, axi.writes, checks);
    if (errors != 0 && failed_tests == 0) failed_tests = 1;
    $display("sac: %0d passed, %0d failed", passed_tests, failed_tests);
    $finish;
  end

  // Watchdog
  initial begin
    #10_000_000;
    $display("sac: watchdog expired");
    show_state();
    $display("sac: command phase %0d line %0d", u_dut.u_ctl.u_cmd.cmd_phase,
             u_dut.u_ctl.u_cmd.cmd_line);
    $display("sac: %0d passed, %0d failed", passed_tests, failed_tests + 1);
    $finish;
  end

endmodule
