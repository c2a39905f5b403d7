// Ingress tests of rare cases

class sk_ing_cover_tests extends sk_ing_recovery_tests;
  localparam int LEN = 1500;
  localparam int LONG_LEN = 9000;
  localparam real TARGET_GBPS = 24.0;
  localparam int EVENT_TIMEOUT = 20000;

  function new(sk_ing_env env);
    super.new(env);
  endfunction

  task run_test(string name);
    case (name)
      "cmd_wb_err": cmd_wb_err();
      "ecc_corr": ecc_corr();
      "ecc_unc": ecc_unc();
      "install_park": install_park();
      "cbc_full": cbc_full();
      "cbc_overload": cbc_overload();
      default: sk_log::error($sformatf("no test named %s", name));
    endcase
  endtask

  function sk_ing_sa cbc_sa(int sa, int lai, bit tunnel, bit outer_v6, bit udp, bit esn,
                            bit key256);
    sk_ing_sa s = env.make_sa(sa, lai, tunnel, outer_v6, udp, esn, key256);
    s.flags[SK_FLG_CBC] = 1;
    return s;
  endfunction

  // Mark both headers ECT(0), so that no packet drops for CE
  function sk_ing_packet clean_packet(sk_ing_sa s, int len);
    sk_esp_opts o = opts();
    o.inner_len = len;
    o.inner_ecn = 2;
    o.outer_ecn = 2;
    return gen.next(s, o);
  endfunction

  task expect_uncorrectable(bit [31:0] want, string what);
    bit [31:0] value;
    env.reg_read(SK_REG_ECC_UNCORRECTABLE, value);
    if (value != want)
      sk_log::error($sformatf("%s: ECC_UNCORRECTABLE reads %0d, expected %0d", what, value, want));
  endtask

  // Give the SA new keys and a fresh state from its next number, as the host does after a fault
  task renew(sk_ing_sa s);
    foreach (s.key[i]) s.key[i] = 8'($urandom);
    foreach (s.hmac_key[i]) s.hmac_key[i] = 8'($urandom);
    foreach (s.window[i]) s.window[i] = 0;
    s.seq = s.next_number - 1;
    s.state = 0;
    env.write_sa(s);
    env.install_one(s.sa);
  endtask

  // Expect one fault event, and have the model drop the SA's packets from now on
  function void expect_fault(int sa);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(sa), 40'h0});
    skm_ing_fault(sa);
  endfunction

  // Change a prediction already made into a drop with reason 0x09
  function void predict_fault_drop(sk_ing_packet p);
    sk_ing_expect e;
    if (!env.sb.pending.exists(p.ordinal)) begin
      sk_log::error($sformatf("ordinal %0d left before its SA faulted", p.ordinal));
      return;
    end
    e = env.sb.pending[p.ordinal];
    e.status = 0;
    e.pkt_due = 0;
    e.rec_due = 1;
    e.rec = skm_record(SK_REC_DROP, SK_RSN_SA_FAULTED, p.sa_index, p.ordinal, p.received());
    if (env.sb.pkt_order.exists(p.sa_index)) begin
      foreach (env.sb.pkt_order[p.sa_index].q[i]) begin
        if (env.sb.pkt_order[p.sa_index].q[i] == p.ordinal) begin
          env.sb.pkt_order[p.sa_index].q.delete(i);
          break;
        end
      end
    end
  endfunction

  task wait_accepted(sk_ing_packet p);
    longint unsigned limit;
    limit = env.cycle + 20000;
    while (p.accept_cycle == 0 && env.cycle < limit) env.wait_cycles(1);
    if (p.accept_cycle == 0) sk_log::error($sformatf("packet of SA %0d never accepted", p.sa_index));
  endtask

  // Send short GCM packets of other SAs
  task fill_traffic(sk_ing_sa list[$], int count, int min_len, int max_len);
    for (int i = 0; i < count; i++) burst(list[i%list.size()], 1, sk_between(min_len, max_len));
  endtask

  // Refuse write-backs of an invalidate and an uninstall, with register responses held back
  task cmd_wb_err();
    sk_ing_sa list[$];
    sk_ing_sa target;
    sk_ing_sa leaving;
    int written;
    env.mem.set_latency(100, 200, 50, 150);
    env.start();
    stress(90, 5);
    env.axil.resp_ready_pct = 40;
    list.push_back(env.make_sa(48, 2, 1, 0, 0, 0, 1));
    list.push_back(env.make_sa(49, 3, 0, 1, 1, 1, 0));
    list.push_back(env.make_sa(50, 2, 1, 1, 0, 0, 1));
    env.add_sas(list);
    target = list[0];
    leaving = list[1];
    foreach (list[i]) burst(list[i], 3);
    env.wait_idle();

    // Refuse the write-back of an invalidate
    sk_log::info("cmd_wb_err: invalidate with SLVERR on its write-back");
    env.mem.add_fault(1, target.sa, SK_AXI_RESP_SLVERR);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(target.sa), 40'h0});
    env.post_command(SK_CMD_INVALIDATE, target.sa, 0, 0, 8'h04);
    env.wait_events(1, EVENT_TIMEOUT);
    if (env.mem.faults_left() != 0) sk_log::error("cmd_wb_err: the invalidate wrote nothing back");
    skm_ing_fault(target.sa);
    burst(target, 2);
    burst(list[2], 2);
    env.wait_idle();

    // Refuse the write-back of an uninstall
    sk_log::info("cmd_wb_err: uninstall with DECERR on its write-back");
    env.mem.add_fault(1, leaving.sa, SK_AXI_RESP_DECERR);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(leaving.sa), 40'h0});
    env.post_command(SK_CMD_UNINSTALL, leaving.sa, 0, 0, 8'h04);
    env.wait_events(1, EVENT_TIMEOUT);
    if (env.mem.faults_left() != 0) sk_log::error("cmd_wb_err: the uninstall wrote nothing back");
    skm_ing_uninstall(leaving.sa);
    skm_ing_fault(leaving.sa);
    env.drain_events();

    // Check that a faulted line is not written again and that both SAs work after a new context
    written = write_backs(target.sa);
    env.wait_cycles(1000);
    if (write_backs(target.sa) != written)
      sk_log::error($sformatf("cmd_wb_err: SA %0d written back after its fault", target.sa));
    sk_log::info("cmd_wb_err: both SAs installed again with new contexts");
    renew(target);
    renew(leaving);
    foreach (list[i]) burst(list[i], 3);
    env.wait_idle();
    env.axil.resp_ready_pct = 100;
  endtask

  // Break words of a cached line with one bit each and count the corrections
  task ecc_round(sk_ing_sa s, int rams[$], int words[$], int send_len, ref int count,
                 input int adds);
    int line;
    bit [31:0] value;
    wait_cached(s.sa, "ecc_corr", line);
    if (line < 0) return;
    foreach (rams[i]) probe.flip(line, rams[i], words[i], 3 + 7 * i);
    burst(s, 1, send_len);
    env.wait_idle();
    count += adds;
    env.reg_read(SK_REG_ECC_CORRECTED, value);
    if (value != count)
      sk_log::error($sformatf("ecc_corr: ECC_CORRECTED %0d after %0d words of SA %0d, expected %0d",
                              value, rams.size(), s.sa, count));
  endtask

  // Correct single-bit errors in every context RAM, alone and together
  task ecc_corr();
    sk_ing_sa list[$];
    sk_ing_sa s;
    sk_ing_sa other;
    int count;
    int line;
    int other_line;
    bit [31:0] value;
    int rams[$] = '{RAM_KEY, RAM_HASH_KEY, RAM_PARAM, RAM_TEMPLATE, RAM_SEQ_STATE, RAM_WINDOW};
    int words[$] = '{7, 5, 1, 6, 1, 3};
    int context_rams[$] = '{RAM_KEY, RAM_HASH_KEY, RAM_PARAM, RAM_TEMPLATE};
    int context_words[$] = '{2, 1, 0, 4};
    int one_ram[$];
    int one_word[$];
    sk_ing_sa dispatchers[$];
    sk_ing_packet first;
    if (!have_probe("ecc_corr")) return;
    env.start();
    stress(90, 5);
    list.push_back(env.make_sa(36, 1, 1, 0, 0, 0, 1));
    list.push_back(env.make_sa(37, 2, 0, 1, 1, 1, 0));
    list.push_back(env.make_sa(38, 3, 1, 1, 0, 1, 1));
    env.add_sas(list);
    s = list[0];
    other = list[1];
    foreach (list[i]) burst(list[i], 2);
    env.wait_idle();
    count = 0;
    env.reg_expect(SK_REG_ECC_CORRECTED, 0, "ECC_CORRECTED before any error");

    // Correct each RAM alone, then check that the word was scrubbed
    foreach (rams[r]) begin
      one_ram.delete();
      one_word.delete();
      one_ram.push_back(rams[r]);
      one_word.push_back(words[r]);
      ecc_round(s, one_ram, one_word, 1000, count, 1);
      burst(s, 2, 600);
      burst(list[2], 1, 300);
      env.wait_idle();
      env.reg_read(SK_REG_ECC_CORRECTED, value);
      if (value != count)
        sk_log::error($sformatf("ecc_corr: ECC_CORRECTED %0d after a second read of the %s word",
                                value, ram_name(rams[r])));
      sk_log::info($sformatf("ecc_corr: %s word %0d corrected, ECC_CORRECTED %0d",
                             ram_name(rams[r]), words[r], value));
    end

    // Count the four context RAMs as one read, and a state or window read apart
    ecc_round(s, context_rams, context_words, 400, count, 1);
    sk_log::info($sformatf("ecc_corr: four context words in one dispatch, ECC_CORRECTED %0d",
                           count));
    for (int k = 0; k < 4; k++) begin
      one_ram.delete();
      one_word.delete();
      one_ram.push_back(RAM_KEY);
      one_ram.push_back(k % 2 ? RAM_WINDOW : RAM_SEQ_STATE);
      one_word.push_back(k + 1);
      one_word.push_back(k);
      ecc_round(s, one_ram, one_word, 64 + 200 * k, count, 2);
      sk_log::info($sformatf("ecc_corr: key and %s word in one dispatch, ECC_CORRECTED %0d",
                             ram_name(one_ram[1]), count));
    end

    // Correct a state word and a key word of two SAs dispatched 3 to 9 beats apart, both ways
    for (int k = 0; k < 14; k++) begin
      wait_cached(s.sa, "ecc_corr", line);
      wait_cached(other.sa, "ecc_corr", other_line);
      if (line < 0 || other_line < 0) return;
      probe.flip(line, RAM_SEQ_STATE, k % 4, 20 + k);
      probe.flip(other_line, RAM_KEY, k % 20 + 3, 30 + k % 30);
      if (k % 2 == 0) begin
        burst(s, 1, 300);
        burst(other, 1, k < 2 ? 40 : 32 * (k / 2 + 3) - 46);
      end else begin
        burst(other, 1, 300);
        burst(s, 1, k < 2 ? 40 : 32 * (k / 2 + 3) - 60);
      end
      env.wait_idle();
      count += 2;
      env.reg_read(SK_REG_ECC_CORRECTED, value);
      if (value != count)
        sk_log::error($sformatf("ecc_corr: ECC_CORRECTED %0d after two packets, expected %0d", value,
                                count));
    end

    // Correct a window word under a commit while other SAs dispatch with corrected key words
    for (int i = 0; i < 8; i++) dispatchers.push_back(env.make_sa(100 + i, 4 + i % 4, 1, 0, 0, 0, 1));
    env.add_sas(dispatchers);
    foreach (dispatchers[i]) burst(dispatchers[i], 1, 40);
    env.wait_idle();
    for (int round = 0; round < 16; round++) begin
      foreach (dispatchers[i]) begin
        wait_cached(dispatchers[i].sa, "ecc_corr", other_line);
        if (other_line < 0) return;
        probe.flip(other_line, RAM_KEY, (round + i) % 30, 10 + i);
      end
      wait_cached(s.sa, "ecc_corr", line);
      if (line < 0) return;
      first = gen.next(s, size_opts(600));
      env.send(first);
      wait_accepted(first);
      env.wait_cycles(20);
      probe.flip(line, RAM_WINDOW, round % 16, 40);
      env.wait_cycles(8 * round);
      foreach (dispatchers[i]) burst(dispatchers[i], 1, 40);
      env.wait_idle();
      count += 1 + dispatchers.size();
      env.reg_read(SK_REG_ECC_CORRECTED, value);
      if (value != count)
        sk_log::error($sformatf("ecc_corr: ECC_CORRECTED %0d after a commit and %0d dispatches, expected %0d",
                                value, dispatchers.size(), count));
    end
    sk_log::info($sformatf("ecc_corr: %0d corrections counted", count));
    env.reg_expect(SK_REG_ECC_UNCORRECTABLE, 0, "ECC_UNCORRECTABLE after single-bit errors");
    foreach (list[i]) burst(list[i], 2);
    env.wait_idle();
  endtask

  // Break a state or window word of a clean line under a commit
  task commit_error(sk_ing_sa s, int ram, int word, sk_ing_sa others[$], ref bit [31:0] count);
    sk_ing_packet first;
    int line;
    int fetched;
    int refetches;
    fetch_clean(s, "ecc_unc", line);
    if (line < 0) return;
    fetched = fetches(s.sa);
    refetches = probe.refetches();

    // Dispatch a long packet, then break the word before its commit
    first = gen.next(s, size_opts(LONG_LEN));
    env.send(first);
    wait_accepted(first);
    env.wait_cycles(60);
    if (probe.dirty(line)) sk_log::error($sformatf("ecc_unc: line %0d dirty before the commit", line));
    probe.flip(line, ram, word, 5);
    probe.flip(line, ram, word, 44);

    // Queue short packets of other SAs behind the waiting commit
    fill_traffic(others, 48, 40, 300);
    env.wait_idle();
    count++;
    expect_uncorrectable(count, "ecc_unc commit");
    if (fetches(s.sa) != fetched + 1 || probe.refetches() != refetches + 1)
      sk_log::error($sformatf("ecc_unc: commit %s error gave %0d reads and %0d refetches, expected one",
                              ram_name(ram), fetches(s.sa) - fetched,
                              probe.refetches() - refetches));
    sk_log::info($sformatf("ecc_unc: %s word %0d broken under a commit, %0d refetch",
                           ram_name(ram), word, probe.refetches() - refetches));

    // Check that the commit was made once after the refetch
    env.send(gen.copy(first, "replay"));
    burst(s, 2, 200);
    env.wait_idle();
  endtask

  // Break words of dirty lines, under commits and under a refetch that fails
  task ecc_unc();
    sk_ing_sa list[$];
    sk_ing_sa others[$];
    sk_ing_sa dirty_sa;
    sk_ing_sa commit_sa;
    sk_ing_sa refetch_sa;
    sk_ing_sa late_sa;
    sk_ing_packet first;
    bit [31:0] count;
    int line;
    int written;
    int fetched;
    if (!have_probe("ecc_unc")) return;
    env.mem.set_latency(300, 300, 50, 100);
    env.mem.reorder = 0;
    env.start();
    stress(100, 0);
    dirty_sa = env.make_sa(40, 0, 1, 0, 0, 0, 1);
    commit_sa = env.make_sa(41, 1, 1, 1, 0, 1, 1);
    refetch_sa = env.make_sa(42, 2, 0, 0, 1, 0, 0);
    late_sa = env.make_sa(47, 3, 1, 0, 0, 1, 0);
    list.push_back(dirty_sa);
    list.push_back(commit_sa);
    list.push_back(refetch_sa);
    list.push_back(late_sa);
    for (int i = 0; i < 4; i++) others.push_back(env.make_sa(43 + i, 4 + i, i % 2, i / 2, 0, 0, 1));
    foreach (others[i]) list.push_back(others[i]);
    env.add_sas(list);
    foreach (others[i]) burst(others[i], 1, 64);
    burst(dirty_sa, 3);
    burst(late_sa, 3);
    env.wait_idle();
    count = 0;

    // Break a key word of a dirty line, which the next packet finds at dispatch
    sk_log::info("ecc_unc: double-bit key error on a dirty line");
    wait_cached(dirty_sa.sa, "ecc_unc", line);
    if (line < 0) return;
    if (!probe.dirty(line)) sk_log::error($sformatf("ecc_unc: line %0d of SA %0d is clean", line,
                                                    dirty_sa.sa));
    written = write_backs(dirty_sa.sa);
    probe.flip(line, RAM_KEY, 4, 7);
    probe.flip(line, RAM_KEY, 4, 60);
    expect_fault(dirty_sa.sa);
    burst(dirty_sa, 1, 500);
    env.wait_idle();
    count++;
    expect_uncorrectable(count, "ecc_unc dirty line");
    burst(dirty_sa, 3, 500);
    fill_traffic(others, 8, 40, 600);
    env.wait_idle();
    expect_uncorrectable(count, "ecc_unc after the fault");
    env.wait_cycles(1000);
    env.drain_events();
    if (write_backs(dirty_sa.sa) != written)
      sk_log::error($sformatf("ecc_unc: faulted line of SA %0d written back", dirty_sa.sa));
    renew(dirty_sa);
    burst(dirty_sa, 3);
    env.wait_idle();

    // Break the state or window of a clean line while a commit is due
    commit_error(commit_sa, RAM_SEQ_STATE, 1, others, count);
    commit_error(commit_sa, RAM_WINDOW, 7, others, count);

    // Break the state of a dirty line while a commit is due, which refuses the commit
    sk_log::info("ecc_unc: double-bit state error on a dirty line under a commit");
    wait_cached(late_sa.sa, "ecc_unc", line);
    if (line < 0) return;
    first = gen.next(late_sa, size_opts(LONG_LEN));
    env.send(first);
    wait_accepted(first);
    env.wait_cycles(60);
    probe.flip(line, RAM_SEQ_STATE, 2, 9);
    probe.flip(line, RAM_SEQ_STATE, 2, 51);
    predict_fault_drop(first);
    expect_fault(late_sa.sa);
    fill_traffic(others, 12, 40, 300);
    env.wait_idle();
    count++;
    expect_uncorrectable(count, "ecc_unc dirty commit");
    env.drain_events();
    renew(late_sa);
    burst(late_sa, 2);
    env.wait_idle();

    // Refuse the read of a refetch, so the parked packets drop
    sk_log::info("ecc_unc: double-bit key error on a clean line, refetch refused");
    fetch_clean(refetch_sa, "ecc_unc", line);
    if (line < 0) return;
    fetched = fetches(refetch_sa.sa);
    env.mem.add_fault(0, refetch_sa.sa, SK_AXI_RESP_SLVERR);
    probe.flip(line, RAM_KEY, 9, 2);
    probe.flip(line, RAM_KEY, 9, 66);
    expect_fault(refetch_sa.sa);
    for (int i = 0; i < 6; i++) begin
      burst(refetch_sa, 1, sk_between(40, 1400));
      burst(others[i%4], 1, 300);
    end
    env.wait_idle();
    count++;
    expect_uncorrectable(count, "ecc_unc refused refetch");
    if (env.mem.faults_left() != 0 || fetches(refetch_sa.sa) != fetched + 1)
      sk_log::error($sformatf("ecc_unc: %0d reads after the error, and the refused read %s used",
                              fetches(refetch_sa.sa) - fetched,
                              env.mem.faults_left() != 0 ? "was not" : "was"));
    env.drain_events();
    renew(refetch_sa);
    burst(refetch_sa, 3);
    env.wait_idle();
    sk_log::info($sformatf("ecc_unc: ECC_UNCORRECTABLE %0d", count));
  endtask

  // Send packets while an install waits for earlier packets of its SA
  task install_park();
    sk_ing_sa list[$];
    sk_ing_sa s;
    sk_ing_packet held[$];
    int fetched;
    int written;
    env.mem.set_latency(100, 200, 50, 100);
    env.start();
    stress(100, 0);
    list.push_back(env.make_sa(52, 1, 1, 0, 0, 0, 1));
    list.push_back(env.make_sa(53, 2, 0, 1, 0, 1, 1));
    env.add_sas(list);
    s = list[0];
    for (int round = 0; round < 4; round++) begin
      burst(s, 2);
      burst(list[1], 1);
      env.wait_idle();
      fetched = fetches(s.sa);
      written = write_backs(s.sa);

      // Hold the output and fill the back editor, so that the SA's packets wait before their commits
      env.pkt_sink.ready_pct = 0;
      for (int i = 0; i < 24 + 2 * round; i++) env.send(clean_packet(list[1], 1400));
      for (int i = 0; i < 4; i++) env.send(clean_packet(s, 1000));
      env.wait_input();
      env.wait_cycles(200);

      // Install a fresh context with the same keys, then send packets that must park
      foreach (s.window[i]) s.window[i] = 0;
      s.seq = s.next_number - 1;
      s.state = 0;
      env.write_sa(s);
      env.post_command(SK_CMD_INSTALL, s.sa);
      skm_ing_install(s.sa);
      held.delete();
      for (int i = 0; i < 3; i++) begin
        held.push_back(clean_packet(s, 200 + 100 * i));
        env.send(held[$]);
      end
      burst(list[1], 1, 100);
      env.wait_input();
      env.wait_cycles(400 + 200 * round);
      foreach (held[i])
        if (!env.sb.pending.exists(held[i].ordinal))
          sk_log::error($sformatf("install_park: packet %0d left while the output was held", i));

      // Release the output and let the install finish
      env.pkt_sink.ready_pct = 100;
      env.wait_events(1, EVENT_TIMEOUT);
      env.wait_idle();
      sk_log::info($sformatf("install_park: round %0d, SA %0d fetched %0d times, written back %0d times",
                             round, s.sa, fetches(s.sa) - fetched, write_backs(s.sa) - written));
      if (fetches(s.sa) != fetched + 1)
        sk_log::error($sformatf("install_park: %0d fetches after the install, expected one",
                                fetches(s.sa) - fetched));
      if (write_backs(s.sa) != written)
        sk_log::error("install_park: the install wrote the line back");
    end
    env.uninstall_one(s.sa);
    env.wait_cycles(200);
    env.check_context(s.sa);
  endtask

  // Fill the CBC collector with short packets and the ring with long ones
  task cbc_full();
    sk_ing_sa list[$];
    sk_ing_sa gcm_sa;
    longint unsigned stalls;
    int sent;
    int processed_before;
    int unsigned accepted_before;
    longint unsigned held_until;
    env.mem.set_latency(60, 200, 20, 120);
    env.start();
    stress(100, 0);
    for (int i = 0; i < 6; i++) list.push_back(cbc_sa(56 + i, i % 3, i % 2, i / 2 % 2, i == 4, i == 3,
                                                      i % 3 != 1));
    gcm_sa = env.make_sa(62, 5, 1, 1, 0, 0, 1);
    env.add_sas(list);
    env.add_one(gcm_sa);
    foreach (list[i]) env.send(clean_packet(list[i], 64));
    env.send(clean_packet(gcm_sa, 64));
    env.wait_idle();
    sent = env.sb.processed;
    processed_before = sent;
    accepted_before = env.driver.accepted;

    // Hold the output while one long packet and many short ones of other SAs go into the pool
    env.pkt_sink.ready_pct = 0;
    env.send(clean_packet(list[0], LONG_LEN));
    sent++;
    for (int i = 0; i < 900; i++) begin
      env.send(clean_packet(list[1+i%5], sk_between(20, 40)));
      sent++;
      if (i % 64 == 0) begin
        env.send(clean_packet(gcm_sa, 200));
        sent++;
      end
    end
    held_until = env.cycle + 6000;
    while (env.driver.busy() && env.cycle < held_until) env.wait_cycles(16);
    env.wait_cycles(2000);
    sk_log::info($sformatf("cbc_full: %0d packets taken while the output was held",
                           env.driver.accepted - accepted_before));
    if (env.sb.processed != processed_before)
      sk_log::error("cbc_full: a packet left while the output was held");
    env.pkt_sink.ready_pct = 100;
    env.wait_idle();
    sk_log::info($sformatf("cbc_full: short packets behind a long one done, %0d delivered",
                           env.sb.processed - processed_before));

    // Mix both kinds under random backpressure on both outputs
    stress(30, 0);
    for (int i = 0; i < 120; i++) begin
      if (i % 3 == 0) env.send(clean_packet(list[i%6], sk_between(40, 3000)));
      else env.send(clean_packet(gcm_sa, sk_between(40, 1500)));
      sent++;
    end
    env.wait_idle();
    stress(100, 0);

    // Send more long packets than the ring holds, then GCM packets that wait behind them
    stalls = env.driver.stall_cycles;
    for (int i = 0; i < 10; i++) begin
      env.send(clean_packet(list[i%6], 8000 - 16 * i));
      sent++;
    end
    for (int i = 0; i < 40; i++) begin
      env.send(clean_packet(gcm_sa, 1500));
      sent++;
    end
    env.wait_idle();
    sk_log::info($sformatf("cbc_full: long packets done, input stalled %0d cycles",
                           env.driver.stall_cycles - stalls));
    if (env.driver.stall_cycles == stalls)
      sk_log::error("cbc_full: the input never stalled behind the long packets");
    if (env.sb.processed != sent)
      sk_log::error($sformatf("cbc_full: %0d of %0d packets delivered", env.sb.processed, sent));
  endtask

  // Send CBC packets faster than the pool takes them, with GCM packets between them. Both
  // rates are taken at the input over the second half of the stream, when the pool limits it.
  task cbc_overload();
    sk_ing_sa cbc_list[$];
    sk_ing_sa gcm_list[$];
    sk_ing_sa s;
    sk_ing_packet stream[$];
    longint unsigned start;
    longint unsigned stop;
    int count;
    int cbc_count;
    int gcm_count;
    int delivered;
    int reported;
    int unsigned accepted_before;
    real m_cbc;
    real m_gcm;
    real m_all;
    real rb_cbc;
    real rb_gcm;
    string verdict;
    if (!$value$plusargs("PACKETS=%d", count)) count = 480;
    env.start();
    stress(100, 0);
    for (int i = 0; i < 16; i++) begin
      cbc_list.push_back(cbc_sa(i, i % 8, 1, 1, 0, 0, 1));
      gcm_list.push_back(env.make_sa(64 + i, i % 8, 1, 1, 0, 0, 1));
    end
    env.add_sas(cbc_list);
    env.add_sas(gcm_list);
    foreach (cbc_list[i]) env.send(clean_packet(cbc_list[i], 64));
    foreach (gcm_list[i]) env.send(clean_packet(gcm_list[i], 64));
    env.wait_idle();
    env.sb.keep_done = 1;
    env.sb.done_q.delete();
    accepted_before = env.driver.accepted;

    // Build the stream first, so that the driver never waits for the generator
    for (int i = 0; i < count; i++) begin
      if (i % 3 == 0) s = cbc_list[(i/3)%cbc_list.size()];
      else s = gcm_list[i%gcm_list.size()];
      stream.push_back(clean_packet(s, LEN));
    end
    foreach (stream[i]) env.send(stream[i]);
    reported = 0;
    while (env.driver.busy()) begin
      env.wait_cycles(16);
      if (env.driver.accepted - accepted_before >= reported + 120) begin
        reported += 120;
        sk_log::info($sformatf("cbc_overload: %0d packets accepted, %0d delivered", reported,
                               env.sb.done_q.size()));
      end
    end
    env.wait_idle();

    // Count the packets of each kind accepted over the second half of the stream
    start = stream[count/2].accept_cycle;
    stop = stream[count-1].accept_cycle;
    cbc_count = 0;
    gcm_count = 0;
    for (int i = count / 2 + 1; i < count; i++) begin
      if (i % 3 == 0) cbc_count++;
      else gcm_count++;
    end
    delivered = 0;
    foreach (env.sb.done_q[i]) if (env.sb.done_q[i].status == 1 && !env.sb.done_q[i].bad) delivered++;
    if (delivered != count)
      sk_log::error($sformatf("cbc_overload: %0d of %0d packets delivered", delivered, count));
    m_cbc = real'(stop - start) / real'(cbc_count);
    m_gcm = real'(stop - start) / real'(gcm_count);
    m_all = real'(stop - start) / real'(cbc_count + gcm_count);
    rb_cbc = rate(LEN, m_cbc);
    rb_gcm = rate(LEN, m_gcm);
    verdict = rb_cbc < TARGET_GBPS ? "FAIL" : "PASS";
    $display(
        "cbc_overload: CBC, 1 packet in 3, AES-256 N=%0d input M=%0.1f Rb=%0.1f Gb/s (all packets input M=%0.1f over %0d packets) target >= 24 Gb/s %s",
        LEN, m_cbc, rb_cbc, m_all, cbc_count + gcm_count, verdict);
    $display(
        "cbc_overload: GCM, 2 packets in 3, AES-256 N=%0d input M=%0.1f Rb=%0.1f Gb/s (%0d packets) no target",
        LEN, m_gcm, rb_gcm, gcm_count);
    if (verdict == "FAIL")
      sk_log::error($sformatf("cbc_overload: CBC at %0.1f Gb/s, below %0.0f Gb/s", rb_cbc,
                              TARGET_GBPS));
    env.sb.keep_done = 0;
  endtask
endclass
