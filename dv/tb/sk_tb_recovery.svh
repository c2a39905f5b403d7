// SA cache recovery tests

// Calls into the SA cache probe, which lives in the testbench module
virtual class sk_sac_probe;
  pure virtual function int line(int sa);
  pure virtual function bit dirty(int line);
  pure virtual function bit busy(int line);
  pure virtual function bit refetching(int line);
  pure virtual function void flip(int line, int ram, int word, int bit_index);
  pure virtual function int resume_cycles(int sa);
  pure virtual function int fill_cycles(int sa);
  pure virtual function int refetches();
  pure virtual function int fault_burst();
endclass

class sk_recovery_tests extends sk_stress_tests;
  localparam bit [15:0] REG_ECC_CORRECTED = 16'h0060;
  localparam bit [15:0] REG_ECC_UNCORRECTABLE = 16'h0064;
  localparam int RAM_KEY = 0;
  localparam int RAM_HASH_KEY = 1;
  localparam int RAM_PARAM = 2;
  localparam int RAM_TEMPLATE = 3;
  localparam int RAM_SEQ_STATE = 4;
  localparam int RESUME_MARGIN = 64;
  localparam int STALL_LIMIT = 10000;

  static sk_sac_probe probe;
  bit watching;
  int max_stall;

  function new(sk_env env);
    super.new(env);
  endfunction

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "ecc_clean": ecc_clean();
      "ecc_corr": ecc_corr();
      "dr06": dr06();
      "dr08": dr08();
      "remiss_wb": remiss_wb();
      "rf_err": rf_err();
      default: super.run_test(name, found);
    endcase
  endtask

  function bit have_probe(string name);
    if (probe == null) sk_log::error($sformatf("%s: the SA cache probe is not connected", name));
    return probe != null;
  endfunction

  function string ram_name(int ram);
    case (ram)
      RAM_KEY: return "key";
      RAM_HASH_KEY: return "hash key";
      RAM_PARAM: return "parameter";
      RAM_TEMPLATE: return "template";
      default: return "sequence state";
    endcase
  endfunction

  // Track the longest run of input cycles with tvalid high and tready low
  task watch_input();
    max_stall = 0;
    watching  = 1;
    fork
      while (watching) begin
        @(posedge env.ctl.clk);
        if (env.driver.stall_run > max_stall) max_stall = env.driver.stall_run;
      end
    join_none
  endtask

  function int fetches(int sa);
    return env.mem.reads_of.exists(sa) ? env.mem.reads_of[sa] : 0;
  endfunction

  function int writes(int sa);
    return env.mem.writes_of.exists(sa) ? env.mem.writes_of[sa] : 0;
  endfunction

  // Wait until the SA sits in an idle line of the cache
  task wait_cached(int sa, string name, output int line);
    longint unsigned limit;
    limit = env.cycle + 20000;
    line  = probe.line(sa);
    while ((line < 0 || probe.busy(line)) && env.cycle < limit) begin
      env.wait_cycles(1);
      line = probe.line(sa);
    end
    if (line < 0 || probe.busy(line))
      sk_log::error($sformatf("%s: SA %0d never settled in the cache", name, sa));
  endtask

  // Rewrite the context after a fault as the host would, with the same key so that numbers
  // stay in one space, and with SEQ set to the LEASE that host memory holds
  task rewrite_after_fault(int sa, output longint unsigned start, ref sk_ctx_img_t written);
    sk_sa_ctx c;
    sk_ctx_img_t img;
    env.mem.read_image(sa, img);
    c = env.sb.ctx[sa];
    c.from_image(img);
    if (!c.state[SK_STB_CHECKED_OUT])
      sk_log::error($sformatf("SA %0d faulted with CHECKED_OUT clear in host memory", sa));
    start = c.lease;
    c.seq = c.lease;
    c.lease = 0;
    c.state[SK_STB_CHECKED_OUT] = 0;
    if (c.tunnel() && !c.outer_v6()) c.tpl[8] = 8'(c.tpl[8] + 1);
    else c.tpl[SK_TPL_UDP_SPORT] = 8'(c.tpl[SK_TPL_UDP_SPORT] + 1);
    c.to_image(written);
    env.mem.write_image(sa, written);
    skm_ctx_sync(sa, written);
    env.sb.forget_order(sa);
  endtask

  // Check that nothing but the mutable part from SEQ on has changed
  function void check_kept(int sa, ref sk_ctx_img_t written, input string name);
    sk_ctx_img_t img;
    env.mem.read_image(sa, img);
    for (int i = 0; i < 512; i++) begin
      if (i >= SK_CTX_SEQ && i < SK_CTX_WINDOW) continue;
      if (img[i] != written[i]) begin
        sk_log::error($sformatf(
                      "%s: SA %0d context byte 0x%03h is 0x%02h, the host wrote 0x%02h",
                      name,
                      sa,
                      i,
                      img[i],
                      written[i]
                      ));
        return;
      end
    end
  endfunction

  // Install a rewritten context and check that nothing overwrites it and numbers go on from it
  task resume_after_fault(int sa, longint unsigned start, ref sk_ctx_img_t written, input string name);
    int writes_before;
    writes_before = writes(sa);
    env.install_one(sa);
    env.wait_cycles(3000);
    check_kept(sa, written, name);
    if (writes(sa) != writes_before)
      sk_log::error($sformatf("%s: SA %0d written %0d times between install and traffic", name, sa,
                              writes(sa) - writes_before));
    burst(sa, 6, 1500);
    env.wait_idle();
    if (!env.sb.last_seq.exists(sa) || env.sb.last_seq[sa] != start + 6)
      sk_log::error($sformatf(
                    "%s: SA %0d did not go on from the rewritten context (last %0d, expected %0d)",
                    name,
                    sa,
                    env.sb.last_seq.exists(
                        sa
                    ) ? env.sb.last_seq[sa] : 0,
                    start + 6
                    ));
    check_kept(sa, written, name);
    sk_log::info($sformatf("%s: SA %0d resumed at %0d after the fault", name, sa, start + 1));
  endtask

  // Wait until the lease write that follows a fetch of the SA has all its data in memory
  task wait_lease_write(int sa, output bit seen);
    longint unsigned limit;
    limit = env.cycle + 20000;
    seen  = 0;
    while (!seen && env.cycle < limit) begin
      foreach (env.mem.b_q[i])
      if (env.mem.ctx_index(env.mem.b_q[i].addr) == sa &&
          env.mem.b_q[i].data[1][SK_STB_CHECKED_OUT])
        seen = 1;
      if (!seen) env.wait_cycles(1);
    end
  endtask

  // Double-bit errors on a clean line, found by the first of the SA's packets parked on its fetch.
  // An egress line is clean only until its first packet is processed, so each word is broken
  // while the lease write after the fetch waits for its B response.
  task ecc_clean();
    sk_sa_ctx list[$];
    int sa;
    int line;
    int fill;
    int resume;
    int worst_resume;
    int worst_fill;
    int fetched;
    int refetches;
    bit seen;
    bit [31:0] uncorrectable;
    bit [31:0] data;
    sk_ctx_img_t img;
    sk_ctx_img_t want;
    int rams[$] = '{RAM_KEY, RAM_HASH_KEY, RAM_PARAM, RAM_TEMPLATE, RAM_SEQ_STATE};
    int words[$] = '{3, 1, 2, 0, 0};
    if (!have_probe("ecc_clean")) return;
    env.mem.set_latency(500, 500, 500, 500);
    env.mem.reorder = 0;
    env.start();
    stress(100, 0);
    sa = 12;
    list.push_back(env.make_sa(sa, 1, 1, 0, 0, 1));
    for (int k = 0; k < 6; k++) list.push_back(env.make_sa(200 + k, k % 2, 0, k % 3 == 0, 0, 1));
    add_and_install(list);
    worst_resume = 0;
    worst_fill = 0;
    foreach (rams[r]) begin
      // Time an ordinary fetch of the SA
      env.post_command(SK_CMD_INVALIDATE, sa);
      env.wait_events(1, 5000);
      env.send(env.gen.valid(1, 64), sa);
      env.wait_idle();
      fill = probe.fill_cycles(sa);
      env.post_command(SK_CMD_INVALIDATE, sa);
      env.wait_events(1, 5000);

      // Park packets on a new fetch and break one word before the lease write is answered
      env.reg_read(REG_ECC_UNCORRECTABLE, uncorrectable);
      fetched = fetches(sa);
      refetches = probe.refetches();
      for (int i = 0; i < 12; i++) begin
        env.send(env.gen.random_valid(1500), sa);
        if (i % 3 == 0) env.send(env.gen.random_valid(600), 200 + i % 6);
      end
      wait_lease_write(sa, seen);
      env.wait_cycles(150);
      line = probe.line(sa);
      if (!seen || line < 0 || probe.dirty(line)) begin
        sk_log::error($sformatf("ecc_clean: SA %0d has no clean line waiting for its lease write",
                                sa));
        env.wait_idle();
        continue;
      end
      probe.flip(line, rams[r], words[r], 5);
      probe.flip(line, rams[r], words[r], 40);
      env.wait_idle();

      // Check one refetch, one count and the resume time against the fill latency
      resume = probe.resume_cycles(sa);
      env.reg_read(REG_ECC_UNCORRECTABLE, data);
      sk_log::info($sformatf(
                   "ecc_clean: %s word %0d, SA %0d fetched %0d times, %0d refetches, ECC_UNCORRECTABLE +%0d",
                   ram_name(rams[r]),
                   words[r],
                   sa,
                   fetches(sa) - fetched,
                   probe.refetches() - refetches,
                   data - uncorrectable
                   ));
      if (fetches(sa) != fetched + 2 || probe.refetches() != refetches + 1)
        sk_log::error($sformatf("ecc_clean: %s error gave %0d reads and %0d refetches, expected 2 and 1",
                                ram_name(rams[r]), fetches(sa) - fetched,
                                probe.refetches() - refetches));
      if (data == uncorrectable)
        sk_log::error($sformatf("ecc_clean: ECC_UNCORRECTABLE did not count the %s error",
                                ram_name(rams[r])));
      if (probe.refetches() == refetches || fill < 0) continue;
      $display("resume: egress %0d cycles, fill latency %0d cycles (%s word)", resume, fill,
               ram_name(rams[r]));
      if (resume > fill + RESUME_MARGIN)
        sk_log::error($sformatf("ecc_clean: resume %0d cycles exceeds fill latency %0d + %0d",
                                resume, fill, RESUME_MARGIN));
      if (resume - fill > worst_resume - worst_fill || worst_resume == 0) begin
        worst_resume = resume;
        worst_fill = fill;
      end

      // Read the events now, so that a stray one shows which error raised it
      env.drain_events();
    end
    $display("resume: egress %0d cycles, fill latency %0d cycles", worst_resume, worst_fill);

    // Compare the state written back at uninstall with the model
    env.uninstall_one(sa);
    env.wait_cycles(1000);
    env.mem.read_image(sa, img);
    skm_ctx_image(sa, want);
    compare_image(sa, img, want, 1);
  endtask

  // Single-bit errors are corrected, counted once and scrubbed
  task ecc_corr();
    sk_sa_ctx list[$];
    int sa;
    int line;
    int count;
    bit [31:0] data;
    int rams[$] = '{RAM_KEY, RAM_HASH_KEY, RAM_PARAM, RAM_TEMPLATE, RAM_SEQ_STATE};
    int words[$] = '{7, 5, 1, 6, 0};
    if (!have_probe("ecc_corr")) return;
    env.start();
    stress(90, 5);
    sa = 44;
    list.push_back(env.make_sa(sa, 1, 0, 1, 1, 1));
    list.push_back(env.make_sa(45, 0, 0, 0, 0, 0));
    add_and_install(list);
    burst(sa, 2, 1500);
    env.wait_idle();
    env.reg_expect(REG_ECC_CORRECTED, 0, "ECC_CORRECTED before any error");
    count = 0;
    foreach (rams[r]) begin
      wait_cached(sa, "ecc_corr", line);
      if (line < 0) return;
      probe.flip(line, rams[r], words[r], 3 + 11 * r);
      count++;

      // One packet reads the word and corrects it, the next finds it scrubbed
      burst(sa, 1, 1500);
      env.wait_idle();
      env.reg_read(REG_ECC_CORRECTED, data);
      if (data != count)
        sk_log::error($sformatf("ecc_corr: ECC_CORRECTED %0d after the %s error, expected %0d", data,
                                ram_name(rams[r]), count));
      burst(sa, 2, 1500);
      burst(45, 1, 600);
      env.wait_idle();
      env.reg_read(REG_ECC_CORRECTED, data);
      if (data != count)
        sk_log::error($sformatf("ecc_corr: ECC_CORRECTED %0d after a second read of the %s word",
                                data, ram_name(rams[r])));
      sk_log::info($sformatf("ecc_corr: %s word %0d corrected, ECC_CORRECTED %0d", ram_name(rams[r]),
                             words[r], data));
    end
  endtask

  // Invalidate an SA again and again while its traffic keeps coming
  task dr06();
    sk_sa_ctx list[$];
    sk_ctx_img_t img;
    sk_ctx_img_t want;
    int sa;
    int sent;
    int written;
    longint unsigned start;
    longint unsigned took;
    longint unsigned worst;
    env.mem.set_latency(200, 500, 100, 400);
    env.start();
    stress(90, 0);
    sa = 21;
    list.push_back(env.make_sa(sa, 1, 0, 0, 0, 1));
    for (int k = 0; k < 4; k++) list.push_back(env.make_sa(22 + k, k % 2, 1, 0, 0, 0));
    add_and_install(list);
    burst(sa, 4, 1500);
    env.wait_idle();
    written = writes(sa);

    // Queue a long stream, two thirds of it to the SA
    for (int i = 0; i < 720; i++) begin
      if (i % 3 == 2) env.send(env.gen.random_valid(1500), 22 + i % 4);
      else env.send(env.gen.random_valid(1500), sa);
    end
    watch_input();

    // Invalidate while the stream runs
    worst = 0;
    for (int k = 0; k < 8; k++) begin
      while (env.driver.accepted < 60 + 70 * k && env.driver.busy()) env.wait_cycles(8);
      start = env.cycle;
      env.post_command(SK_CMD_INVALIDATE, sa);
      env.wait_events(1, 30000);
      took = env.cycle - start;
      if (took > worst) worst = took;
      sk_log::info($sformatf("dr06: invalidate %0d done in %0d cycles, %0d packets accepted", k,
                             took, env.driver.accepted));
    end
    if (!env.driver.busy()) sk_log::error("dr06: the stream ended before the last invalidate");
    env.wait_idle();
    watching = 0;
    sk_log::info($sformatf(
                 "dr06: slowest invalidate %0d cycles, longest input stall %0d cycles, SA %0d written %0d times",
                 worst,
                 max_stall,
                 sa,
                 writes(sa) - written
                 ));
    if (max_stall > STALL_LIMIT)
      sk_log::error($sformatf("dr06: input held for %0d cycles", max_stall));
    if (writes(sa) - written < 8)
      sk_log::error($sformatf("dr06: only %0d write-backs for 8 invalidates", writes(sa) - written));

    // Compare the exact state in host memory with the model
    env.uninstall_one(sa);
    env.wait_cycles(1000);
    env.mem.read_image(sa, img);
    skm_ctx_image(sa, want);
    compare_image(sa, img, want, 1);
  endtask

  // SA faults on a refused write-back and on a double-bit error in a dirty line
  task dr08();
    sk_sa_ctx list[$];
    sk_ctx_img_t written;
    longint unsigned start;
    int evict_sa;
    int command_sa;
    int ecc_sa;
    int line;
    int writes_before;
    env.mem.set_latency(100, 300, 50, 300);
    env.start();
    stress(90, 5);
    evict_sa = 33;
    command_sa = 34;
    ecc_sa = 35;
    list.push_back(env.make_sa(evict_sa, 1, 0, 0, 0, 1));
    list.push_back(env.make_sa(command_sa, 0, 0, 1, 1, 0));
    list.push_back(env.make_sa(ecc_sa, 1, 1, 1, 0, 1));
    for (int k = 1; k <= 4; k++) list.push_back(env.make_sa(evict_sa + 64 * k, 1, 0, 0, 0, 0));
    add_and_install(list);
    for (int i = 2; i >= 0; i--) burst(list[i].sa, 3, 1500);
    env.wait_idle();

    // SLVERR on the write-back at eviction
    env.mem.add_fault(1, evict_sa, SK_AXI_RESP_SLVERR);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(evict_sa), 40'h0});
    for (int k = 1; k <= 4; k++) burst(evict_sa + 64 * k, 2, 600);
    env.wait_idle();
    env.wait_events(1, 5000);
    if (env.mem.faults_left() != 0) sk_log::error("dr08: the write-back error was never used");
    skm_fault(evict_sa);
    burst(evict_sa, 2, 600);
    env.wait_idle();
    rewrite_after_fault(evict_sa, start, written);
    resume_after_fault(evict_sa, start, written, "dr08 eviction");

    // SLVERR on the write-back of an invalidate
    env.mem.add_fault(1, command_sa, SK_AXI_RESP_SLVERR);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(command_sa), 40'h0});
    env.post_command(SK_CMD_INVALIDATE, command_sa, 8'h04);
    env.wait_events(2, 5000);
    if (env.mem.faults_left() != 0) sk_log::error("dr08: the invalidate write-back error was never used");
    skm_fault(command_sa);
    burst(command_sa, 2, 600);
    env.wait_idle();
    rewrite_after_fault(command_sa, start, written);
    resume_after_fault(command_sa, start, written, "dr08 invalidate");

    // Double-bit error in a dirty line, found by the next packet
    if (!have_probe("dr08")) return;
    wait_cached(ecc_sa, "dr08", line);
    if (line < 0) return;
    if (!probe.dirty(line)) sk_log::error($sformatf("dr08: line %0d of SA %0d is clean", line, ecc_sa));
    probe.flip(line, RAM_KEY, 4, 7);
    probe.flip(line, RAM_KEY, 4, 60);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(ecc_sa), 40'h0});
    skm_fault(ecc_sa);
    writes_before = writes(ecc_sa);
    burst(ecc_sa, 4, 1500);
    env.wait_idle();
    env.wait_events(1, 5000);
    env.wait_cycles(2000);
    if (writes(ecc_sa) != writes_before)
      sk_log::error($sformatf("dr08: faulted line of SA %0d written back", ecc_sa));
    rewrite_after_fault(ecc_sa, start, written);
    resume_after_fault(ecc_sa, start, written, "dr08 ECC");
  endtask

  // Refuse the read of a refetch, which faults the SA and drops the parked packets
  task rf_err();
    sk_sa_ctx list[$];
    sk_ctx_img_t written;
    longint unsigned start;
    int sa;
    int line;
    bit seen;
    if (!have_probe("rf_err")) return;
    env.mem.set_latency(300, 300, 400, 400);
    env.start();
    stress(90, 5);
    sa = 46;
    list.push_back(env.make_sa(sa, 1, 0, 1, 1, 1));
    list.push_back(env.make_sa(47, 0, 1, 0, 0, 0));
    add_and_install(list);
    burst(47, 2, 600);
    env.wait_idle();

    // Park packets on a fetch, break a key word and refuse the refetch
    skm_fault(sa);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(sa), 40'h0});
    for (int i = 0; i < 6; i++) begin
      env.send(env.gen.random_valid(1500), sa);
      env.send(env.gen.random_valid(300), 47);
    end
    wait_lease_write(sa, seen);
    env.wait_cycles(100);
    line = probe.line(sa);
    if (!seen || line < 0 || probe.dirty(line)) begin
      sk_log::error($sformatf("rf_err: SA %0d has no clean line waiting for its lease write", sa));
      return;
    end
    env.mem.add_fault(0, sa, SK_AXI_RESP_SLVERR);
    probe.flip(line, RAM_KEY, 9, 2);
    probe.flip(line, RAM_KEY, 9, 66);
    env.wait_idle();
    env.wait_events(1, 5000);
    if (env.mem.faults_left() != 0) sk_log::error("rf_err: the refetch was never read");

    // Write the context again and install it
    rewrite_after_fault(sa, start, written);
    resume_after_fault(sa, start, written, "rf_err");
  endtask

  // Tell whether a write-back of the SA waits for its B response with all its data in memory
  function bit write_back_open(int sa);
    foreach (env.mem.b_q[i])
    if (env.mem.ctx_index(env.mem.b_q[i].addr) == sa &&
        !env.mem.b_q[i].data[1][SK_STB_CHECKED_OUT])
      return 1;
    return 0;
  endfunction

  // Miss on an SA again while its eviction write-back waits for a slow B
  task remiss_wb();
    sk_sa_ctx list[$];
    sk_packet p;
    int sa;
    int fetched;
    int during;
    longint unsigned limit;
    longint unsigned b_at;
    longint unsigned fetch_at;
    bit open;
    env.mem.set_latency(200, 400, 20, 60);
    env.mem.write_back_delay[7] = 2500;
    env.start();
    stress(90, 5);
    sa = 7;
    list.push_back(env.make_sa(sa, 1, 0, 0, 1, 1));
    for (int k = 1; k <= 5; k++) list.push_back(env.make_sa(sa + 64 * k, k % 2, 0, 0, 0, 0));
    add_and_install(list);
    during = 0;
    for (int round = 0; round < 10; round++) begin
      burst(sa, 2, 1000);
      for (int k = 1; k <= 5; k++) burst(sa + 64 * k, 1, 400);

      // Wait for the eviction write-back of the SA, then miss on it
      limit = env.cycle + 20000;
      while (!write_back_open(sa) && env.cycle < limit) env.wait_cycles(1);
      if (!write_back_open(sa)) begin
        sk_log::info($sformatf("remiss_wb: round %0d evicted no line of SA %0d", round, sa));
        env.wait_idle();
        continue;
      end
      fetched = fetches(sa);
      p = env.gen.valid(round % 2, env.gen.random_len(40, 1500));
      env.send(p, sa);
      burst(sa, 2, 1500);

      // Note when the B arrives and when the fetch follows
      b_at = 0;
      fetch_at = 0;
      limit = env.cycle + 20000;
      while ((b_at == 0 || fetch_at == 0) && env.cycle < limit) begin
        env.wait_cycles(1);
        open = write_back_open(sa);
        if (b_at == 0 && !open) b_at = env.cycle;
        if (fetch_at == 0 && fetches(sa) > fetched) fetch_at = env.cycle;
      end
      env.wait_idle();
      if (fetch_at == 0 || b_at == 0) begin
        sk_log::error($sformatf("remiss_wb: round %0d saw no %s", round, b_at == 0 ? "B" : "refetch"));
        continue;
      end
      if (fetch_at < b_at)
        sk_log::error($sformatf("remiss_wb: round %0d fetch at %0d before the B at %0d", round,
                                fetch_at, b_at));
      if (p.accept_cycle != 0 && p.accept_cycle + 100 < b_at) during++;
      sk_log::info($sformatf(
                   "remiss_wb: round %0d, packet at %0d, B at %0d, fetch at %0d",
                   round,
                   p.accept_cycle,
                   b_at,
                   fetch_at
                   ));
    end
    sk_log::info($sformatf("remiss_wb: %0d of 10 re-misses met an open write-back", during));
    if (during < 6) sk_log::error("remiss_wb: too few re-misses while the write-back was open");
  endtask
endclass
