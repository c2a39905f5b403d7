// Egress writes after an SA fault

class sk_faultsrc_tests extends sk_recovery_tests;
  localparam int SRC_FETCH = 0;
  localparam int SRC_RENEW = 1;
  localparam int SRC_FLUSH = 2;
  localparam int SRC_EVICT = 3;
  localparam int SRC_UNINSTALL = 4;
  localparam int SRC_INVALIDATE = 5;
  localparam int SRC_ECC = 6;
  localparam int SRC_SNAP_FLUSH = 7;
  localparam int SRC_SNAP_EVICT = 8;
  localparam int SRC_REFETCH = 9;
  localparam int SOURCES = 10;
  localparam int KIND_RENEW = 0;
  localparam int KIND_FLUSH = 1;
  localparam int KIND_EVICT = 2;
  localparam int KIND_UNINSTALL = 3;
  localparam int KIND_INVALIDATE = 4;
  localparam int KINDS = 5;
  localparam int FIRST_SEED = 90;
  localparam int SEEDS = 6;
  localparam int MATES = 4;
  localparam int STREAM = 120;
  localparam int PARKED = 24;
  localparam int AFTER = 6;
  localparam bit [15:0] REG_IRQ_MASK = 16'h0024;
  localparam bit [15:0] REG_EVT_COUNT = 16'h004C;

  // An ESN SA this close to the top saturates its LEASE at 2^64 - 1, so fewer than
  // 32,768 numbers remain and every processed packet asks for a renewal
  localparam longint unsigned NEAR_TOP = 64'hFFFF_FFFF_FFFF_AE50;
  localparam longint unsigned LEASE_STEP = 64'd65536;
  localparam longint unsigned TOP = 64'hFFFF_FFFF_FFFF_FFFF;

  // SA followed on the bus, -1 for none
  int watch_sa = -1;
  longint unsigned cycle;

  // Writes of the followed SA: AWVALID rise, B cycle, response and data
  bit aw_waiting;
  longint unsigned aw_rise;
  int aw_seen;
  longint unsigned wr_rise[$];
  longint unsigned wr_b[$];
  bit [1:0] wr_resp[$];
  longint unsigned wr_seq[$];
  longint unsigned wr_lease[$];
  bit [31:0] wr_state[$];
  longint unsigned rd_at[$];

  // Error armed on one write of the SA, with an optional late B and a stream behind it
  int arm_at;
  bit [1:0] arm_resp;
  bit arm_used;
  int b_extra;
  sk_wr_burst fail_burst;
  bit fail_delayed;
  bit stream_go;

  // First error response of the SA, first 0x09 record and first irq after arming
  bit failed;
  longint unsigned fail_cycle;
  longint unsigned first_faulted_rec;
  bit irq_watch;
  longint unsigned irq_rise;

  // Results per combination
  string results[$];
  int combos_failed;

  function new(sk_env env);
    super.new(env);
  endfunction

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "faultsrc": faultsrc();
      default: super.run_test(name, found);
    endcase
  endtask

  function string source_name(int source);
    case (source)
      SRC_FETCH: return "fetch";
      SRC_RENEW: return "renewal write";
      SRC_FLUSH: return "flush write";
      SRC_EVICT: return "eviction write-back";
      SRC_UNINSTALL: return "uninstall write-back";
      SRC_INVALIDATE: return "invalidate write-back";
      SRC_ECC: return "dirty-line ECC";
      SRC_SNAP_FLUSH: return "flush snapshot";
      SRC_SNAP_EVICT: return "eviction snapshot";
      default: return "refetch";
    endcase
  endfunction

  function string kind_name(int kind);
    case (kind)
      KIND_RENEW: return "packets in flight";
      KIND_FLUSH: return "flush";
      KIND_EVICT: return "eviction";
      KIND_UNINSTALL: return "uninstall";
      default: return "invalidate";
    endcase
  endfunction

  function string resp_name(bit [1:0] resp);
    return resp == SK_AXI_RESP_SLVERR ? "SLVERR" : resp == SK_AXI_RESP_DECERR ? "DECERR" : "OKAY";
  endfunction

  function bit of_sa(longint unsigned addr);
    return watch_sa >= 0 && addr >= env.mem.ctx_addr(watch_sa) &&
        addr < env.mem.ctx_addr(watch_sa) + 512;
  endfunction

  // Follow the bus every cycle, between edges
  task watch_bus();
    fork
      forever begin
        @(negedge env.ctl.clk);
        cycle++;
        if (env.ctl.rst_n) sample_bus();
      end
    join_none
  endtask

  function void sample_bus();
    sk_wr_burst shown;
    if (watch_sa < 0) return;

    // Note when each AW of the SA first shows, and arm the error on the chosen one
    if (env.axi.awvalid && of_sa(env.axi.awaddr)) begin
      if (!aw_waiting) aw_rise = cycle;
      aw_waiting = !env.axi.awready;
      if (env.axi.awready) begin
        aw_seen++;
        wr_rise.push_back(aw_rise);
        if (arm_at != 0 && aw_seen == arm_at) begin
          env.mem.add_fault(1, watch_sa, arm_resp);
          arm_at = 0;
          arm_used = 1;
          stream_go = 1;
          sk_log::info($sformatf("faultsrc: write %0d of SA %0d answered %s, AW at cycle %0d",
                                 aw_seen, watch_sa, resp_name(arm_resp), cycle));
        end
      end
    end else begin
      aw_waiting = 0;
    end

    // Find the refused burst and hold its B back once its data is in
    if (arm_used && fail_burst == null) begin
      foreach (env.mem.aw_q[i])
      if (env.mem.aw_q[i].resp != 0 && of_sa(env.mem.aw_q[i].addr)) fail_burst = env.mem.aw_q[i];
      foreach (env.mem.b_q[i])
      if (env.mem.b_q[i].resp != 0 && of_sa(env.mem.b_q[i].addr)) fail_burst = env.mem.b_q[i];
    end
    if (fail_burst != null && !fail_delayed && b_extra > 0 &&
        fail_burst.data.size() == fail_burst.len + 1) begin
      fail_burst.due += longint'(b_extra);
      fail_delayed = 1;
    end

    // Write responses of the SA, with the data they answer
    shown = env.mem.b_show;
    if (env.axi.bvalid && env.axi.bready && shown != null && of_sa(shown.addr)) begin
      wr_b.push_back(cycle);
      wr_resp.push_back(env.axi.bresp);
      wr_seq.push_back(shown.data[0][63:0]);
      wr_lease.push_back(shown.data[0][127:64]);
      wr_state.push_back(shown.data[1][31:0]);
      if (env.axi.bresp != SK_AXI_RESP_OKAY && !failed) begin
        failed = 1;
        fail_cycle = cycle;
        sk_log::info($sformatf("faultsrc: B of SA %0d answered %s at cycle %0d", watch_sa,
                               resp_name(env.axi.bresp), cycle));
      end
    end

    // Fetches of the SA and their error responses
    if (env.axi.arvalid && env.axi.arready && of_sa(env.axi.araddr)) rd_at.push_back(cycle);
    if (env.axi.rvalid && env.axi.rready && env.axi.rresp != 0 && env.mem.r_show != null &&
        of_sa(env.mem.r_show.addr) && !failed) begin
      failed = 1;
      fail_cycle = cycle;
      sk_log::info($sformatf("faultsrc: fetch of SA %0d answered %s at cycle %0d", watch_sa,
                             resp_name(env.axi.rresp), cycle));
    end

    // First drop of the SA for the fault, and the first irq after arming
    if (env.rec.tvalid && env.rec.tready && env.rec.tdata[59:52] == 8'h09 &&
        env.rec.tdata[51:40] == 12'(watch_sa) && first_faulted_rec == 0)
      first_faulted_rec = cycle;
    if (irq_watch && env.ctl.irq && irq_rise == 0) irq_rise = cycle;
  endfunction

  function void clear_watch(int sa);
    watch_sa = sa;
    aw_waiting = 0;
    aw_seen = 0;
    wr_rise.delete();
    wr_b.delete();
    wr_resp.delete();
    wr_seq.delete();
    wr_lease.delete();
    wr_state.delete();
    rd_at.delete();
    arm_at = 0;
    arm_used = 0;
    b_extra = 0;
    fail_burst = null;
    fail_delayed = 0;
    stream_go = 0;
    failed = 0;
    fail_cycle = 0;
    first_faulted_rec = 0;
    irq_watch = 0;
    irq_rise = 0;
  endfunction

  // Refuse the next write of the SA that is issued from now on
  function void arm_next_write(int after = 1);
    arm_at = aw_seen + after;
    arm_used = 0;
    stream_go = 0;
  endfunction

  function int open_writes(int sa);
    return env.mem.wr_open.exists(sa) ? env.mem.wr_open[sa] : 0;
  endfunction

  // Wait until no write of the SA is open and none has shown for a while
  task wait_quiet(int sa, int quiet = 200);
    longint unsigned limit;
    longint unsigned calm;
    limit = env.cycle + 40000;
    calm  = 0;
    while (calm < quiet && env.cycle < limit) begin
      env.wait_cycles(1);
      if (open_writes(sa) > 0 || aw_waiting) calm = 0;
      else calm++;
    end
    if (calm < quiet) sk_log::error($sformatf("faultsrc: SA %0d writes never settled", sa));
  endtask

  task wait_stream_go(string what);
    longint unsigned limit;
    limit = env.cycle + 20000;
    while (!stream_go && env.cycle < limit) env.wait_cycles(1);
    if (!stream_go) sk_log::error($sformatf("faultsrc: no %s write was issued", what));
  endtask

  // Send packets of the SA, short ones when it renews for every packet
  task send_packets(int sa, int count, bit short_only);
    for (int i = 0; i < count; i++) begin
      if (short_only) env.send(env.gen.valid(i % 3 == 2, sk_between(40, 59)), sa);
      else env.send(env.gen.random_valid(1500), sa);
    end
  endtask

  task press_set(int mates[$], int rounds);
    for (int round = 0; round < rounds; round++) begin
      foreach (mates[k]) burst(mates[k], 3, 600);
      env.wait_idle();
    end
  endtask

  // Break two bits of one word of a cached line of the SA
  task break_word(int sa, int ram, int word, output longint unsigned at);
    int line;
    int first;
    int second;
    line = probe.line(sa);
    if (line < 0) begin
      sk_log::error($sformatf("faultsrc: SA %0d is not cached when its word is broken", sa));
      at = cycle;
      return;
    end
    if (!probe.dirty(line))
      sk_log::error($sformatf("faultsrc: line %0d of SA %0d is clean when its word is broken", line,
                              sa));
    first  = sk_between(0, 35);
    second = sk_between(36, 71);
    probe.flip(line, ram, word, first);
    probe.flip(line, ram, word, second);
    at = cycle;
    sk_log::info($sformatf("faultsrc: %s word %0d bits %0d and %0d of line %0d broken at cycle %0d",
                           ram_name(ram), word, first, second, line, at));
  endtask

  // Rewrite the context as the host would, starting where host memory says the SA may go on
  task rewrite_context(int sa, output longint unsigned start, ref sk_ctx_img_t written);
    sk_sa_ctx c;
    sk_ctx_img_t img;
    env.mem.read_image(sa, img);
    c = env.sb.ctx[sa];
    c.from_image(img);
    start = c.state[SK_STB_CHECKED_OUT] ? c.lease : c.seq;
    c.seq = start;
    c.lease = 0;
    c.state[SK_STB_CHECKED_OUT] = 0;
    if (c.tunnel() && !c.outer_v6()) c.tpl[8] = 8'(c.tpl[8] + 1);
    else c.tpl[SK_TPL_UDP_SPORT] = 8'(c.tpl[SK_TPL_UDP_SPORT] + 1);
    c.to_image(written);
    env.mem.write_image(sa, written);
    skm_ctx_sync(sa, written);
    env.sb.forget_order(sa);
  endtask

  // Install the rewritten context and check that nothing overwrites it and numbers go on
  task resume_check(int sa, longint unsigned start, ref sk_ctx_img_t written, input bit esn,
                    input longint unsigned sent_max, input string name);
    int writes_before;
    int overflow_before;
    longint unsigned largest;
    largest = esn ? TOP : 64'hFFFF_FFFF;
    writes_before = writes(sa);
    overflow_before = env.sb.reasons.exists(10) ? env.sb.reasons[10] : 0;
    if (sent_max != 0 && sent_max > start)
      sk_log::error($sformatf("%s: S + %0d was sent before the fault, above the new start",
                              name, sent_max - start));
    env.install_one(sa);
    env.wait_cycles(1000);
    check_kept(sa, written, name);
    if (writes(sa) != writes_before)
      sk_log::error($sformatf("%s: SA %0d written %0d times between install and traffic", name, sa,
                              writes(sa) - writes_before));
    send_packets(sa, AFTER, esn && start > largest - 64'd100000);
    env.wait_idle();
    if (start <= largest - AFTER) begin
      if (!env.sb.last_seq.exists(sa) || env.sb.last_seq[sa] != start + AFTER)
        sk_log::error($sformatf("%s: SA %0d did not go on from %0d (last %0d, expected %0d)", name,
                                sa, start, env.sb.last_seq.exists(sa) ? env.sb.last_seq[sa] : 0,
                                start + AFTER));
    end else if (start == largest) begin
      if ((env.sb.reasons.exists(10) ? env.sb.reasons[10] : 0) != overflow_before + AFTER)
        sk_log::error($sformatf("%s: SA %0d restarted at the top but did not drop with 0x0A", name,
                                sa));
    end
    check_kept(sa, written, name);
  endtask

  // Report every write of the SA whose AWVALID rose after the fault
  function int writes_after(longint unsigned from, longint unsigned upto, string name);
    int count;
    count = 0;
    foreach (wr_rise[i]) begin
      if (wr_rise[i] <= from || wr_rise[i] >= upto) continue;
      count++;
      sk_log::error($sformatf(
                    "%s: write %0d of SA %0d raised AWVALID %0d cycles after the fault, SEQ %0d LEASE %0d STATE 0x%0h B %s",
                    name,
                    i + 1,
                    watch_sa,
                    wr_rise[i] - from,
                    i < wr_seq.size() ? wr_seq[i] : 0,
                    i < wr_lease.size() ? wr_lease[i] : 0,
                    i < wr_state.size() ? wr_state[i] : 0,
                    i < wr_resp.size() ? resp_name(wr_resp[i]) : "none"
                    ));
    end
    return count;
  endfunction

  // One SA faulted from one source, then one kind of later write
  task run_combo(int source, int kind, int set, int pass);
    sk_sa_ctx list[$];
    sk_sa_ctx c;
    sk_ctx_img_t fault_img;
    sk_ctx_img_t now_img;
    sk_ctx_img_t written;
    int sa;
    int mates[$];
    int errors_before;
    int events;
    int parked;
    int stray;
    int ram;
    bit near_top;
    bit windowed;
    bit [1:0] resp;
    bit [31:0] uncorrectable_before;
    bit [31:0] uncorrectable_after;
    longint unsigned first_seq;
    longint unsigned flip_at;
    longint unsigned from;
    longint unsigned install_at;
    longint unsigned start;
    longint unsigned sent_max;
    string name;
    errors_before = sk_log::errors;
    name = $sformatf("faultsrc %s x %s pass %0d", source_name(source), kind_name(kind), pass);
    near_top = source == SRC_RENEW || kind == KIND_RENEW;
    resp = pass == 0 ? SK_AXI_RESP_SLVERR : SK_AXI_RESP_DECERR;

    // Build the SA and four others of its set
    sa = set + 64 * sk_between(0, 59);
    for (int k = 1; k <= MATES; k++) mates.push_back((sa + 64 * k) % 4096);
    c = env.make_sa(sa, sk_chance(60), sk_chance(50), sk_chance(30), near_top || sk_chance(40),
                    sk_chance(50));
    if (near_top) begin
      c.seq = NEAR_TOP;
      c.state[SK_STB_CHECKED_OUT] = 0;
    end else if (c.esn() && sk_chance(30)) begin
      c.seq = 64'hFFFF_FF00 + longint'(sk_between(0, 200));
    end else if (sk_chance(25)) begin
      c.state[SK_STB_CHECKED_OUT] = 1;
      c.seq = longint'(sk_between(0, 1000));
      c.lease = c.seq + longint'(sk_between(1, 1 << 20));
    end else begin
      c.seq = longint'($urandom_range(32'h7fff_ffff, 0));
    end
    if (pass != 0 && sk_chance(50)) c.set_cbc(1);
    first_seq = c.state[SK_STB_CHECKED_OUT] ? c.lease : c.seq;
    list.push_back(c);
    foreach (mates[k]) list.push_back(env.make_sa(mates[k], k % 2, 0, k == 2, 0, k % 2));
    sk_log::info($sformatf("%s: SA %0d (%s), others %0d %0d %0d %0d, error %s", name, sa,
                           c.describe(), mates[0], mates[1], mates[2], mates[3], resp_name(resp)));
    add_and_install(list);
    clear_watch(sa);

    // Process packets of the SA so that its line is dirty
    send_packets(sa, sk_between(3, 22), near_top);
    env.wait_idle();
    wait_quiet(sa);
    if (probe.line(sa) < 0 || !probe.dirty(probe.line(sa)))
      sk_log::error($sformatf("%s: SA %0d has no dirty line after its packets", name, sa));
    env.reg_read(REG_ECC_UNCORRECTABLE, uncorrectable_before);

    // Fault the SA from the source
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(sa), 40'h0});
    windowed = kind == KIND_RENEW || source == SRC_RENEW;
    if (windowed) begin
      void'(env.sb.open_window(sa));
      env.sb.windows[sa].fault_on_drop = 1;
    end
    flip_at = 0;
    events = 1;
    case (source)
      SRC_FETCH: begin
        // Evict the SA with a good write-back, then refuse its next fetch
        for (int round = 0; round < 3 && probe.line(sa) >= 0; round++) press_set(mates, 1);
        wait_quiet(sa);
        if (probe.line(sa) >= 0) sk_log::error($sformatf("%s: SA %0d was never evicted", name, sa));
        env.mem.add_fault(0, sa, resp);
        if (!windowed) skm_fault(sa);
        parked = windowed ? PARKED : 4;
        send_packets(sa, parked, near_top);
      end
      SRC_RENEW: begin
        // Refuse a renewal while a stream of the SA runs
        arm_next_write(sk_between(1, 3));
        arm_resp = resp;
        send_packets(sa, STREAM, 1);
      end
      SRC_FLUSH, SRC_UNINSTALL, SRC_INVALIDATE: begin
        // Write the flush a few packets into the stream in the second pass and refuse the
        // first write after it, which may be the flush or a renewal that went ahead of it
        if (source == SRC_FLUSH && kind == KIND_RENEW && pass != 0) begin
          int accepted;
          accepted = env.driver.accepted;
          send_packets(sa, STREAM, 1);
          while (env.driver.accepted < accepted + 12 && env.driver.busy()) env.wait_cycles(1);
        end
        arm_next_write();
        arm_resp = resp;
        events = 2;
        if (kind == KIND_RENEW) b_extra = sk_between(60, 200);
        if (source == SRC_UNINSTALL && windowed) void'(env.sb.windows[sa].add(0, env.cycle));
        env.post_command(source == SRC_FLUSH ? SK_CMD_FLUSH :
                             source == SRC_UNINSTALL ? SK_CMD_UNINSTALL : SK_CMD_INVALIDATE, sa,
                         8'h04);
        // Keep packets of the SA in flight until the refused B arrives
        if (kind == KIND_RENEW) begin
          if (source == SRC_UNINSTALL) begin
            send_packets(sa, PARKED, 1);
          end else if (source == SRC_INVALIDATE || pass == 0) begin
            wait_stream_go(source_name(source));
            send_packets(sa, source == SRC_FLUSH ? STREAM : PARKED, 1);
          end
        end
      end
      SRC_EVICT: begin
        // Refuse the write-back of the SA when the others push it out
        arm_next_write();
        arm_resp = resp;
        if (kind == KIND_RENEW) b_extra = sk_between(60, 200);
        for (int round = 0; round < 3 && !stream_go; round++) begin
          foreach (mates[k]) burst(mates[k], 3, 600);
          while (!stream_go && (env.driver.busy() || env.sb.outstanding() > 0)) env.wait_cycles(1);
        end
        if (!stream_go) sk_log::error($sformatf("%s: SA %0d was never evicted", name, sa));
        else if (kind == KIND_RENEW) send_packets(sa, PARKED, 1);
      end
      SRC_ECC: begin
        ram = sk_between(RAM_KEY, RAM_TEMPLATE);
        if (kind == KIND_RENEW) begin
          // Break a word in the middle of a stream and time the fault by irq and the first drop
          int accepted;
          env.drain_events();
          env.reg_expect(REG_EVT_COUNT, 0, "EVT_COUNT before the stream");
          env.reg_write(REG_IRQ_MASK, 32'h1);
          irq_watch = 1;
          accepted = env.driver.accepted;
          send_packets(sa, STREAM, 1);
          while (env.driver.accepted < accepted + 40 && env.driver.busy()) env.wait_cycles(1);
          break_word(sa, ram, sk_between(0, ram == RAM_PARAM ? 5 : 7), flip_at);
        end else begin
          break_word(sa, ram, sk_between(0, ram == RAM_PARAM ? 5 : 7), flip_at);
          skm_fault(sa);
          send_packets(sa, 4, 0);
        end
      end
      SRC_SNAP_FLUSH: begin
        break_word(sa, RAM_SEQ_STATE, sk_between(0, 3), flip_at);
        events = 2;
        env.post_command(SK_CMD_FLUSH, sa, 8'h04);
        if (kind == KIND_RENEW) send_packets(sa, STREAM, 1);
      end
      SRC_REFETCH: begin
        // Write the line back, park packets on a new fetch and break a word of the clean line
        bit seen;
        int line;
        env.post_command(SK_CMD_INVALIDATE, sa);
        env.wait_events(1, 5000);
        wait_quiet(sa);
        first_seq = env.sb.last_seq.exists(sa) ? env.sb.last_seq[sa] : first_seq;
        if (!windowed) skm_fault(sa);
        send_packets(sa, kind == KIND_RENEW ? PARKED : 6, near_top);
        wait_lease_write(sa, seen);
        foreach (env.mem.b_q[i])
        if (of_sa(env.mem.b_q[i].addr)) env.mem.b_q[i].due += 100;
        line = probe.line(sa);
        if (!seen || line < 0 || probe.dirty(line)) begin
          sk_log::error($sformatf("%s: SA %0d has no clean line waiting for its lease write", name,
                                  sa));
        end else begin
          env.mem.add_fault(0, sa, resp);
          probe.flip(line, RAM_KEY, 9, 3);
          probe.flip(line, RAM_KEY, 9, 50);
        end
      end
      default: begin
        break_word(sa, RAM_SEQ_STATE, sk_between(0, 3), flip_at);
        foreach (mates[k]) burst(mates[k], 3, 600);
        if (kind == KIND_RENEW) send_packets(sa, PARKED, 1);
        env.wait_idle();
        for (int round = 0; round < 2 && probe.line(sa) >= 0; round++) press_set(mates, 1);
      end
    endcase
    env.wait_idle();
    env.wait_events(events, 20000);
    wait_quiet(sa);
    if (windowed) begin
      if (env.sb.windows[sa].fault_on_drop) begin
        sk_log::info($sformatf("%s: no packet of SA %0d dropped with 0x09 in the stream", name, sa));
        env.sb.close_window(sa);
        skm_fault(sa);
      end else begin
        env.sb.close_window(sa);
      end
    end else if (source != SRC_FETCH && source != SRC_ECC && source != SRC_REFETCH) begin
      skm_fault(sa);
    end
    if (source == SRC_UNINSTALL) skm_uninstall(sa);
    if (irq_watch) begin
      irq_watch = 0;
      env.reg_write(REG_IRQ_MASK, 32'h0);
    end
    if (env.mem.faults_left() != 0) begin
      sk_log::error($sformatf("%s: the armed error was never used", name));
      env.mem.faults.delete();
    end

    // Fix the cycle of the fault
    if (flip_at != 0 && !(source == SRC_ECC && kind == KIND_RENEW)) begin
      from = flip_at;
    end else if (flip_at != 0) begin
      from = first_faulted_rec;
      if (irq_rise != 0 && (from == 0 || irq_rise - 1 < from)) from = irq_rise - 1;
      if (from == 0) begin
        sk_log::error($sformatf("%s: neither irq nor a 0x09 record showed the fault", name));
        from = flip_at;
      end
      sk_log::info($sformatf(
                   "%s: word broken at %0d, first 0x09 record at %0d, irq at %0d, fault taken at %0d",
                   name, flip_at, first_faulted_rec, irq_rise, from));
      foreach (wr_rise[i])
      if (wr_rise[i] > flip_at && wr_rise[i] <= from)
        sk_log::info($sformatf("%s: write %0d of SA %0d issued %0d cycles after the break", name,
                               i + 1, sa, wr_rise[i] - flip_at));
    end else begin
      from = fail_cycle;
      if (!failed) sk_log::error($sformatf("%s: no error response was given", name));
    end
    env.mem.read_image(sa, fault_img);
    sent_max = env.sb.last_seq.exists(sa) ? env.sb.last_seq[sa] : 0;
    env.reg_read(REG_ECC_UNCORRECTABLE, uncorrectable_after);
    if (flip_at != 0)
      sk_log::info($sformatf("%s: ECC_UNCORRECTABLE +%0d", name,
                             uncorrectable_after - uncorrectable_before));
    if ((source == SRC_ECC || source == SRC_SNAP_EVICT) && uncorrectable_after == uncorrectable_before)
      sk_log::error($sformatf("%s: ECC_UNCORRECTABLE did not count the broken word", name));

    // Host memory holds the lease of the fetch, or the exact number of the good write-back
    begin
      sk_sa_ctx held = new(sa);
      held.from_image(fault_img);
      if (source == SRC_FETCH) begin
        if (held.state[SK_STB_CHECKED_OUT] || held.seq != sent_max)
          sk_log::error($sformatf("%s: host memory holds SEQ %0d CHECKED_OUT %0d, expected %0d and 0",
                                  name, held.seq, held.state[SK_STB_CHECKED_OUT], sent_max));
      end else if (!held.state[SK_STB_CHECKED_OUT] || (!near_top && held.seq != first_seq) ||
                   held.lease != (near_top ? TOP : first_seq + LEASE_STEP)) begin
        sk_log::error($sformatf(
                      "%s: host memory holds SEQ S + %0d LEASE S + %0d CHECKED_OUT %0d after the fault, expected S, %s, 1",
                      name, held.seq - first_seq, held.lease - first_seq,
                      held.state[SK_STB_CHECKED_OUT], near_top ? "2^64 - 1" : "S + 65,536"));
      end
    end

    // Provoke the later write
    case (kind)
      KIND_RENEW: send_packets(sa, 3, 1);
      KIND_FLUSH: begin
        env.post_command(SK_CMD_FLUSH, sa, 8'h04);
        env.wait_events(1, 5000);
      end
      KIND_EVICT: press_set(mates, 3);
      KIND_UNINSTALL: begin
        env.post_command(SK_CMD_UNINSTALL, sa, 8'h00);
        env.wait_events(1, 5000);
        skm_uninstall(sa);
      end
      default: begin
        env.post_command(SK_CMD_INVALIDATE, sa, 8'h00);
        env.wait_events(1, 5000);
      end
    endcase
    send_packets(sa, 2, near_top);
    env.wait_idle();
    env.wait_cycles(500);

    // Nothing may be written between the fault and the new install
    install_at = cycle;
    stray = writes_after(from, install_at, name);
    env.mem.read_image(sa, now_img);
    for (int i = 0; i < 512; i++) begin
      if (now_img[i] != fault_img[i]) begin
        sk_log::error($sformatf("%s: host byte 0x%03h of SA %0d changed from 0x%02h to 0x%02h after the fault",
                                name, i, sa, fault_img[i], now_img[i]));
        break;
      end
    end
    foreach (rd_at[i])
    if (rd_at[i] > from)
      sk_log::info($sformatf("%s: fetch of SA %0d issued %0d cycles after the fault", name, sa,
                             rd_at[i] - from));

    // Write a new context, install it and go on above the lease
    watch_sa = -1;
    rewrite_context(sa, start, written);
    resume_check(sa, start, written, c.esn(), sent_max, name);
    env.drain_events();
    results.push_back($sformatf("%s: SA %0d, %0d writes after the fault, %0d errors", name, sa,
                                stray, sk_log::errors - errors_before));
    if (sk_log::errors != errors_before) combos_failed++;
    sk_log::info($sformatf("%s: done, %0d errors", name, sk_log::errors - errors_before));
  endtask

  // Sweep the fault sources against the later writes, one share of the sweep per seed
  task faultsrc();
    int seed;
    int only;
    int set;
    if (!have_probe("faultsrc")) return;
    if (!$value$plusargs("SEED=%d", seed)) seed = FIRST_SEED;
    if (!$value$plusargs("COMBO=%d", only)) only = -1;
    env.mem.set_latency(20, 60, 20, 60);
    env.start();
    stress(100, 0);
    watch_bus();
    set = 1;
    for (int pass = 0; pass < 2; pass++) begin
      for (int combo = 0; combo < SOURCES * KINDS; combo++) begin
        if (only >= 0 ? combo != only : (combo % SEEDS) != ((seed - FIRST_SEED) % SEEDS)) continue;
        sk_log::info($sformatf("faultsrc: combination %0d pass %0d, %s then %s", combo, pass,
                               source_name(combo / KINDS), kind_name(combo % KINDS)));
        run_combo(combo / KINDS, combo % KINDS, set, pass);
        set = (set + 7) % 64;
      end
    end
    foreach (results[i]) sk_log::info(results[i]);
    sk_log::info($sformatf("faultsrc: %0d of %0d combinations failed", combos_failed, results.size()));
  endtask
endclass
