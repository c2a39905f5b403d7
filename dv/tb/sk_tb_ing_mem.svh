// Host memory model with the ingress access rules

class sk_ing_host_mem extends sk_host_mem;
  int long_state_writes;
  int state_writes;
  int write_backs;
  int state_writes_of[int];
  int write_backs_of[int];
  int flush_open[int];
  int flush_writes_of[int];

  // SAs faulted by an error response, until an install of theirs is written
  longint unsigned fault_at[int];
  bit fault_by_read[int];
  int writes_after_fault;
  longint unsigned stray_cycle[$];
  int stray_sa[$];

  function new(virtual sk_axi_if vif, virtual sk_ctl_if ctl);
    super.new(vif, ctl);
  endfunction

  // Note the first error response of an SA, fetch or write
  function void note_fault(int sa, bit by_read, longint unsigned now);
    if (sa < 0 || sa >= 4096 || fault_at.exists(sa)) return;
    fault_at[sa] = now;
    fault_by_read[sa] = by_read;
    if (trace)
      sk_log::info($sformatf("mem: SA %0d faulted by %s error at cycle %0d", sa,
                             by_read ? "an R" : "a B", now));
  endfunction

  // Written install command of the SA lets its writes start again
  function void note_install(int sa);
    fault_at.delete(sa);
    fault_by_read.delete(sa);
  endfunction

  // A write address first raised after the error response of its SA
  function void check_new_write(longint unsigned now);
    int sa;
    if (!vif.awvalid || aw_wait || vif.awaddr < ctx_base) return;
    sa = ctx_index(vif.awaddr);
    if (!fault_at.exists(sa) || now <= fault_at[sa]) return;
    writes_after_fault++;
    stray_cycle.push_back(now);
    stray_sa.push_back(sa);
    sk_log::error($sformatf(
                  "mem: write of SA %0d to 0x%0h raised at cycle %0d, %0d cycles after its %s error at cycle %0d and before an install",
                  sa, vif.awaddr, now, now - fault_at[sa], fault_by_read[sa] ? "R" : "B",
                  fault_at[sa]));
  endfunction

  // Check a fetch: 12 beats from the context base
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
    if (vif.arsize != 3'd5 || vif.arburst != 2'd1)
      sk_log::error($sformatf("mem: AR size %0d burst %0d", vif.arsize, vif.arburst));
    if (b.addr < ctx_base || sa >= 4096 || offset != 0 || b.len != SK_CTX_IG_FILL_BEATS - 1)
      sk_log::error($sformatf("mem: AR addr 0x%0h len %0d is not an ingress fetch", b.addr, b.len));
    if (b.id >= SK_FILL_SLOTS) sk_log::error($sformatf("mem: ARID %0d out of range", b.id));
    if (wr_open.exists(sa) && wr_open[sa] > 0)
      sk_log::error($sformatf(
                    "mem: fetch of SA %0d issued with %0d of its writes awaiting B", sa, wr_open[sa]
                    ));
    b.err_resp = take_fault(0, b.addr);
    if (b.err_resp != 0) begin
      b.err_beat = sk_between(0, b.len);
      read_errors++;
    end
    if (trace)
      sk_log::info($sformatf(
                   "mem: AR id %0d SA %0d due %0d%s",
                   b.id,
                   sa,
                   b.due,
                   b.err_resp != 0 ? " with error" : ""
                   ));
    rd_q.push_back(b);
    reads++;
    if (reads_of.exists(sa)) reads_of[sa]++;
    else reads_of[sa] = 1;
    if (rd_q.size() > max_open_reads) max_open_reads = rd_q.size();
  endfunction

  // Check a write: the state (2 beats) or a write-back (6 beats) from 0xC0
  function void accept_write_address();
    sk_wr_burst w = new();
    int sa;
    longint unsigned offset;
    w.id = vif.awid;
    w.addr = vif.awaddr;
    w.len = vif.awlen;
    sa = ctx_index(w.addr);
    offset = (w.addr - ctx_base) & 511;
    if (vif.awsize != 3'd5 || vif.awburst != 2'd1)
      sk_log::error($sformatf("mem: AW size %0d burst %0d", vif.awsize, vif.awburst));
    if (w.addr < ctx_base || sa >= 4096 || offset != SK_CTX_SEQ || (w.len != 1 && w.len != 5))
      sk_log::error($sformatf("mem: AW addr 0x%0h len %0d is not an ingress state write", w.addr,
                              w.len));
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

  // Sort every completed write by its length and CHECKED_OUT
  function void check_write(sk_wr_burst w);
    bit [31:0] state;
    int sa;
    state = w.data[1][31:0];
    sa = ctx_index(w.addr);
    if (w.len == 1) begin
      state_writes++;
      if (state_writes_of.exists(sa)) state_writes_of[sa]++;
      else state_writes_of[sa] = 1;
      if (!state[SK_STB_CHECKED_OUT])
        sk_log::error($sformatf("mem: 2-beat state write of SA %0d has CHECKED_OUT clear", sa));
    end else if (!state[SK_STB_CHECKED_OUT]) begin
      write_backs++;
      if (write_backs_of.exists(sa)) write_backs_of[sa]++;
      else write_backs_of[sa] = 1;
    end else if (flush_open.exists(sa) && flush_open[sa] > 0) begin
      // A flush writes the whole state and leaves the SA checked out
      flush_open[sa]--;
      if (flush_writes_of.exists(sa)) flush_writes_of[sa]++;
      else flush_writes_of[sa] = 1;
    end else begin
      // Report a fetch that writes the whole state once, and count the rest
      if (long_state_writes == 0)
        sk_log::error($sformatf(
                      "mem: 6-beat write of SA %0d has CHECKED_OUT set, where a fetch writes 2 beats",
                      sa));
      else sk_log::errors++;
      long_state_writes++;
    end
  endfunction

  function void match_writes(longint unsigned now);
    sk_wr_burst w;
    while (aw_q.size() > 0 && w_data_q.size() > 0) begin
      w = aw_q[0];
      w.data.push_back(w_data_q.pop_front());
      w.strb.push_back(w_strb_q.pop_front());
      if (w_last_q.pop_front() != (w.data.size() == w.len + 1))
        sk_log::error($sformatf(
                      "mem: WLAST wrong on beat %0d of a %0d-beat write", w.data.size() - 1, w.len + 1
                      ));
      if (w.data.size() == w.len + 1) begin
        check_write(w);
        w.held = hold_writes_of.exists(ctx_index(w.addr));
        if (w.resp == 2'b00 && !w.held) apply_write(w);
        if (trace)
          sk_log::info($sformatf(
                       "mem: W SA %0d %0d beats SEQ %0d STATE %0d%s",
                       ctx_index(
                           w.addr
                       ),
                       w.len + 1,
                       w.data[0][63:0],
                       w.data[1][31:0],
                       w.resp != 0 ? " refused" : ""
                       ));
        w.due = now + longint'(sk_between(b_lat_min, b_lat_max));
        b_q.push_back(w);
        void'(aw_q.pop_front());
      end
    end
  endfunction

  // The base sample calls its own checks, so it is repeated here with these
  function void sample (longint unsigned now);
    int sa;
    if (!ctl.rst_n) begin
      if (!in_reset) bridge_reset();
      in_reset = 1;
      return;
    end
    in_reset = 0;

    // Read data
    if (vif.rvalid && vif.rready && r_show != null) begin
      if (vif.rresp[1]) note_fault(ctx_index(r_show.addr), 1, now);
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
      if (vif.bresp[1]) note_fault(sa, 0, now);
      if (wr_open.exists(sa)) wr_open[sa]--;
      remove_response(b_show);
      b_show = null;
    end

    // No new write of a faulted SA until it is installed again
    check_new_write(now);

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
