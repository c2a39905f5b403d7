// Host memory model with AXI isolation bridge

class sk_rd_burst;
  bit [3:0] id;
  longint unsigned addr;
  int len;
  int beat;
  longint unsigned due;
  int err_beat;
  bit [1:0] err_resp;
endclass

class sk_wr_burst;
  bit [3:0] id;
  longint unsigned addr;
  int len;
  bit [255:0] data[$];
  bit [31:0] strb[$];
  bit [1:0] resp;
  longint unsigned due;
  longint unsigned aw_cycle;
  bit held;
endclass

class sk_mem_fault;
  bit write;
  longint unsigned lo;
  longint unsigned hi;
  bit [1:0] resp;
  int count;
endclass

// Writes of an SA after an error response, and the restart after its next install
class sk_fault_watch;
  // Cycle of the first failing response since the last install, per SA
  longint unsigned fail_cycle[int];
  bit fail_read[int];

  // Install written, its B response still due
  longint unsigned install_pending[int];

  // Installed again after a fault, waiting for the first fetch
  longint unsigned reinstalled[int];

  // Start taken from host memory at that fetch
  longint unsigned start[int];
  bit lease_due[int];
  longint unsigned number_due[int];
  longint unsigned number_after[int];

  // AXI4-Lite command register writes in flight
  bit [15:0] axil_addr_q[$];
  bit [31:0] axil_data_q[$];
  int axil_install_q[$];

  int failures;
  int violations;
  int lease_checks;
  int number_checks;

  function void failed(int sa, bit read, longint unsigned now);
    failures++;
    if (!fail_cycle.exists(sa)) begin
      fail_cycle[sa] = now;
      fail_read[sa]  = read;
    end
    forget_restart(sa);
  endfunction

  function void forget_restart(int sa);
    if (reinstalled.exists(sa)) reinstalled.delete(sa);
    if (lease_due.exists(sa)) lease_due.delete(sa);
    if (number_due.exists(sa)) number_due.delete(sa);
  endfunction

  // A newly raised AWVALID, checked before the responses of the same cycle
  function void new_write(int sa, longint unsigned addr, longint unsigned now);
    if (!fail_cycle.exists(sa) || fail_cycle[sa] >= now) return;
    violations++;
    sk_log::error($sformatf(
                  "fault watch: SA %0d write to 0x%0h raised at cycle %0d, %0d cycles after the failing %s response at cycle %0d",
                  sa,
                  addr,
                  now,
                  now - fail_cycle[sa],
                  fail_read[sa] ? "R" : "B",
                  fail_cycle[sa]
                  ));
  endfunction

  // Take the start from host memory at the first fetch after the new install
  function void fetch(int sa, bit [255:0] flags_beat, bit [255:0] seq_beat, bit [255:0] state_beat,
                      longint unsigned now);
    longint unsigned seq;
    longint unsigned lease;
    if (!reinstalled.exists(sa)) return;
    if (!flags_beat[SK_FLG_VALID] || flags_beat[SK_FLG_INGRESS]) return;
    seq   = seq_beat[63:0];
    lease = seq_beat[127:64];
    start[sa] = state_beat[SK_STB_CHECKED_OUT] ? lease : seq;
    lease_due[sa] = 1;
    if (start[sa] != 64'hffff_ffff_ffff_ffff) begin
      number_due[sa]   = start[sa] + 1;
      number_after[sa] = reinstalled[sa];
    end
    sk_log::info($sformatf(
                 "fault watch: SA %0d fetched at cycle %0d after its new install, host SEQ %0d LEASE %0d CHECKED_OUT %0d",
                 sa, now, seq, lease, state_beat[SK_STB_CHECKED_OUT]));
    reinstalled.delete(sa);
  endfunction

  // The lease write after that fetch must start from host memory
  function void state_write(int sa, bit [255:0] first, bit [255:0] second);
    longint unsigned want_lease;
    if (!lease_due.exists(sa)) return;
    lease_due.delete(sa);
    lease_checks++;
    want_lease = start[sa] > 64'hffff_ffff_ffff_ffff - 64'd65536 ? 64'hffff_ffff_ffff_ffff :
        start[sa] + 64'd65536;
    if (first[63:0] != start[sa] || first[127:64] != want_lease || !second[SK_STB_CHECKED_OUT])
      sk_log::error($sformatf(
                    "fault watch: SA %0d lease write after its new install carries SEQ %0d LEASE %0d CHECKED_OUT %0d, host memory gave start %0d",
                    sa,
                    first[63:0],
                    first[127:64],
                    second[SK_STB_CHECKED_OUT],
                    start[sa]
                    ));
  endfunction

  // The first number of that fetch is the start plus one. Packets that
  // entered before the install may still carry numbers of the old line.
  function void processed(int sa, longint unsigned number, longint unsigned in_cycle);
    if (!number_due.exists(sa)) return;
    if (number == number_due[sa]) begin
      number_checks++;
      number_due.delete(sa);
    end else if (in_cycle > number_after[sa]) begin
      number_checks++;
      sk_log::error($sformatf(
                    "fault watch: SA %0d first number after its new install is %0d, host memory gave %0d",
                    sa, number, number_due[sa]));
      number_due.delete(sa);
    end
  endfunction

  // Follow CMD_WORD writes at the AXI4-Lite port
  function void axil_sample(virtual sk_axil_if vif, longint unsigned now);
    bit [15:0] addr;
    bit [31:0] data;
    int sa;
    if (vif.awvalid && vif.awready) axil_addr_q.push_back(vif.awaddr);
    if (vif.wvalid && vif.wready) axil_data_q.push_back(vif.wdata);
    while (axil_addr_q.size() > 0 && axil_data_q.size() > 0) begin
      addr = axil_addr_q.pop_front();
      data = axil_data_q.pop_front();
      sa = -1;
      if (addr[15:2] == 14'(16'h0030 >> 2) && data[31:28] == SK_CMD_INSTALL) begin
        sa = int'(data[11:0]);
        forget_restart(sa);
        if (fail_cycle.exists(sa)) begin
          install_pending[sa] = fail_cycle[sa];
          reinstalled[sa] = now;
          fail_cycle.delete(sa);
        end
      end
      axil_install_q.push_back(sa);
    end

    // An install refused by a full queue never runs, so the fault stays
    if (vif.bvalid && vif.bready && axil_install_q.size() > 0) begin
      sa = axil_install_q.pop_front();
      if (sa >= 0 && install_pending.exists(sa)) begin
        if (vif.bresp != SK_AXI_RESP_OKAY) begin
          fail_cycle[sa] = install_pending[sa];
          forget_restart(sa);
        end
        install_pending.delete(sa);
      end
    end
  endfunction

  // Commands in flight are lost in a block reset. The faults stay, since no
  // SA is written again before its next install.
  function void block_reset();
    foreach (install_pending[sa]) fail_cycle[sa] = install_pending[sa];
    install_pending.delete();
    axil_addr_q.delete();
    axil_data_q.delete();
    axil_install_q.delete();
    reinstalled.delete();
    lease_due.delete();
    number_due.delete();
  endfunction

  function longint unsigned last_fail(int sa);
    return fail_cycle.exists(sa) ? fail_cycle[sa] : 0;
  endfunction

  function void report();
    sk_log::info($sformatf(
                 "fault watch: %0d failing responses, %0d writes raised after one, %0d lease writes and %0d first numbers checked after a new install",
                 failures, violations, lease_checks, number_checks));
  endfunction
endclass

class sk_host_mem;
  virtual sk_axi_if vif;
  virtual sk_ctl_if ctl;
  bit [255:0] mem[longint unsigned];
  longint unsigned ctx_base;

  // Latency and flow control
  int rd_lat_min = 20;
  int rd_lat_max = 60;
  int b_lat_min = 2;
  int b_lat_max = 20;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int r_gap_pct = 0;
  bit reorder = 1;
  bit interleave = 1;
  bit hold_last;
  bit trace;

  // Extra B latency for write-backs (CHECKED_OUT clear) of chosen SAs
  int write_back_delay[int];

  // Write-after-fault check, egress only
  sk_fault_watch watch;

  // SAs whose write responses wait for the test to choose them
  bit hold_writes_of[int];
  longint unsigned now_cycle;

  sk_mem_fault faults[$];
  sk_rd_burst rd_q[$];
  sk_wr_burst aw_q[$];
  sk_wr_burst b_q[$];
  bit [255:0] w_data_q[$];
  bit [31:0] w_strb_q[$];
  bit w_last_q[$];
  int wr_open[int];

  sk_rd_burst r_show;
  sk_rd_burst r_lock;
  sk_wr_burst b_show;
  bit in_reset;

  // Handshake history for the stability checks
  bit ar_wait;
  bit [82:0] ar_prev;
  bit aw_wait;
  bit [82:0] aw_prev;
  bit w_wait;
  bit [288:0] w_prev;

  // Statistics
  int reads;
  int writes;
  int read_errors;
  int write_errors;
  int bridge_completions;
  int reads_of[int];
  int writes_of[int];
  int max_open_reads;

  function new(virtual sk_axi_if vif, virtual sk_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function void set_latency(int rd_min, int rd_max, int b_min, int b_max);
    rd_lat_min = rd_min;
    rd_lat_max = rd_max;
    b_lat_min  = b_min;
    b_lat_max  = b_max;
  endfunction

  function int ctx_index(longint unsigned addr);
    return int'((addr - ctx_base) >> 9);
  endfunction

  function longint unsigned ctx_addr(int sa);
    return ctx_base + 512 * longint'(sa);
  endfunction

  // Backdoor access
  function bit [255:0] peek(longint unsigned beat_addr);
    if (mem.exists(beat_addr)) return mem[beat_addr];
    return '0;
  endfunction

  function void write_image(int sa, ref sk_ctx_img_t img);
    longint unsigned base;
    bit [255:0] beat;
    base = ctx_addr(sa) >> 5;
    for (int b = 0; b < 16; b++) begin
      for (int k = 0; k < 32; k++) beat[8*k+:8] = img[32*b+k];
      mem[base+b] = beat;
    end
  endfunction

  function void read_image(int sa, ref sk_ctx_img_t img);
    longint unsigned base;
    bit [255:0] beat;
    base = ctx_addr(sa) >> 5;
    for (int b = 0; b < 16; b++) begin
      beat = peek(base + b);
      for (int k = 0; k < 32; k++) img[32*b+k] = beat[8*k+:8];
    end
  endfunction

  // Arm an error response for the next accesses that touch one context
  function void add_fault(bit write, int sa, bit [1:0] resp, int count = 1);
    sk_mem_fault f = new();
    f.write = write;
    f.lo = ctx_addr(sa);
    f.hi = ctx_addr(sa) + 511;
    f.resp = resp;
    f.count = count;
    faults.push_back(f);
  endfunction

  function bit [1:0] take_fault(bit write, longint unsigned addr);
    foreach (faults[i]) begin
      if (faults[i].write == write && faults[i].count > 0 && addr >= faults[i].lo &&
          addr <= faults[i].hi) begin
        faults[i].count--;
        return faults[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function int faults_left();
    int n;
    n = 0;
    foreach (faults[i]) n += faults[i].count;
    return n;
  endfunction

  function bit partial_write();
    return aw_q.size() > 0 && aw_q[0].data.size() > 0;
  endfunction

  function int outstanding();
    return rd_q.size() + aw_q.size() + b_q.size();
  endfunction

  function void apply_write(sk_wr_burst w);
    longint unsigned beat_addr;
    bit [255:0] word;
    for (int b = 0; b < w.data.size(); b++) begin
      beat_addr = (w.addr >> 5) + b;
      word = peek(beat_addr);
      for (int k = 0; k < 32; k++) if (w.strb[b][k]) word[8*k+:8] = w.data[b][8*k+:8];
      mem[beat_addr] = word;
    end
  endfunction

  function void drive(longint unsigned now);
    if (!ctl.rst_n) begin
      vif.arready = 0;
      vif.awready = 0;
      vif.wready = 0;
      vif.rvalid = 0;
      vif.bvalid = 0;
      r_show = null;
      b_show = null;
      return;
    end
    vif.arready = sk_chance(ar_ready_pct);
    vif.awready = sk_chance(aw_ready_pct);
    vif.wready  = sk_chance(w_ready_pct);
    if (r_show == null) pick_read(now);
    if (b_show == null) pick_write_response(now);
  endfunction

  function void pick_read(longint unsigned now);
    sk_rd_burst cands[$];
    bit [15:0] seen;
    sk_rd_burst b;
    seen = 0;
    if (!interleave && r_lock != null) begin
      cands.push_back(r_lock);
    end else begin
      foreach (rd_q[i]) begin
        if (!seen[rd_q[i].id]) begin
          seen[rd_q[i].id] = 1;
          if (rd_q[i].due <= now && !(hold_last && rd_q[i].beat == rd_q[i].len))
            cands.push_back(rd_q[i]);
        end
      end
    end
    if (cands.size() == 0 || sk_chance(r_gap_pct)) begin
      vif.rvalid = 0;
      return;
    end
    b = reorder ? cands[$urandom_range(cands.size()-1, 0)] : cands[0];
    vif.rid = b.id;
    vif.rdata = peek((b.addr >> 5) + b.beat);
    vif.rresp = (b.err_beat == b.beat) ? b.err_resp : 2'b00;
    vif.rlast = (b.beat == b.len);
    vif.rvalid = 1;
    r_show = b;
  endfunction

  function void pick_write_response(longint unsigned now);
    sk_wr_burst cands[$];
    bit [15:0] seen;
    sk_wr_burst w;
    seen = 0;
    foreach (b_q[i]) begin
      if (!seen[b_q[i].id]) begin
        seen[b_q[i].id] = 1;
        if (b_q[i].due <= now && !b_q[i].held) cands.push_back(b_q[i]);
      end
    end
    if (cands.size() == 0) begin
      vif.bvalid = 0;
      return;
    end
    w = reorder ? cands[$urandom_range(cands.size()-1, 0)] : cands[0];
    vif.bid = w.id;
    vif.bresp = w.resp;
    vif.bvalid = 1;
    b_show = w;
  endfunction

  // Bridge behaviour when the block enters reset
  function void bridge_reset();
    if (aw_q.size() > 0 && aw_q[0].data.size() > 0) begin
      apply_write(aw_q[0]);
      bridge_completions++;
      sk_log::info($sformatf(
                   "bridge: completed a write to 0x%0h after %0d of %0d beats",
                   aw_q[0].addr,
                   aw_q[0].data.size(),
                   aw_q[0].len + 1
                   ));
    end
    if (rd_q.size() + b_q.size() > 0)
      sk_log::info($sformatf(
                   "bridge: discarded %0d reads and %0d write responses", rd_q.size(), b_q.size()));
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    wr_open.delete();
    r_show  = null;
    r_lock  = null;
    b_show  = null;
    ar_wait = 0;
    aw_wait = 0;
    w_wait  = 0;
  endfunction

  function void remove_read(sk_rd_burst b);
    foreach (rd_q[i]) begin
      if (rd_q[i] == b) begin
        rd_q.delete(i);
        return;
      end
    end
  endfunction

  function void remove_response(sk_wr_burst w);
    foreach (b_q[i]) begin
      if (b_q[i] == w) begin
        b_q.delete(i);
        return;
      end
    end
  endfunction

  function void accept_read(longint unsigned now);
    sk_rd_burst b = new();
    int sa;
    longint unsigned offset;
    b.id = vif.arid;
    b.addr = vif.araddr;
    b.len = vif.arlen;
    b.beat = 0;
    b.due = now + longint'(sk_between(rd_lat_min, rd_lat_max));
    b.err_beat = -1;
    sa = ctx_index(b.addr);
    offset = (b.addr - ctx_base) & 511;

    // Check the read against the context layout and write ordering
    if (vif.arsize != 3'd5 || vif.arburst != 2'd1)
      sk_log::error($sformatf("mem: AR size %0d burst %0d", vif.arsize, vif.arburst));
    if (b.addr < ctx_base || sa >= 4096 || offset != 0 || b.len != SK_CTX_EG_FILL_BEATS - 1)
      sk_log::error($sformatf("mem: AR addr 0x%0h len %0d is not a context fetch", b.addr, b.len));
    if (b.id >= SK_FILL_SLOTS) sk_log::error($sformatf("mem: ARID %0d out of range", b.id));
    if (wr_open.exists(sa) && wr_open[sa] > 0)
      sk_log::error($sformatf(
                    "mem: fetch of SA %0d issued with %0d of its writes awaiting B", sa, wr_open[sa]
                    ));
    if (watch != null)
      watch.fetch(sa, peek(b.addr >> 5), peek((b.addr >> 5) + SK_CTX_MUT_BEAT),
                  peek((b.addr >> 5) + SK_CTX_MUT_BEAT + 1), now);

    b.err_resp = take_fault(0, b.addr);
    if (b.err_resp != 0) begin
      b.err_beat = sk_between(0, b.len);
      read_errors++;
    end
    if (trace)
      sk_log::info(
          $sformatf(
          "mem: AR id %0d SA %0d due %0d%s", b.id, sa, b.due, b.err_resp != 0 ? " with error" : ""
          ));
    rd_q.push_back(b);
    reads++;
    if (reads_of.exists(sa)) reads_of[sa]++;
    else reads_of[sa] = 1;
    if (rd_q.size() > max_open_reads) max_open_reads = rd_q.size();
  endfunction

  function void accept_write_address();
    sk_wr_burst w = new();
    int sa;
    longint unsigned offset;
    w.id = vif.awid;
    w.addr = vif.awaddr;
    w.len = vif.awlen;
    w.aw_cycle = now_cycle;
    sa = ctx_index(w.addr);
    offset = (w.addr - ctx_base) & 511;
    if (vif.awsize != 3'd5 || vif.awburst != 2'd1)
      sk_log::error($sformatf("mem: AW size %0d burst %0d", vif.awsize, vif.awburst));
    if (w.addr < ctx_base || sa >= 4096 || offset != SK_CTX_SEQ || w.len != 1)
      sk_log::error($sformatf("mem: AW addr 0x%0h len %0d is not a state write", w.addr, w.len));
    if (w.id != SK_AXI_WR_ID) sk_log::error($sformatf("mem: AWID %0d is not 0", w.id));
    w.resp = take_fault(1, w.addr);
    if (w.resp != 0) write_errors++;
    if (wr_open.exists(sa)) wr_open[sa]++;
    else wr_open[sa] = 1;
    aw_q.push_back(w);
    writes++;
    if (writes_of.exists(sa)) writes_of[sa]++;
    else writes_of[sa] = 1;
  endfunction

  // Pair data beats with addresses, in order
  function void match_writes(longint unsigned now);
    sk_wr_burst w;
    while (aw_q.size() > 0 && w_data_q.size() > 0) begin
      w = aw_q[0];
      w.data.push_back(w_data_q.pop_front());
      w.strb.push_back(w_strb_q.pop_front());
      if (w_last_q.pop_front() != (w.data.size() == w.len + 1))
        sk_log::error(
            $sformatf(
            "mem: WLAST wrong on beat %0d of a %0d-beat write", w.data.size() - 1, w.len + 1));
      if (w.data.size() == w.len + 1) begin
        if (watch != null) watch.state_write(ctx_index(w.addr), w.data[0], w.data[1]);
        w.held = hold_writes_of.exists(ctx_index(w.addr));
        if (w.resp == 2'b00 && !w.held) apply_write(w);
        if (trace)
          sk_log::info($sformatf(
                       "mem: W SA %0d SEQ %0d LEASE %0d STATE %0d%s",
                       ctx_index(
                           w.addr
                       ),
                       w.data[0][63:0],
                       w.data[0][127:64],
                       w.data[1][31:0],
                       w.resp != 0 ? " refused" : ""
                       ));
        w.due = now + longint'(sk_between(b_lat_min, b_lat_max));
        if (write_back_delay.exists(ctx_index(w.addr)) && !w.data[1][SK_STB_CHECKED_OUT])
          w.due += longint'(write_back_delay[ctx_index(w.addr)]);
        b_q.push_back(w);
        void'(aw_q.pop_front());
      end
    end
  endfunction

  // Give a held write its response, writing host memory only when it is OKAY
  function void settle(sk_wr_burst w, bit [1:0] resp);
    if (!w.held) return;
    w.held = 0;
    w.resp = resp;
    if (resp == 2'b00) apply_write(w);
    else write_errors++;
  endfunction

  function void sample (longint unsigned now);
    int sa;
    now_cycle = now;
    if (!ctl.rst_n) begin
      if (!in_reset) begin
        bridge_reset();
        if (watch != null) watch.block_reset();
      end
      in_reset = 1;
      return;
    end
    in_reset = 0;

    // Read data
    if (vif.rvalid && vif.rready && r_show != null) begin
      if (watch != null && vif.rresp[1]) watch.failed(ctx_index(r_show.addr), 1, now);
      r_show.beat++;
      if (r_show.beat > r_show.len) begin
        remove_read(r_show);
        if (r_lock == r_show) r_lock = null;
      end else if (!interleave) begin
        r_lock = r_show;
      end
      r_show = null;
    end

    // Write response
    if (vif.bvalid && vif.bready && b_show != null) begin
      sa = ctx_index(b_show.addr);
      if (trace) sk_log::info($sformatf("mem: B SA %0d resp %0d", sa, b_show.resp));
      if (watch != null && vif.bresp[1]) watch.failed(sa, 0, now);
      if (wr_open.exists(sa)) wr_open[sa]--;
      remove_response(b_show);
      b_show = null;
    end

    // A write address raised in this cycle, not one still waiting for AWREADY
    if (watch != null && vif.awvalid && !aw_wait) watch.new_write(ctx_index(vif.awaddr), vif.awaddr, now);

    // Stable payload while waiting
    if (ar_wait && (!vif.arvalid || ar_prev != {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst}))
      sk_log::error("mem: AR changed before it was accepted");
    if (aw_wait && (!vif.awvalid || aw_prev != {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst}))
      sk_log::error("mem: AW changed before it was accepted");
    if (w_wait && (!vif.wvalid || w_prev != {vif.wdata, vif.wstrb, vif.wlast}))
      sk_log::error("mem: W changed before it was accepted");
    ar_wait = vif.arvalid && !vif.arready;
    ar_prev = {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst};
    aw_wait = vif.awvalid && !vif.awready;
    aw_prev = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst};
    w_wait  = vif.wvalid && !vif.wready;
    w_prev  = {vif.wdata, vif.wstrb, vif.wlast};

    // New requests
    if (vif.arvalid && vif.arready) accept_read(now);
    if (vif.awvalid && vif.awready) accept_write_address();
    if (vif.wvalid && vif.wready) begin
      w_data_q.push_back(vif.wdata);
      w_strb_q.push_back(vif.wstrb);
      w_last_q.push_back(vif.wlast);
    end
    match_writes(now);
  endfunction
endclass
