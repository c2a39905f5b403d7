// SA cache ingress refetch testbench

module tb_sac_ing;

  import sac_tb_pkg::*;

  localparam int RSN_REPLAY = 8'h0C;

  typedef struct {
    bit [7:0] handle;
    bit [1:0] kind;
    bit [7:0] rsn;
    bit [11:0] sa;
    bit [15:0] ord;
    bit [63:0] seq;
    bit [7:0] line;
    bit [13:0] len;
    bit [13:0] text_len;
    bit cbc;
    bit [511:0] hk;
  } job_t;

  typedef struct {
    bit [7:0] handle;
    bit [11:0] sa;
    bit [15:0] ord;
    bit [31:0] seq_lo;
    bit [13:0] text_len;
  } dsc_t;

  logic clk;

  sac_if vif (.clk(clk));

  HostMem host;
  SacModel model;
  AxiMem axi;
  dsc_t send_q[$];
  job_t job_q[$];
  bit cv_q[$];
  bit cv_fault_q[$];
  bit handle_busy[256];
  bit [15:0] next_ord;
  bit [7:0] cmd_tag;
  bit [7:0] last_status;
  bit cmd_done_seen;
  int passed_tests;
  int failed_tests;
  int sac_events;
  int last_fault_sa = -1;
  int unc_count;
  int rf_starts;
  longint unsigned cycles;
  longint rf_start_at[int];
  longint fill_issue_at[int];
  int resume_cycles[int];
  int fill_cycles[int];
  string only;

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sk_sac #(
      .DIRECTION(1)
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
      .frm_dsc_seq_lo     (vif.frm_dsc_seq_lo),
      .frm_dsc_iv         (vif.frm_dsc_iv),
      .frm_dsc_udp        (vif.frm_dsc_udp),
      .frm_dsc_text_len   (vif.frm_dsc_text_len),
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
      .job_salt           (vif.job_salt),
      .job_iv             (vif.job_iv),
      .job_line           (vif.job_line),
      .frm_disp_valid     (vif.frm_disp_valid),
      .frm_disp_pool      (vif.frm_disp_pool),
      .frm_rel_valid      (1'b0),
      .frm_rel_line       (8'd0),
      .job_nat_adj        (vif.job_nat_adj),
      .frm_cm_valid       (vif.frm_cm_valid),
      .seq_cm_ready       (vif.seq_cm_ready),
      .frm_cm_commit      (vif.frm_cm_commit),
      .frm_cm_line        (vif.frm_cm_line),
      .frm_cm_sa          (vif.frm_cm_sa),
      .frm_cm_seq         (vif.frm_cm_seq),
      .frm_cm_len         (vif.frm_cm_len),
      .seq_cv_valid       (vif.seq_cv_valid),
      .seq_cv_ok          (vif.seq_cv_ok),
      .seq_cv_fault       (vif.seq_cv_fault),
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
      .sac_ecc_uncorr     (vif.sac_ecc_uncorr)
  );

  // Descriptor driver
  initial begin
    dsc_t d;
    vif.frm_dsc_valid = 0;
    forever begin
      @(posedge clk);
      if (vif.frm_dsc_valid && vif.sac_dsc_ready) begin
        void'(send_q.pop_front());
        vif.frm_dsc_valid <= 0;
      end
      if (!vif.rst_n) begin
        vif.frm_dsc_valid <= 0;
      end else if ((!vif.frm_dsc_valid || vif.sac_dsc_ready) && send_q.size() > 0) begin
        d = send_q[0];
        vif.frm_dsc_valid <= 1;
        vif.frm_dsc_handle <= d.handle;
        vif.frm_dsc_len <= 14'd200;
        vif.frm_dsc_sa <= d.sa;
        vif.frm_dsc_ord <= d.ord;
        vif.frm_dsc_v6 <= 0;
        vif.frm_dsc_hlen <= 7'd20;
        vif.frm_dsc_proto <= 8'd50;
        vif.frm_dsc_tos <= 8'd0;
        vif.frm_dsc_kind <= 2'(KIND_PROCESS);
        vif.frm_dsc_rsn <= 8'd0;
        vif.frm_dsc_seq_lo <= d.seq_lo;
        vif.frm_dsc_iv <= {32'd0, d.seq_lo};
        vif.frm_dsc_udp <= 0;
        vif.frm_dsc_text_len <= d.text_len;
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

  // Job sink, verdicts and events
  initial begin
    job_t j;
    vif.sac_job_ready = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (vif.rst_n && vif.sac_job_valid && vif.sac_job_ready) begin
        j.handle = vif.job_handle;
        j.kind = vif.job_kind;
        j.rsn = vif.job_rsn;
        j.sa = vif.job_sa;
        j.ord = vif.job_ord;
        j.seq = vif.job_seq;
        j.line = vif.job_line;
        j.len = vif.job_len;
        j.text_len = vif.job_text_len;
        j.cbc = vif.job_cbc;
        j.hk = vif.job_hk;
        handle_busy[j.handle] = 0;
        job_q.push_back(j);
      end
      if (vif.rst_n && vif.seq_cv_valid) begin
        cv_q.push_back(vif.seq_cv_ok);
        cv_fault_q.push_back(vif.seq_cv_fault);
      end
      if (vif.rst_n && vif.sac_evt_valid) begin
        sac_events++;
        last_fault_sa = int'(vif.sac_evt_data[51:40]);
      end
      if (vif.rst_n && vif.sac_cmd_done) begin
        cmd_done_seen = 1;
        last_status = vif.sac_cmd_done_status;
      end
      if (vif.rst_n) unc_count += int'(vif.sac_ecc_uncorr);
      vif.sac_job_ready <= vif.rst_n;
    end
  end

  // Resume measurement as in the egress testbench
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

  // Queue one descriptor
  task automatic send(int sa, int seq_lo, int text_len = 152);
    dsc_t d;
    int h;
    do begin
      h = $urandom % 256;
      if (handle_busy[h]) @(posedge clk);
    end while (handle_busy[h]);
    handle_busy[h] = 1;
    d.handle = 8'(h);
    d.sa = 12'(sa);
    d.ord = next_ord++;
    d.seq_lo = 32'(seq_lo);
    d.text_len = 14'(text_len);
    send_q.push_back(d);
  endtask

  // Wait for a number of jobs
  task automatic wait_jobs(int count, string what);
    int guard = 0;
    while (job_q.size() < count && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(job_q.size() >= count, $sformatf("%s: %0d of %0d jobs", what, job_q.size(), count));
  endtask

  // Commit or release one job and return its verdict
  task automatic commit(job_t j, bit do_commit, output bit ok);
    int guard = 0;
    cv_q.delete();
    cv_fault_q.delete();
    vif.frm_cm_valid <= 1;
    vif.frm_cm_commit <= do_commit;
    vif.frm_cm_line <= j.line;
    vif.frm_cm_sa <= j.sa;
    vif.frm_cm_seq <= j.seq;
    vif.frm_cm_len <= j.len;
    @(posedge clk);
    while (!vif.seq_cm_ready) @(posedge clk);
    vif.frm_cm_valid <= 0;
    while (cv_q.size() == 0 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(cv_q.size() > 0, $sformatf("SA %0d number %0d: no verdict", j.sa, j.seq));
    ok = (cv_q.size() > 0) ? cv_q.pop_front() : 1'b0;
  endtask

  // Run one command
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
  endtask

  // Write an ingress context with window top 1000 and install it
  task automatic install(int sa, bit cbc = 0);
    SaCtx c = new(sa);
    bit [7:0] status;
    c.flags[FLG_INGRESS] = 1;
    c.flags[FLG_ESN] = 0;
    c.flags[FLG_CBC] = cbc;
    c.seq = 64'd1000;
    host.put_ctx(sa, c);
    model.ctx[sa] = c;
    command(CMD_INSTALL, sa, status);
    check(status == 0, $sformatf("install of SA %0d status %02h", sa, status));
  endtask

  function automatic int line_of(int sa);
    for (int w = 0; w < 4; w++) begin
      int line = (sa % 64) * 4 + w;
      if (u_dut.u_ctl.ln_valid[line] && u_dut.u_ctl.ln_tag[line] == 6'(sa / 64)) return line;
    end
    return -1;
  endfunction

  task automatic wait_leasing(int sa);
    int guard = 0;
    while ((line_of(sa) < 0 || u_dut.u_ctl.ln_state[line_of(sa)] != 2'd2) && guard < 5000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 5000, $sformatf("SA %0d reaches its state write", sa));
    repeat (20) @(posedge clk);
  endtask

  // Make a key word or a window word of a line uncorrectable
  task automatic break_key(int line);
    u_dut.u_ctl.u_dispatch.u_key_ram.mem[line][72*4+1] ^= 1'b1;
    u_dut.u_ctl.u_dispatch.u_key_ram.mem[line][72*4+50] ^= 1'b1;
  endtask

  task automatic break_window(int line);
    u_dut.g_seq_ing.u_seq.u_win_ram.mem[line][3] ^= 1'b1;
    u_dut.g_seq_ing.u_seq.u_win_ram.mem[line][44] ^= 1'b1;
  endtask

  // Check that the next jobs are processed, in order, with the given numbers
  task automatic expect_jobs(int sa, int first, int count, int kind, int rsn, string what);
    wait_jobs(count, what);
    for (int i = 0; i < count && job_q.size() > 0; i++) begin
      job_t j = job_q[i];
      check(j.sa == sa && (kind != KIND_PROCESS || j.seq[31:0] == 32'(first + i)) &&
                j.kind == kind && j.rsn == rsn,
            $sformatf("%s: job %0d SA %0d number %0d kind %0d reason %02h", what, i, j.sa,
                      j.seq, j.kind, j.rsn));
    end
  endtask

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed_tests++;
      $display("sac_ing: %s passed", name);
    end else begin
      failed_tests++;
      $display("sac_ing: %s FAILED with %0d errors", name, errors - errors_before);
    end
  endtask

  // Tests
  task automatic test_dispatch();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    int u0 = unc_count;
    bit ok;
    int lat_min0 = axi.lat_min;
    int lat_max0 = axi.lat_max;
    $display("sac_ing: uncorrectable key word on a clean line, with parked packets");
    axi.lat_min = 500;
    axi.lat_max = 500;
    install(3000);
    install(3004);
    send(3004, 1001);
    expect_jobs(3004, 1001, 1, KIND_PROCESS, 0, "ordinary fill");
    commit(job_q.pop_front(), 1, ok);
    axi.b_hold = 1;
    for (int i = 1; i <= 6; i++) send(3000, 1000 + i);
    wait_leasing(3000);
    if (line_of(3000) >= 0) break_key(line_of(3000));
    axi.b_hold = 0;
    repeat (20) @(posedge clk);
    for (int i = 7; i <= 10; i++) send(3000, 1000 + i);
    expect_jobs(3000, 1001, 10, KIND_PROCESS, 0, "replayed jobs");
    check(rf_starts - r0 == 1, $sformatf("refetches %0d, expected 1", rf_starts - r0));
    check(unc_count - u0 == 1, $sformatf("uncorrectable count %0d, expected 1", unc_count - u0));
    while (job_q.size() > 0) begin
      commit(job_q.pop_front(), 1, ok);
      check(ok, "commit after the refetch accepted");
    end
    send(3000, 1004);
    expect_jobs(3000, 1004, 1, KIND_DROP, RSN_REPLAY, "duplicate after the refetch");
    job_q.delete();
    check(sac_events == ev0, "no fault event");
    if (fill_cycles.exists(3004) && resume_cycles.exists(3000)) begin
      $display("sac_ing: fill latency %0d cycles, resume %0d cycles", fill_cycles[3004],
               resume_cycles[3000]);
      check(resume_cycles[3000] <= fill_cycles[3004] + 64, "resume within fill latency plus 64");
    end else begin
      fail("fill and resume times measured");
    end
    axi.lat_min = lat_min0;
    axi.lat_max = lat_max0;
    finish_test("dispatch", e);
  endtask

  task automatic test_inflight();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    job_t held[$];
    bit ok;
    $display("sac_ing: commits in flight across a refetch keep their window bits");
    install(3001);
    for (int i = 1; i <= 3; i++) send(3001, 1000 + i);
    expect_jobs(3001, 1001, 3, KIND_PROCESS, 0, "first jobs");
    held = job_q;
    job_q.delete();
    check(line_of(3001) >= 0 && !u_dut.u_ctl.ln_dirty[line_of(3001)], "line clean before commits");
    if (line_of(3001) >= 0) break_key(line_of(3001));
    send(3001, 1004);
    for (int i = 0; i < 2000 && rf_starts == r0; i++) @(posedge clk);
    check(rf_starts - r0 == 1, "the error starts a refetch");
    foreach (held[i]) begin
      commit(held[i], 1, ok);
      check(ok, $sformatf("held commit %0d accepted", held[i].seq));
    end
    expect_jobs(3001, 1004, 1, KIND_PROCESS, 0, "job after the refetch");
    commit(job_q.pop_front(), 1, ok);
    check(ok, "commit of the replayed packet accepted");
    for (int i = 1; i <= 4; i++) send(3001, 1000 + i);
    wait_jobs(4, "duplicates");
    foreach (job_q[i]) begin
      check(job_q[i].kind == KIND_DROP && job_q[i].rsn == RSN_REPLAY, $sformatf(
            "duplicate %0d dropped as a replay, kind %0d reason %02h", job_q[i].seq,
            job_q[i].kind, job_q[i].rsn));
    end
    job_q.delete();
    check(sac_events == ev0, "no fault event");
    finish_test("inflight", e);
  endtask

  task automatic test_cbc();
    int e = errors;
    int ev0 = sac_events;
    bit ok;
    int sa[8] = '{3020, 3020, 3020, 3020, 3020, 3020, 3021, 3021};
    int seq[8] = '{1001, 1002, 1002, 1003, 1003, 1004, 1001, 1002};
    int text[8] = '{152, 16, 24, 23, 40, 1032, 152, 16};
    bit drop[8] = '{0, 1, 0, 1, 0, 0, 0, 0};
    bit [511:0] pads;
    int lat_min0 = axi.lat_min;
    int lat_max0 = axi.lat_max;
    int b_max0 = axi.b_max;
    $display("sac_ing: CBC text lengths, the length drop and the job fields");

    // Fix the read latency and answer writes at once, so the two fill latencies compare
    axi.lat_min = 500;
    axi.lat_max = 500;
    axi.b_max = 1;
    install(3020, 1);
    install(3021);
    pads = {sha256_pad_state(model.ctx[3020].hmac_key, 8'h5c),
            sha256_pad_state(model.ctx[3020].hmac_key, 8'h36)};

    // Take the jobs of each SA in its own order
    for (int i = 0; i < 8; i++) begin
      send(sa[i], seq[i], text[i]);
      wait_jobs(1, $sformatf("CBC check %0d", i));
      if (job_q.size() == 0) continue;
      begin
        job_t j = job_q.pop_front();
        bit cbc = (sa[i] == 3020);
        if (drop[i]) begin
          check(j.kind == KIND_DROP && j.rsn == RSN_MALFORMED && j.sa == 12'(sa[i]) && !j.cbc,
                $sformatf("text %0d: kind %0d reason %02h SA %0d cbc %0b, expected a 0x01 drop",
                          text[i], j.kind, j.rsn, j.sa, j.cbc));
        end else begin
          check(j.kind == KIND_PROCESS && j.cbc == cbc && j.seq[31:0] == 32'(seq[i]),
                $sformatf("text %0d SA %0d: kind %0d cbc %0b number %0d", text[i], sa[i],
                          j.kind, j.cbc, j.seq));
          check(j.text_len == 14'(cbc ? text[i] - 8 : text[i]), $sformatf(
                "text %0d SA %0d: job text length %0d", text[i], sa[i], j.text_len));
          check(cbc ? (j.hk == pads) : (j.hk[511:256] == '0), $sformatf(
                "SA %0d: hash key of the job", sa[i]));
          commit(j, 1, ok);
          check(ok, $sformatf("SA %0d number %0d committed", sa[i], seq[i]));
        end
      end
    end
    check(sac_events == ev0, "no fault event");
    if (fill_cycles.exists(3020) && fill_cycles.exists(3021)) begin
      $display("sac_ing: fill latency of the CBC SA %0d cycles, of the GCM SA %0d cycles",
               fill_cycles[3020], fill_cycles[3021]);
    end
    axi.lat_min = lat_min0;
    axi.lat_max = lat_max0;
    axi.b_max = b_max0;
    finish_test("cbc", e);
  endtask

  task automatic test_commit_clean();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    bit ok;
    $display("sac_ing: uncorrectable window word at a commit on a clean line");
    install(3002);
    send(3002, 1001);
    expect_jobs(3002, 1001, 1, KIND_PROCESS, 0, "first job");
    if (line_of(3002) >= 0) break_window(line_of(3002));
    commit(job_q.pop_front(), 1, ok);
    check(ok, "the commit is made after the refetch");
    check(rf_starts - r0 == 1, $sformatf("refetches %0d, expected 1", rf_starts - r0));
    send(3002, 1001);
    send(3002, 1002);
    wait_jobs(2, "after the commit refetch");
    check(job_q[0].kind == KIND_DROP && job_q[0].rsn == RSN_REPLAY, "duplicate dropped");
    check(job_q[1].kind == KIND_PROCESS, "next number processed");
    if (job_q.size() > 1) begin
      commit(job_q[1], 1, ok);
      check(ok, "next commit accepted");
    end
    job_q.delete();
    check(sac_events == ev0, "no fault event");
    finish_test("commit_clean", e);
  endtask

  task automatic test_commit_dirty();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    bit ok;
    $display("sac_ing: uncorrectable window word at a commit on a dirty line");
    install(3003);
    send(3003, 1001);
    send(3003, 1002);
    expect_jobs(3003, 1001, 2, KIND_PROCESS, 0, "first jobs");
    commit(job_q.pop_front(), 1, ok);
    check(ok, "first commit accepted");
    @(posedge clk);
    check(line_of(3003) >= 0 && u_dut.u_ctl.ln_dirty[line_of(3003)], "line dirty");
    if (line_of(3003) >= 0) break_window(line_of(3003));
    commit(job_q.pop_front(), 1, ok);
    check(!ok && cv_fault_q.size() > 0 && cv_fault_q[0], "the commit is refused as faulted");
    check(rf_starts == r0, "no refetch for a dirty line");
    check(sac_events - ev0 == 1 && last_fault_sa == 3003, "one fault event for the SA");
    send(3003, 1003);
    expect_jobs(3003, 1003, 1, KIND_DROP, RSN_SA_FAULTED, "packet after the fault");
    job_q.delete();
    finish_test("commit_dirty", e);
  endtask

  task automatic test_dispatch_dirty();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    job_t held;
    bit ok;
    $display("sac_ing: uncorrectable key word at dispatch on a dirty line");
    install(3005);
    send(3005, 1001);
    send(3005, 1002);
    expect_jobs(3005, 1001, 2, KIND_PROCESS, 0, "first jobs");
    commit(job_q.pop_front(), 1, ok);
    check(ok, "first commit accepted");
    held = job_q.pop_front();
    if (line_of(3005) >= 0) break_key(line_of(3005));
    send(3005, 1003);
    expect_jobs(3005, 1003, 1, KIND_DROP, RSN_SA_FAULTED, "packet that found the error");
    job_q.delete();
    repeat (20) @(posedge clk);
    check(rf_starts == r0, "no refetch for a dirty line");
    check(sac_events - ev0 == 1 && last_fault_sa == 3005, "one fault event for the SA");
    commit(held, 1, ok);
    check(!ok && cv_fault_q.size() > 0 && cv_fault_q[0], "the commit in flight is refused as faulted");
    finish_test("dispatch_dirty", e);
  endtask

  task automatic test_checked_out();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    SaCtx c = new(3006);
    bit [7:0] status;
    $display("sac_ing: a first fetch that finds CHECKED_OUT set faults without a refetch");
    c.flags[FLG_INGRESS] = 1;
    c.flags[FLG_ESN] = 0;
    c.flags[FLG_CBC] = 0;
    c.seq = 64'd1000;
    c.state = 32'd1;
    host.put_ctx(3006, c);
    model.ctx[3006] = c;
    command(CMD_INSTALL, 3006, status);
    send(3006, 1001);
    expect_jobs(3006, 1001, 1, KIND_DROP, RSN_SA_FAULTED, "packet on a checked-out SA");
    job_q.delete();
    repeat (20) @(posedge clk);
    check(rf_starts == r0, "no refetch for a refused line");
    check(sac_events - ev0 == 1 && last_fault_sa == 3006, "one fault event for the SA");
    finish_test("checked_out", e);
  endtask

  task automatic test_rf_read_error();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    int u0 = unc_count;
    bit ok;
    $display("sac_ing: a refetch whose read returns SLVERR faults the SA");
    install(3010);
    axi.b_hold = 1;
    for (int i = 1; i <= 6; i++) send(3010, 1000 + i);
    wait_leasing(3010);
    if (line_of(3010) >= 0) break_key(line_of(3010));
    axi.read_error[3010] = 1;
    axi.b_hold = 0;
    expect_jobs(3010, 1001, 6, KIND_DROP, RSN_SA_FAULTED, "parked packets");
    job_q.delete();
    check(rf_starts - r0 == 1, $sformatf("refetches %0d, expected 1", rf_starts - r0));
    check(unc_count - u0 == 1, $sformatf("uncorrectable count %0d, expected 1", unc_count - u0));
    repeat (20) @(posedge clk);
    check(sac_events - ev0 == 1 && last_fault_sa == 3010, $sformatf(
          "fault events %0d, expected 1 for SA 3010", sac_events - ev0));
    check(line_of(3010) < 0, "the line is discarded");

    // Stay refused until a new install
    send(3010, 1007);
    expect_jobs(3010, 1007, 1, KIND_DROP, RSN_SA_FAULTED, "packet after the fault");
    job_q.delete();
    install(3010);
    send(3010, 1001);
    expect_jobs(3010, 1001, 1, KIND_PROCESS, 0, "packet after the install");
    commit(job_q.pop_front(), 1, ok);
    check(ok, "commit after the install accepted");
    check(sac_events - ev0 == 1, "no further event");
    finish_test("rf_read_error", e);
  endtask

  task automatic test_rf_fail_inflight();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    int guard;
    job_t held[$];
    bit ok;
    $display("sac_ing: a failed refetch with packets dispatched before the error in flight");
    install(3011);
    for (int i = 1; i <= 3; i++) send(3011, 1000 + i);
    expect_jobs(3011, 1001, 3, KIND_PROCESS, 0, "jobs in flight");
    held = job_q;
    job_q.delete();
    check(line_of(3011) >= 0 && !u_dut.u_ctl.ln_dirty[line_of(3011)], "line clean");
    if (line_of(3011) >= 0) break_key(line_of(3011));
    axi.read_error[3011] = 1;
    send(3011, 1004);
    expect_jobs(3011, 1004, 1, KIND_DROP, RSN_SA_FAULTED, "packet that found the error");
    job_q.delete();
    check(rf_starts - r0 == 1, $sformatf("refetches %0d, expected 1", rf_starts - r0));
    check(sac_events - ev0 == 1 && last_fault_sa == 3011, $sformatf(
          "fault events %0d, expected 1 for SA 3011", sac_events - ev0));

    // Later packets drop while the earlier ones still wait for their commits
    check(line_of(3011) >= 0, "the line is kept for the packets in flight");
    for (int i = 5; i <= 6; i++) send(3011, 1000 + i);
    expect_jobs(3011, 1005, 2, KIND_DROP, RSN_SA_FAULTED, "packets behind the failed refetch");
    job_q.delete();
    foreach (held[i]) begin
      commit(held[i], 1, ok);
      check(!ok && cv_fault_q.size() > 0 && cv_fault_q[0], $sformatf(
            "commit %0d in flight refused as faulted", held[i].seq));
    end
    guard = 0;
    while (line_of(3011) >= 0 && guard++ < 200) @(posedge clk);
    check(line_of(3011) < 0, "the line is released once every packet has its disposition");
    send(3011, 1007);
    expect_jobs(3011, 1007, 1, KIND_DROP, RSN_SA_FAULTED, "packet after the dispositions");
    job_q.delete();

    // A new install fetches the SA again
    install(3011);
    send(3011, 1001);
    expect_jobs(3011, 1001, 1, KIND_PROCESS, 0, "packet after the install");
    commit(job_q.pop_front(), 1, ok);
    check(ok, "commit after the install accepted");
    check(sac_events - ev0 == 1, "no further event");
    finish_test("rf_fail_inflight", e);
  endtask

  task automatic test_rf_third();
    int e = errors;
    int ev0 = sac_events;
    int r0 = rf_starts;
    int u0 = unc_count;
    int lat_min0 = axi.lat_min;
    int lat_max0 = axi.lat_max;
    int b_max0 = axi.b_max;
    int sas[3] = '{3012, 3013, 3014};
    int processed[int];
    int faulted[int];
    int next_seq[int];
    $display("sac_ing: a third clean-line error refetches beside two others");
    axi.lat_min = 500;
    axi.lat_max = 500;
    axi.b_max = 1;
    foreach (sas[k]) install(sas[k]);
    axi.b_hold = 1;
    foreach (sas[k]) begin
      for (int i = 1; i <= 4; i++) send(sas[k], 1000 + i);
    end
    foreach (sas[k]) wait_leasing(sas[k]);
    foreach (sas[k]) begin
      if (line_of(sas[k]) >= 0) break_key(line_of(sas[k]));
      processed[sas[k]] = 0;
      faulted[sas[k]] = 0;
      next_seq[sas[k]] = 1001;
    end
    axi.b_hold = 0;
    wait_jobs(12, "jobs of the three SAs");

    // Every SA is refetched and keeps its numbers
    foreach (job_q[i]) begin
      job_t j = job_q[i];
      if (j.kind == KIND_PROCESS) begin
        check(j.seq == 64'(next_seq[j.sa]), $sformatf("SA %0d number %0d, expected %0d", j.sa,
                                                      j.seq, next_seq[j.sa]));
        next_seq[j.sa]++;
        processed[j.sa]++;
      end else begin
        check(0, $sformatf("SA %0d dropped with reason %02h", j.sa, j.rsn));
        faulted[j.sa]++;
      end
    end
    job_q.delete();
    foreach (sas[k]) begin
      check(processed[sas[k]] == 4, $sformatf("SA %0d: %0d of 4 processed", sas[k],
                                              processed[sas[k]]));
    end
    check(rf_starts - r0 == 3, $sformatf("refetches %0d, expected 3", rf_starts - r0));
    check(unc_count - u0 == 3, $sformatf("uncorrectable count %0d, expected 3", unc_count - u0));
    repeat (20) @(posedge clk);
    check(sac_events == ev0, $sformatf("fault events %0d, expected none", sac_events - ev0));
    axi.lat_min = lat_min0;
    axi.lat_max = lat_max0;
    axi.b_max = b_max0;
    finish_test("rf_third", e);
  endtask

  // Commit verdicts of the refetching line, by the cycle of its hold
  longint hold_at[int];
  longint accept_at[int];

  always @(posedge clk) begin
    if (vif.rst_n) begin
      if (u_dut.u_ctl.rf_hold_valid) hold_at[int'(u_dut.u_ctl.rf_hold_line)] = cycles;
      if (u_dut.u_ctl.seq_rel_valid && u_dut.u_ctl.seq_cv_ok) begin
        accept_at[int'(u_dut.u_ctl.seq_rel_line)] = cycles;
      end
    end
  end

  task automatic test_rf_commit_race();
    int e = errors;
    int spoiled = 0;
    int early = 0;
    int late = 0;
    $display("sac_ing: a commit accepted around the start of a refetch, swept by cycle");

    // Commit verdicts fall on the parity of the dispatch verdict, one cycle off the hold,
    // so the spoiled branch is kept for a change in the sequence unit's slots
    for (int delay = 0; delay < 24; delay++) begin
      int sa = 3020 + delay;
      int ev0 = sac_events;
      int r0 = rf_starts;
      int line;
      job_t first;
      job_t second;
      bit ok;
      bit ok_first;
      install(sa);
      send(sa, 1001);
      send(sa, 1002);
      expect_jobs(sa, 1001, 2, KIND_PROCESS, 0, "jobs in flight");
      first = job_q.pop_front();
      second = job_q.pop_front();
      line = line_of(sa);
      hold_at.delete(line);
      accept_at.delete(line);
      if (line >= 0) break_key(line);

      // Let the commit of the first job race the dispatch of the third
      send(sa, 1003);
      repeat (delay) @(posedge clk);
      commit(first, 1, ok_first);
      check(ok_first, $sformatf("delay %0d: the racing commit is accepted", delay));
      wait_jobs(1, "packet that found the error");
      if (rf_starts == r0) begin
        // Accepted first: the line was dirty at dispatch
        early++;
        check(!hold_at.exists(line), $sformatf("delay %0d: no hold without a refetch", delay));
        expect_jobs(sa, 1003, 1, KIND_DROP, RSN_SA_FAULTED, "error on a dirty line");
        job_q.delete();
        commit(second, 1, ok);
        check(!ok && cv_fault_q.size() > 0 && cv_fault_q[0], "the other commit is refused");
        check(sac_events - ev0 == 1 && last_fault_sa == sa, $sformatf(
              "delay %0d: one fault event", delay));
      end else if (accept_at.exists(line) && hold_at.exists(line) &&
                   accept_at[line] == hold_at[line]) begin
        // Accepted in the hold cycle: the refetch is spoiled
        spoiled++;
        expect_jobs(sa, 1003, 1, KIND_DROP, RSN_SA_FAULTED, "re-parked packet, refetch spoiled");
        job_q.delete();
        commit(second, 1, ok);
        check(!ok && cv_fault_q.size() > 0 && cv_fault_q[0], "the other commit is refused");
        repeat (20) @(posedge clk);
        check(sac_events - ev0 == 1 && last_fault_sa == sa, $sformatf(
              "delay %0d: one fault event for a spoiled refetch", delay));
      end else begin
        // Held past the hold cycle and made on the refetched state
        late++;
        check(accept_at.exists(line) && hold_at.exists(line) && accept_at[line] > hold_at[line],
              $sformatf("delay %0d: the commit is made after the hold", delay));
        expect_jobs(sa, 1003, 1, KIND_PROCESS, 0, "packet replayed after the refetch");
        commit(second, 1, ok);
        check(ok, "the other commit is accepted");
        commit(job_q.pop_front(), 1, ok);
        check(ok, "the replayed packet's commit is accepted");
        job_q.delete();
        check(sac_events == ev0, $sformatf("delay %0d: no fault event", delay));
      end
    end
    $display("sac_ing: %0d accepted before the start, %0d in the hold cycle, %0d after", early,
             spoiled, late);
    check(early > 0 && late > 0, "the sweep covers both sides of the hold cycle");
    finish_test("rf_commit_race", e);
  endtask

  // Snapshot failures and snapshot writes, by SA
  int snap_fails[int];
  int snap_writes[int];

  always @(posedge clk) begin
    if (vif.rst_n) begin
      if (u_dut.seq_snap_fail) begin
        snap_fails[int'(u_dut.seq_snap_sa)] = snap_fails[int'(u_dut.seq_snap_sa)] + 1;
      end
      if (u_dut.seq_wr_valid && u_dut.seq_wr_ready && u_dut.seq_wr_kind != 2'd0) begin
        snap_writes[int'(u_dut.seq_wr_sa)] = snap_writes[int'(u_dut.seq_wr_sa)] + 1;
      end
    end
  end

  // Write an ingress context with CHECKED_OUT set and install it
  task automatic install_checked_out(int sa);
    SaCtx c = new(sa);
    bit [7:0] status;
    c.flags[FLG_INGRESS] = 1;
    c.flags[FLG_ESN] = 0;
    c.flags[FLG_CBC] = 0;
    c.flags[FLG_TUNNEL] = 1;
    c.seq = 64'd1000;
    c.state = 32'd1;
    host.put_ctx(sa, c);
    model.ctx[sa] = c;
    command(CMD_INSTALL, sa, status);
    check(status == 0, $sformatf("install of SA %0d status %02h", sa, status));
  endtask

  // Wait until the SA's packet has reached lookup and the line is allocated
  task automatic wait_cached(int sa);
    int guard = 0;
    while (line_of(sa) < 0 && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 2000, $sformatf("SA %0d is fetched", sa));
  endtask

  task automatic test_checked_out_flush();
    int e = errors;
    int u0 = unc_count;
    int ev0 = sac_events;
    int lat_min0 = axi.lat_min;
    int lat_max0 = axi.lat_max;
    int snapped = 0;
    int count = 0;
    bit [7:0] status;
    $display("sac_ing: a flush of a line whose fetch found CHECKED_OUT set, swept by cycle");
    axi.lat_min = 40;
    axi.lat_max = 40;
    for (int d = 0; d <= 120; d += 2) begin
      int sa = 3300 + d / 2;
      int u1 = unc_count;
      install_checked_out(sa);
      send(sa, 1001);
      wait_cached(sa);
      repeat (d) @(posedge clk);
      command(CMD_FLUSH, sa, status);
      expect_jobs(sa, 1001, 1, KIND_DROP, RSN_SA_FAULTED, $sformatf("delay %0d packet", d));
      job_q.delete();
      repeat (20) @(posedge clk);
      check(status == 8'h04, $sformatf("delay %0d: flush status %02h, expected 04", d, status));
      check(!snap_writes.exists(sa), $sformatf("delay %0d: %0d snapshot writes, expected none", d,
                                              snap_writes.exists(sa) ? snap_writes[sa] : 0));
      check(unc_count == u1, $sformatf("delay %0d: uncorrectable count %0d, expected 0", d,
                                       unc_count - u1));
      if (snap_fails.exists(sa)) snapped++;
      count++;
    end
    $display("sac_ing: %0d of %0d flushes took a snapshot that failed", snapped, count);
    check(snapped > 0, "the sweep reaches a flush snapshot of the faulted line");
    check(unc_count == u0, $sformatf("uncorrectable count %0d, expected 0", unc_count - u0));
    check(sac_events - ev0 == count, $sformatf("fault events %0d, expected %0d",
                                               sac_events - ev0, count));
    axi.lat_min = lat_min0;
    axi.lat_max = lat_max0;
    finish_test("checked_out_flush", e);
  endtask

  // Fill the set of a line whose fetch found CHECKED_OUT set with four other SAs
  task automatic test_checked_out_evict();
    int e = errors;
    int u0 = unc_count;
    int lat_min0 = axi.lat_min;
    int lat_max0 = axi.lat_max;
    int snapped = 0;
    bit ok;
    $display("sac_ing: an eviction of a line whose fetch found CHECKED_OUT set, swept by cycle");
    axi.lat_min = 40;
    axi.lat_max = 40;
    for (int d = 0; d <= 100; d += 4) begin
      int set = 20 + d / 4;
      int sa = 2 * 64 + set;
      int u1 = unc_count;
      install_checked_out(sa);
      for (int k = 0; k < 4; k++) install((3 + k) * 64 + set);
      send(sa, 1001);
      wait_cached(sa);
      repeat (d) @(posedge clk);
      for (int k = 0; k < 4; k++) send((3 + k) * 64 + set, 1001);
      wait_jobs(5, $sformatf("delay %0d jobs", d));
      foreach (job_q[i]) begin
        job_t j = job_q[i];
        if (j.sa == sa) begin
          check(j.kind == KIND_DROP && j.rsn == RSN_SA_FAULTED, $sformatf(
                "delay %0d: SA %0d kind %0d reason %02h", d, j.sa, j.kind, j.rsn));
        end else begin
          check(j.kind == KIND_PROCESS, $sformatf("delay %0d: SA %0d kind %0d reason %02h", d,
                                                  j.sa, j.kind, j.rsn));
          commit(j, 1, ok);
        end
      end
      job_q.delete();
      repeat (20) @(posedge clk);
      check(line_of(sa) < 0, $sformatf("delay %0d: the faulted line has left the cache", d));
      check(!snap_writes.exists(sa), $sformatf("delay %0d: %0d snapshot writes, expected none", d,
                                              snap_writes.exists(sa) ? snap_writes[sa] : 0));
      check(unc_count == u1, $sformatf("delay %0d: uncorrectable count %0d, expected 0", d,
                                       unc_count - u1));
      if (snap_fails.exists(sa)) snapped++;
    end
    $display("sac_ing: %0d evictions took a snapshot that failed", snapped);
    check(unc_count == u0, $sformatf("uncorrectable count %0d, expected 0", unc_count - u0));
    axi.lat_min = lat_min0;
    axi.lat_max = lat_max0;
    finish_test("checked_out_evict", e);
  endtask

  // A flush whose own read of the window is uncorrectable
  task automatic test_snap_unc();
    int e = errors;
    int u0 = unc_count;
    int sa = 3500;
    bit ok;
    bit [7:0] status;
    $display("sac_ing: a flush snapshot that reads an uncorrectable window word");
    install(sa);
    send(sa, 1001);
    expect_jobs(sa, 1001, 1, KIND_PROCESS, 0, "packet before the flush");
    commit(job_q.pop_front(), 1, ok);
    check(ok, "commit accepted");
    repeat (50) @(posedge clk);
    check(line_of(sa) >= 0, "the line is cached");
    if (line_of(sa) >= 0) break_window(line_of(sa));
    command(CMD_FLUSH, sa, status);
    repeat (20) @(posedge clk);
    check(status == 8'h04, $sformatf("flush status %02h, expected 04", status));
    check(snap_fails.exists(sa), "the snapshot fails");
    check(!snap_writes.exists(sa), "no snapshot write");
    check(unc_count - u0 == 1, $sformatf("uncorrectable count %0d, expected 1", unc_count - u0));
    finish_test("snap_unc", e);
  endtask

  // Record the kind of every write address raised
  always @(posedge clk) begin
    if (axi != null && vif.rst_n && u_dut.u_mem.mem_aw_load) begin
      axi.aw_kind_q.push_back(int'(u_dut.u_mem.mem_wb_kind[u_dut.u_mem.mem_wb_aw]));
    end
  end

  function automatic bit [1535:0] host_mut(int sa);
    bit [1535:0] m;
    for (int k = 0; k < 6; k++) m[256*k+:256] = host.get(sa * 16 + 6 + k);
    return m;
  endfunction

  // Commit the jobs of other SAs and check that those of the faulted SA drop
  task automatic settle_jobs(int sa, string what);
    bit ok;
    job_t jobs[$] = job_q;
    job_q.delete();
    foreach (jobs[i]) begin
      job_t j = jobs[i];
      if (j.sa == sa) begin
        check(j.kind == KIND_DROP && j.rsn == RSN_SA_FAULTED, $sformatf(
              "%s: SA %0d kind %0d reason %02h, expected a 0x09 drop", what, j.sa, j.kind, j.rsn));
      end else begin
        check(j.kind == KIND_PROCESS, $sformatf("%s: SA %0d kind %0d reason %02h", what, j.sa,
                                                j.kind, j.rsn));
        if (j.kind == KIND_PROCESS) commit(j, 1, ok);
      end
    end
  endtask

  // Commit packets of an SA, then fail the B response of its flush write
  task automatic flush_fail_ing(int sa, string name, output bit [1535:0] mut0, output int ev0);
    bit ok;
    bit [7:0] status;
    int berr0;
    install(sa);
    for (int i = 1; i <= 3; i++) send(sa, 1000 + i);
    expect_jobs(sa, 1001, 3, KIND_PROCESS, 0, {name, " first jobs"});
    while (job_q.size() > 0) begin
      commit(job_q.pop_front(), 1, ok);
      check(ok, $sformatf("%s: commit accepted", name));
    end
    repeat (50) @(posedge clk);
    check(line_of(sa) >= 0 && u_dut.u_ctl.ln_dirty[line_of(sa)], $sformatf(
          "%s: the line of SA %0d is dirty", name, sa));
    check(host.state(sa)[0] == 1 && host.seq(sa) == 1000, $sformatf(
          "%s: the fetch left SEQ 1000 with CHECKED_OUT set", name));
    mut0 = host_mut(sa);

    $display("sac_ing: %s: flush of SA %0d answered with SLVERR", name, sa);
    ev0 = sac_events;
    berr0 = axi.b_error_count.exists(sa) ? axi.b_error_count[sa] : 0;
    axi.write_error[sa] = 1;
    command(CMD_FLUSH, sa, status);
    check(status == 8'h04, $sformatf("%s: flush status %02h, expected 04", name, status));
    check(axi.b_error_count[sa] == berr0 + 1, $sformatf("%s: the flush write failed", name));
    repeat (20) @(posedge clk);
    check(sac_events - ev0 == 1 && last_fault_sa == sa, $sformatf(
          "%s: fault events %0d, expected 1 for SA %0d", name, sac_events - ev0, sa));
    send(sa, 1004);
    expect_jobs(sa, 1004, 1, KIND_DROP, RSN_SA_FAULTED, {name, " packet after the fault"});
    job_q.delete();
  endtask

  // Check that the faulted SA was not written and left the cache
  task automatic check_unwritten(int sa, bit [1535:0] mut0, string name);
    int late = axi.late.exists(sa) ? axi.late[sa] : 0;
    check(late == 0, $sformatf("%s: %0d writes of SA %0d raised after its failing B, the first after %0d cycles",
                               name, late, sa, axi.late_cycle.exists(sa) ? axi.late_cycle[sa] : 0));
    check(host_mut(sa) == mut0, $sformatf(
          "%s: host memory of SA %0d changed, SEQ %0d CHECKED_OUT %0d", name, sa, host.seq(sa),
          host.state(sa)[0]));
    check(line_of(sa) < 0, $sformatf("%s: the faulted line of SA %0d left the cache", name, sa));
  endtask

  task automatic test_flush_fail_evict_ing();
    int e = errors;
    int sa = 3506;
    int ev0;
    bit [1535:0] mut0;
    $display("sac_ing: a failed flush write, then evictions in the set");
    for (int k = 1; k <= 4; k++) install(sa + 64 * k);
    flush_fail_ing(sa, "flush_fail_evict_ing", mut0, ev0);
    $display("sac_ing: flush_fail_evict_ing: packets of four other SAs of the set");
    for (int round = 0; round < 3; round++) begin
      for (int k = 1; k <= 4; k++) begin
        for (int i = 0; i < 3; i++) send(sa + 64 * k, 1001 + 3 * round + i);
      end
      wait_jobs(12, "flush_fail_evict_ing set pressed");
      settle_jobs(sa, "flush_fail_evict_ing");
    end
    repeat (300) @(posedge clk);
    check_unwritten(sa, mut0, "flush_fail_evict_ing");
    check(sac_events - ev0 == 1, "flush_fail_evict_ing: no further fault event");
    finish_test("flush_fail_evict_ing", e);
  endtask

  task automatic test_flush_fail_uninstall_ing();
    int e = errors;
    int sa = 3507;
    int ev0;
    bit [7:0] status;
    bit [1535:0] mut0;
    $display("sac_ing: a failed flush write, then an uninstall");
    flush_fail_ing(sa, "flush_fail_uninstall_ing", mut0, ev0);
    command(CMD_UNINSTALL, sa, status);
    check(status == 8'h00, $sformatf("flush_fail_uninstall_ing: uninstall status %02h, expected 00",
                                     status));
    repeat (300) @(posedge clk);
    check_unwritten(sa, mut0, "flush_fail_uninstall_ing");
    check(sac_events - ev0 == 1, "flush_fail_uninstall_ing: no further fault event");
    finish_test("flush_fail_uninstall_ing", e);
  endtask

  // Main sequence
  initial begin
    host = new();
    host.lease_step = 65536;
    model = new(host);
    model.ingress = 1;
    axi = new(vif, host, model);
    vif.rst_n = 1;
    vif.evt_ctx_base = CTX_BASE;
    vif.evt_cmd_valid = 0;
    vif.evt_cmd_op = 0;
    vif.evt_cmd_sa = 0;
    vif.evt_cmd_tag = 0;
    vif.frm_cm_valid = 0;
    vif.frm_cm_commit = 0;
    vif.frm_cm_line = 0;
    vif.frm_cm_sa = 0;
    vif.frm_cm_seq = 0;
    vif.frm_cm_len = 0;
    fork
      axi.run();
    join_none

    #1 vif.rst_n = 0;
    repeat (5) @(posedge clk);
    vif.rst_n <= 1;
    @(posedge clk);

    // Run one test on its own when asked
    if ($value$plusargs("ONLY=%s", only)) begin
      case (only)
        "snap_unc": test_snap_unc();
        "flush_fail_evict_ing": test_flush_fail_evict_ing();
        "flush_fail_uninstall_ing": test_flush_fail_uninstall_ing();
        default: $display("sac_ing: no test %s", only);
      endcase
      if (errors != 0 && failed_tests == 0) failed_tests = 1;
      $display("sac_ing: %0d passed, %0d failed", passed_tests, failed_tests);
      $finish;
    end

    test_dispatch();
    test_cbc();
    test_inflight();
    test_commit_clean();
    test_commit_dirty();
    test_dispatch_dirty();
    test_checked_out();
    test_rf_read_error();
    test_rf_fail_inflight();
    test_rf_third();
    test_rf_commit_race();
    test_checked_out_flush();
    test_checked_out_evict();
    test_snap_unc();
    test_flush_fail_evict_ing();
    test_flush_fail_uninstall_ing();

    if (errors != 0 && failed_tests == 0) failed_tests = 1;
    $display("sac_ing: %0d passed, %0d failed", passed_tests, failed_tests);
    $finish;
  end

  // Watchdog
  initial begin
    #5_000_000;
    $display("sac_ing: watchdog expired");
    $display("sac_ing: %0d passed, %0d failed", passed_tests, failed_tests + 1);
    $finish;
  end

endmodule
