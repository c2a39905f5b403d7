// Top-level tests of the egress build

typedef class sk_counter_tests;
typedef class sk_recovery_tests;
typedef class sk_cbc_tests;
typedef class sk_cover_tests;
typedef class sk_corner_tests;
typedef class sk_fence_tests;
typedef class sk_renew_tests;
typedef class sk_flushrenew_tests;
typedef class sk_irq_tests;
typedef class sk_wbfault_tests;
typedef class sk_faultsrc_tests;

class sk_tests;
  sk_env env;

  function new(sk_env env);
    this.env = env;
  endfunction

  task run(string name);
    bit found;
    sk_log::info($sformatf("test %s starting", name));
    run_test(name, found);
    if (!found) sk_log::error($sformatf("no test named %s", name));
    env.finish(name);
  endtask

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "smoke": smoke();
      "modes": modes();
      "random": random_traffic();
      "exceptions": exceptions();
      "dr02": dr02();
      "dr04": dr04();
      "dr05": dr05();
      "dr07": dr07(0);
      "dr07_flush": dr07(1);
      "dr11": dr11();
      "first_access": first_access();
      "axi_err": axi_err();
      "perf": perf();
      "perf_miss": perf_miss();
      "regs": regs();
      "counters", "cmd_full", "evt_overflow": begin
        sk_counter_tests counter_tests = new(env);
        counter_tests.run_test(name, found);
      end
      "ecc_clean", "ecc_corr", "dr06", "dr08", "remiss_wb", "rf_err": begin
        sk_recovery_tests recovery_tests = new(env);
        recovery_tests.run_test(name, found);
      end
      "cbc", "cbc_mixed", "cbc_perf", "cbc_inval": begin
        sk_cbc_tests cbc_tests = new(env);
        cbc_tests.run_test(name, found);
      end
      "axil_hold", "install_park", "install_held", "store_full", "ecc_pair", "cbc_overload",
          "fault_pileup": begin
        sk_cover_tests cover_tests = new(env);
        cover_tests.run_test(name, found);
      end
      "cbc_coll_full", "fault_lost": begin
        sk_corner_tests corner_tests = new(env);
        corner_tests.run_test(name, found);
      end
      "cmd_fence", "ecc_six", "set_wait": begin
        sk_fence_tests fence_tests = new(env);
        fence_tests.run_test(name, found);
      end
      "renew_err": begin
        sk_renew_tests renew_tests = new(env);
        renew_tests.run_test(name, found);
      end
      "flush_renew": begin
        sk_flushrenew_tests flushrenew_tests = new(env);
        flushrenew_tests.run_test(name, found);
      end
      "irq_latency": begin
        sk_irq_tests irq_tests = new(env);
        irq_tests.run_test(name, found);
      end
      "wb_fault": begin
        sk_wbfault_tests wbfault_tests = new(env);
        wbfault_tests.run_test(name, found);
      end
      "faultsrc": begin
        sk_faultsrc_tests faultsrc_tests = new(env);
        faultsrc_tests.run_test(name, found);
      end
      default: found = 0;
    endcase
  endtask

  function void stress(int ready_pct, int gap_pct);
    env.pkt_sink.ready_pct = ready_pct;
    env.rec_sink.ready_pct = ready_pct;
    env.driver.gap_pct = gap_pct;
  endfunction

  task add_and_install(sk_sa_ctx list[$]);
    int sas[$];
    foreach (list[i]) begin
      env.add_sa(list[i]);
      sas.push_back(list[i].sa);
    end
    env.install(sas);
  endtask

  // Send count valid packets of random size to one SA
  task burst(int sa, int count, int max_len = 9216);
    repeat (count) env.send(env.gen.random_valid(max_len), sa);
  endtask

  task smoke();
    sk_sa_ctx list[$];
    env.start();
    list.push_back(env.make_sa(1, 1, 0, 0, 0, 0));
    list.push_back(env.make_sa(2, 1, 1, 0, 1, 1, 1));
    list.push_back(env.make_sa(3, 0, 0, 0, 0, 1));
    list.push_back(env.make_sa(4, 0, 0, 1, 1, 0));
    list.push_back(env.make_sa(5, 1, 1, 1, 0, 1));
    add_and_install(list);
    foreach (list[i]) begin
      env.send(env.gen.valid(0, env.gen.random_len(20, 1500)), list[i].sa);
      env.send(env.gen.valid(1, env.gen.random_len(40, 1500)), list[i].sa);
      env.send(env.gen.valid(i % 2, 64), list[i].sa);
      env.send(env.gen.valid(i % 2, 1500), list[i].sa);
    end
    env.wait_idle();
  endtask

  // Run every mode, inner version and key length, and dump the output for the Python check
  task modes();
    sk_sa_ctx list[$];
    sk_sa_ctx c;
    int sizes[$] = '{0, 64, 240, 1500, 0};
    int sa;
    string path;
    env.start();
    if ($value$plusargs("DUMP=%s", path)) begin
      env.sb.dump_fd = $fopen(path, "w");
      if (env.sb.dump_fd == 0) sk_log::error($sformatf("cannot open %s", path));
    end
    stress(80, 10);
    env.gen.l4_clean = 1;
    sa = 16;
    for (int tunnel = 0; tunnel < 2; tunnel++)
      for (int outer = 0; outer < 1 + tunnel; outer++)
        for (int udp = 0; udp < 2; udp++)
          for (int esn = 0; esn < 2; esn++)
            for (int key256 = 0; key256 < 2; key256++) begin
              c = env.make_sa(sa, tunnel, outer, udp, esn, key256, sk_chance(50));
              if (esn) c.seq = 64'hffff_fffc;
              list.push_back(c);
              sa += 3;
            end
    add_and_install(list);
    foreach (list[i]) begin
      for (int v6 = 0; v6 < 2; v6++) begin
        foreach (sizes[k]) begin
          if (sizes[k] == 0)
            env.send(env.gen.valid(v6, k == 0 ? (v6 ? 40 : 20) : env.gen.random_len(20, 9216)),
                     list[i].sa);
          else env.send(env.gen.valid(v6, sizes[k]), list[i].sa);
        end
      end
    end
    env.wait_idle();
    if (env.sb.dump_fd != 0) $fclose(env.sb.dump_fd);
    env.sb.dump_fd = 0;
  endtask

  // Mix long traffic over more SAs than the cache holds
  task random_traffic();
    sk_sa_ctx list[$];
    sk_sa_ctx c;
    int installed[$];
    int hot[$];
    int all[$];
    bit used[int];
    int sa;
    int packets;
    if (!$value$plusargs("PACKETS=%d", packets)) packets = 1500;
    env.mem.set_latency(480, 520, 20, 200);
    env.mem.ar_ready_pct = 70;
    env.mem.aw_ready_pct = 70;
    env.mem.w_ready_pct = 70;
    env.mem.r_gap_pct = 10;
    env.start();
    stress(70, 20);
    for (int i = 0; i < 320; i++) begin
      do sa = sk_between(0, 4095); while (used.exists(sa));
      used[sa] = 1;
      c = new(sa);
      c.random_mode();
      if (sk_chance(5)) c.flags[SK_FLG_CBC] = 1;
      if (sk_chance(3)) c.flags[SK_FLG_VALID] = 0;
      if (sk_chance(30)) c.seq = longint'($urandom_range(32'h7fff_ffff, 0));
      if (i < 8) c.soft_pkts = sk_between(2, 10);
      if (sk_chance(10)) begin
        c.state[SK_STB_CHECKED_OUT] = 1;
        c.lease = c.seq + longint'(sk_between(1, 200000));
      end
      env.add_sa(c);
      all.push_back(sa);
      if (i % 40 != 39) installed.push_back(sa);
      if (i < 40) hot.push_back(sa);
    end
    env.install(installed);
    for (int i = 0; i < packets; i++) begin
      sa = sk_chance(70) ? hot[$urandom_range(hot.size()-1, 0)] :
          all[$urandom_range(all.size()-1, 0)];
      if (sk_chance(6)) env.send(env.gen.parser_case(), sa);
      else env.send(env.gen.random_valid(), sa);
      if (i % 100 == 99) begin
        env.wait_input();
        env.drain_events();
        sk_log::info($sformatf(
                     "random: %0d packets sent, %0d checked, %0d fetches",
                     i + 1,
                     env.sb.passed,
                     env.mem.reads
                     ));
      end
    end
    env.wait_idle();
  endtask

  // Raise every parser exception, malformed drop and SA-check reason
  task exceptions();
    sk_sa_ctx list[$];
    sk_sa_ctx c;
    sk_packet p;
    env.start();
    stress(85, 10);

    // SA 10 normal, 11 not installed, 12 CBC (processed), 13 invalid, 14 ingress direction
    list.push_back(env.make_sa(10, 1, 0, 0, 0, 1));
    c = env.make_sa(12, 1, 0, 0, 0, 0);
    c.flags[SK_FLG_CBC] = 1;
    list.push_back(c);
    c = env.make_sa(13, 0, 0, 0, 0, 0);
    c.flags[SK_FLG_VALID] = 0;
    list.push_back(c);
    c = env.make_sa(14, 1, 1, 0, 0, 0);
    c.flags[SK_FLG_INGRESS] = 1;
    list.push_back(c);

    // SA 15 and 16 lifetimes, 17 near the 32-bit end, 19 an empty context
    c = env.make_sa(15, 0, 0, 0, 0, 1);
    c.soft_pkts = 3;
    c.hard_pkts = 6;
    list.push_back(c);
    c = env.make_sa(16, 1, 1, 1, 1, 1);
    c.soft_bytes = 3000;
    c.hard_bytes = 6000;
    list.push_back(c);
    c = env.make_sa(17, 1, 0, 0, 0, 0);
    c.seq = 64'hffff_fffd;
    list.push_back(c);
    c = env.make_sa(19, 0, 0, 0, 0, 0);
    c.flags = 0;
    list.push_back(c);
    add_and_install(list);
    env.add_sa(env.make_sa(11, 1, 0, 0, 0, 0));

    // Parser cases on an installed SA, mixed with good packets
    for (int i = 0; i < 6; i++) begin
      env.send(env.gen.fragment(env.gen.random_len(28, 2000)), 10);
      env.send(env.gen.options(env.gen.random_len(24, 2000)), 10);
      env.send(env.gen.ext_header(env.gen.random_len(48, 2000)), 10);
      env.send(env.gen.random_valid(2000), 10);
    end
    repeat (24) env.send(env.gen.malformed(), 10);
    repeat (4) env.send(env.gen.oversize(), 10);
    repeat (4) env.send(env.gen.random_valid(2000), 10);

    // Parser reasons come before the SA checks
    env.send(env.gen.oversize(), 11);
    env.send(env.gen.malformed(), 12);
    env.send(env.gen.fragment(100), 13);
    env.send(env.gen.ext_header(200), 11);

    // SA checks
    burst(11, 3, 1500);
    burst(12, 3, 1500);
    burst(13, 3, 1500);
    burst(14, 3, 1500);
    burst(15, 9, 1500);
    repeat (8) env.send(env.gen.valid(1, 1000), 16);
    burst(17, 6, 600);
    burst(18, 2, 600);
    burst(19, 2, 600);
    env.wait_idle();
  endtask

  // Check header fields with unusual TTL, DSCP, ECN and flow label
  task dr02();
    sk_sa_ctx list[$];
    byte unsigned ttls[$] = '{8'd1, 8'd2, 8'd64, 8'd128, 8'd255};
    int flows[$] = '{0, 1, 20'hfffff, 20'h12345, 20'h80000};
    env.start();
    stress(90, 5);
    list.push_back(env.make_sa(40, 0, 0, 0, 0, 0));
    list.push_back(env.make_sa(41, 0, 0, 1, 1, 1));
    list.push_back(env.make_sa(42, 1, 0, 0, 0, 1, 0));
    list.push_back(env.make_sa(43, 1, 0, 1, 0, 0, 1));
    list.push_back(env.make_sa(44, 1, 1, 0, 1, 1, 0));
    list.push_back(env.make_sa(45, 1, 1, 1, 0, 0, 1));
    add_and_install(list);
    foreach (list[i]) begin
      for (int tos = 0; tos < 256; tos += 37) begin
        env.send(env.gen.ipv4(env.gen.random_len(20, 1500), 8'd6, 8'(tos), ttls[tos%5]),
                 list[i].sa);
        env.send(env.gen.ipv6(
                 env.gen.random_len(40, 1500), 8'd17, 8'(tos), flows[tos%5], ttls[(tos+1)%5]),
                 list[i].sa);
      end
      for (int ecn = 0; ecn < 4; ecn++) begin
        env.send(env.gen.ipv4(100, 8'd17, 8'(8'hb8 | ecn), 8'd1), list[i].sa);
        env.send(env.gen.ipv6(100, 8'd6, 8'(8'hb8 | ecn), 20'hfffff, 8'd255), list[i].sa);
      end
    end
    env.wait_idle();
  endtask

  // Check UDP checksums over IPv6 and zero checksums over IPv4
  task dr04();
    sk_sa_ctx list[$];
    string path;
    env.start();
    if ($value$plusargs("DUMP=%s", path)) begin
      env.sb.dump_fd = $fopen(path, "w");
      if (env.sb.dump_fd == 0) sk_log::error($sformatf("cannot open %s", path));
    end
    stress(80, 10);
    env.gen.l4_clean = 1;
    list.push_back(env.make_sa(50, 1, 1, 1, 0, 0));
    list.push_back(env.make_sa(51, 1, 1, 1, 1, 1));
    list.push_back(env.make_sa(52, 0, 0, 1, 0, 1));
    list.push_back(env.make_sa(53, 1, 0, 1, 0, 0));
    add_and_install(list);
    foreach (list[i]) begin
      for (int k = 0; k < 12; k++) begin
        env.send(env.gen.valid(1, k < 4 ? 40 + k : env.gen.random_len(40, 9216)), list[i].sa);
      end
      if (!list[i].tunnel()) continue;
      for (int k = 0; k < 6; k++) begin
        env.send(env.gen.valid(0, k < 3 ? 20 + k : env.gen.random_len(20, 9216)), list[i].sa);
      end
    end
    env.wait_idle();
    if (env.sb.dump_fd != 0) $fclose(env.sb.dump_fd);
    env.sb.dump_fd = 0;
  endtask

  // Trace context fields at every offset to the output and host memory
  task dr05();
    sk_sa_ctx list[$];
    sk_sa_ctx c;
    sk_ctx_img_t img;
    sk_ctx_img_t want;
    env.start();
    stress(90, 5);

    // Distinct bytes in every immutable field
    c = env.make_sa(0, 1, 0, 1, 0, 1, 1);
    c.spi = 32'h0102_0304;
    c.salt = 32'ha0b1_c2d3;
    foreach (c.key[i]) c.key[i] = 8'(17 * i + 1);
    for (int i = 0; i < 20; i++) c.tpl[i] = 8'(8'h40 + i);
    c.tpl[0] = 8'h45;
    c.tpl[6] = 8'h40;
    c.tpl[7] = 8'h00;
    c.tpl[40] = 8'hab;
    c.tpl[41] = 8'hcd;
    c.seq = 1000;
    c.soft_pkts = 3;
    c.hard_pkts = 5;
    list.push_back(c);

    c = env.make_sa(4095, 1, 1, 0, 1, 0, 0);
    for (int i = 0; i < 40; i++) c.tpl[i] = 8'(8'h80 + 3 * i);
    c.tpl[0] = 8'h6a;
    c.seq = 5;
    c.lease = 64'h1_0000_0010;
    c.state[SK_STB_CHECKED_OUT] = 1;
    c.soft_bytes = 2000;
    c.hard_bytes = 4000;
    c.byte_count = 1000;
    list.push_back(c);

    c = env.make_sa(2111, 0, 0, 1, 0, 1);
    c.pkt_count = 10;
    c.hard_pkts = 12;
    list.push_back(c);

    c = env.make_sa(1, 0, 0, 0, 0, 0);
    c.soft_pkts = 1;
    c.state[SK_STB_SOFT_EXPIRED] = 1;
    list.push_back(c);

    c = env.make_sa(2, 1, 0, 0, 0, 1);
    c.hard_pkts = 1;
    c.pkt_count = 1;
    c.state[SK_STB_HARD_EXPIRED] = 1;
    list.push_back(c);
    add_and_install(list);

    foreach (list[i])
      repeat (8) env.send(env.gen.valid(i % 2, env.gen.random_len(20, 1500)), list[i].sa);
    env.wait_idle();

    // Lease written at the fetch
    env.mem.read_image(0, img);
    if (sk_sa_ctx::get_le(img, SK_CTX_LEASE, 8) != 1000 + 65536 || img[SK_CTX_STATE][0] != 1'b1)
      sk_log::error($sformatf(
                    "dr05: SA 0 after fetch holds LEASE %0d STATE 0x%02h",
                    sk_sa_ctx::get_le(
                        img, SK_CTX_LEASE, 8
                    ),
                    img[SK_CTX_STATE]
                    ));

    // Uninstall writes the exact state back
    foreach (list[i]) begin
      env.uninstall_one(list[i].sa);
      env.wait_cycles(200);
      env.mem.read_image(list[i].sa, img);
      skm_ctx_image(list[i].sa, want);
      compare_image(list[i].sa, img, want);
    end
  endtask

  // LEASE depends on how often the SA was fetched, which the model cannot see, so
  // skip it after evictions and check only that it does not lag SEQ
  function void compare_image(int sa, ref sk_ctx_img_t img, ref sk_ctx_img_t want,
                              input bit skip_lease = 0);
    if (skip_lease && sk_sa_ctx::get_le(
            img, SK_CTX_LEASE, 8
        ) < sk_sa_ctx::get_le(
            img, SK_CTX_SEQ, 8
        ))
      sk_log::error($sformatf("context %0d holds LEASE below SEQ", sa));
    for (int i = 0; i < 512; i++) begin
      if (skip_lease && i >= SK_CTX_LEASE && i < SK_CTX_LEASE + 8) continue;
      if (img[i] != want[i]) begin
        sk_log::error($sformatf(
                      "context %0d byte 0x%03h is 0x%02h, expected 0x%02h (seen SEQ %0d LEASE %0d STATE %0d, expected SEQ %0d LEASE %0d STATE %0d)",
                      sa,
                      i,
                      img[i],
                      want[i],
                      sk_sa_ctx::get_le(
                          img, SK_CTX_SEQ, 8
                      ),
                      sk_sa_ctx::get_le(
                          img, SK_CTX_LEASE, 8
                      ),
                      img[SK_CTX_STATE],
                      sk_sa_ctx::get_le(
                          want, SK_CTX_SEQ, 8
                      ),
                      sk_sa_ctx::get_le(
                          want, SK_CTX_LEASE, 8
                      ),
                      want[SK_CTX_STATE]
                      ));
        return;
      end
    end
    sk_log::info($sformatf("context %0d in host memory matches the model", sa));
  endfunction

  // Evict and refetch one SA against a reordering memory with slow B, with or
  // without a flush of the SA in every other round
  task dr07(bit with_flush);
    sk_sa_ctx list[$];
    sk_ctx_img_t img;
    sk_ctx_img_t want;
    int others[$];
    env.mem.set_latency(100, 300, 300, 800);
    env.mem.reorder = 1;
    env.mem.interleave = 1;
    env.start();
    stress(90, 10);
    list.push_back(env.make_sa(5, 1, 0, 0, 0, 1));
    for (int k = 1; k <= 5; k++) begin
      list.push_back(env.make_sa(5 + 64 * k, k % 2, k % 3 == 0, 0, k % 2, 0));
      others.push_back(5 + 64 * k);
    end
    add_and_install(list);
    for (int round = 0; round < 16; round++) begin
      burst(5, 3, 600);
      // Allow the flush the write queue and the slow B responses ahead of it
      if (with_flush && round % 2 == 0) begin
        longint unsigned start = env.cycle;
        env.post_command(SK_CMD_FLUSH, 5);
        env.wait_events(1, 20000);
        sk_log::info($sformatf("dr07: round %0d, flush of SA 5 done in %0d cycles", round,
                               env.cycle - start));
      end
      foreach (others[k]) burst(others[k], 1, 600);
      if (round % 4 == 3) begin
        env.wait_input();
        sk_log::info($sformatf(
                     "dr07: round %0d, SA 5 fetched %0d times and written %0d times",
                     round,
                     env.mem.reads_of[5],
                     env.mem.writes_of.exists(
                         5
                     ) ? env.mem.writes_of[5] : 0
                     ));
      end
    end
    env.wait_idle();
    if (env.mem.reads_of[5] < 4)
      sk_log::error($sformatf(
                    "dr07: SA 5 fetched only %0d times, no re-miss exercised", env.mem.reads_of[5]
                    ));
    env.uninstall_one(5);
    env.wait_cycles(1000);
    env.mem.read_image(5, img);
    skm_ctx_image(5, want);
    compare_image(5, img, want, 1);
    if (env.sb.last_seq.exists(5) && sk_sa_ctx::get_le(img, SK_CTX_SEQ, 8) != env.sb.last_seq[5])
      sk_log::error($sformatf(
                    "dr07: SEQ in memory %0d, last sent %0d",
                    sk_sa_ctx::get_le(
                        img, SK_CTX_SEQ, 8
                    ),
                    env.sb.last_seq[5]
                    ));
  endtask

  // Reset in mid-traffic while host memory keeps running
  task dr11();
    sk_sa_ctx list[$];
    int sas[$];
    env.mem.set_latency(100, 500, 50, 400);
    env.mem.w_ready_pct = 30;
    env.start();
    stress(80, 10);

    // Six SAs share set 36, so evictions keep memory busy
    for (int i = 0; i < 10; i++) begin
      sas.push_back(i < 6 ? 36 + 64 * i : 500 + 7 * i);
      list.push_back(env.make_sa(sas[i], i % 2, i % 4 >= 2, i % 3 == 0, i % 2 == 0, i % 5 < 2));
    end
    add_and_install(list);

    // First reset with a write burst half sent, second with a fetch open
    reset_round(sas, 1);
    reset_round(sas, 0);
    for (int i = 0; i < 160; i++) env.send(env.gen.random_valid(1500), sas[i%10]);
    env.wait_idle();
    check_resume(sas, 1);
  endtask

  longint unsigned resume[int];

  task reset_round(int sas[$], bit on_write);
    longint unsigned sent_before[int];
    longint unsigned limit;
    for (int i = 0; i < 300; i++) env.send(env.gen.random_valid(1500), sas[$urandom_range(9, 0)]);
    while (env.sb.processed < 60) env.wait_cycles(16);
    limit = env.cycle + 30000;
    while (env.cycle < limit && !(on_write ? env.mem.partial_write() : env.mem.rd_q.size() > 0))
      env.wait_cycles(1);
    if (resume.size() > 0) check_resume(sas, 0);
    foreach (sas[i])
      if (env.sb.last_seq.exists(sas[i])) sent_before[sas[i]] = env.sb.last_seq[sas[i]];
    sk_log::info($sformatf(
                 "dr11: reset with %0d packets in flight, %0d memory requests open%s",
                 env.sb.outstanding(),
                 env.mem.outstanding(),
                 env.mem.partial_write() ? ", a write burst half sent" : ""
                 ));
    if (on_write ? !env.mem.partial_write() : env.mem.rd_q.size() == 0)
      sk_log::error("dr11: memory was idle at the reset");
    env.driver.q.delete();
    env.reset_block(20);
    env.resync_all();

    // Expected resume point from host memory as the reset left it
    foreach (sas[i]) begin
      sk_sa_ctx c = env.sb.ctx[sas[i]];
      resume[sas[i]] = (c.state[SK_STB_CHECKED_OUT] ? c.lease : c.seq) + 1;
      if (sent_before.exists(sas[i]) && resume[sas[i]] <= sent_before[sas[i]])
        sk_log::error($sformatf(
                      "dr11: SA %0d would resume at %0d after sending %0d",
                      sas[i],
                      resume[sas[i]],
                      sent_before[sas[i]]
                      ));
    end
    env.bring_up();
    env.install(sas);
    env.sb.processed = 0;
  endtask

  task check_resume(int sas[$], bit require_all);
    foreach (sas[i]) begin
      if (!env.sb.first_seq.exists(sas[i])) begin
        if (require_all) sk_log::error($sformatf("dr11: SA %0d sent nothing after reset", sas[i]));
      end else if (env.sb.first_seq[sas[i]] != resume[sas[i]])
        sk_log::error($sformatf(
                      "dr11: SA %0d resumed at %0d, lease rule gives %0d",
                      sas[i],
                      env.sb.first_seq[sas[i]],
                      resume[sas[i]]
                      ));
    end
  endtask

  // Access every port in the first cycles after reset, from random state
  task first_access();
    sk_axil_op id_read;
    sk_axil_op ctrl_write;
    sk_axil_op status_read;
    sk_packet p;
    longint unsigned last_not_ready;
    longint unsigned ready_seen;
    bit [31:0] data;
    skm_init(0);
    env.add_sa(env.make_sa(7, 1, 0, 0, 0, 0));
    env.wait_cycles(10);

    // Hold every access from the cycle rst_n rises
    p = env.gen.valid(0, 200);
    env.send(p, 7);
    @(posedge env.ctl.clk);
    #2;
    env.ctl.rst_n = 1;
    env.release_cycle = env.cycle + 2;
    id_read = env.axil.post_read(16'h0000);
    ctrl_write = env.axil.post_write(16'h0004, 32'h1);
    env.axil.wait_op(id_read, "read");
    env.axil.wait_op(ctrl_write, "write");
    if (id_read.data != 32'h534B_0100 || id_read.resp != 0)
      sk_log::error($sformatf("first access: ID read 0x%08h resp %0d", id_read.data, id_read.resp));
    if (id_read.accept_cycle > env.release_cycle + 4 || ctrl_write.accept_cycle > env.release_cycle + 4)
      sk_log::error($sformatf(
                    "first access: AXI4-Lite accepted at cycles %0d and %0d, reset released at %0d",
                    id_read.accept_cycle,
                    ctrl_write.accept_cycle,
                    env.release_cycle
                    ));
    sk_log::info($sformatf(
                 "first access: read accepted %0d and write %0d cycles after release",
                 id_read.accept_cycle - env.release_cycle,
                 ctrl_write.accept_cycle - env.release_cycle
                 ));

    // The packet waits for STATUS.READY and CTRL.ENABLE
    last_not_ready = 0;
    ready_seen = 0;
    while (ready_seen == 0 && env.cycle < env.release_cycle + 5000) begin
      status_read = env.axil.post_read(16'h0008);
      env.axil.wait_op(status_read, "read");
      if (status_read.data[0]) ready_seen = status_read.accept_cycle;
      else last_not_ready = status_read.accept_cycle;
      env.wait_cycles(8);
    end
    if (ready_seen == 0 || ready_seen > env.release_cycle + 4200 + 40)
      sk_log::error($sformatf(
                    "first access: STATUS.READY not seen within 4,200 cycles (%0d)",
                    ready_seen - env.release_cycle
                    ));
    env.wait_input(1000);
    if (env.driver.accepted == 0) sk_log::error("first access: packet never accepted");
    else begin
      if (env.driver.first_accept <= ctrl_write.accept_cycle)
        sk_log::error("first access: packet accepted before CTRL.ENABLE was written");
      if (env.driver.first_accept < last_not_ready)
        sk_log::error($sformatf(
                      "first access: packet accepted at %0d, STATUS.READY read 0 at %0d",
                      env.driver.first_accept,
                      last_not_ready
                      ));
      sk_log::info($sformatf(
                   "first access: READY read at %0d, packet accepted %0d cycles after release",
                   ready_seen - env.release_cycle,
                   env.driver.first_accept - env.release_cycle
                   ));
    end
    env.wait_idle();

    // Everything works after that
    env.reg_write(16'h0010, env.mem.ctx_base[31:0]);
    env.reg_write(16'h0014, env.mem.ctx_base[63:32]);
    env.reg_read(16'h0100, data);
    if (data != 0) sk_log::error($sformatf("unlisted register 0x0100 reads 0x%08h", data));
    env.install_one(7);
    burst(7, 4, 1500);
    env.wait_idle();
  endtask

  // Answer a fetch, a lease write and a write-back with errors
  task axi_err();
    sk_sa_ctx list[$];
    sk_ctx_img_t img;
    longint unsigned resume;
    env.start();
    stress(90, 5);
    list.push_back(env.make_sa(30, 1, 0, 0, 0, 0));
    list.push_back(env.make_sa(31, 0, 0, 0, 1, 1));
    list.push_back(env.make_sa(32, 1, 1, 1, 0, 1));
    for (int k = 1; k <= 4; k++) list.push_back(env.make_sa(32 + 64 * k, 1, 0, 0, 0, 0));
    add_and_install(list);

    // SLVERR on the fetch
    fault_case(30, 0, SK_AXI_RESP_SLVERR);

    // SLVERR on the lease write that follows the fetch
    fault_case(31, 1, SK_AXI_RESP_SLVERR);

    // DECERR on the write-back at eviction
    burst(32, 5, 1500);
    env.wait_idle();
    env.mem.add_fault(1, 32, SK_AXI_RESP_DECERR);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'd32, 40'h0});
    for (int k = 1; k <= 4; k++) burst(32 + 64 * k, 2, 600);
    env.wait_idle();
    env.wait_events(1, 5000);
    if (env.mem.faults_left() != 0) sk_log::error("axi_err: the write-back error was never used");
    skm_fault(32);
    env.sb.forget_order(32);
    burst(32, 3, 600);
    env.wait_idle();
    reinstall(32, resume);
    burst(32, 4, 1500);
    env.wait_idle();
    if (!env.sb.last_seq.exists(32) || env.sb.last_seq[32] != resume + 4)
      sk_log::error($sformatf("axi_err: SA 32 did not resume at the lease (%0d)", resume));
  endtask

  task fault_case(int sa, bit write, bit [1:0] resp);
    longint unsigned resume;
    env.mem.add_fault(write, sa, resp);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(sa), 40'h0});
    skm_fault(sa);
    burst(sa, 3, 1500);
    env.wait_idle();
    env.wait_events(1, 5000);
    if (env.mem.faults_left() != 0)
      sk_log::error($sformatf("axi_err: error for SA %0d never used", sa));
    reinstall(sa, resume);
    burst(sa, 4, 1500);
    env.wait_idle();
  endtask

  task reinstall(int sa, output longint unsigned resume);
    sk_ctx_img_t img;
    env.mem.read_image(sa, img);
    skm_ctx_sync(sa, img);
    env.sb.ctx[sa].from_image(img);
    env.sb.forget_order(sa);
    resume = env.sb.ctx[sa].state[SK_STB_CHECKED_OUT] ? env.sb.ctx[sa].lease : env.sb.ctx[sa].seq;
    env.install_one(sa);
  endtask

  // Check registers, command status, event queue overflow and a full command queue
  task regs();
    bit [31:0] data;
    int accepted;
    bit [3:0] bad_ops[$] = '{4'd0, 4'd5, 4'd6, 4'd7, 4'd8, 4'd9, 4'd15};
    sk_sa_ctx list[$];
    env.start();

    // Reset values and ignored writes
    env.reg_expect(16'h0004, 32'h1, "CTRL");
    env.reg_expect(16'h0008, 32'h5, "STATUS");
    env.reg_expect(16'h0018, 32'd4500, "UDP_PORT");
    env.reg_expect(16'h0020, 32'h0, "IRQ_STATUS");
    env.reg_expect(16'h0024, 32'h0, "IRQ_MASK");
    env.reg_expect(16'h0034, 32'h0, "CMD_ARG");
    env.reg_expect(16'h0038, 32'd8, "CMD_SPACE");
    env.reg_expect(16'h0040, 32'h0, "EVT_LO");
    env.reg_expect(16'h0044, 32'h0, "EVT_HI");
    env.reg_expect(16'h004C, 32'h0, "EVT_COUNT");
    env.reg_expect(16'h0050, 32'h0, "EVT_LOST");
    env.reg_expect(16'h0060, 32'h0, "ECC_CORRECTED");
    env.reg_write(16'h0000, 32'hffff_ffff);
    env.reg_expect(16'h0000, 32'h534B_0100, "ID after a write");
    env.reg_write(16'h0104, 32'h1234_5678);
    env.reg_expect(16'h0104, 32'h0, "unlisted 0x0104");
    env.reg_write(16'h0018, 32'd4501);
    env.reg_expect(16'h0018, 32'd4501, "UDP_PORT");
    env.reg_write(16'h0018, 32'd4500);
    env.reg_write(16'h0034, 32'hcafe_f00d);
    env.reg_expect(16'h0034, 32'hcafe_f00d, "CMD_ARG");
    if (env.ctl.irq !== 1'b0) sk_log::error("irq high after reset");

    // Unsupported ops complete with status 0x01
    foreach (bad_ops[i]) env.post_command(bad_ops[i], 100 + i, 8'h01);
    env.wait_events(bad_ops.size(), 3000);

    // irq follows IRQ_STATUS and IRQ_MASK
    env.reg_write(16'h0024, 32'h1);
    env.post_command(4'd7, 7, 8'h01);
    env.wait_cycles(100);
    env.reg_expect(16'h0020, 32'h1, "IRQ_STATUS with one event");
    env.reg_expect(16'h004C, 32'h1, "EVT_COUNT with one event");
    if (env.ctl.irq !== 1'b1) sk_log::error("irq low with an event queued and EVENT enabled");
    env.drain_events();
    env.wait_cycles(4);
    if (env.ctl.irq !== 1'b0) sk_log::error("irq high with an empty event queue");
    env.reg_expect(16'h0008, 32'h5, "STATUS after the queue drained");

    // Overflow the 64-entry event queue
    env.reg_write(16'h0024, 32'h2);
    accepted = 0;
    while (accepted < 70) begin
      env.reg_read(16'h0038, data);
      if (data == 0) continue;
      env.post_command(4'd7, accepted, 8'h01);
      accepted++;
    end
    env.wait_cycles(300);
    env.reg_expect(16'h004C, 32'd64, "EVT_COUNT when full");
    env.reg_expect(16'h0050, 32'd6, "EVT_LOST");
    env.reg_expect(16'h0020, 32'h3, "IRQ_STATUS after overflow");
    if (env.ctl.irq !== 1'b1) sk_log::error("irq low with OVERFLOW set and enabled");
    repeat (6) void'(env.sb.exp_events.pop_back());
    env.drain_events();
    env.reg_expect(16'h0020, 32'h2, "IRQ_STATUS with OVERFLOW only");
    env.reg_write(16'h0020, 32'h2);
    env.reg_write(16'h0050, 32'h0);
    env.reg_expect(16'h0020, 32'h0, "IRQ_STATUS after W1C");
    env.reg_expect(16'h0050, 32'h0, "EVT_LOST after clear");
    env.wait_cycles(4);
    if (env.ctl.irq !== 1'b0) sk_log::error("irq high after OVERFLOW was cleared");

    // Hold the command queue behind an uninstall that waits for a slow fetch
    list.push_back(env.make_sa(9, 1, 0, 0, 0, 0));
    add_and_install(list);
    env.mem.set_latency(3000, 3000, 2, 20);
    env.send(env.gen.valid(0, 200), 9);
    env.wait_input();
    env.wait_cycles(100);
    env.post_command(SK_CMD_UNINSTALL, 9);
    accepted = 0;
    for (int i = 0; i < 10; i++) begin
      env.reg_read(16'h0038, data);
      if (data == 0) break;
      env.post_command(4'd7, 200 + i, 8'h01);
      accepted++;
    end
    env.reg_expect(16'h0038, 32'h0, "CMD_SPACE when full");
    env.reg_read(16'h0008, data);
    if (!data[1]) sk_log::error("STATUS.CMD_FULL clear with a full command queue");
    env.post_command(4'd7, 300, 8'h01, SK_AXI_RESP_SLVERR);
    sk_log::info($sformatf("regs: %0d commands queued behind the uninstall", accepted));
    if (accepted < 7) sk_log::error($sformatf("regs: command queue took only %0d", accepted));
    env.wait_events(accepted + 1, 8000);
    skm_uninstall(9);
    env.mem.set_latency(20, 60, 2, 20);
    env.wait_idle();
  endtask

  // Throughput
  function real rate(int len, real m);
    return 8.0 * len * 450.0e6 / m / 1.0e9;
  endfunction

  task perf_setup(int count);
    sk_sa_ctx list[$];
    env.start();
    stress(100, 0);
    for (int sa = 0; sa < count; sa++) list.push_back(env.make_sa(sa, 1, 1, 0, 0, 1));
    add_and_install(list);
    foreach (list[i]) env.send(env.gen.valid(1, 64), list[i].sa);
    env.wait_idle();
  endtask

  function void window(int first_index, output longint unsigned first, output longint unsigned last,
                       input int only_below = 4096);
    first = 0;
    last  = 0;
    for (int i = first_index; i < env.sb.done_q.size(); i++) begin
      if (env.sb.done_q[i].sa >= only_below) continue;
      if (first == 0 || env.sb.done_q[i].out_first < first) first = env.sb.done_q[i].out_first;
      if (env.sb.done_q[i].out_last > last) last = env.sb.done_q[i].out_last;
    end
  endfunction

  task perf();
    int lens[$] = '{64, 240, 1500};
    int streams[$] = '{16, 32, 64, 128};
    longint unsigned first;
    longint unsigned last;
    real m;
    real rb;
    string verdict;
    string target;
    perf_setup(64);
    env.sb.keep_done = 1;
    foreach (lens[l]) begin
      foreach (streams[s]) begin
        env.sb.done_q.delete();
        for (int i = 0; i < streams[s]; i++) env.send(env.gen.valid(1, lens[l]), i % 64);
        env.wait_idle();
        window(0, first, last);
        m = real'(last - first + 1) / streams[s];
        rb = rate(lens[l], m);
        target = "none";
        verdict = "PASS";
        if (streams[s] == 128) begin
          if (lens[l] == 1500) begin
            target = ">= 100 Gb/s";
            if (rb < 100.0) verdict = "FAIL";
          end else if (lens[l] == 240) begin
            target = ">= 80 Gb/s";
            if (rb < 80.0) verdict = "FAIL";
          end else begin
            target = "M <= 5";
            if (m > 5.0) verdict = "FAIL";
          end
        end
        $display("perf: N=%0d stream=%0d M=%0.2f Rb=%0.1f Gb/s target %s %s", lens[l], streams[s],
                 m, rb, target, verdict);
        if (verdict == "FAIL") sk_log::error($sformatf("perf: N=%0d below target", lens[l]));
      end
    end
  endtask

  task perf_miss();
    sk_sa_ctx list[$];
    int miss_sa;
    int cached;
    longint unsigned first;
    longint unsigned last;
    real rb;
    env.mem.set_latency(500, 500, 20, 60);
    perf_setup(64);
    for (int k = 0; k < 26; k++) list.push_back(env.make_sa(64 + k, 1, 1, 0, 0, 1));
    add_and_install(list);
    env.sb.keep_done = 1;
    env.sb.done_q.delete();
    miss_sa = 64;
    cached  = 0;
    for (int i = 0; i < 256; i++) begin
      if (i % 10 == 5) env.send(env.gen.valid(1, 1500), miss_sa++);
      else begin
        env.send(env.gen.valid(1, 1500), i % 64);
        cached++;
      end
    end
    env.wait_idle();
    window(0, first, last, 64);
    rb = rate(1500, real'(last - first + 1) / cached);
    $display("perf: N=1500 stream=256 misses=%0d cached M=%0.2f Rb=%0.1f Gb/s target >= 90 Gb/s %s",
             miss_sa - 64, real'(last - first + 1) / cached, rb, rb >= 90.0 ? "PASS" : "FAIL");
    if (rb < 90.0) sk_log::error("perf_miss: cached SAs below 90 Gb/s");
  endtask
endclass
