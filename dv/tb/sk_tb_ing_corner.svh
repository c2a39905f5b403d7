// Ingress collector, tag, ECC and fault-queue tests

class sk_ing_corner_tests extends sk_ing_cover_tests;
  localparam int SLOW_SA = 200;
  localparam int FAST_SA = 201;
  localparam int FAST_SAS = 8;
  localparam int GCM_SA = 210;
  localparam int TAG_SA = 220;
  localparam int ECC_SA = 230;
  localparam int SHORT_COUNT = 64;
  localparam int HOLD_CYCLES = 14000;
  localparam int LOST_DIRTY = 40;
  localparam int LOST_WRITE = 4;
  localparam int LOST_READ = 8;
  localparam longint unsigned FAR = 64'd1000000;
  localparam int WAIT_LIMIT = 20000;

  function new(sk_ing_env env);
    super.new(env);
  endfunction

  task run_test(string name);
    case (name)
      "cbc_coll_full": cbc_coll_full();
      "tag_stall": tag_stall();
      "ecc_dual": ecc_dual();
      "fault_lost": fault_lost();
      default: sk_log::error($sformatf("no test named %s", name));
    endcase
  endtask

  // One slow CBC SA with long packets ahead of short packets of other CBC SAs
  task cbc_coll_full();
    sk_ing_sa list[$];
    sk_ing_sa fast[$];
    sk_ing_sa slow;
    sk_ing_sa gcm_sa;
    int longs;
    env.mem.set_latency(60, 200, 20, 120);
    env.start();
    stress(100, 0);
    slow = cbc_sa(SLOW_SA, 0, 1, 1, 0, 0, 1);
    for (int i = 0; i < FAST_SAS; i++)
      fast.push_back(cbc_sa(FAST_SA + i, 1 + i % 4, i % 2, i / 2 % 2, i == 5, i == 3, i % 2 == 0));
    gcm_sa = env.make_sa(GCM_SA, 6, 1, 0, 0, 0, 1);
    list.push_back(slow);
    foreach (fast[i]) list.push_back(fast[i]);
    list.push_back(gcm_sa);
    env.add_sas(list);
    foreach (list[i]) env.send(clean_packet(list[i], 64));
    env.wait_idle();

    for (int round = 0; round < 6; round++) begin
      longs = (round % 2 == 1) ? 3 : 1;

      // Hold the output in the later rounds, after GCM packets that fill most of the hold buffer
      if (round >= 2) env.pkt_sink.ready_pct = 0;
      if (round >= 4) for (int i = 0; i < 3; i++) env.send(clean_packet(gcm_sa, LONG_LEN - 400 * i));

      // Queue the long packets, then the short ones behind them
      for (int i = 0; i < longs; i++) env.send(clean_packet(slow, LONG_LEN - 16 * i));
      for (int i = 0; i < SHORT_COUNT; i++)
        env.send(clean_packet(fast[i%FAST_SAS], sk_between(40, 120)));
      if (round >= 2) env.wait_cycles(HOLD_CYCLES);
      env.pkt_sink.ready_pct = 100;
      env.wait_idle();
      sk_log::info($sformatf("cbc_coll_full: round %0d, %0d long and %0d short packets, %0d delivered",
                             round, longs, SHORT_COUNT, env.sb.processed));
    end
  endtask

  // Short GCM packets under output and record backpressure
  task tag_stall();
    sk_ing_sa list[$];
    sk_ing_packet p;
    int pcts[$] = '{5, 20, 50};
    env.start();
    stress(100, 0);
    for (int i = 0; i < 4; i++) list.push_back(env.make_sa(TAG_SA + i, i, i % 2, i / 2, 0, i == 3, 1));
    env.add_sas(list);
    foreach (list[i]) burst(list[i], 1, 64);
    env.wait_idle();

    // Hold the packet output while short packets arrive
    sk_log::info("tag_stall: packet output held under 240 short packets");
    env.pkt_sink.ready_pct = 0;
    for (int i = 0; i < 240; i++) env.send(clean_packet(list[i%4], sk_between(40, 100)));
    env.wait_cycles(4000);
    env.pkt_sink.ready_pct = 100;
    env.wait_idle();

    // Hold the record stream while every other short packet fails its ICV
    sk_log::info("tag_stall: record stream held under 240 short packets, half of them forged");
    env.rec_sink.ready_pct = 0;
    for (int i = 0; i < 240; i++) begin
      p = clean_packet(list[i%4], sk_between(40, 100));
      env.send(i % 2 ? p : gen.forged(p));
    end
    env.wait_cycles(4000);
    env.rec_sink.ready_pct = 100;
    env.wait_idle();

    // Hold both while dummies, forgeries and good packets arrive
    sk_log::info("tag_stall: both outputs held under good, forged and dummy packets");
    stress(0, 0);
    for (int i = 0; i < 240; i++) begin
      sk_esp_opts o = size_opts(sk_between(40, 100));
      o.inner_ecn = 2;
      o.outer_ecn = 2;
      if (i % 5 == 1) o.next_header = 59;
      p = gen.next(list[i%4], o);
      env.send(i % 5 == 3 ? gen.forged(p) : p);
    end
    env.wait_cycles(4000);
    stress(100, 0);
    env.wait_idle();

    // Toggle both outputs at random
    foreach (pcts[k]) begin
      sk_log::info($sformatf("tag_stall: both outputs ready %0d%% of the cycles", pcts[k]));
      stress(pcts[k], 0);
      for (int i = 0; i < 160; i++) begin
        p = clean_packet(list[i%4], sk_between(40, 160));
        env.send(i % 4 == 2 ? gen.forged(p) : p);
      end
      env.wait_idle();
    end
    stress(100, 0);
  endtask

  // Correct a state word and a window word of one line, read in one cycle
  task ecc_dual();
    sk_ing_sa list[$];
    sk_ing_sa s;
    sk_ing_packet first;
    int line;
    int count;
    if (!have_probe("ecc_dual")) return;
    env.start();
    stress(100, 0);
    list.push_back(env.make_sa(ECC_SA, 1, 1, 0, 0, 0, 1));
    list.push_back(env.make_sa(ECC_SA + 1, 2, 0, 1, 1, 1, 0));
    list.push_back(env.make_sa(ECC_SA + 2, 3, 1, 1, 0, 1, 1));
    env.add_sas(list);
    foreach (list[i]) burst(list[i], 2);
    env.wait_idle();
    count = 0;
    env.reg_expect(SK_REG_ECC_CORRECTED, 0, "ECC_CORRECTED before any error");

    // Break both words before a dispatch
    foreach (list[i]) begin
      for (int k = 0; k < 4; k++) begin
        s = list[i];
        wait_cached(s.sa, "ecc_dual", line);
        if (line < 0) return;
        probe.flip(line, RAM_SEQ_STATE, k, 11 + 5 * k);
        probe.flip(line, RAM_WINDOW, 3 * k + i, 30 + k);
        burst(s, 1, 200 + 300 * k);
        env.wait_idle();
        count += 2;
        expect_corrected(count, "state and window at dispatch");
      end
    end
    sk_log::info($sformatf("ecc_dual: state and window words at dispatch, ECC_CORRECTED %0d", count));

    // Break both words after the dispatch and before the commit
    for (int k = 0; k < 8; k++) begin
      s = list[k%3];
      wait_cached(s.sa, "ecc_dual", line);
      if (line < 0) return;
      first = gen.next(s, size_opts(600 + 200 * k));
      env.send(first);
      wait_accepted(first);
      env.wait_cycles(20);
      probe.flip(line, RAM_SEQ_STATE, k % 4, 40 + k);
      probe.flip(line, RAM_WINDOW, 15 - k, 50 + k);
      env.wait_idle();
      count += 2;
      expect_corrected(count, "state and window at a commit");
    end
    sk_log::info($sformatf("ecc_dual: state and window words at a commit, ECC_CORRECTED %0d", count));

    // Break a key word as well, which the dispatch read counts once more
    for (int k = 0; k < 4; k++) begin
      s = list[k%3];
      wait_cached(s.sa, "ecc_dual", line);
      if (line < 0) return;
      probe.flip(line, RAM_KEY, 5 + k, 8 + k);
      probe.flip(line, RAM_SEQ_STATE, 3 - k, 60 + k);
      probe.flip(line, RAM_WINDOW, 4 + k, 20 + k);
      burst(s, 1, 400);
      env.wait_idle();
      count += 3;
      expect_corrected(count, "key, state and window at dispatch");
    end
    sk_log::info($sformatf("ecc_dual: %0d corrections counted", count));
    env.reg_expect(SK_REG_ECC_UNCORRECTABLE, 0, "ECC_UNCORRECTABLE after single-bit errors");
    foreach (list[i]) burst(list[i], 2);
    env.wait_idle();
  endtask

  task expect_corrected(int want, string what);
    bit [31:0] value;
    env.reg_read(SK_REG_ECC_CORRECTED, value);
    if (value != want)
      sk_log::error($sformatf("ecc_dual: ECC_CORRECTED %0d after %s, expected %0d", value, what,
                              want));
  endtask

  // Raise more SA faults in a few cycles than the SA cache's event queue drains
  task fault_lost();
    int offsets[$] = '{0, 6, 12, 18, 24, 30};
    int lost_total;
    int lost;
    if (!have_probe("fault_lost")) return;
    env.start();
    stress(100, 0);
    lost_total = 0;
    foreach (offsets[round]) begin
      lost_round(1024 + 64 * round, offsets[round], lost);
      lost_total += lost;
    end
    sk_log::info($sformatf("fault_lost: %0d fault events lost over %0d rounds", lost_total,
                           offsets.size()));
  endtask

  // The smallest ESP packet of a transport SA, two beats long
  function sk_ing_packet two_beats(sk_ing_sa s);
    sk_ing_packet p;
    p = gen.esp(s, s.next_number, null, gen.inner_gen.ipv4(20, 8'd17, 8'h00, 8'd64));
    s.remember(p);
    s.next_number++;
    return p;
  endfunction

  task lost_round(int base, int offset, output int lost);
    sk_ing_sa list[$];
    sk_ing_sa dirty[$];
    sk_ing_sa writes[$];
    sk_ing_sa reads[$];
    bit member[int];
    bit seen[int];
    int line;
    int accepted;
    int ready;
    int faults_read;
    int index;
    longint unsigned limit;
    bit [31:0] count;
    bit [31:0] lost_reg;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [63:0] ev;
    lost = 0;
    for (int i = 0; i < LOST_DIRTY; i++) dirty.push_back(env.make_sa(base + i, i % 8, 0, 0, 0, 0, 1));
    for (int i = 0; i < LOST_WRITE; i++)
      writes.push_back(env.make_sa(base + LOST_DIRTY + i, i, 1, i % 2, 0, 0, 1));
    for (int i = 0; i < LOST_READ; i++)
      reads.push_back(env.make_sa(base + LOST_DIRTY + LOST_WRITE + i, i, 1, 0, 0, 0, 1));
    list = {dirty, writes, reads};
    foreach (list[i]) member[list[i].sa] = 1;
    env.add_sas(list);

    // Make the first group dirty with one commit each, then break a key word of each line
    foreach (dirty[i]) burst(dirty[i], 1, 100);
    env.wait_idle();
    foreach (dirty[i]) begin
      line = probe.line(dirty[i].sa);
      if (line < 0 || !probe.dirty(line)) begin
        sk_log::error($sformatf("fault_lost: SA %0d is not cached dirty", dirty[i].sa));
        return;
      end
      probe.flip(line, RAM_KEY, 3, 6);
      probe.flip(line, RAM_KEY, 3, 51);
    end
    foreach (list[i]) skm_ing_fault(list[i].sa);

    // Hold the refused state writes after the fetches, which fill every write-back slot
    env.mem.set_latency(20, 60, FAR, FAR);
    foreach (writes[i]) begin
      env.mem.add_fault(1, writes[i].sa, SK_AXI_RESP_SLVERR);
      burst(writes[i], 1, 64);
    end
    limit = env.cycle + WAIT_LIMIT;
    while (env.mem.b_q.size() < LOST_WRITE && env.cycle < limit) env.wait_cycles(4);

    // Hold the refused fetches, which fill every fill slot, with only their last beats left
    env.mem.set_latency(FAR, FAR, FAR, FAR);
    foreach (reads[i]) begin
      env.mem.add_fault(0, reads[i].sa, SK_AXI_RESP_DECERR);
      burst(reads[i], 1, 64);
    end
    limit = env.cycle + WAIT_LIMIT;
    while (env.mem.rd_q.size() < LOST_READ && env.cycle < limit) env.wait_cycles(4);
    env.mem.hold_last = 1;
    foreach (env.mem.rd_q[i]) begin
      env.mem.rd_q[i].err_beat = env.mem.rd_q[i].len;
      env.mem.rd_q[i].due = env.cycle;
    end
    limit = env.cycle + WAIT_LIMIT;
    do begin
      env.wait_cycles(4);
      ready = 0;
      foreach (env.mem.rd_q[i]) if (env.mem.rd_q[i].beat == env.mem.rd_q[i].len) ready++;
    end while (ready < LOST_READ && env.cycle < limit);
    sk_log::info($sformatf("fault_lost: %0d refused writes and %0d refused fetches held",
                           env.mem.b_q.size(), ready));
    if (env.mem.b_q.size() != LOST_WRITE || ready != LOST_READ)
      sk_log::error("fault_lost: the refused accesses were not all held");

    // Send two-beat packets to the dirty lines and end the held accesses among them
    accepted = env.driver.accepted;
    foreach (dirty[i]) env.send(two_beats(dirty[i]));
    limit = env.cycle + WAIT_LIMIT;
    while (env.driver.accepted < accepted + 4 && env.cycle < limit) env.wait_cycles(1);
    env.wait_cycles(offset);
    env.mem.reorder = 0;
    foreach (env.mem.b_q[i]) env.mem.b_q[i].due = env.cycle;
    env.mem.hold_last = 0;
    env.wait_idle();
    env.mem.reorder = 1;
    env.mem.set_latency(20, 60, 2, 20);
    if (env.mem.faults_left() != 0)
      sk_log::error($sformatf("fault_lost: %0d errors never used", env.mem.faults_left()));

    // Count the fault events read and lost
    env.wait_cycles(100);
    env.reg_read(SK_REG_EVT_LOST, lost_reg);
    env.reg_read(SK_REG_EVT_COUNT, count);
    faults_read = 0;
    while (count > 0) begin
      env.reg_read(SK_REG_EVT_LO, lo);
      env.reg_read(SK_REG_EVT_HI, hi);
      env.reg_write(SK_REG_EVT_POP, 32'h0);
      count--;
      ev = {hi, lo};
      index = int'(ev[51:40]);
      if (ev[63:56] == SK_EVT_SA_FAULT && ev[39:0] == 0 && member.exists(index) &&
          !seen.exists(index)) begin
        seen[index] = 1;
        faults_read++;
      end else begin
        sk_log::error($sformatf("fault_lost: event 0x%016h was not expected", ev));
      end
    end
    lost = int'(lost_reg);
    sk_log::info($sformatf("fault_lost: release %0d cycles after the fourth packet, %0d fault events read and %0d lost",
                           offset, faults_read, lost));
    if (faults_read + lost != list.size())
      sk_log::error($sformatf("fault_lost: %0d fault events read and %0d lost, %0d SAs faulted",
                              faults_read, lost, list.size()));
    env.reg_write(SK_REG_EVT_LOST, 32'h0);
    env.reg_write(SK_REG_IRQ_STATUS, 32'h2);

    // Check that every SA stays faulted
    foreach (list[i]) burst(list[i], 1, 64);
    env.wait_idle();
  endtask
endclass
