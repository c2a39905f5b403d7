// Ingress sequence unit testbench

module tb_seq_ing;

  timeunit 1ns; timeprecision 1ps;

  parameter int WIN = 1024;

  localparam int LINES = 256;
  localparam int USED = 8;
  localparam int ST_WORDS = 4;
  localparam int WIN_WORDS = (WIN + 63) / 64;
  localparam int ECC_W = 72;
  localparam bit [1:0] OP_PKT = 2'd0;
  localparam bit [1:0] OP_FILL = 2'd1;
  localparam bit [1:0] OP_SNAP = 2'd2;
  localparam bit [1:0] OP_FLUSH = 2'd3;
  localparam bit [1:0] WR_LEASE = 2'd0;
  localparam bit [1:0] WR_EVICT = 2'd1;
  localparam bit [1:0] WR_FLUSH = 2'd2;
  localparam bit [7:0] RSN_HARD = 8'h0B;
  localparam bit [7:0] RSN_REPLAY = 8'h0C;
  localparam bit [7:0] RSN_BELOW = 8'h0D;
  localparam bit [7:0] EVT_SOFT = 8'h01;
  localparam bit [7:0] EVT_HARD = 8'h02;

  // Expected packet verdict
  typedef struct {
    int cyc;
    bit skip;
    bit fault;
    bit unc;
    bit drop;
    bit [7:0] rsn;
    bit check_seq;
    bit [63:0] seq;
  } res_t;

  // Commit request, as the back editor issues it
  typedef struct {
    int line;
    bit commit;
    bit [63:0] n;
    bit [13:0] len;
    int ready;
  } cm_t;

  // Expected commit verdict, with the line state after it and before it. A
  // verdict of a commit done again after a refetch has no fixed cycle.
  typedef struct {
    int cyc;
    bit exact;
    int line;
    bit ok;
    bit fault;
    bit unc;
    bit check;
    bit [63:0] top;
    bit [1023:0] win;
    bit [63:0] bytes;
    bit [63:0] pkts;
    cm_t cm;
    bit applied;
    bit soft_pushed;
    bit prev_soft;
    bit [63:0] prev_top;
    bit [1023:0] prev_win;
    bit [63:0] prev_bytes;
    bit [63:0] prev_pkts;
  } cv_t;

  // Expected state write
  typedef struct {
    bit [11:0] sa;
    bit [7:0] line;
    bit [1:0] kind;
    bit [287:0] mut;
    bit [1023:0] win;
  } wr_t;

  // Operation toward the unit, as the cache control issues it
  typedef struct {
    bit [1:0] op;
    int line;
    bit [31:0] s;
    bit skip;
    bit icv_ok;
    bit [13:0] len;
    bit [287:0] mut;
    bit [1023:0] win;
  } op_t;

  // Context facts on their way to stage 3
  typedef struct {
    bit skip;
    bit esn;
    bit [255:0] lim;
  } fact_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Unit ports
  logic          ctl_sq_valid = 1'b0;
  logic          seq_sq_ready;
  logic [   1:0] ctl_sq_op = '0;
  logic [   7:0] ctl_sq_line = '0;
  logic [  11:0] ctl_sq_sa = '0;
  logic [  13:0] ctl_sq_len = '0;
  logic [ 511:0] ctl_sq_mut = '0;
  logic [  31:0] ctl_sq_seq_lo = '0;
  logic [1023:0] ctl_sq_win = '0;
  logic          ctl_sq_skip_s3 = 1'b0;
  logic          ctl_sq_esn_s3 = 1'b0;
  logic [ 255:0] ctl_sq_lim_s3 = '0;
  logic [  23:0] ctl_sq_qline = '0;
  logic [   2:0] seq_sq_blocked;
  logic          seq_res_valid;
  logic          seq_res_skip;
  logic          seq_res_drop;
  logic [   7:0] seq_res_rsn;
  logic          seq_res_fault;
  logic          seq_res_unc;
  logic [  63:0] seq_res_seq;
  logic          seq_snap_fail;
  logic          seq_snap_unc;
  logic [  11:0] seq_snap_sa;
  logic          seq_wr_valid;
  logic          mem_wr_ready = 1'b0;
  logic [  11:0] seq_wr_sa;
  logic [   7:0] seq_wr_line;
  logic [   1:0] seq_wr_kind;
  logic [ 511:0] seq_wr_mut;
  logic [1023:0] seq_wr_win;
  logic          seq_renew_valid;
  logic [   7:0] seq_renew_line;
  logic          mem_wd_valid = 1'b0;
  logic [   7:0] mem_wd_line = '0;
  logic [   1:0] mem_wd_kind = '0;
  logic          mem_wd_err = 1'b0;
  logic          frm_cm_valid = 1'b0;
  logic          seq_cm_ready;
  logic          frm_cm_commit = 1'b0;
  logic [   7:0] frm_cm_line = '0;
  logic [  11:0] frm_cm_sa = '0;
  logic [  63:0] frm_cm_seq = '0;
  logic [  13:0] frm_cm_len = '0;
  logic          seq_cv_valid;
  logic          seq_cv_ok;
  logic          seq_cv_fault;
  logic          seq_rel_valid;
  logic [   7:0] seq_rel_line;
  logic          seq_evt_valid;
  logic [  63:0] seq_evt_data;
  logic          seq_ecc_corr;
  logic          rf_hold_valid = 1'b0;
  logic [   7:0] rf_hold_line = '0;
  logic          rf_fault_valid = 1'b0;
  logic [   7:0] rf_fault_line = '0;
  logic          seq_cm_unc_valid;
  logic [   7:0] seq_cm_unc_line;

  sk_seq_ing #(
      .DIRECTION(1),
      .WIN_SIZE (WIN)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_sq_valid    (ctl_sq_valid),
      .seq_sq_ready    (seq_sq_ready),
      .ctl_sq_op       (ctl_sq_op),
      .ctl_sq_line     (ctl_sq_line),
      .ctl_sq_sa       (ctl_sq_sa),
      .ctl_sq_len      (ctl_sq_len),
      .ctl_sq_mut      (ctl_sq_mut),
      .ctl_sq_win      (ctl_sq_win),
      .ctl_sq_seq_lo   (ctl_sq_seq_lo),
      .ctl_sq_skip_s3  (ctl_sq_skip_s3),
      .ctl_sq_esn_s3   (ctl_sq_esn_s3),
      .ctl_sq_lim_s3   (ctl_sq_lim_s3),
      .ctl_sq_qline    (ctl_sq_qline),
      .seq_sq_blocked  (seq_sq_blocked),
      .seq_res_valid   (seq_res_valid),
      .seq_res_skip    (seq_res_skip),
      .seq_res_drop    (seq_res_drop),
      .seq_res_rsn     (seq_res_rsn),
      .seq_res_fault   (seq_res_fault),
      .seq_res_unc     (seq_res_unc),
      .seq_res_seq     (seq_res_seq),
      .seq_snap_fail   (seq_snap_fail),
      .seq_snap_unc    (seq_snap_unc),
      .seq_snap_sa     (seq_snap_sa),
      .seq_wr_valid    (seq_wr_valid),
      .mem_wr_ready    (mem_wr_ready),
      .seq_wr_sa       (seq_wr_sa),
      .seq_wr_line     (seq_wr_line),
      .seq_wr_kind     (seq_wr_kind),
      .seq_wr_mut      (seq_wr_mut),
      .seq_wr_win      (seq_wr_win),
      .seq_renew_valid (seq_renew_valid),
      .seq_renew_line  (seq_renew_line),
      .mem_wd_valid    (mem_wd_valid),
      .mem_wd_line     (mem_wd_line),
      .mem_wd_kind     (mem_wd_kind),
      .mem_wd_err      (mem_wd_err),
      .frm_cm_valid    (frm_cm_valid),
      .seq_cm_ready    (seq_cm_ready),
      .frm_cm_commit   (frm_cm_commit),
      .frm_cm_line     (frm_cm_line),
      .frm_cm_sa       (frm_cm_sa),
      .frm_cm_seq      (frm_cm_seq),
      .frm_cm_len      (frm_cm_len),
      .seq_cv_valid    (seq_cv_valid),
      .seq_cv_ok       (seq_cv_ok),
      .seq_cv_fault    (seq_cv_fault),
      .seq_rel_valid   (seq_rel_valid),
      .seq_rel_line    (seq_rel_line),
      .rf_hold_valid   (rf_hold_valid),
      .rf_hold_line    (rf_hold_line),
      .rf_fault_valid  (rf_fault_valid),
      .rf_fault_line   (rf_fault_line),
      .seq_cm_unc_valid(seq_cm_unc_valid),
      .seq_cm_unc_line (seq_cm_unc_line),
      .seq_evt_valid   (seq_evt_valid),
      .seq_evt_data    (seq_evt_data),
      .seq_ecc_corr    (seq_ecc_corr)
  );

  // Reference state per line, written from the interface specification
  bit             m_filled        [LINES];
  bit    [  11:0] m_sa            [LINES];
  bit             m_esn           [LINES];
  bit    [  63:0] m_top           [LINES];
  bit    [  63:0] m_lease         [LINES];
  bit    [  63:0] m_bytes         [LINES];
  bit    [  63:0] m_pkts          [LINES];
  bit    [1023:0] m_win           [LINES];
  bit             m_soft          [LINES];
  bit             m_hard          [LINES];
  bit             m_poison        [LINES];
  bit    [  63:0] m_soft_b        [LINES];
  bit    [  63:0] m_hard_b        [LINES];
  bit    [  63:0] m_soft_p        [LINES];
  bit    [  63:0] m_hard_p        [LINES];
  bit             m_ram_bad       [LINES];
  bit             m_row_bad       [LINES];
  bit             m_lim_bad       [LINES];
  bit             m_lim_valid     [LINES];
  bit             m_held          [LINES];
  bit             m_frozen        [LINES];
  bit             m_ecc_busy      [LINES];
  int             m_pending       [LINES];
  int             m_last          [LINES];
  bit    [  31:0] m_recent        [LINES] [$];

  // Expectations and stimulus queues
  res_t           res_q           [    $];
  cv_t            cv_q            [    $];
  wr_t            wr_q            [    $];
  bit    [  63:0] evt_q           [    $];
  bit    [  11:0] fail_q          [    $];
  bit             fail_unc_q      [    $];
  op_t            op_q            [    $];
  cm_t            cm_q            [    $];
  cm_t            retry_q         [    $];
  fact_t          fact_pipe       [    3];
  op_t            cur_op;
  cm_t            cur_cm;
  bit             op_acc;
  bit             cm_acc;
  int             snap_after = -1;
  bit             snap_now;
  int             hold_armed = -1;
  bit             hold_on_take;

  // Counters
  int             cycle;
  int             errors;
  int             passed;
  int             failed;
  int             op_rate = 70;
  int             cm_rate = 70;
  int             wr_rate = 80;
  int             cm_lat = 12;
  int             ecc_expect;
  int             ecc_seen;
  int             snap_unc_seen;
  int             ops_taken;
  int             cms_taken;
  int             pkts_checked;
  int             commits_ok;
  int             commits_refused;
  int             commits_retried;
  int             unc_seen;
  bit             quiet_mem;

  // Cover points inside the unit
  localparam int COV_N = 15;
  int cov[COV_N];
  string cov_name[COV_N] = '{
      "packet behind a commit of its line",
      "packet behind an advancing commit",
      "forward from the newest write",
      "forward from the second write",
      "forward from the third write",
      "read of a row being written",
      "scrub",
      "ESN high half plus one",
      "ESN high half minus one",
      "window cleared by a far move",
      "commit across a high-half boundary",
      "commit taken back at stage 4 or 5",
      "commit taken back before stage 4",
      "commit-time uncorrectable error",
      "request issued from the commit queue"
  };

  function automatic bit [1023:0] win_mask();
    win_mask = '0;
    for (int j = 0; j < WIN; j++) begin
      win_mask[j] = 1'b1;
    end
  endfunction

  function automatic void error(string what);
    errors++;
    if (errors <= 20) begin
      $display("seqing: ERROR at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Pre-check a packet against the hard limits, then infer its number as in
  // RFC 4303 Appendix A and place it against the window
  function automatic void model_check(input int l, input bit [31:0] s, input bit skip,
                                      output res_t r, output bit pass);
    bit [63:0] top;
    bit [31:0] tl;
    bit [31:0] th;
    bit [31:0] edge_lo;
    longint hi;
    bit [63:0] n;
    bit below;
    r = '{default: '0};
    pass = 1'b0;
    // An unreadable row refuses the packet and leaves the line as it is
    r.skip = skip;
    r.fault = m_poison[l] || m_ram_bad[l];
    r.unc = m_ram_bad[l] && !m_poison[l];
    if (!skip) begin
      if (!m_lim_valid[l]) m_lim_bad[l] = 1'b0;
      m_lim_valid[l] = 1'b1;
    end
    if (skip || r.fault) begin
      return;
    end
    if ((m_hard_b[l] != 0 && m_bytes[l] >= m_hard_b[l]) ||
        (m_hard_p[l] != 0 && m_pkts[l] >= m_hard_p[l])) begin
      r.drop = 1'b1;
      r.rsn  = RSN_HARD;
      if (!m_hard[l]) begin
        evt_q.push_back({EVT_HARD, 4'd0, m_sa[l], 40'd0});
        m_hard[l] = 1'b1;
      end
      return;
    end
    top = m_top[l];
    tl = top[31:0];
    th = top[63:32];
    below = 1'b0;
    if (m_esn[l]) begin
      edge_lo = tl - 32'(WIN - 1);
      if (tl >= 32'(WIN - 1)) begin
        hi = (s >= edge_lo) ? longint'(th) : longint'(th) + 1;
      end else begin
        hi = (s >= edge_lo) ? longint'(th) - 1 : longint'(th);
      end
      if (hi < 0 || hi > longint'(32'hFFFF_FFFF)) begin
        below = 1'b1;
      end
      n = {hi[31:0], s};
    end else begin
      n = {32'd0, s};
    end
    r.check_seq = 1'b1;
    r.seq = n;
    if (below || n == 0) begin
      r.drop = 1'b1;
      r.rsn  = RSN_BELOW;
    end else if (n > top) begin
      pass = 1'b1;
    end else if (top - n >= 64'(WIN)) begin
      r.drop = 1'b1;
      r.rsn  = RSN_BELOW;
    end else if (m_win[l][top-n]) begin
      r.drop = 1'b1;
      r.rsn  = RSN_REPLAY;
    end else begin
      pass = 1'b1;
    end
  endfunction

  // Recheck a commit, set its bit, move the window and count. Soft limits
  // that cannot be read are skipped and written again by the next packet.
  function automatic bit model_commit(input int l, input bit [63:0] n, input bit [13:0] len,
                                      output bit soft_pushed);
    bit [63:0] top;
    bit [63:0] gap;
    bit lim_unreadable = m_lim_bad[l];
    soft_pushed = 1'b0;
    if (lim_unreadable) begin
      m_lim_valid[l] = 1'b0;
    end
    if (m_poison[l] || n == 0) begin
      return 1'b0;
    end
    top = m_top[l];
    if (n > top) begin
      gap = n - top;
      m_win[l] = (gap >= 64'(WIN)) ? '0 : (m_win[l] << gap);
      m_win[l][0] = 1'b1;
      m_top[l] = n;
    end else begin
      gap = top - n;
      if (gap >= 64'(WIN) || m_win[l][gap]) begin
        return 1'b0;
      end
      m_win[l][gap] = 1'b1;
    end
    m_win[l] &= win_mask();
    m_bytes[l] += 64'(len);
    m_pkts[l] += 64'd1;
    if (!lim_unreadable && !m_soft[l] && ((m_soft_b[l] != 0 && m_bytes[l] >= m_soft_b[l]) ||
                                          (m_soft_p[l] != 0 && m_pkts[l] >= m_soft_p[l]))) begin
      evt_q.push_back({EVT_SOFT, 4'd0, m_sa[l], 40'd0});
      m_soft[l]   = 1'b1;
      soft_pushed = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic bit [287:0] state_image(input int l, input bit checked_out);
    state_image = {
      29'd0, m_hard[l], m_soft[l], checked_out, m_pkts[l], m_bytes[l], m_lease[l], m_top[l]
    };
  endfunction

  // Fill from a context image. A refetch in place of a held line ignores
  // CHECKED_OUT, writes nothing back and lets the held commits go again.
  function automatic void model_fill(input op_t o);
    int  l = o.line;
    bit  refetch = m_held[l];
    wr_t w;
    m_filled[l] = 1'b1;
    m_top[l] = o.mut[63:0];
    m_lease[l] = o.mut[127:64];
    m_bytes[l] = o.mut[191:128];
    m_pkts[l] = o.mut[255:192];
    m_soft[l] = o.mut[257];
    m_hard[l] = o.mut[258];
    m_poison[l] = o.mut[256] && !refetch;
    m_win[l] = o.win & win_mask();
    m_ram_bad[l] = 1'b0;
    m_row_bad[l] = 1'b0;
    m_lim_valid[l] = 1'b0;
    m_held[l] = 1'b0;
    if (refetch) begin
      apply_retries();
      return;
    end
    w.sa   = m_sa[l];
    w.line = 8'(l);
    w.kind = WR_LEASE;
    w.mut  = state_image(l, 1'b1);
    w.win  = '0;
    wr_q.push_back(w);
  endfunction

  // Snapshot for a write-back
  function automatic void model_snap(input int l, input bit flush);
    wr_t w;
    if (m_ram_bad[l]) begin
      m_poison[l]  = 1'b1;
      m_ram_bad[l] = 1'b0;
    end
    // The snapshot fails on a faulted line and counts an ECC error only when its
    // own read finds the stored row uncorrectable
    if (m_poison[l]) begin
      fail_q.push_back(m_sa[l]);
      fail_unc_q.push_back(m_row_bad[l]);
      return;
    end
    w.sa   = m_sa[l];
    w.line = 8'(l);
    w.kind = flush ? WR_FLUSH : WR_EVICT;
    w.mut  = state_image(l, flush);
    w.win  = m_win[l];
    wr_q.push_back(w);
  endfunction

  // Read a line's rows out of the RAM models, stored form rotated to host form
  function automatic void ram_peek(input int l, output bit [63:0] top, output bit [63:0] bytes,
                                   output bit [63:0] pkts, output bit [1023:0] host);
    bit [ST_WORDS*ECC_W-1:0] st_row;
    bit [WIN_WORDS*ECC_W-1:0] win_row;
    bit [WIN_WORDS*64-1:0] stored;
    st_row = u_dut.u_state_ram.mem[l];
    win_row = u_dut.u_win_ram.mem[l];
    top = st_row[0*ECC_W+:64];
    bytes = st_row[2*ECC_W+:64];
    pkts = st_row[3*ECC_W+:64];
    for (int w = 0; w < WIN_WORDS; w++) begin
      stored[64*w+:64] = win_row[ECC_W*w+:64];
    end
    host = '0;
    for (int j = 0; j < WIN; j++) begin
      host[j] = stored[(top-64'(j))%64'(WIN)];
    end
  endfunction

  // Apply an accepted operation to the model
  task automatic accept_op(input op_t o);
    res_t  r;
    bit    pass;
    cm_t   c;
    fact_t f;
    int    l = o.line;
    ops_taken++;
    m_last[l] = cycle;
    f.skip = o.skip;
    f.esn = m_esn[l];
    f.lim = {m_hard_p[l], m_soft_p[l], m_hard_b[l], m_soft_b[l]};
    // A context that failed its read has limits that mean nothing
    if (o.skip) begin
      for (int w = 0; w < 8; w++) f.lim[32*w+:32] = $urandom();
    end
    fact_pipe[0] = f;
    case (o.op)
      OP_FILL: model_fill(o);
      OP_SNAP: model_snap(l, 1'b0);
      OP_FLUSH: model_snap(l, 1'b1);
      default: begin
        model_check(l, o.s, o.skip, r, pass);
        r.cyc = cycle + 5;
        res_q.push_back(r);
        if (pass) begin
          c.line = l;
          c.commit = o.icv_ok;
          c.n = r.seq;
          c.len = o.len;
          c.ready = cycle + 6 + $urandom_range(cm_lat);
          cm_q.push_back(c);
          m_pending[l]++;
        end
      end
    endcase
  endtask

  // Apply a commit request to the model in order. A commit that will read an
  // uncorrectable row is not applied and expects to be taken back.
  function automatic void apply_cm(input cm_t c, input bit exact);
    cv_t v = '{default: '0};
    int  l = c.line;
    m_last[l] = cycle;
    v.cyc = cycle + 6;
    v.exact = exact;
    v.line = l;
    v.cm = c;
    if (c.commit && m_ram_bad[l] && !m_poison[l]) begin
      v.unc = 1'b1;
      cv_q.push_back(v);
      return;
    end
    v.applied = 1'b1;
    v.prev_soft = m_soft[l];
    v.prev_top = m_top[l];
    v.prev_win = m_win[l];
    v.prev_bytes = m_bytes[l];
    v.prev_pkts = m_pkts[l];
    v.fault = c.commit && m_poison[l];
    v.ok = c.commit ? model_commit(l, c.n, c.len, v.soft_pushed) : 1'b0;
    v.check = !m_poison[l] && !m_ecc_busy[l];
    v.top = m_top[l];
    v.win = m_win[l];
    v.bytes = m_bytes[l];
    v.pkts = m_pkts[l];
    cv_q.push_back(v);
  endfunction

  // Take back the pending commits from position first on, youngest first
  function automatic void take_back(input int first);
    for (int j = cv_q.size() - 1; j >= first; j--) begin
      cv_t v = cv_q[j];
      if (v.applied) begin
        m_top[v.line]   = v.prev_top;
        m_win[v.line]   = v.prev_win;
        m_bytes[v.line] = v.prev_bytes;
        m_pkts[v.line]  = v.prev_pkts;
        m_soft[v.line]  = v.prev_soft;
        if (v.soft_pushed) void'(evt_q.pop_back());
      end
      retry_q.push_front(v.cm);
      commits_retried++;
    end
    while (cv_q.size() > first) void'(cv_q.pop_back());
  endfunction

  // Apply taken-back commits in order while the oldest one's line is free
  function automatic void apply_retries();
    while (retry_q.size() != 0 && !m_held[retry_q[0].line]) begin
      apply_cm(retry_q.pop_front(), 1'b0);
    end
  endfunction

  // Apply an accepted commit request to the model
  task automatic accept_cm(input cm_t c);
    cms_taken++;
    if (m_held[c.line]) begin
      error($sformatf("a commit of held line %0d was taken", c.line));
    end
    if (retry_q.size() != 0) begin
      error("a commit was taken ahead of commits waiting to go again");
    end
    apply_cm(c, 1'b1);
  endtask

  // Check outputs and apply acceptances in cycle order
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (seq_sq_ready || seq_cm_ready || seq_res_valid || seq_cv_valid || seq_rel_valid ||
          seq_wr_valid || seq_evt_valid || seq_snap_fail || seq_ecc_corr || seq_cm_unc_valid) begin
        error("an output is active in reset");
      end
    end else begin
      // Shift the stage 3 facts
      fact_pipe[2] = fact_pipe[1];
      fact_pipe[1] = fact_pipe[0];
      fact_pipe[0] = '{default: '0};

      if (ctl_sq_valid && seq_sq_ready) begin
        accept_op(cur_op);
        op_acc = 1'b1;
      end
      if (frm_cm_valid && seq_cm_ready) begin
        accept_cm(cur_cm);
        cm_acc = 1'b1;
        if (cur_cm.line == snap_after) begin
          snap_now   = 1'b1;
          snap_after = -1;
        end
      end
      if ((|seq_sq_blocked) || seq_renew_valid) begin
        error("egress lease outputs are active");
      end

      // Packet verdicts, five cycles after the operation
      if (res_q.size() != 0 && res_q[0].cyc < cycle) begin
        error("packet verdict missing");
        void'(res_q.pop_front());
      end
      if (seq_res_valid) begin
        if (res_q.size() == 0 || res_q[0].cyc != cycle) begin
          error("unexpected packet verdict");
        end else begin
          res_t r;
          r = res_q.pop_front();
          pkts_checked++;
          if (seq_res_skip != r.skip || seq_res_fault != r.fault || seq_res_unc != r.unc ||
              (!r.skip && !r.fault && (seq_res_drop != r.drop ||
                                       (r.drop && seq_res_rsn != r.rsn)))) begin
            error($sformatf(
                  "verdict skip %0d fault %0d drop %0d rsn %02x, want %0d %0d %0d %02x (seq %016x)",
                  seq_res_skip,
                  seq_res_fault,
                  seq_res_drop,
                  seq_res_rsn,
                  r.skip,
                  r.fault,
                  r.drop,
                  r.rsn,
                  r.seq
                  ));
          end else if (r.check_seq && seq_res_seq != r.seq) begin
            error($sformatf("number %016x, want %016x", seq_res_seq, r.seq));
          end
        end
      end

      // Commit verdicts and releases, once the write has landed
      if (cv_q.size() != 0 && cv_q[0].exact && cv_q[0].cyc < cycle) begin
        error(
            cv_q[0].unc ? "commit with an unreadable row not taken back" :
                            "commit verdict missing");
        void'(cv_q.pop_front());
      end
      if (seq_cv_valid != seq_rel_valid) begin
        error("verdict and release differ");
      end
      if (seq_cv_valid) begin
        if (cv_q.size() == 0 || (cv_q[0].exact && cv_q[0].cyc != cycle)) begin
          error("unexpected commit verdict");
        end else begin
          cv_t v;
          v = cv_q.pop_front();
          if (v.exact && v.cyc != cycle) begin
            error($sformatf("commit verdict at cycle %0d, want %0d", cycle, v.cyc));
          end
          if (v.unc) begin
            error($sformatf("verdict for a commit of line %0d that read an unreadable row", v.line
                  ));
          end
          if (seq_cv_ok != v.ok || seq_cv_fault != v.fault || seq_rel_line != 8'(v.line)) begin
            error($sformatf(
                  "commit ok %0d fault %0d line %0d n %016x, want %0d %0d %0d",
                  seq_cv_ok,
                  seq_cv_fault,
                  seq_rel_line,
                  v.cm.n,
                  v.ok,
                  v.fault,
                  v.line
                  ));
          end
          if (v.ok) begin
            commits_ok++;
          end else begin
            commits_refused++;
          end
          m_pending[v.line]--;
          if (v.check && !m_ecc_busy[v.line]) begin
            bit [  63:0] top;
            bit [  63:0] bytes;
            bit [  63:0] pkts;
            bit [1023:0] host;
            ram_peek(v.line, top, bytes, pkts, host);
            if (top != v.top || bytes != v.bytes || pkts != v.pkts || host != v.win) begin
              error($sformatf(
                    "line %0d state at release: top %016x bytes %0d pkts %0d, want %016x %0d %0d%s",
                    v.line,
                    top,
                    bytes,
                    pkts,
                    v.top,
                    v.bytes,
                    v.pkts,
                    (host != v.win) ? " (window differs)" : ""
                    ));
            end
          end
        end
      end

      // A commit that read an unreadable row goes back with every younger one
      if (seq_cm_unc_valid) begin
        unc_seen++;
        if (cv_q.size() == 0 || !cv_q[0].unc || cv_q[0].line != int'(seq_cm_unc_line)) begin
          error($sformatf("unexpected commit-time error on line %0d", seq_cm_unc_line));
        end
        m_held[seq_cm_unc_line] = 1'b1;
        take_back(0);
      end

      // A refetch start takes back the line's oldest pending commit and every
      // younger one. A verdict given up to this cycle stands.
      if (rf_hold_valid) begin
        m_held[rf_hold_line] = 1'b1;
        foreach (cv_q[i]) begin
          if (cv_q[i].line == int'(rf_hold_line)) begin
            take_back(i);
            break;
          end
        end
      end

      // A fault refuses the held commits of the line
      if (rf_fault_valid) begin
        m_held[rf_fault_line]   = 1'b0;
        m_poison[rf_fault_line] = 1'b1;
        apply_retries();
      end

      // State writes
      if (seq_wr_valid && mem_wr_ready) begin
        if (wr_q.size() == 0) begin
          error("unexpected state write");
        end else begin
          wr_t w;
          w = wr_q.pop_front();
          if (seq_wr_sa != w.sa || seq_wr_line != w.line || seq_wr_kind != w.kind ||
              seq_wr_mut[287:0] != w.mut || seq_wr_mut[511:288] != '0 ||
              (w.kind != WR_LEASE && seq_wr_win != w.win)) begin
            error($sformatf(
                  "state write line %0d kind %0d mut %072x, want line %0d kind %0d mut %072x%s",
                  seq_wr_line,
                  seq_wr_kind,
                  seq_wr_mut[287:0],
                  w.line,
                  w.kind,
                  w.mut,
                  (seq_wr_win != w.win) ? " (window differs)" : ""
                  ));
          end
        end
      end

      // Events, lost snapshots and ECC
      if (seq_evt_valid) begin
        if (evt_q.size() == 0) begin
          error($sformatf("unexpected event %016x", seq_evt_data));
        end else begin
          bit [63:0] e;
          e = evt_q.pop_front();
          if (seq_evt_data != e) begin
            error($sformatf("event %016x, want %016x", seq_evt_data, e));
          end
        end
      end
      if (seq_snap_fail) begin
        if (fail_q.size() == 0 || fail_q[0] != seq_snap_sa) begin
          error("unexpected lost snapshot");
        end else begin
          void'(fail_q.pop_front());
          if (seq_snap_unc != fail_unc_q[0]) begin
            error($sformatf("lost snapshot of SA %0d counted %0d uncorrectable reads, want %0d",
                            seq_snap_sa, seq_snap_unc, fail_unc_q[0]));
          end
          void'(fail_unc_q.pop_front());
        end
      end
      if (seq_snap_unc) begin
        snap_unc_seen++;
        if (!seq_snap_fail) error("uncorrectable snapshot read without a lost snapshot");
      end
      if (seq_ecc_corr) begin
        ecc_seen++;
      end

      // Cover points
      if (u_dut.v_s3 && u_dut.reads_s3) begin
        cov[0] += int'(u_dut.pend_s3 && u_dut.kind_s3 == 3'd0);
        cov[2] += int'(!u_dut.pend_s3 && u_dut.h0_hit);
        cov[3] += int'(!u_dut.pend_s3 && !u_dut.h0_hit && u_dut.h1_hit);
        cov[4] += int'(!u_dut.pend_s3 && !u_dut.h0_hit && !u_dut.h1_hit && u_dut.h2_hit);
      end
      cov[1] += int'(u_dut.v_s4 && u_dut.is_pkt_s4 && u_dut.sel_c);
      cov[5] += int'(u_dut.ram_wr && u_dut.rd_en && u_dut.h0_line == u_dut.in_line);
      cov[6] += int'(u_dut.scrub_go);
      cov[7] += int'(u_dut.pk_live && u_dut.esn_s4 && u_dut.wrap_up);
      cov[8] += int'(u_dut.pk_live && u_dut.esn_s4 && u_dut.wrap_down);
      cov[9] += int'(u_dut.cm_adv && u_dut.cm_far);
      cov[10] += int'(u_dut.cm_adv && u_dut.dist_hi_s4 == 33'd1);
      cov[11] += int'(u_dut.rf_hit_s4 || u_dut.rf_hit_s5);
      cov[12] += int'(u_dut.rf_hit_s1 || u_dut.rf_hit_s2 || u_dut.rf_hit_s3);
      cov[13] += int'(u_dut.unc_cm_s3);
      cov[14] += int'(u_dut.cq_go && u_dut.cp_go);
    end
  end

  // Drive operations, commits, stage 3 facts and the write ready between edges
  always @(negedge clk) begin
    if (!rst_n) begin
      frm_cm_valid = 1'b0;
      op_acc = 1'b0;
      cm_acc = 1'b0;
    end
    begin
      if (op_acc) begin
        ctl_sq_valid = 1'b0;
        op_acc = 1'b0;
      end
      if (snap_now && !ctl_sq_valid) begin
        cur_op = '{default: '0};
        cur_op.op = OP_SNAP;
        cur_op.line = frm_cm_line;
        ctl_sq_valid = 1'b1;
        ctl_sq_op = OP_SNAP;
        ctl_sq_line = frm_cm_line;
        ctl_sq_sa = m_sa[cur_op.line];
        snap_now = 1'b0;
      end
      if (!ctl_sq_valid && op_q.size() != 0 && $urandom_range(99) < op_rate) begin
        cur_op = op_q.pop_front();
        ctl_sq_valid = 1'b1;
        ctl_sq_op = cur_op.op;
        ctl_sq_line = 8'(cur_op.line);
        ctl_sq_sa = m_sa[cur_op.line];
        ctl_sq_len = cur_op.len;
        ctl_sq_seq_lo = cur_op.s;
        ctl_sq_mut = {224'd0, cur_op.mut};
        ctl_sq_win = cur_op.win;
      end

      if (cm_acc) begin
        frm_cm_valid = 1'b0;
        cm_acc = 1'b0;
      end
      if (rst_n && !frm_cm_valid && cm_q.size() != 0 && cm_q[0].ready <= cycle && $urandom_range(
              99
          ) < cm_rate) begin
        cur_cm = cm_q.pop_front();
        frm_cm_valid = 1'b1;
        frm_cm_commit = cur_cm.commit;
        frm_cm_line = 8'(cur_cm.line);
        frm_cm_sa = m_sa[cur_cm.line];
        frm_cm_seq = cur_cm.n;
        frm_cm_len = cur_cm.len;
      end
    end
    ctl_sq_skip_s3 = fact_pipe[2].skip;
    ctl_sq_esn_s3  = fact_pipe[2].esn;
    ctl_sq_lim_s3  = fact_pipe[2].lim;
    mem_wr_ready   = !quiet_mem && ($urandom_range(99) < wr_rate);
  end

  // Start a refetch in the cycle a commit of the armed line is taken
  always @(negedge clk) begin
    if (hold_on_take) begin
      rf_hold_valid = 1'b0;
      hold_on_take  = 1'b0;
    end
    #1;
    if (hold_armed >= 0 && frm_cm_valid && cur_cm.line == hold_armed && seq_cm_ready) begin
      rf_hold_valid = 1'b1;
      rf_hold_line = 8'(hold_armed);
      hold_armed = -1;
      hold_on_take = 1'b1;
    end
  end

  // Stimulus tasks
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit line_quiet(input int l);
    foreach (op_q[i]) begin
      if (op_q[i].line == l) return 1'b0;
    end
    foreach (cm_q[i]) begin
      if (cm_q[i].line == l) return 1'b0;
    end
    if (ctl_sq_valid && cur_op.line == l) return 1'b0;
    if (frm_cm_valid && cur_cm.line == l) return 1'b0;
    return (m_pending[l] == 0) && (cycle - m_last[l] > 12);
  endfunction

  task automatic wait_quiet(input int l);
    int guard = 0;
    while (!line_quiet(
        l
    )) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        error($sformatf("line %0d never went quiet", l));
        return;
      end
    end
  endtask

  task automatic drain();
    int guard = 0;
    while (op_q.size() != 0 || cm_q.size() != 0 || ctl_sq_valid || frm_cm_valid ||
           res_q.size() != 0 || cv_q.size() != 0 || wr_q.size() != 0 || fail_q.size() != 0 ||
           retry_q.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 50000) begin
        error($sformatf(
              "drain stuck: ops %0d commits %0d verdicts %0d %0d writes %0d held back %0d",
              op_q.size(),
              cm_q.size(),
              res_q.size(),
              cv_q.size(),
              wr_q.size(),
              retry_q.size()
              ));
        return;
      end
    end
    wait_cycles(20);
    if (evt_q.size() != 0) begin
      error($sformatf("%0d events not raised", evt_q.size()));
      evt_q.delete();
    end
  endtask

  // Push an operation, keeping the queue short so traffic interleaves
  task automatic push_op(input op_t o);
    while (op_q.size() > 3) @(posedge clk);
    op_q.push_back(o);
  endtask

  task automatic send_pkt(input int l, input bit [31:0] s, input bit icv_ok = 1'b1,
                          input bit skip = 1'b0);
    op_t o = '{default: '0};
    o.op = OP_PKT;
    o.line = l;
    o.s = s;
    o.skip = skip;
    o.icv_ok = icv_ok;
    o.len = 14'(64 + $urandom_range(1400));
    push_op(o);
    m_recent[l].push_back(s);
    if (m_recent[l].size() > 8) void'(m_recent[l].pop_front());
  endtask

  // A commit request the back editor would send for a number it was given
  task automatic send_commit(input int l, input bit [63:0] n);
    cm_t c;
    c.line = l;
    c.commit = 1'b1;
    c.n = n;
    c.len = 14'd100;
    c.ready = cycle;
    m_pending[l]++;
    cm_q.push_back(c);
  endtask

  // Configure and fill a line
  task automatic fill_line(input int l, input bit esn, input bit [63:0] top, input bit [1023:0] win,
                           input bit [63:0] bytes = 0, input bit [63:0] pkts = 0,
                           input bit [2:0] state = 3'b000, input bit [63:0] soft_b = 0,
                           input bit [63:0] hard_b = 0, input bit [63:0] soft_p = 0,
                           input bit [63:0] hard_p = 0);
    op_t o = '{default: '0};
    wait_quiet(l);
    m_sa[l] = 12'(l * 37 + 5);
    m_esn[l] = esn;
    m_soft_b[l] = soft_b;
    m_hard_b[l] = hard_b;
    m_soft_p[l] = soft_p;
    m_hard_p[l] = hard_p;
    o.op = OP_FILL;
    o.line = l;
    o.mut = {29'd0, state, pkts, bytes, 64'h1111_0000_0000_0000 | 64'(l), top};
    o.win = win;
    push_op(o);
    m_recent[l].delete();
    m_last[l] = cycle;
  endtask

  task automatic snap_line(input int l, input bit flush = 1'b0);
    op_t o = '{default: '0};
    wait_quiet(l);
    o.op   = flush ? OP_FLUSH : OP_SNAP;
    o.line = l;
    push_op(o);
  endtask

  // Snapshot a line and fill it back from the snapshot image
  task automatic round_trip(input int l);
    op_t o = '{default: '0};
    m_frozen[l] = 1'b1;
    snap_line(l);
    while (op_q.size() != 0 || ctl_sq_valid) @(posedge clk);
    o.op   = OP_FILL;
    o.line = l;
    o.mut  = state_image(l, 1'b0);
    o.win  = m_win[l];
    push_op(o);
    while (op_q.size() != 0 || ctl_sq_valid) @(posedge clk);
    m_frozen[l] = 1'b0;
  endtask

  function automatic bit [1023:0] random_win();
    random_win = '0;
    for (int w = 0; w < 32; w++) begin
      random_win[32*w+:32] = $urandom();
    end
    random_win &= win_mask();
  endfunction

  // A low half near the window, a duplicate, or anything
  function automatic bit [31:0] pick_low(input int l);
    int unsigned choice = $urandom_range(99);
    bit [63:0] top = m_top[l];
    if (choice < 30) begin
      return 32'(top + 64'($urandom_range(3)));
    end else if (choice < 45) begin
      return 32'(top - 64'($urandom_range(WIN - 1)));
    end else if (choice < 55 && m_recent[l].size() != 0) begin
      return m_recent[l][$urandom_range(m_recent[l].size()-1)];
    end else if (choice < 65) begin
      return 32'(top + 64'($urandom_range(3 * WIN)));
    end else if (choice < 72) begin
      return 32'(top - 64'(WIN) - 64'($urandom_range(WIN)));
    end else if (choice < 75) begin
      return 32'd0;
    end else if (choice < 80) begin
      // Far jumps would exhaust a 32-bit SA within the run
      return m_esn[l] ? $urandom() : 32'(top + 64'($urandom_range(65535)));
    end else begin
      return 32'(top + 1);
    end
  endfunction

  // Random traffic over the used lines
  task automatic random_traffic(input int packets, input bit with_trips);
    int sent = 0;
    while (sent < packets) begin
      int l = $urandom_range(USED - 1);
      if (!m_filled[l] || m_frozen[l]) begin
        @(posedge clk);
        continue;
      end
      if (with_trips && $urandom_range(299) == 0) begin
        fork
          round_trip(l);
        join_none
        continue;
      end
      send_pkt(l, pick_low(l), $urandom_range(99) < 85, $urandom_range(99) < 3);
      sent++;
    end
  endtask

  task automatic finish_test(input string name, input int errors_before);
    drain();
    if (ecc_seen != ecc_expect) begin
      error($sformatf("%0d corrected errors counted, want %0d", ecc_seen, ecc_expect));
      ecc_seen = ecc_expect;
    end
    if (errors == errors_before) begin
      passed++;
      $display(
          "seqing: %s passed (cycle %0d, %0d verdicts, %0d commits, %0d refused, %0d taken back)",
          name, cycle, pkts_checked, commits_ok, commits_refused, commits_retried);
    end else begin
      failed++;
      $display("seqing: %s FAILED with %0d errors", name, errors - errors_before);
    end
  endtask

  // Reset in mid-traffic with a fill already presented, which must wait for
  // the end of reset and be taken at the first operation slot after it
  task automatic do_reset(input int hold);
    op_t o = '{default: '0};
    int  taken;
    #3 rst_n = 1'b0;
    ctl_sq_valid = 1'b0;
    frm_cm_valid = 1'b0;
    op_q.delete();
    cm_q.delete();
    res_q.delete();
    cv_q.delete();
    wr_q.delete();
    evt_q.delete();
    fail_q.delete();
    fail_unc_q.delete();
    retry_q.delete();
    rf_hold_valid  = 1'b0;
    rf_fault_valid = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      m_held[l] = 1'b0;
      m_lim_valid[l] = 1'b0;
      m_filled[l] = 1'b0;
      m_frozen[l] = 1'b0;
      m_pending[l] = 0;
      m_last[l] = -100;
      m_recent[l].delete();
    end
    for (int i = 0; i < 3; i++) fact_pipe[i] = '{default: '0};
    m_sa[0] = 12'd5;
    m_esn[0] = 1'b1;
    m_soft_b[0] = 0;
    m_hard_b[0] = 0;
    m_soft_p[0] = 0;
    m_hard_p[0] = 0;
    o.op = OP_FILL;
    o.line = 0;
    o.mut = {29'd0, 3'b000, 64'd0, 64'd0, 64'd0, 64'd1000};
    o.win = random_win();
    op_q.push_back(o);
    op_rate = 100;
    taken   = ops_taken;
    repeat (hold) @(negedge clk);
    #2 rst_n = 1'b1;
    wait_cycles(4);
    if (ops_taken != taken + 1) begin
      error("the operation presented in reset was not taken at the first slot");
    end
    op_rate = 70;
  endtask

  // Fill the used lines with mixed contexts
  task automatic test_fill();
    int e0 = errors;
    for (int l = 0; l < USED; l++) begin
      bit esn = l[0];
      bit [63:0] top = esn ? {32'($urandom_range(3)), $urandom()} : 64'($urandom_range(5000));
      fill_line(l, esn, top, random_win(), 64'($urandom_range(1000)), 64'($urandom_range(10)));
    end
    finish_test("fill", e0);
  endtask

  task automatic test_random();
    int e0 = errors;
    random_traffic(4000, 1'b1);
    finish_test("random", e0);
  endtask

  // Window moves by 1, W - 1, W, more than W, and fills in behind the top
  task automatic test_moves();
    int e0 = errors;
    int l = 9;
    bit [63:0] t;
    fill_line(l, 1'b0, 64'd100, '0);
    t = 64'd100;
    send_pkt(l, 32'(t + 1));
    send_pkt(l, 32'(t + 1 + WIN - 1));
    send_pkt(l, 32'(t + 1));
    send_pkt(l, 32'(t + 2));
    send_pkt(l, 32'(t + WIN + 1));
    send_pkt(l, 32'(t + 2 * WIN + 1));
    send_pkt(l, 32'(t + 2 * WIN));
    send_pkt(l, 32'(t + 2 * WIN + 1 + WIN + 7));
    send_pkt(l, 32'(t + 2 * WIN + 1 + WIN + 7 - (WIN - 1)));
    send_pkt(l, 32'(t + 2 * WIN + 1 + WIN + 7 - WIN));
    send_pkt(l, 32'(t + 9 * WIN));
    send_pkt(l, 32'(t + 9 * WIN - 3));
    send_pkt(l, 32'(t + 9 * WIN - 3));
    drain();
    for (int k = 0; k < 4 * WIN; k++) begin
      send_pkt(l, 32'(t + 9 * WIN + 1 + 64'($urandom_range(2 * WIN))), $urandom_range(9) != 0);
    end
    finish_test("moves", e0);
  endtask

  // A duplicate pair in flight where the first fails its ICV, then one where both pass
  task automatic test_dup_icv();
    int e0 = errors;
    int l = 10;
    fill_line(l, 1'b1, 64'h0000_0002_0000_1000, '0);
    for (int k = 0; k < 40; k++) begin
      bit [31:0] s = 32'h0000_1000 + 32'(k + 1);
      op_rate = 100;
      send_pkt(l, s, 1'b0);
      send_pkt(l, s, 1'b1);
      send_pkt(l, s + 32'd100, 1'b1);
      send_pkt(l, s + 32'd100, 1'b1);
    end
    op_rate = 70;
    finish_test("duplicate_icv", e0);
  endtask

  // The low half wrapping at the window edge, genuine and with a forged high half
  task automatic test_wrap();
    int e0 = errors;
    int l = 11;
    // With Tl below W - 1 a low half just under 2^32 belongs to Th - 1
    fill_line(l, 1'b1, 64'h0000_0005_0000_0000 | 64'(WIN / 2), random_win());
    send_pkt(l, 32'hFFFF_FFFF - 32'(WIN / 4), 1'b0);
    send_pkt(l, 32'hFFFF_FFFF - 32'(WIN / 4), 1'b1);
    send_pkt(l, 32'hFFFF_FFFF - 32'(WIN / 2), 1'b1);
    send_pkt(l, 32'(WIN / 2 + 3), 1'b1);
    send_pkt(l, 32'hFFFF_FFFF - 32'(WIN) - 32'd5, 1'b0);
    drain();
    // With Tl at or above W - 1 a low half below Tl - W + 1 belongs to Th + 1
    fill_line(l, 1'b1, 64'h0000_0007_FFFF_FFF0, random_win());
    send_pkt(l, 32'h0000_0004, 1'b0);
    send_pkt(l, 32'hFFFF_FFF0 - 32'(WIN - 1), 1'b1);
    send_pkt(l, 32'hFFFF_FFF0 - 32'(WIN), 1'b1);
    send_pkt(l, 32'h0000_0004, 1'b1);
    send_pkt(l, 32'hFFFF_FFFF, 1'b1);
    send_pkt(l, 32'h0000_0002, 1'b1);
    drain();
    for (int k = 0; k < 3; k++) begin
      fill_line(l, 1'b1, {32'(k), 32'(WIN - 2 + k)}, random_win());
      for (int j = 0; j < 60; j++) begin
        send_pkt(l, 32'(WIN - 2 + k) + 32'($urandom_range(2 * WIN)) - 32'(WIN), j[0]);
      end
      drain();
    end
    finish_test("wrap", e0);
  endtask

  // Numbers near 2^32 without ESN and near 2^64 with it, and a fresh window
  task automatic test_edges();
    int e0 = errors;
    int l = 12;
    fill_line(l, 1'b0, 64'h0000_0000_FFFF_FFF0, random_win());
    for (int k = 0; k < 40; k++) begin
      send_pkt(l, 32'hFFFF_FFE0 + 32'($urandom_range(31)));
      send_pkt(l, 32'($urandom_range(4)));
    end
    send_pkt(l, 32'hFFFF_FFFF);
    send_pkt(l, 32'hFFFF_FFFF);
    drain();
    fill_line(l, 1'b1, 64'hFFFF_FFFF_FFFF_FFE0, random_win());
    for (int k = 0; k < 40; k++) begin
      send_pkt(l, 32'hFFFF_FFC0 + 32'($urandom_range(63)));
      send_pkt(l, 32'($urandom_range(4)));
    end
    send_pkt(l, 32'hFFFF_FFFF);
    send_pkt(l, 32'hFFFF_FFFF);
    drain();
    fill_line(l, 1'b1, 64'd0, '0);
    send_pkt(l, 32'd0);
    send_pkt(l, 32'hFFFF_FFFF);
    send_pkt(l, 32'hFFFF_FFFF - 32'(WIN - 2));
    send_pkt(l, 32'd1);
    send_pkt(l, 32'd1);
    drain();
    fill_line(l, 1'b0, 64'd0, '0);
    send_pkt(l, 32'd0);
    send_pkt(l, 32'd1);
    send_pkt(l, 32'd3);
    drain();
    // The commit rechecks a number of 0 on a fresh window
    fill_line(l, 1'b1, 64'd0, '0);
    wait_cycles(10);
    send_commit(l, 64'd0);
    send_commit(l, 64'h0000_0001_0000_0000);
    send_commit(l, 64'd0);
    finish_test("edges", e0);
  endtask

  // Hard limits drop with one event, soft limits raise one event
  task automatic test_limits();
    int e0 = errors;
    int l = 13;
    fill_line(l, 1'b0, 64'd10, '0, 64'd0, 64'd0, 3'b000, 64'd0, 64'd0, 64'd5, 64'd8);
    for (int k = 0; k < 12; k++) send_pkt(l, 32'(11 + k));
    drain();
    fill_line(l, 1'b1, 64'd10, '0, 64'h0000_0000_FFFF_FF00, 64'd0, 3'b000, 64'h0000_0001_0000_0400,
              64'h0000_0001_0000_1000);
    for (int k = 0; k < 12; k++) send_pkt(l, 32'(11 + k));
    drain();
    fill_line(l, 1'b0, 64'd10, '0, 64'd0, 64'd100, 3'b110, 64'd0, 64'd0, 64'd50, 64'd101);
    for (int k = 0; k < 4; k++) send_pkt(l, 32'(11 + k));
    drain();
    // Counts exactly at, just under and above a hard limit, in each half
    for (int k = 0; k < 12; k++) begin
      bit [63:0] limit = (k < 6) ? 64'h0000_0000_8000_0000 : 64'h0000_0003_0000_0010;
      bit [63:0] count = limit + 64'(k % 3) - 64'd1;
      if (k % 6 < 3) begin
        fill_line(l, 1'b1, 64'd10, '0, count, 64'd0, 3'b000, 64'd0, limit);
      end else begin
        fill_line(l, 1'b1, 64'd10, '0, 64'd0, count, 3'b000, 64'd0, 64'd0, 64'd0, limit);
      end
      send_pkt(l, 32'd11);
      drain();
    end
    // A context read that failed must not leave its limits behind
    fill_line(l, 1'b0, 64'd10, '0, 64'd0, 64'd0, 3'b000, 64'd0, 64'd0, 64'd3, 64'd0);
    send_pkt(l, 32'd11, 1'b1, 1'b1);
    for (int k = 0; k < 5; k++) send_pkt(l, 32'(12 + k));
    finish_test("limits", e0);
  endtask

  // Snapshots between commits on other lines, round trips through a fill
  task automatic test_snap();
    int e0 = errors;
    for (int r = 0; r < 6; r++) begin
      fork
        random_traffic(300, 1'b0);
        begin
          int l = $urandom_range(USED - 1);
          round_trip(l);
        end
      join
    end
    finish_test("snapshot", e0);
  endtask

  // Flip one bit of a quiet line's row, then read it
  task automatic inject(input int l, input int ram, input int flips);
    int w;
    int b0;
    int b1;
    wait_quiet(l);
    wait_cycles(10);
    m_ecc_busy[l] = 1'b1;
    @(negedge clk);
    b0 = $urandom_range(ECC_W - 1);
    b1 = (b0 + 1 + $urandom_range(ECC_W - 2)) % ECC_W;
    case (ram)
      0: begin
        w = $urandom_range(ST_WORDS - 1);
        u_dut.u_state_ram.mem[l][ECC_W*w+b0] ^= 1'b1;
        if (flips == 2) u_dut.u_state_ram.mem[l][ECC_W*w+b1] ^= 1'b1;
      end
      1: begin
        w = $urandom_range(WIN_WORDS - 1);
        u_dut.u_win_ram.mem[l][ECC_W*w+b0] ^= 1'b1;
        if (flips == 2) u_dut.u_win_ram.mem[l][ECC_W*w+b1] ^= 1'b1;
      end
      default: begin
        w = $urandom_range(1);
        u_dut.u_lim_ram.mem[l][ECC_W*w+b0] ^= 1'b1;
        if (flips == 2) u_dut.u_lim_ram.mem[l][ECC_W*w+b1] ^= 1'b1;
      end
    endcase
    if (flips == 1) begin
      ecc_expect++;
    end else if (ram == 2) begin
      m_lim_bad[l] = 1'b1;
    end else begin
      m_ram_bad[l] = 1'b1;
      m_row_bad[l] = 1'b1;
    end
  endtask

  task automatic test_ecc_single();
    int e0 = errors;
    for (int l = 0; l < USED; l++) begin
      fill_line(l, l[0], 64'(5000 * l + 100), random_win());
    end
    for (int k = 0; k < 36; k++) begin
      int l = k % USED;
      int ram = k % 3;
      int pattern = (k / 3) % 3;
      // The limit row is written by the first packet after a fill
      send_pkt(l, 32'(m_top[l] + 1));
      inject(l, ram, 1);
      // Read by packets that commit, by a replay first, or by a replay alone.
      // Only commits read the limit row.
      if (pattern == 0 || (pattern == 2 && ram == 2)) begin
        send_pkt(l, 32'(m_top[l] + 2));
        send_pkt(l, 32'(m_top[l] + 3));
      end else if (pattern == 1) begin
        send_pkt(l, 32'(m_top[l]));
        send_pkt(l, 32'(m_top[l] + 2));
      end else begin
        send_pkt(l, 32'(m_top[l]));
      end
      wait_quiet(l);
      wait_cycles(20);
      m_ecc_busy[l] = 1'b0;
      if (ecc_seen != ecc_expect) begin
        error(
            $sformatf(
            "line %0d RAM %0d: %0d corrected errors counted, want %0d", l, ram, ecc_seen, ecc_expect
            ));
        ecc_seen = ecc_expect;
      end
      // A second pass over the line finds nothing more to correct
      send_pkt(l, 32'(m_top[l] + 4));
      wait_quiet(l);
    end
    finish_test("ecc_single", e0);
  endtask

  // Double-bit errors fault the line until it is filled again
  task automatic test_ecc_double();
    int e0 = errors;
    for (int k = 0; k < 6; k++) begin
      int l = k % USED;
      int ram = k % 3;
      send_pkt(l, 32'(m_top[l] + 1));
      inject(l, ram, 2);
      send_pkt(l, 32'(m_top[l] + 2));
      send_pkt(l, 32'(m_top[l] + 3));
      send_pkt(l, 32'(m_top[l] + 4));
      wait_quiet(l);
      snap_line(l);
      drain();
      m_ecc_busy[l] = 1'b0;
      fill_line(l, l[0], 64'(1000 * k), random_win());
      send_pkt(l, 32'(1000 * k + 1));
    end
    finish_test("ecc_double", e0);
  endtask

  // A fetched context with CHECKED_OUT already set faults the line
  task automatic test_checked_out();
    int e0 = errors;
    int l = 14;
    fill_line(l, 1'b1, 64'd500, random_win(), 64'd0, 64'd0, 3'b001);
    send_pkt(l, 32'd501);
    send_pkt(l, 32'd502);
    drain();
    snap_line(l);
    drain();
    fill_line(l, 1'b1, 64'd500, random_win());
    send_pkt(l, 32'd501);
    finish_test("checked_out", e0);
  endtask

  // Snapshots of lines faulted by CHECKED_OUT count no ECC error, and a
  // snapshot whose own read is uncorrectable counts exactly one
  task automatic test_snap_unc();
    int e0 = errors;
    int l = 15;
    int unc0;
    for (int flush = 0; flush < 2; flush++) begin
      unc0 = snap_unc_seen;
      fill_line(l, 1'b0, 64'd700, random_win(), 64'd0, 64'd0, 3'b001);
      send_pkt(l, 32'd701);
      drain();
      snap_line(l, flush[0]);
      drain();
      if (snap_unc_seen != unc0) begin
        error($sformatf("%s of a CHECKED_OUT line: %0d uncorrectable reads, want 0",
                        flush ? "flush" : "eviction", snap_unc_seen - unc0));
      end
    end
    for (int flush = 0; flush < 2; flush++) begin
      unc0 = snap_unc_seen;
      fill_line(l, 1'b0, 64'd900, random_win());
      send_pkt(l, 32'd901);
      drain();
      inject(l, flush, 2);
      snap_line(l, flush[0]);
      drain();
      m_ecc_busy[l] = 1'b0;
      if (snap_unc_seen - unc0 != 1) begin
        error($sformatf("%s with an uncorrectable read: %0d uncorrectable reads, want 1",
                        flush ? "flush" : "eviction", snap_unc_seen - unc0));
      end
    end
    fill_line(l, 1'b0, 64'd1100, random_win());
    send_pkt(l, 32'd1101);
    drain();
    finish_test("snap_unc", e0);
  endtask

  // Reset in mid-traffic, then an operation in the first cycle after it
  task automatic test_reset();
    int e0 = errors;
    for (int r = 0; r < 3; r++) begin
      fork
        random_traffic(400, 1'b0);
      join_none
      wait_cycles(300 + $urandom_range(200));
      disable fork;
      do_reset(2 + r);
      for (int l = 1; l < USED; l++) begin
        fill_line(l, l[0], 64'($urandom_range(100000)), random_win());
      end
      random_traffic(200, 1'b0);
      drain();
    end
    finish_test("reset", e0);
  endtask

  // Operations and commits every other cycle with no stall
  task automatic test_rate();
    int e0 = errors;
    int ops0;
    int cms0;
    int l;
    op_rate = 100;
    cm_rate = 100;
    wr_rate = 100;
    for (int k = 0; k < 60; k++) begin
      l = k % 4;
      send_pkt(l, 32'(m_top[l] + 64'(k / 4 + 1)));
    end
    for (int k = 0; k < 400; k++) begin
      l = k % 4;
      op_q.push_back('{op: OP_PKT, line: l, s: 32'(m_top[l] + 64'(k / 4 + 16)), skip: 1'b0,
                     icv_ok: 1'b1, len: 14'd100, mut: '0, win: '0});
    end
    wait_cycles(100);
    ops0 = ops_taken;
    cms0 = cms_taken;
    wait_cycles(400);
    if (ops_taken - ops0 < 199 || cms_taken - cms0 < 199) begin
      error($sformatf(
            "rate: %0d operations and %0d commits in 400 cycles", ops_taken - ops0, cms_taken - cms0
            ));
    end else begin
      $display("seqing: rate %0d operations and %0d commits in 400 cycles", ops_taken - ops0,
               cms_taken - cms0);
    end
    op_rate = 70;
    cm_rate = 70;
    wr_rate = 80;
    finish_test("rate", e0);
  endtask

  // Fills between back-to-back commits of other lines, so that three writes
  // are in flight when a packet of the oldest one's line reads
  task automatic test_history();
    int e0 = errors;
    bit [63:0] next_n[2];
    op_t o;
    op_rate = 100;
    cm_rate = 100;
    wr_rate = 100;
    cm_lat  = 0;
    fill_line(15, 1'b1, 64'd77, random_win());
    wait_quiet(0);
    wait_quiet(1);
    next_n[0] = m_top[0] + 1;
    next_n[1] = m_top[1] + 1;
    // Each round is two packets of each line, a fill, then the lines again
    for (int r = 0; r < 60; r++) begin
      for (int k = 0; k < 5; k++) begin
        o = '{default: '0};
        if (k == 4) begin
          o.op   = OP_FILL;
          o.line = 15;
          o.mut  = {29'd0, 3'b000, 64'd0, 64'd0, 64'd5, 64'(77 + r)};
          o.win  = random_win();
        end else begin
          o.op = OP_PKT;
          o.line = (k + r) % 2;
          o.s = 32'(next_n[o.line]);
          o.icv_ok = 1'b1;
          o.len = 14'd200;
          next_n[o.line] += 64'd1 + 64'($urandom_range(1));
        end
        op_q.push_back(o);
      end
    end
    drain();
    op_rate = 70;
    cm_rate = 70;
    wr_rate = 80;
    cm_lat  = 12;
    finish_test("history", e0);
  endtask

  // Order two cases the cache control does not produce: a fill four cycles
  // after a packet whose read queued a scrub, and a snapshot one cycle after a
  // commit that raised the soft expiry
  task automatic test_corners();
    int  e0 = errors;
    int  l = 16;
    int  m = 17;
    op_t o;
    for (int r = 0; r < 4; r++) begin
      fill_line(l, 1'b0, 64'd100, random_win());
      fill_line(m, 1'b0, 64'd100, random_win());
      wait_quiet(l);
      wait_quiet(m);
      wait_cycles(10);
      m_ecc_busy[l] = 1'b1;
      u_dut.u_state_ram.mem[l][ECC_W*r+5] ^= 1'b1;
      op_rate = 100;
      o = '{default: '0};
      o.op = OP_PKT;
      o.line = l;
      op_q.push_back(o);
      o.line = m;
      op_q.push_back(o);
      o.op   = OP_FILL;
      o.line = l;
      o.mut  = {29'd0, 3'b000, 64'd7, 64'd700, 64'd5, 64'(300 + r)};
      o.win  = random_win();
      op_q.push_back(o);
      drain();
      m_ecc_busy[l] = 1'b0;
      op_rate = 70;
      send_pkt(l, 32'(301 + r));
      drain();
    end
    for (int r = 0; r < 4; r++) begin
      fill_line(l, 1'b1, 64'd100, random_win(), 64'd0, 64'd9, 3'b000, 64'd0, 64'd0, 64'd10);
      wait_quiet(l);
      cm_lat = 0;
      snap_after = l;
      send_pkt(l, 32'(101 + r));
      drain();
      cm_lat = 12;
    end
    finish_test("corners", e0);
  endtask

  // Credits hold operations while the write queue is full
  task automatic test_credit();
    int e0 = errors;
    quiet_mem = 1'b1;
    for (int k = 0; k < 6; k++) begin
      snap_line(k, k[0]);
    end
    wait_cycles(200);
    if (wr_q.size() < 4) begin
      error("snapshots did not queue");
    end
    quiet_mem = 1'b0;
    finish_test("credit", e0);
  endtask

  // Cache control pulses toward the unit
  task automatic pulse_hold(input int l);
    @(negedge clk);
    rf_hold_valid = 1'b1;
    rf_hold_line  = 8'(l);
    @(negedge clk);
    rf_hold_valid = 1'b0;
  endtask

  task automatic pulse_fault(input int l);
    @(negedge clk);
    rf_fault_valid = 1'b1;
    rf_fault_line  = 8'(l);
    @(negedge clk);
    rf_fault_valid = 1'b0;
  endtask

  // Refetch a held line in place from the image host memory holds, which is
  // the state of every commit with a verdict
  task automatic refetch_line(input int l);
    op_t o = '{default: '0};
    o.op   = OP_FILL;
    o.line = l;
    o.mut  = state_image(l, 1'b1);
    o.win  = m_win[l];
    push_op(o);
  endtask

  task automatic wait_ops();
    while (op_q.size() != 0 || ctl_sq_valid) @(posedge clk);
  endtask

  // Start a refetch at a random point of a line's commit stream. Commits
  // without a verdict go again after the fill, and replays of every number
  // committed before then drop.
  task automatic test_refetch();
    int e0 = errors;
    int a = 20;
    int b = 21;
    bit [63:0] base_a;
    bit [63:0] base_b;
    fill_line(a, 1'b0, 64'd1000, '0);
    fill_line(b, 1'b1, 64'h0000_0003_0000_0100, random_win());
    for (int r = 0; r < 48; r++) begin
      wait_quiet(a);
      wait_quiet(b);
      base_a  = m_top[a];
      base_b  = m_top[b];
      op_rate = 100;
      cm_rate = 100;
      cm_lat  = (r % 3 == 0) ? 0 : 4;
      for (int k = 1; k <= 6; k++) begin
        send_pkt(a, 32'(base_a + 64'(k)));
        send_pkt(b, 32'(base_b + 64'(k)));
      end
      wait_ops();
      wait_cycles($urandom_range(20));
      pulse_hold(a);

      // Packets of other lines go on while the line is held
      for (int k = 7; k <= 9; k++) begin
        send_pkt(b, 32'(base_b + 64'(k)));
      end
      wait_ops();
      wait_cycles(10 + $urandom_range(50));
      refetch_line(a);
      wait_quiet(a);
      wait_quiet(b);
      op_rate = 70;
      cm_rate = 70;
      cm_lat  = 12;
      for (int k = 1; k <= 6; k++) begin
        send_pkt(a, 32'(base_a + 64'(k)));
      end
      send_pkt(b, 32'(base_b + 64'd3));
      send_pkt(a, 32'(base_a + 64'd7));
    end
    finish_test("refetch", e0);
  endtask

  // A commit that reads an uncorrectable row waits with the commits behind it.
  // A refetch, with or without a hold pulse, lets it go once against the new
  // window, and a fault refuses it with the fault flag.
  task automatic test_commit_unc();
    int e0 = errors;
    int c = 22;
    int d = 23;
    for (int r = 0; r < 12; r++) begin
      int mode = r % 3;
      int seen = unc_seen;
      int guard = 0;
      bit [63:0] t;
      fill_line(c, r[0], 64'(2000 + 100 * r), random_win());
      fill_line(d, 1'b0, 64'(50 + 10 * r), '0);
      inject(c, r % 2, 2);
      m_ecc_busy[c] = 1'b0;
      t = m_top[c];
      cm_rate = 100;
      send_commit(c, t + 64'd1);
      send_commit(c, t + 64'd2);
      send_commit(d, m_top[d] + 64'd1);
      send_commit(c, t + 64'd3);
      while (unc_seen == seen && guard < 200) begin
        @(posedge clk);
        guard++;
      end
      if (unc_seen == seen) begin
        error($sformatf("no commit-time error reported on line %0d", c));
      end
      wait_cycles(5 + $urandom_range(30));
      if (mode == 0) begin
        pulse_hold(c);
        wait_cycles($urandom_range(20));
        refetch_line(c);
      end else if (mode == 1) begin
        refetch_line(c);
      end else begin
        pulse_fault(c);
      end
      wait_quiet(c);
      wait_quiet(d);
      cm_rate = 70;

      // A second commit of a number already committed is a replay, and its
      // packet drops at the pre-check. A faulted line refuses both.
      send_commit(c, t + 64'd2);
      send_pkt(c, 32'(t + 64'd1));
      send_pkt(c, 32'(t + 64'd4));
      drain();
    end
    finish_test("commit_unc", e0);
  endtask

  // A hold with no commit of its line in flight lets other lines commit on
  // time. A commit of the held line then waits in order with those behind it.
  task automatic test_hold_other();
    int e0 = errors;
    int e = 24;
    int f = 25;
    int taken;
    for (int r = 0; r < 4; r++) begin
      fill_line(e, 1'b1, 64'(300 + r), random_win());
      fill_line(f, 1'b0, 64'(900 + 20 * r), random_win());
      wait_quiet(e);
      pulse_hold(e);
      for (int k = 1; k <= 8; k++) begin
        send_pkt(f, 32'(m_top[f] + 64'(k)));
      end
      wait_quiet(f);
      send_commit(e, m_top[e] + 64'd1);
      send_commit(f, m_top[f] + 64'd1);
      send_commit(f, m_top[f] + 64'd2);
      wait_cycles(10);
      taken = cms_taken;
      wait_cycles(40);
      if (cms_taken != taken || cm_q.size() + int'(frm_cm_valid) != 3) begin
        error("commits behind a held commit did not wait");
      end
      refetch_line(e);
      wait_quiet(e);
      wait_quiet(f);
      send_pkt(e, 32'(m_top[e]));
      send_pkt(e, 32'(m_top[e] + 64'd1));
    end

    // A refetch that starts in the cycle a commit of its line is taken
    for (int r = 0; r < 4; r++) begin
      bit [63:0] t;
      wait_quiet(e);
      wait_quiet(f);
      t = m_top[e];
      hold_armed = e;
      send_commit(e, t + 64'd1);
      if (r[0]) send_commit(f, m_top[f] + 64'd1);
      while (hold_armed >= 0) @(posedge clk);
      wait_cycles(20);
      refetch_line(e);
      wait_quiet(e);
      send_commit(e, t + 64'd1);
      send_pkt(e, 32'(t + 64'd1));
    end
    finish_test("hold_other", e0);
  endtask

  initial begin
    $display("seqing: window of %0d", WIN);
    for (int l = 0; l < LINES; l++) begin
      m_last[l] = -100;
    end
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    test_fill();
    test_random();
    test_moves();
    test_dup_icv();
    test_wrap();
    test_edges();
    test_limits();
    test_snap();
    test_ecc_single();
    test_ecc_double();
    test_checked_out();
    test_snap_unc();
    test_credit();
    test_rate();
    test_history();
    test_corners();
    test_refetch();
    test_commit_unc();
    test_hold_other();
    test_reset();
    for (int i = 0; i < COV_N; i++) begin
      $display("seqing: cover %-36s %0d", cov_name[i], cov[i]);
      if (cov[i] == 0) begin
        failed++;
        $display("seqing: cover point never reached: %s", cov_name[i]);
      end
    end
    $display("seqing: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #20ms;
    $display("seqing: timeout at cycle %0d", cycle);
    $display("seqing: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

