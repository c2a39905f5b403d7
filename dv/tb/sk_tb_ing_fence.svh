// Ingress command fences, flushes, refetch bursts and set waits

class sk_ing_fence_tests extends sk_ing_cover_tests;
  localparam int HOLD_CYCLES = 10000;
  localparam int FENCE_GCM = 90;
  localparam int FENCE_CBC = 91;
  localparam int FENCE_OTHER = 92;
  localparam int EARLY = 3;
  localparam int LATE = 3;
  localparam int ECC_SAS = 6;
  localparam int ECC_FIRST = 100;
  localparam int ECC_SPREAD = 3;
  localparam int BACKGROUND_SAS = 8;
  localparam int SET_SAS = 5;
  localparam int WAIT_SET = 40;
  localparam int CACHED_SAS = 32;
  localparam int STREAM = 360;
  localparam int MISS_AT = 80;
  localparam int MEM_LATENCY = 500;
  localparam real RATE_TARGET = 90.0;
  localparam int FLUSH_EVENTS = 900;
  localparam int FLUSH_EVERY = 45;
  localparam int RACE_ROUNDS = 8;
  localparam int RACE_DELAY = 120;
  localparam bit [7:0] STATUS_FAULTED = 8'h04;

  longint unsigned irq_at;
  bit irq_armed;

  function new(sk_ing_env env);
    super.new(env);
  endfunction

  task run_test(string name);
    case (name)
      "cmd_fence": cmd_fence();
      "ecc_six": ecc_six();
      "set_wait": set_wait();
      "flush_traffic": flush_traffic();
      "flush_race": flush_race();
      "flush_fault": flush_fault();
      default: sk_log::error($sformatf("no test named %s", name));
    endcase
  endtask

  function string op_name(bit [3:0] op);
    case (op)
      SK_CMD_INSTALL: return "install";
      SK_CMD_UNINSTALL: return "uninstall";
      SK_CMD_INVALIDATE: return "invalidate";
      default: return "flush";
    endcase
  endfunction

  // Note the first cycle with irq high, sampled between edges
  task watch_irq();
    fork
      forever begin
        @(negedge env.ctl.clk);
        if (irq_armed && irq_at == 0 && env.ctl.irq) irq_at = env.cycle;
      end
    join_none
  endtask

  // Cycle at which the last of the packets left, or 0 when one has not
  function longint unsigned left_at(sk_ing_packet list[$]);
    longint unsigned last;
    bit found;
    last = 0;
    foreach (list[i]) begin
      found = 0;
      foreach (env.sb.done_q[k]) begin
        if (env.sb.done_q[k].pkt != list[i]) continue;
        found = 1;
        if (env.sb.done_q[k].out_last > last) last = env.sb.done_q[k].out_last;
      end
      if (!found) return 0;
    end
    return last;
  endfunction

  // Commands on busy GCM and CBC SAs while both outputs are held
  task cmd_fence();
    sk_ing_sa list[$];
    bit [3:0] ops[$] = '{SK_CMD_INSTALL, SK_CMD_INVALIDATE, SK_CMD_UNINSTALL};
    env.mem.set_latency(100, 200, 20, 60);
    env.start();
    stress(100, 0);
    list.push_back(env.make_sa(FENCE_GCM, 1, 1, 0, 0, 0, 1));
    list.push_back(cbc_sa(FENCE_CBC, 2, 1, 1, 0, 1, 1));
    list.push_back(env.make_sa(FENCE_OTHER, 3, 0, 0, 0, 0, 0));
    env.add_sas(list);
    env.reg_write(SK_REG_IRQ_MASK, 32'h1);
    env.sb.keep_done = 1;
    watch_irq();
    for (int round = 0; round < 6; round++) fence_round(list[round%2], list[2], ops[round/2], round);
    env.reg_write(SK_REG_IRQ_MASK, 32'h0);
    env.sb.keep_done = 0;
  endtask

  task fence_round(sk_ing_sa s, sk_ing_sa other, bit [3:0] op, int round);
    sk_ing_packet early[$];
    sk_ing_packet late[$];
    longint unsigned hold_end;
    longint unsigned left;
    string kind;
    int beats_before;
    int records_before;
    kind = s.cbc() ? "CBC" : "GCM";

    // Settle the SA in the cache
    env.send(clean_packet(s, 600));
    env.wait_idle();
    env.drain_events();
    env.sb.done_q.delete();

    // Hold both outputs with packets of the SA inside
    env.pkt_sink.ready_pct = 0;
    env.rec_sink.ready_pct = 0;
    hold_end = env.cycle + HOLD_CYCLES;
    beats_before = env.pkt_sink.beats;
    records_before = env.rec_sink.records;
    for (int i = 0; i < EARLY; i++) begin
      early.push_back(clean_packet(s, sk_between(1000, 1500)));
      env.send(early[$]);
    end
    env.send(clean_packet(other, 600));
    env.send(clean_packet(other, 600));
    env.wait_input();
    env.wait_cycles(300);

    // Install a fresh context as the host does, since the cached line is dropped unwritten
    if (op == SK_CMD_INSTALL) begin
      foreach (s.window[i]) s.window[i] = 0;
      s.seq = s.next_number - 1;
      s.state = 0;
      env.write_sa(s);
    end

    // Post the command, then packets that arrive behind it
    irq_at = 0;
    irq_armed = 1;
    env.post_command(op, s.sa);
    if (op == SK_CMD_INSTALL) skm_ing_install(s.sa);
    if (op == SK_CMD_UNINSTALL) skm_ing_uninstall(s.sa);
    if (op != SK_CMD_INVALIDATE) begin
      for (int i = 0; i < LATE; i++) begin
        late.push_back(clean_packet(s, sk_between(200, 900)));
        env.send(late[$]);
      end
    end
    env.wait_input();

    // Check that nothing leaves and no command completes during the hold
    while (env.cycle < hold_end) env.wait_cycles(16);
    if (env.pkt_sink.beats != beats_before || env.rec_sink.records != records_before)
      sk_log::error($sformatf("cmd_fence: output taken while tready was low (round %0d)", round));
    if (irq_at != 0)
      sk_log::error($sformatf(
                    "cmd_fence: %s of %s SA %0d raised its done event at cycle %0d with %0d earlier packets held",
                    op_name(op), kind, s.sa, irq_at, EARLY));

    // Release the outputs and let the command finish
    env.pkt_sink.ready_pct = 100;
    env.rec_sink.ready_pct = 100;
    env.wait_events(1, 20000);
    irq_armed = 0;

    // Compare the invalidate write-back before the SA sends again
    if (op == SK_CMD_INVALIDATE) begin
      skm_ing_invalidate(s.sa);
      env.check_context(s.sa);
    end
    env.wait_idle();

    // Check that the done event came after the last earlier packet left
    left = left_at(early);
    sk_log::info($sformatf(
                 "cmd_fence: round %0d, %s of %s SA %0d, last earlier packet out at %0d, done event at %0d",
                 round, op_name(op), kind, s.sa, left, irq_at));
    if (left == 0) sk_log::error($sformatf("cmd_fence: an earlier packet of SA %0d never left", s.sa));
    else if (irq_at == 0)
      sk_log::error($sformatf("cmd_fence: done event of SA %0d not seen on irq", s.sa));
    else if (irq_at < left)
      sk_log::error($sformatf(
                    "cmd_fence: %s of SA %0d done at cycle %0d, before its earlier packet left at %0d",
                    op_name(op), s.sa, irq_at, left));

    // Check the uninstall write-back and install the SA again
    if (op == SK_CMD_UNINSTALL) begin
      env.check_context(s.sa);
      env.install_one(s.sa);
    end
  endtask

  // Uncorrectable words on the clean lines of six SAs at once, beside traffic
  task ecc_six();
    sk_ing_sa list[$];
    sk_ing_sa six[$];
    sk_ing_sa background[$];
    int fill[int];
    int fetched[int];
    int lines[int];
    int resume;
    int refetches;
    int worst;
    int base;
    bit [31:0] count_before;
    bit [31:0] count_after;
    int rams[$] = '{RAM_KEY, RAM_HASH_KEY, RAM_PARAM, RAM_TEMPLATE, RAM_SEQ_STATE, RAM_WINDOW};
    if (!have_probe("ecc_six")) return;
    env.mem.set_latency(MEM_LATENCY, MEM_LATENCY, MEM_LATENCY, MEM_LATENCY);
    env.mem.reorder = 0;
    env.start();
    stress(100, 0);
    for (int k = 0; k < ECC_SAS; k++)
      six.push_back(env.make_sa(ECC_FIRST + k, k, k % 2, k / 2 % 2, k == 3, k % 2, 1));
    for (int k = 0; k < BACKGROUND_SAS; k++) background.push_back(env.make_sa(8 + k, k, 1, 1, 0, 0, 1));
    foreach (six[i]) list.push_back(six[i]);
    foreach (background[i]) list.push_back(background[i]);
    env.add_sas(list);
    foreach (background[i]) env.send(clean_packet(background[i], 200));
    env.wait_idle();

    // Fetch the six with forged packets, all at once, which leaves the lines clean
    foreach (six[i]) env.send(gen.forged(gen.esp(six[i], six[i].next_number + 3)));
    env.wait_idle();
    foreach (six[i]) begin
      wait_cached(six[i].sa, "ecc_six", lines[six[i].sa]);
      fill[six[i].sa] = probe.fill_cycles(six[i].sa);
      if (fill[six[i].sa] < 0)
        sk_log::error($sformatf("ecc_six: no fill latency measured for SA %0d", six[i].sa));
      if (lines[six[i].sa] >= 0 && probe.dirty(lines[six[i].sa]))
        sk_log::error($sformatf("ecc_six: line of SA %0d dirty after a forged packet", six[i].sa));
      fetched[six[i].sa] = fetches(six[i].sa);
    end

    // Start traffic of other SAs
    env.reg_read(SK_REG_ECC_UNCORRECTABLE, count_before);
    refetches = probe.refetches();
    base = env.driver.accepted;
    for (int i = 0; i < 24; i++) env.send(clean_packet(background[i%BACKGROUND_SAS], 1500));
    while (env.driver.accepted < base + 8) env.wait_cycles(4);

    // Break one word of each clean line, all within 20 cycles
    sk_log::info($sformatf("ecc_six: breaking six clean lines from cycle %0d", env.cycle));
    foreach (six[i]) begin
      if (lines[six[i].sa] < 0) continue;
      probe.flip(lines[six[i].sa], rams[i], i % 2, 11);
      probe.flip(lines[six[i].sa], rams[i], i % 2, 52);
      env.wait_cycles(ECC_SPREAD);
    end

    // Find all six errors with back-to-back packets, then keep every SA busy
    foreach (six[i]) env.send(clean_packet(six[i], 40));
    for (int round = 0; round < 4; round++) begin
      foreach (six[i]) env.send(clean_packet(six[i], sk_between(200, 1500)));
      foreach (background[i]) env.send(clean_packet(background[i], 1500));
    end
    env.wait_idle();

    // Check one refetch per SA, the count and every resume time
    env.reg_read(SK_REG_ECC_UNCORRECTABLE, count_after);
    sk_log::info($sformatf("ecc_six: %0d refetches, ECC_UNCORRECTABLE +%0d",
                           probe.refetches() - refetches, count_after - count_before));
    if (probe.refetches() - refetches != ECC_SAS)
      sk_log::error($sformatf("ecc_six: %0d refetches, expected %0d", probe.refetches() - refetches,
                              ECC_SAS));
    if (count_after - count_before != ECC_SAS)
      sk_log::error($sformatf("ecc_six: ECC_UNCORRECTABLE counted %0d, expected %0d",
                              count_after - count_before, ECC_SAS));
    worst = 0;
    foreach (six[i]) begin
      resume = probe.resume_cycles(six[i].sa);
      $display("resume: ingress SA %0d %0d cycles, fill latency %0d cycles (%s word)", six[i].sa,
               resume, fill[six[i].sa], ram_name(rams[i]));
      if (fetches(six[i].sa) != fetched[six[i].sa] + 1)
        sk_log::error($sformatf("ecc_six: SA %0d read %0d more times, expected one refetch",
                                six[i].sa, fetches(six[i].sa) - fetched[six[i].sa]));
      if (resume < 0) sk_log::error($sformatf("ecc_six: SA %0d never resumed", six[i].sa));
      else if (resume > fill[six[i].sa] + RESUME_MARGIN)
        sk_log::error($sformatf("ecc_six: SA %0d resumed after %0d cycles, fill latency %0d + %0d",
                                six[i].sa, resume, fill[six[i].sa], RESUME_MARGIN));
      if (i == 0 || resume - fill[six[i].sa] > worst) worst = resume - fill[six[i].sa];
    end
    $display("resume: ingress six SAs, worst resume minus fill latency %0d cycles", worst);

    // Replay the last packet of each SA, then compare host memory after the uninstall
    foreach (six[i]) env.send(replay_of(six[i], 0));
    env.wait_idle();
    foreach (six[i]) begin
      env.uninstall_one(six[i].sa);
      env.wait_cycles(200);
      env.check_context(six[i].sa);
    end
  endtask

  // Five SAs of one cache set miss together while 32 cached SAs stream
  task set_wait();
    sk_ing_sa list[$];
    sk_ing_sa cached[$];
    sk_ing_sa waiting[$];
    sk_ing_packet stream[$];
    int reads_before[int];
    bit in_set[int];
    int cached_count;
    int port_cycles;
    int delivered;
    longint unsigned window_start;
    longint unsigned window_end;
    longint unsigned from;
    real m;
    real rb;
    env.mem.set_latency(MEM_LATENCY, MEM_LATENCY, 20, 60);
    env.start();
    stress(100, 0);
    for (int sa = 0; sa < CACHED_SAS; sa++) cached.push_back(env.make_sa(sa, sa % 8, 1, 1, 0, 0, 1));
    for (int k = 0; k < SET_SAS; k++) begin
      waiting.push_back(env.make_sa(WAIT_SET + 64 * k, k, 1, 1, 0, 0, 1));
      in_set[WAIT_SET+64*k] = 1;
    end
    foreach (cached[i]) list.push_back(cached[i]);
    foreach (waiting[i]) list.push_back(waiting[i]);
    env.add_sas(list);
    foreach (cached[i]) env.send(clean_packet(cached[i], 64));
    env.wait_idle();
    foreach (list[i]) reads_before[list[i].sa] = fetches(list[i].sa);

    // Build the stream, with a packet of each waiting SA after 80, 95 and 110 cached ones
    for (int i = 0; i < STREAM; i++) begin
      if (i >= MISS_AT && (i - MISS_AT) % 15 == 0 && i < MISS_AT + 45)
        foreach (waiting[k]) stream.push_back(clean_packet(waiting[k], LEN));
      stream.push_back(clean_packet(cached[i%CACHED_SAS], LEN));
    end
    sk_log::info($sformatf("set_wait: %0d packets to %0d cached SAs, %0d to SAs %0d to %0d of set %0d",
                           STREAM, CACHED_SAS, 3 * SET_SAS, waiting[0].sa, waiting[SET_SAS-1].sa,
                           WAIT_SET));

    // Send the stream and wait for every disposition
    env.sb.keep_done = 1;
    env.sb.done_q.delete();
    foreach (stream[i]) env.send(stream[i]);
    env.wait_idle();

    // Take the window from the first waiting packet in to the last one out
    window_start = 0;
    window_end = 0;
    foreach (stream[i]) begin
      if (!in_set.exists(stream[i].sa_index)) continue;
      if (window_start == 0 || stream[i].in_cycle < window_start) window_start = stream[i].in_cycle;
    end
    delivered = 0;
    foreach (env.sb.done_q[i]) begin
      if (env.sb.done_q[i].status == 1) delivered++;
      if (in_set.exists(env.sb.done_q[i].sa) && env.sb.done_q[i].out_last > window_end)
        window_end = env.sb.done_q[i].out_last;
    end

    // Count cached packets taken at the input in the window, leaving out the waiting SAs' beats
    cached_count = 0;
    port_cycles = 0;
    foreach (stream[i]) begin
      if (in_set.exists(stream[i].sa_index)) begin
        from = stream[i].in_cycle > window_start ? stream[i].in_cycle : window_start;
        if (stream[i].accept_cycle >= from) port_cycles += int'(stream[i].accept_cycle - from + 1);
      end else if (stream[i].accept_cycle >= window_start && stream[i].accept_cycle <= window_end) begin
        cached_count++;
      end
    end
    if (delivered != STREAM + 3 * SET_SAS)
      sk_log::error($sformatf("set_wait: %0d of %0d packets delivered", delivered,
                              STREAM + 3 * SET_SAS));
    foreach (list[i]) begin
      int reads = fetches(list[i].sa) - reads_before[list[i].sa];
      if (in_set.exists(list[i].sa))
        sk_log::info($sformatf("set_wait: SA %0d fetched %0d times", list[i].sa, reads));
      if (in_set.exists(list[i].sa) && reads == 0)
        sk_log::error($sformatf("set_wait: SA %0d never fetched", list[i].sa));
      if (!in_set.exists(list[i].sa) && reads != 0)
        sk_log::error($sformatf("set_wait: cached SA %0d fetched again", list[i].sa));
    end
    if (cached_count == 0 || window_end <= window_start) begin
      sk_log::error("set_wait: no cached packet entered during the misses");
      return;
    end
    m  = real'(window_end - window_start + 1 - port_cycles) / real'(cached_count);
    rb = rate(LEN, m);
    $display("set_wait: ingress window %0d cycles, %0d cycles of waiting SAs, %0d cached packets, M = %0.2f, Rb = %0.1f Gb/s, target >= %0.0f Gb/s %s",
             window_end - window_start + 1, port_cycles, cached_count, m, rb, RATE_TARGET,
             rb >= RATE_TARGET ? "PASS" : "FAIL");
    if (rb < RATE_TARGET)
      sk_log::error($sformatf("set_wait: cached SAs at %0.1f Gb/s during the misses", rb));
    env.sb.keep_done = 0;
  endtask

  // Index of the first snapshot after the packet of ordinal, or -1
  function int snap_index(int sa, int ordinal);
    for (int i = 0; i < env.sb.flush_snaps[sa].size(); i++)
      if (env.sb.flush_snaps[sa][i].ordinal == ordinal) return i;
    return -1;
  endfunction

  // Snapshots whose packets had their dispositions, counted from the start
  function int snaps_disposed(int sa);
    int count;
    count = 0;
    for (int i = 1; i < env.sb.flush_snaps[sa].size(); i++)
      if (!env.sb.pending.exists(env.sb.flush_snaps[sa][i].ordinal)) count = i;
    return count;
  endfunction

  // Compare two images, leaving out LEASE, and give the first differing byte or -1
  function int image_diff(ref sk_ctx_img_t seen, ref sk_ctx_img_t want);
    for (int i = 0; i < 512; i++) begin
      if (i >= SK_CTX_LEASE && i < SK_CTX_LEASE + 8) continue;
      if (seen[i] != want[i]) return i;
    end
    return -1;
  endfunction

  // Flush and check that host memory holds one of the snapshots from low to high
  task flush_check(sk_ing_sa s, string name, int low, output int matched, input int high = -1,
                   input bit expect_write = 1);
    sk_ctx_img_t seen;
    int written;
    int at;
    longint unsigned posted;
    env.mem.flush_open[s.sa] = 1;
    written = env.mem.flush_writes_of.exists(s.sa) ? env.mem.flush_writes_of[s.sa] : 0;
    posted = env.cycle;
    env.post_command(SK_CMD_FLUSH, s.sa);
    env.wait_events(1, 20000);
    if (high < 0) high = env.sb.flush_snaps[s.sa].size() - 1;
    env.mem.read_image(s.sa, seen);
    env.mem.flush_open[s.sa] = 0;

    // Check the write itself
    if (expect_write && (!env.mem.flush_writes_of.exists(s.sa) ||
                         env.mem.flush_writes_of[s.sa] != written + 1))
      sk_log::error($sformatf("%s: flush of SA %0d did not write the state once", name, s.sa));
    if (!expect_write && env.mem.flush_writes_of.exists(s.sa) &&
        env.mem.flush_writes_of[s.sa] != written)
      sk_log::error($sformatf("%s: flush of SA %0d wrote host memory", name, s.sa));
    if (expect_write && !seen[SK_CTX_STATE][SK_STB_CHECKED_OUT])
      sk_log::error($sformatf("%s: flush of SA %0d left CHECKED_OUT clear", name, s.sa));

    // Find the snapshot that host memory holds
    matched = -1;
    for (int i = high; i >= low && matched < 0; i--)
      if (image_diff(seen, env.sb.flush_snaps[s.sa][i].image) < 0) matched = i;
    if (matched < 0) begin
      at = image_diff(seen, env.sb.flush_snaps[s.sa][high].image);
      sk_log::error($sformatf(
                    "%s: flush of SA %0d left SEQ 0x%0h PKTS %0d, byte 0x%03h is 0x%02h, none of packets %0d to %0d gives that (SEQ 0x%0h to 0x%0h)",
                    name, s.sa, sk_sa_ctx::get_le(seen, SK_CTX_SEQ, 8),
                    sk_sa_ctx::get_le(seen, SK_CTX_PKTS, 8), at, seen[at], low, high,
                    sk_sa_ctx::get_le(env.sb.flush_snaps[s.sa][low].image, SK_CTX_SEQ, 8),
                    sk_sa_ctx::get_le(env.sb.flush_snaps[s.sa][high].image, SK_CTX_SEQ, 8)));
      return;
    end
    skm_ing_ctx_sync(s.sa, seen);
    sk_log::info($sformatf(
                 "%s: flush of SA %0d done in %0d cycles, host SEQ 0x%0h PKTS %0d after packet %0d of %0d to %0d",
                 name, s.sa, env.cycle - posted, sk_sa_ctx::get_le(seen, SK_CTX_SEQ, 8),
                 sk_sa_ctx::get_le(seen, SK_CTX_PKTS, 8), matched, low, high));
  endtask

  // One packet of SA s with holes, swaps and forgeries in its numbers
  function void flush_stream_step(sk_ing_sa s, ref sk_ing_packet out[$]);
    int pick;
    longint unsigned n;
    pick = $urandom_range(99, 0);
    n = s.next_number;
    if (pick < 8) begin
      // Leave a hole in the window
      s.next_number += sk_between(1, 40);
      out.push_back(clean_packet(s, sk_between(40, 1400)));
    end else if (pick < 18) begin
      // Send two numbers in swapped order
      sk_ing_packet first = gen.esp(s, n + 1, size_opts(sk_between(40, 1400)));
      sk_ing_packet second = gen.esp(s, n, size_opts(sk_between(40, 1400)));
      s.remember(first);
      s.remember(second);
      s.next_number = n + 2;
      out.push_back(first);
      out.push_back(second);
    end else if (pick < 24) begin
      // Forge a number, then send it genuinely
      out.push_back(gen.forged(gen.esp(s, n, size_opts(sk_between(40, 1400)))));
      out.push_back(clean_packet(s, sk_between(40, 1400)));
    end else begin
      out.push_back(clean_packet(s, sk_between(40, 1400)));
    end
  endfunction

  // Flushes of GCM and CBC SAs while their traffic keeps coming
  task flush_traffic();
    sk_ing_sa list[$];
    sk_ing_sa flushed[$];
    sk_ing_sa background[$];
    sk_ing_packet queue[$];
    sk_ing_sa s;
    int low;
    int matched;
    int flushes;
    int next_flush;
    env.mem.set_latency(100, 300, 50, 200);
    env.start();
    stress(90, 5);
    flushed.push_back(env.make_sa(60, 1, 1, 1, 0, 1, 1));
    flushed[0].set_top({32'h0, 32'hffff_ff00});
    flushed.push_back(cbc_sa(61, 2, 1, 0, 1, 1, 0));
    flushed[1].set_top({32'h2, 32'hffff_ff80});
    flushed.push_back(env.make_sa(62, 3, 0, 0, 0, 0, 0));
    flushed[2].set_top(64'd5000);
    for (int k = 0; k < 4; k++) background.push_back(env.make_sa(70 + k, k, 1, k % 2, 0, 0, 1));
    foreach (flushed[i]) list.push_back(flushed[i]);
    foreach (background[i]) list.push_back(background[i]);
    env.add_sas(list);
    foreach (flushed[i]) env.sb.watch_flush(flushed[i].sa);

    // Queue the stream, mostly to the flushed SAs
    for (int i = 0; i < FLUSH_EVENTS; i++) begin
      if (i % 4 == 3) queue.push_back(clean_packet(background[i/4%4], sk_between(40, 1500)));
      else flush_stream_step(flushed[i%3], queue);
    end
    sk_log::info($sformatf("flush_traffic: %0d packets queued", queue.size()));
    foreach (queue[i]) env.send(queue[i]);

    // Flush the three SAs in turn while the stream runs
    flushes = 0;
    next_flush = FLUSH_EVERY;
    while (env.driver.busy()) begin
      if (env.driver.accepted < next_flush) begin
        env.wait_cycles(8);
        continue;
      end
      s = flushed[flushes%3];
      low = snaps_disposed(s.sa);
      flush_check(s, "flush_traffic", low, matched);
      flushes++;
      next_flush = env.driver.accepted + FLUSH_EVERY;
    end
    env.wait_idle();

    // Flush each SA once more at rest, which must give its last state
    foreach (flushed[i]) begin
      low = env.sb.flush_snaps[flushed[i].sa].size() - 1;
      flush_check(flushed[i], "flush_traffic", low, matched);
      flushes++;
    end
    sk_log::info($sformatf("flush_traffic: %0d flushes under traffic and at rest", flushes));
    if (flushes < 12) sk_log::error($sformatf("flush_traffic: only %0d flushes", flushes));

    // Replays of old numbers must still drop, and uninstall must write the model's image
    foreach (flushed[i]) for (int back = 0; back < 3; back++) env.send(replay_of(flushed[i], back * 5));
    env.wait_idle();
    foreach (flushed[i]) begin
      env.uninstall_one(flushed[i].sa);
      env.wait_cycles(200);
      env.check_context(flushed[i].sa);
    end
  endtask

  // Flushes that race the commit of a long packet of their SA
  task flush_race();
    sk_ing_sa list[$];
    sk_ing_sa s;
    sk_ing_packet racer;
    sk_ing_packet racers[$];
    longint unsigned posted;
    int index;
    int matched;
    int raced;
    env.mem.set_latency(100, 200, 50, 150);
    env.start();
    stress(100, 0);
    list.push_back(env.make_sa(64, 1, 1, 1, 0, 1, 1));
    list[0].set_top({32'h0, 32'hffff_ffe0});
    list.push_back(cbc_sa(65, 2, 0, 0, 0, 0, 1));
    list.push_back(env.make_sa(66, 3, 1, 0, 1, 0, 0));
    env.add_sas(list);
    foreach (list[i]) env.sb.watch_flush(list[i].sa);
    foreach (list[i]) env.send(clean_packet(list[i], 100));
    env.wait_idle();
    raced = 0;
    for (int round = 0; round < RACE_ROUNDS; round++) begin
      s = list[round%3];

      // Dispatch a long packet and flush before its commit can have been made
      racer = (round % 4 == 3) ? gen.forged(gen.esp(s, s.next_number, size_opts(LONG_LEN))) :
          clean_packet(s, LONG_LEN);
      racers = '{racer};
      env.send(racer);
      wait_accepted(racer);
      env.wait_cycles(RACE_DELAY);
      index = snap_index(s.sa, racer.ordinal);
      if (!env.sb.pending.exists(racer.ordinal)) begin
        sk_log::error($sformatf("flush_race: round %0d, the long packet left before the flush",
                                round));
      end else raced++;
      posted = env.cycle;

      // In odd rounds a later packet follows the flush at once and may or may not be in it
      if (round % 2 == 1) begin
        env.send(clean_packet(s, 200));
        flush_check(s, "flush_race", index, matched, -1);
      end else begin
        flush_check(s, "flush_race", index, matched, index);
      end
      env.wait_idle();
      sk_log::info($sformatf(
                   "flush_race: round %0d, SA %0d, flush %0d cycles after the long packet's last beat, packet out %0d cycles after the flush",
                   round, s.sa, posted - racer.accept_cycle, left_at(racers) - posted));
    end
    sk_log::info($sformatf("flush_race: %0d of %0d flushes raced a commit", raced, RACE_ROUNDS));
    foreach (list[i]) begin
      env.uninstall_one(list[i].sa);
      env.wait_cycles(200);
      env.check_context(list[i].sa);
    end
  endtask

  // Flushes of a faulted, an uncached and a healthy SA
  task flush_fault();
    sk_ing_sa list[$];
    sk_ing_sa dirty_sa;
    sk_ing_sa fetch_sa;
    sk_ing_sa idle_sa;
    sk_ing_sa cbc;
    int line;
    int matched;
    env.mem.set_latency(100, 200, 50, 150);
    env.start();
    stress(90, 5);
    dirty_sa = env.make_sa(80, 1, 1, 0, 0, 1, 1);
    fetch_sa = env.make_sa(81, 2, 0, 1, 1, 0, 0);
    idle_sa = env.make_sa(82, 3, 1, 1, 0, 0, 1);
    cbc = cbc_sa(83, 4, 1, 0, 0, 1, 1);
    list.push_back(dirty_sa);
    list.push_back(fetch_sa);
    list.push_back(idle_sa);
    list.push_back(cbc);
    env.add_sas(list);
    foreach (list[i]) env.sb.watch_flush(list[i].sa);
    env.sb.keep_done = 1;

    // A healthy cached CBC SA flushes at rest to its last state
    burst(cbc, 5);
    env.wait_idle();
    flush_check(cbc, "flush_fault", env.sb.flush_snaps[cbc.sa].size() - 1, matched);

    // An SA that is not cached completes at once and writes nothing
    flush_check(idle_sa, "flush_fault", 0, matched, -1, 0);

    // A dirty line with an uncorrectable word faults its SA
    burst(dirty_sa, 4);
    env.wait_idle();
    wait_cached(dirty_sa.sa, "flush_fault", line);
    if (line >= 0) begin
      if (!probe.dirty(line)) sk_log::error("flush_fault: line of SA 80 clean after commits");
      probe.flip(line, RAM_KEY, 5, 3);
      probe.flip(line, RAM_KEY, 5, 61);
    end
    expect_fault(dirty_sa.sa);
    burst(dirty_sa, 2);
    env.wait_idle();
    flush_faulted(dirty_sa);

    // A refused fetch faults its SA before it is ever cached
    env.mem.add_fault(0, fetch_sa.sa, SK_AXI_RESP_SLVERR);
    expect_fault(fetch_sa.sa);
    burst(fetch_sa, 2);
    env.wait_idle();
    flush_faulted(fetch_sa);

    // After a fresh install both flush again with status 0
    renew(dirty_sa);
    burst(dirty_sa, 3);
    env.wait_idle();
    flush_check(dirty_sa, "flush_fault", env.sb.flush_snaps[dirty_sa.sa].size() - 1, matched);
    env.install_one(fetch_sa.sa);
    burst(fetch_sa, 3);
    env.wait_idle();
    flush_check(fetch_sa, "flush_fault", env.sb.flush_snaps[fetch_sa.sa].size() - 1, matched);
    env.sb.keep_done = 0;
  endtask

  // A flush of a faulted SA completes with status 0x04 and writes nothing
  task flush_faulted(sk_ing_sa s);
    sk_ctx_img_t seen;
    sk_ctx_img_t want;
    int writes_before;
    int status;
    env.drain_events();
    env.mem.read_image(s.sa, want);
    writes_before = env.mem.writes_of.exists(s.sa) ? env.mem.writes_of[s.sa] : 0;
    status = skm_ing_flush(s.sa);
    if (status != STATUS_FAULTED)
      sk_log::error($sformatf("flush_fault: the model gives status 0x%02h for faulted SA %0d", status,
                              s.sa));
    env.post_command(SK_CMD_FLUSH, s.sa, 0, 0, STATUS_FAULTED);
    env.wait_events(1, 20000);
    env.wait_cycles(500);
    env.mem.read_image(s.sa, seen);
    if ((env.mem.writes_of.exists(s.sa) ? env.mem.writes_of[s.sa] : 0) != writes_before)
      sk_log::error($sformatf("flush_fault: flush of faulted SA %0d wrote host memory", s.sa));
    if (image_diff(seen, want) >= 0)
      sk_log::error($sformatf("flush_fault: host memory of faulted SA %0d changed", s.sa));
    sk_log::info($sformatf("flush_fault: flush of faulted SA %0d answered, nothing written", s.sa));
  endtask
endclass
