// Top-level tests of the ingress build

typedef class sk_ing_counter_tests;
typedef class sk_ing_recovery_tests;
typedef class sk_ing_perf_tests;
typedef class sk_ing_cbc_tests;
typedef class sk_ing_cover_tests;
typedef class sk_ing_corner_tests;
typedef class sk_ing_fence_tests;
typedef class sk_ing_wbfault_tests;
typedef class sk_ing_wbqueue_tests;

class sk_ing_tests;
  sk_ing_env env;
  sk_ing_gen gen;

  function new(sk_ing_env env);
    this.env = env;
    this.gen = env.gen;
  endfunction

  task run(string name);
    sk_log::info($sformatf("test %s starting", name));
    case (name)
      "smoke": smoke();
      "cases": cases();
      "random": random_traffic();
      "forged": forged();
      "replay": replay();
      "trailer": trailer();
      "bypass": bypass();
      "sa_checks": sa_checks();
      "evict": evict();
      "lkp": lkp();
      "dr01": dr01();
      "reset": reset_traffic();
      "axi_err": axi_err();
      "perf": perf();
      "counters", "regs", "first_access", "cmd_full", "evt_overflow": begin
        sk_ing_counter_tests counter_tests = new(env);
        counter_tests.run_test(name);
      end
      "ecc_clean", "dr09", "dr06": begin
        sk_ing_recovery_tests recovery_tests = new(env);
        recovery_tests.run_test(name);
      end
      "perf_miss": begin
        sk_ing_perf_tests perf_tests = new(env);
        perf_tests.run_test(name);
      end
      "cbc", "cbc_mixed", "cbc_dr03", "cbc_perf", "cbc_inval": begin
        sk_ing_cbc_tests cbc_tests = new(env);
        cbc_tests.run_test(name);
      end
      "cmd_wb_err", "ecc_corr", "ecc_unc", "install_park", "cbc_full", "cbc_overload": begin
        sk_ing_cover_tests cover_tests = new(env);
        cover_tests.run_test(name);
      end
      "cbc_coll_full", "tag_stall", "ecc_dual", "fault_lost": begin
        sk_ing_corner_tests corner_tests = new(env);
        corner_tests.run_test(name);
      end
      "cmd_fence", "ecc_six", "set_wait", "flush_traffic", "flush_race", "flush_fault": begin
        sk_ing_fence_tests fence_tests = new(env);
        fence_tests.run_test(name);
      end
      "wbfault": begin
        sk_ing_wbfault_tests wbfault_tests = new(env);
        wbfault_tests.run_test(name);
      end
      "wbqueue": begin
        sk_ing_wbqueue_tests wbqueue_tests = new(env);
        wbqueue_tests.run_test(name);
      end
      default: sk_log::error($sformatf("no test named %s", name));
    endcase
    env.finish(name);
  endtask

  function void stress(int ready_pct, int gap_pct);
    env.pkt_sink.ready_pct = ready_pct;
    env.rec_sink.ready_pct = ready_pct;
    env.driver.gap_pct = gap_pct;
  endfunction

  function sk_esp_opts opts();
    sk_esp_opts o = new();
    return o;
  endfunction

  // Send count genuine packets of SA s
  task burst(sk_ing_sa s, int count, int inner_len = -1);
    sk_esp_opts o = opts();
    o.inner_len = inner_len;
    repeat (count) env.send(gen.next(s, o));
  endtask

  function sk_ing_packet replay_of(sk_ing_sa s, int back);
    if (s.sent.size() == 0) return null;
    if (back >= s.sent.size()) back = s.sent.size() - 1;
    return gen.copy(s.sent[s.sent.size()-1-back], "replay");
  endfunction

  // A few packets of every mode
  task smoke();
    sk_ing_sa list[$];
    env.start();
    list.push_back(env.make_sa(1, 3, 1, 0, 0, 0, 0));
    list.push_back(env.make_sa(2, 3, 1, 1, 0, 1, 1));
    list.push_back(env.make_sa(3, 4, 0, 0, 0, 0, 1));
    list.push_back(env.make_sa(4, 5, 0, 1, 1, 1, 0));
    list.push_back(env.make_sa(5, 6, 1, 1, 1, 0, 1));
    env.add_sas(list);
    foreach (list[i]) begin
      burst(list[i], 2);
      burst(list[i], 1, 64);
      burst(list[i], 1, 1500);
      env.send(replay_of(list[i], 3));
    end
    env.send(gen.plain(gen.inner_gen.valid(0, 100), 3, "bypass"));
    env.wait_idle();
  endtask

  // Convert a hex string into bytes
  function void hex_bytes(string text, ref byte unsigned data[$]);
    int value;
    data.delete();
    for (int i = 0; i + 1 < text.len(); i += 2) begin
      value = 0;
      for (int k = 0; k < 2; k++) begin
        byte c;
        c = text[i+k];
        value = value * 16 + ((c >= "a") ? c - "a" + 10 : (c >= "A") ? c - "A" + 10 : c - "0");
      end
      data.push_back(8'(value));
    end
  endfunction

  // The committed scapy cases, each checked against the model and the block
  task cases(string fallback = "dv/tests/cases/ingress_gcm.txt");
    string path;
    string line;
    string kind;
    string word[8];
    int fd;
    int count;
    int sa;
    int lai;
    int packets;
    sk_ctx_img_t image;
    byte unsigned data[$];
    sk_ing_packet p;
    if (!$value$plusargs("CASES=%s", path)) path = fallback;
    env.start();
    stress(85, 10);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      sk_log::error($sformatf("cases: cannot open %s", path));
      return;
    end
    packets = 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() < 4 || line[0] == "#") continue;
      // Read the short sa lines apart, because a scan that runs out of input returns -1
      count = $sscanf(line, "%s %s %s %s", word[0], word[1], word[2], word[3]);
      kind  = word[0];
      if (kind == "pkt")
        count = $sscanf(line, "%s %s %s %s %s %s %s %s", word[0], word[1], word[2], word[3],
                        word[4], word[5], word[6], word[7]);
      if (kind == "sa" && count == 4) begin
        sa  = word[1].atoi();
        lai = word[2].atoi();
        hex_bytes(word[3], data);
        foreach (image[i]) image[i] = data[i];
        env.mem.write_image(sa, image);
        skm_ing_ctx_sync(sa, image);
        env.sb.img[sa] = image;
        env.sb.new_key(sa);
        env.post_command(SK_CMD_INSTALL, sa);
        env.post_insert(sa, lai, 32'(sk_sa_ctx::get_le(image, SK_CTX_SPI, 4)));
        env.wait_events(2, 4000);
        skm_ing_install(sa);
      end else if (kind == "pkt" && count == 8) begin
        p = new();
        hex_bytes(word[6], p.data);
        p.set_lai(word[2].atoi());
        p.sa_index = word[4] == "bypass" ? -1 : word[3].atoi();
        void'($sscanf(word[5], "%d", p.number));
        p.kind = "case";
        p.expect_text = word[4];
        if (word[4] == "deliver") hex_bytes(word[7], p.expect_out);
        env.send(p);
        packets++;
      end else begin
        sk_log::error($sformatf("cases: cannot read line %s", line.substr(0, 40)));
      end
    end
    $fclose(fd);
    sk_log::info($sformatf("cases: %0d packets from %s", packets, path));
    if (packets == 0) sk_log::error("cases: no packets in the case file");
    env.wait_idle();
  endtask

  // Model-driven random traffic with every kind of fault
  task random_traffic();
    sk_ing_sa list[$];
    sk_ing_sa hot[$];
    sk_ing_sa ghost;
    sk_ing_sa s;
    sk_esp_opts o;
    sk_ing_packet p;
    longint unsigned skipped[int][$];
    bit used[int];
    int sa;
    int packets;
    int pick;
    if (!$value$plusargs("PACKETS=%d", packets)) packets = 1200;
    env.mem.set_latency(100, 400, 20, 200);
    env.mem.ar_ready_pct = 80;
    env.mem.aw_ready_pct = 80;
    env.mem.w_ready_pct = 80;
    env.mem.r_gap_pct = 10;
    env.start();
    stress(75, 15);

    // SAs over eight LAIs, twelve of them in one cache set
    for (int i = 0; i < 96; i++) begin
      if (i < 12) sa = 9 + 64 * i;
      else
        do sa = sk_between(0, 4094); while (used.exists(sa) || sa % 64 == 9);
      used[sa] = 1;
      s = env.random_sa(sa, sk_between(0, 7));
      if (i % 10 == 3) s.soft_pkts = sk_between(3, 12);
      list.push_back(s);
      if (i < 24) hot.push_back(s);
    end
    env.add_sas(list);
    ghost = env.random_sa(4095, 1);
    env.sb.set_context(ghost);

    for (int i = 0; i < packets; i++) begin
      s = sk_chance(70) ? hot[$urandom_range(hot.size()-1, 0)] :
          list[$urandom_range(list.size()-1, 0)];
      o = opts();
      pick = $urandom_range(99, 0);
      if (pick < 55) begin
        o.inner_len = gen.inner_gen.random_len(60, 6000);
        if (sk_chance(10)) begin
          o.pad = 4 * sk_between(1, 60);
          o.inner_len = (o.inner_len / 4) * 4 + 2;
        end
        env.send(gen.next(s, o));
      end else if (pick < 61) begin
        // Leave a gap that a late packet fills
        repeat (sk_between(1, 4)) begin
          if (!skipped.exists(s.sa) || skipped[s.sa].size() < 32) skipped[s.sa].push_back(
              s.next_number);
          s.next_number++;
        end
        env.send(gen.next(s));
      end else if (pick < 66) begin
        if (skipped.exists(s.sa) && skipped[s.sa].size() > 0) begin
          p = gen.esp(s, skipped[s.sa].pop_front());
          p.kind = "late";
          s.remember(p);
          env.send(p);
        end else env.send(gen.next(s));
      end else if (pick < 71) begin
        p = replay_of(s, sk_between(0, 20));
        if (p != null) env.send(p);
      end else if (pick < 75) begin
        p = gen.esp(s, s.next_number);
        env.send(gen.forged(p));
      end else if (pick < 78) begin
        o.inner_len = 62;
        o.pad = 8;
        o.corrupt = sk_between(0, 7);
        p = gen.esp(s, s.next_number, o);
        p.kind = "bad_pad";
        env.send(p);
      end else if (pick < 80) begin
        o.next_header = s.tunnel() ? 17 : 41;
        p = gen.esp(s, s.next_number, o);
        p.kind = "next_header";
        env.send(p);
      end else if (pick < 83) begin
        o.next_header = 59;
        p = gen.next(s, o);
        p.kind = "dummy";
        env.send(p);
      end else if (pick < 84) begin
        s.next_number += sk_between(1000, 3000);
        env.send(gen.next(s));
      end else if (pick < 89) begin
        env.send(bypass_packet(s.lai));
      end else if (pick < 93) begin
        env.send(gen.plain(gen.inner_gen.parser_case(), sk_between(0, 255), "parser"));
      end else if (pick < 96) begin
        p = gen.esp(ghost, ghost.next_number++);
        p.kind = "unknown_spi";
        if (sk_chance(50)) p.set_lai(s.lai);
        env.send(p);
      end else begin
        p = gen.esp(s, s.next_number);
        void'(p.data.pop_back());
        fix_length(p);
        p.kind = "truncated";
        env.send(p);
      end
      if (i % 100 == 99) begin
        env.wait_input();
        env.drain_events();
        sk_log::info($sformatf(
                     "random: %0d sent, %0d checked, %0d races, %0d fetches, %0d write-backs",
                     i + 1,
                     env.sb.passed,
                     env.sb.races,
                     env.mem.reads,
                     env.mem.write_backs
                     ));
      end
    end
    env.wait_idle();
    if (env.mem.write_backs == 0) sk_log::error("random: no eviction wrote back a window");
  endtask

  // Fix the IP length fields after a test changed the packet size
  function void fix_length(sk_ing_packet p);
    int len;
    bit [15:0] c;
    len = p.data.size();
    if (p.data[0][7:4] == 6) begin
      p.data[4] = 8'((len - 40) >> 8);
      p.data[5] = 8'(len - 40);
    end else begin
      p.data[2]  = 8'(len >> 8);
      p.data[3]  = 8'(len);
      p.data[10] = 0;
      p.data[11] = 0;
      c = ~sk_csum(p.data, 0, 20, 0);
      p.data[10] = c[15:8];
      p.data[11] = c[7:0];
    end
  endfunction

  function sk_ing_packet bypass_packet(int lai);
    byte unsigned payload[$];
    sk_ing_packet p;
    case ($urandom_range(5, 0))
      0: begin
        payload = '{8'h00, 8'h00, 8'h00, 8'h00};
        repeat (sk_between(0, 200)) payload.push_back(8'($urandom));
        p = gen.udp_to(lai, sk_chance(50), 4500, payload);
        p.kind = "ike";
      end
      1: begin
        payload = '{8'hff};
        p = gen.udp_to(lai, sk_chance(50), 4500, payload);
        p.kind = "keepalive";
      end
      2: begin
        repeat (sk_between(0, 3)) payload.push_back(8'($urandom_range(255, 1)));
        p = gen.udp_to(lai, sk_chance(50), 4500, payload);
        p.kind = "short_udp";
      end
      3: begin
        repeat (sk_between(4, 300)) payload.push_back(8'($urandom_range(255, 1)));
        p = gen.udp_to(lai, sk_chance(50), sk_chance(50) ? 4501 : 500, payload);
        p.kind = "other_port";
      end
      default: begin
        gen.inner_gen.l4_clean = 0;
        p = gen.plain(gen.inner_gen.random_valid(3000), lai, "other_protocol");
        gen.inner_gen.l4_clean = 1;
      end
    endcase
    return p;
  endfunction

  // Forged ICVs in every mode, each followed by the genuine packet
  task forged();
    sk_ing_sa list[$];
    sk_ing_sa twin;
    sk_esp_opts o;
    sk_ing_packet p;
    int sa;
    env.start();
    stress(85, 10);
    sa = 100;
    for (int mode = 0; mode < 16; mode++) begin
      list.push_back(env.make_sa(sa, mode % 5, mode[0], mode[1], mode[2], mode[3], mode % 3 == 0));
      if (mode[3]) list[$].set_top({32'd7, 32'hffff_fff0});
      sa += 7;
    end
    env.add_sas(list);
    foreach (list[i]) begin
      burst(list[i], 2);
      for (int k = 0; k < 4; k++) begin
        o = opts();
        p = gen.esp(list[i], list[i].next_number, o);
        case (k)
          0: env.send(gen.forged(p));
          1: begin
            o.flip = 1;
            env.send(gen.esp(list[i], list[i].next_number, o));
          end
          2: begin
            o.aad_high = list[i].esn() ? int'(list[i].next_number >> 32) ^ 1 : -1;
            o.flip = list[i].esn() ? 0 : 1;
            env.send(gen.esp(list[i], list[i].next_number, o));
          end
          default: begin
            // The right SPI and LAI under another key
            twin = new(list[i].sa, list[i].lai);
            twin.flags = list[i].flags;
            twin.spi = list[i].spi;
            twin.salt = list[i].salt;
            p = gen.esp(twin, list[i].next_number);
            p.kind = "other_key";
            env.send(p);
          end
        endcase
        env.send(gen.next(list[i]));
      end
    end
    env.wait_idle();
    if (!env.sb.reasons.exists(SK_RSN_ICV) || env.sb.reasons[SK_RSN_ICV] < 64)
      sk_log::error("forged: fewer than 64 ICV failures");
  endtask

  // Replays, duplicates in flight and the window edges
  task replay();
    sk_ing_sa list[$];
    sk_ing_sa edge_sa;
    sk_ing_sa s;
    sk_esp_opts o;
    sk_ing_packet p;
    sk_ing_packet q;
    env.start();
    stress(90, 5);
    list.push_back(env.make_sa(20, 1, 1, 0, 0, 0, 0));
    list.push_back(env.make_sa(21, 1, 0, 0, 0, 0, 1));
    list.push_back(env.make_sa(22, 2, 1, 1, 1, 1, 1));
    list.push_back(env.make_sa(23, 2, 0, 1, 0, 1, 0));
    list[2].set_top({32'd2, 32'h0000_0100});
    list[3].set_top({32'd9, 32'hffff_fc00});
    edge_sa = env.make_sa(24, 3, 1, 0, 1, 1, 0);
    edge_sa.set_top({32'd10, 32'h0000_0010});
    env.add_sas(list);
    env.add_one(edge_sa);
    foreach (list[i]) begin
      s = list[i];
      burst(s, 3);

      // Duplicate pairs and a triple in flight
      p = gen.next(s);
      env.send(p);
      env.send(gen.copy(p, "duplicate"));
      p = gen.next(s);
      env.send(p);
      env.send(gen.copy(p, "duplicate"));
      env.send(gen.copy(p, "duplicate"));

      // A duplicate pair whose first copy fails its ICV
      p = gen.next(s);
      env.send(gen.forged(p));
      env.send(p);
      o = opts();
      o.inner_len = 9000;
      p = gen.next(s, o);
      q = gen.copy(p, "forged_large");
      q.data[100] ^= 8'h40;
      env.send(q);
      env.send(p);

      // Old numbers inside and below the window
      env.wait_idle();
      q = replay_of(s, 5);
      s.next_number += 1100;
      p = gen.next(s);
      env.send(p);
      env.send(q);
      env.send(gen.esp(s, s.next_number - 1024));
      env.send(gen.esp(s, s.next_number - 1025));
      env.send(gen.esp(s, s.next_number - 1));
      env.send(gen.copy(p, "replay"));
      env.wait_idle();
    end

    // A low half wrapping at the window edge_sa under a forged high half. The
    // oldest number in the window is 9:0xfffffc11.
    o = opts();
    o.aad_high = 10;
    env.send(gen.esp(edge_sa, {32'd9, 32'hffff_fc20}, o));
    env.send(gen.esp(edge_sa, {32'd9, 32'hffff_fc20}));
    o = opts();
    o.aad_high = 9;
    env.send(gen.esp(edge_sa, {32'd10, 32'hffff_fc00}, o));
    env.send(gen.esp(edge_sa, {32'd9, 32'hffff_fc11}));
    env.send(gen.esp(edge_sa, {32'd9, 32'hffff_fc10}));
    env.send(gen.esp(edge_sa, {32'd10, 32'h0000_0005}));
    env.send(gen.esp(edge_sa, {32'd10, 32'h0000_0011}));
    env.wait_idle();
  endtask

  // Trailer, next header, inner length, ECN and dummy checks
  task trailer();
    int headers[$];
    sk_ing_sa list[$];
    sk_ing_sa s;
    sk_esp_opts o;
    sk_ing_packet p;
    sk_packet plain;
    env.start();
    stress(85, 10);
    list.push_back(env.make_sa(30, 9, 1, 0, 0, 0, 0));
    list.push_back(env.make_sa(31, 9, 1, 1, 1, 1, 1));
    list.push_back(env.make_sa(32, 9, 0, 0, 0, 0, 1));
    list.push_back(env.make_sa(33, 9, 0, 1, 1, 0, 0));
    list[3].nat_adj = 16'h8123;
    env.add_sas(list);
    foreach (list[i]) begin
      s = list[i];

      // Pad bytes, pad length and long padding
      for (int k = 0; k < 6; k++) begin
        o = opts();
        o.inner_len = 100 + k;
        o.pad = ((4 - (o.inner_len + 2) % 4) % 4) + 4 * sk_between(1, 60);
        if (k < 3) o.corrupt = sk_between(0, o.pad - 1);
        if (k == 3) o.pad_field = 255;
        if (k < 4) begin
          p = gen.esp(s, s.next_number, o);
          p.kind = "pad";
          env.send(p);
          o = null;
        end
        env.send(gen.next(s, o));
      end

      // Next headers
      if (s.tunnel()) headers = '{6, 17, 0, 50, 255, 41};
      else headers = '{4, 41};
      foreach (headers[k]) begin
        o = opts();
        o.next_header = headers[k];
        p = gen.esp(s, s.next_number, o);
        p.kind = "next_header";
        env.send(p);
      end
      env.send(gen.next(s));

      // Dummies commit, then their number is taken
      for (int k = 0; k < 3; k++) begin
        o = opts();
        o.next_header = 59;
        o.inner_len = k == 0 ? 40 : 300;
        p = gen.next(s, o);
        p.kind = "dummy";
        env.send(p);
      end
      env.send(gen.copy(p, "dummy_replay"));

      if (!s.tunnel()) continue;

      // Inner lengths that disagree with the payload
      for (int k = 0; k < 4; k++) begin
        o = opts();
        o.raw_inner = 1;
        plain = gen.inner_gen.valid(k % 2, 200);
        case (k)
          0: plain.data[3] = plain.data[3] + 1;
          1: plain.data[5] = plain.data[5] - 1;
          2: o.next_header = 41;
          default: o.next_header = 4;
        endcase
        p = gen.esp(s, s.next_number, o, plain);
        p.kind = "inner_length";
        env.send(p);
      end
      o = opts();
      o.raw_inner = 1;
      plain = gen.inner_gen.valid(0, 200);
      plain.data = plain.data[0:18];
      o.next_header = 4;
      p = gen.esp(s, s.next_number, o, plain);
      p.kind = "inner_short";
      env.send(p);

      // Every ECN combination
      for (int outer = 0; outer < 4; outer++) begin
        for (int inner = 0; inner < 4; inner++) begin
          o = opts();
          o.outer_ecn = outer;
          o.inner_ecn = inner;
          o.inner_len = sk_between(40, 400);
          p = gen.esp(s, s.next_number, o);
          p.kind = "ecn";
          env.send(p);
          if (!(outer == 3 && inner == 0)) s.next_number++;
        end
      end
    end
    env.wait_idle();
  endtask

  // Bypass traffic, the UDP port, parser exceptions and unknown keys
  task bypass();
    sk_ing_sa list[$];
    sk_ing_sa ghost;
    sk_ing_packet p;
    sk_esp_opts o;
    env.start();
    stress(80, 10);
    list.push_back(env.make_sa(40, 20, 1, 0, 1, 0, 0));
    list.push_back(env.make_sa(41, 21, 0, 1, 1, 1, 1));
    list.push_back(env.make_sa(42, 20, 1, 1, 0, 0, 1));
    env.add_sas(list);
    for (int i = 0; i < 60; i++) begin
      env.send(bypass_packet(sk_between(0, 255)));
      if (i % 3 == 0) env.send(gen.next(list[i%3]));
    end

    // Parser exceptions and drops, also on ESP
    for (int i = 0; i < 40; i++) env.send(gen.plain(gen.inner_gen.parser_case(), 20, "parser"));
    for (int i = 0; i < 6; i++) begin
      p = gen.esp(list[2], list[2].next_number);
      p.data[6] = (i % 2) ? 8'd0 : 8'd43;
      p.kind = "esp_extension";
      env.send(p);
    end

    // tkeep not as required, on ESP and on other traffic
    for (int i = 0; i < 9; i++) begin
      p = (i % 2) ? gen.esp(list[i%3], list[i%3].next_number) :
          gen.plain(gen.inner_gen.valid(i % 4 == 0, sk_between(60, 600)), 20, "plain");
      gen.inner_gen.break_keep(p, i % 3);
      env.send(p);
    end

    // ESP framing that cannot hold a trailer
    for (int cut = 1; cut <= 6; cut++) begin
      p = gen.esp(list[cut%2], list[cut%2].next_number);
      repeat (cut) void'(p.data.pop_back());
      fix_length(p);
      p.kind = "esp_cut";
      env.send(p);
    end
    p = gen.esp(list[0], list[0].next_number);
    p.data[25] = p.data[25] + 1;
    p.kind = "udp_length";
    env.send(p);

    // Unknown SPI and a known SPI on another LAI
    ghost = env.make_sa(43, 20, 1, 0, 0, 0, 0);
    env.sb.set_context(ghost);
    repeat (3) env.send(gen.esp(ghost, ghost.next_number++));
    p = gen.next(list[0]);
    p.set_lai(22);
    env.send(p);
    env.wait_idle();

    // Move the UDP port
    env.reg_write(SK_REG_UDP_PORT, 32'd4501);
    skm_ing_set_udp_port(4501);
    env.send(gen.next(list[0]));
    o = opts();
    o.dport = 4501;
    env.send(gen.next(list[0], o));
    env.send(gen.next(list[1], o));
    env.send(bypass_packet(20));
    env.wait_idle();
    env.reg_write(SK_REG_UDP_PORT, 32'd4500);
    skm_ing_set_udp_port(4500);
    env.send(gen.next(list[1]));
    env.wait_idle();
  endtask

  // SA checks, lifetimes, the CHECKED_OUT rule and the written-back window
  task sa_checks();
    sk_ing_sa list[$];
    sk_ing_sa c;
    sk_ing_packet p;
    sk_esp_opts o;
    env.start();
    stress(90, 5);
    list.push_back(env.make_sa(50, 1, 1, 0, 0, 0, 0));
    c = env.make_sa(51, 1, 1, 0, 0, 0, 0);
    c.flags[SK_FLG_VALID] = 0;
    list.push_back(c);
    c = env.make_sa(52, 1, 0, 0, 0, 0, 0);
    c.flags[SK_FLG_INGRESS] = 0;
    list.push_back(c);
    c = env.make_sa(53, 1, 1, 0, 0, 0, 0);
    c.flags[SK_FLG_CBC] = 1;
    list.push_back(c);
    c = env.make_sa(54, 1, 0, 1, 0, 1, 1);
    c.state[SK_STB_CHECKED_OUT] = 1;
    c.set_top(5000);
    list.push_back(c);
    c = env.make_sa(55, 2, 1, 1, 0, 0, 1);
    c.soft_pkts = 3;
    c.hard_pkts = 5;
    list.push_back(c);
    c = env.make_sa(56, 2, 0, 0, 1, 1, 0);
    c.soft_bytes = 2500;
    c.hard_bytes = 5000;
    list.push_back(c);
    env.add_sas(list);
    c = env.make_sa(57, 1, 1, 0, 0, 0, 0);
    env.write_sa(c);
    env.post_insert(57, 1, c.spi);
    env.wait_events(1, 4000);

    // Checks that drop every packet of the SA, and a CBC SA that passes them
    burst(list[1], 2);
    burst(list[2], 2);
    burst(list[3], 2);
    burst(c, 2);
    burst(list[4], 3);
    env.wait_idle();
    env.drain_events();

    // A fresh context clears the refusal
    list[4].state = 0;
    env.write_sa(list[4]);
    env.install_one(54);
    burst(list[4], 3);
    env.install_one(57);
    burst(c, 2);

    // Lifetimes, one packet at a time so that no commit races the hard check
    for (int i = 0; i < 7; i++) begin
      env.send(gen.next(list[5]));
      env.wait_idle();
    end
    for (int i = 0; i < 8; i++) begin
      o = opts();
      o.inner_len = 1000;
      env.send(gen.next(list[6], o));
      if (i == 1) begin
        // Failures are not counted
        env.send(gen.forged(gen.esp(list[6], list[6].next_number)));
        env.send(replay_of(list[6], 0));
      end
      env.wait_idle();
    end

    // The written-back window and counts, then traffic after reinstall
    burst(list[0], 20);
    list[0].next_number += 40;
    burst(list[0], 5);
    env.send(replay_of(list[0], 10));
    env.wait_idle();
    foreach (list[i]) begin
      if (i == 1 || i == 2) continue;
      env.uninstall_one(list[i].sa);
      env.wait_cycles(300);
      env.check_context(list[i].sa);
    end
    env.install_one(50);
    env.send(replay_of(list[0], 3));
    env.send(replay_of(list[0], 22));
    burst(list[0], 3);
    env.wait_idle();
  endtask

  // More SAs than one cache set holds, with replays after refetches
  task evict();
    sk_ing_sa list[$];
    sk_ing_sa s;
    int refetched;
    env.mem.set_latency(100, 400, 100, 600);
    env.start();
    stress(85, 10);
    for (int i = 0; i < 10; i++) list.push_back(env.random_sa(17 + 64 * i, i % 4));
    for (int i = 0; i < 4; i++) list.push_back(env.random_sa(18 + 64 * i, 7));
    env.add_sas(list);
    for (int round = 0; round < 24; round++) begin
      foreach (list[i]) begin
        s = list[(i + round) % list.size()];
        burst(s, sk_between(1, 3), sk_chance(70) ? sk_between(40, 400) : -1);
        if (round > 1 && sk_chance(30)) env.send(replay_of(s, sk_between(0, 6)));
      end
      if (round % 6 == 5) begin
        env.wait_input();
        sk_log::info($sformatf(
                     "evict: round %0d, %0d fetches, %0d write-backs",
                     round,
                     env.mem.reads,
                     env.mem.write_backs
                     ));
      end
    end
    env.wait_idle();
    refetched = 0;
    foreach (list[i]) if (env.mem.reads_of.exists(list[i].sa) && env.mem.reads_of[list[i].sa] > 2)
      refetched++;
    if (refetched < 5)
      sk_log::error($sformatf("evict: only %0d SAs were fetched three times or more", refetched));
    foreach (list[i]) begin
      env.uninstall_one(list[i].sa);
      env.wait_cycles(200);
      env.check_context(list[i].sa);
    end
  endtask

  // SA table inserts and deletes during traffic
  task lkp();
    sk_ing_sa list[$];
    sk_ing_sa keys[$];
    sk_ing_sa s;
    sk_ing_packet p;
    bit [31:0] spi;
    int set;
    int x;
    env.start();
    stress(85, 5);
    for (int i = 0; i < 6; i++) list.push_back(env.random_sa(60 + i, 30));
    env.add_sas(list);

    // Five keys for one set of LAI 31, written and installed but not mapped
    set = 0;
    for (int i = 0; i < 5; i++) begin
      x = 16 + i;
      spi = {2'b00, 10'd0, 10'(x), 10'(x)} ^ 32'h0;
      s = env.random_sa(70 + i, 31);
      s.spi = spi;
      keys.push_back(s);
      env.write_sa(s);
      if (i == 0) set = skm_ing_lkp_set(int'(spi), 31);
      else if (skm_ing_lkp_set(int'(spi), 31) != set)
        sk_log::error("lkp: test keys are not in one set");
      env.post_command(SK_CMD_INSTALL, s.sa);
    end
    env.wait_events(5, 4000);
    foreach (keys[i]) skm_ing_install(keys[i].sa);

    // Insert with traffic running, the fifth finds the set full
    foreach (list[i]) burst(list[i], 4);
    for (int i = 0; i < 5; i++) env.post_insert(keys[i].sa, 31, keys[i].spi);
    env.post_insert(keys[1].sa, 31, keys[1].spi);
    foreach (list[i]) burst(list[i], 4);
    env.wait_events(6, 6000);
    for (int i = 0; i < 4; i++) burst(keys[i], 3);
    env.send(gen.esp(keys[4], keys[4].next_number));
    env.wait_input();

    // Delete and insert again, with other traffic running
    foreach (list[i]) burst(list[i], 4);
    env.post_delete(31, keys[2].spi);
    env.post_delete(31, keys[2].spi);
    env.post_insert(keys[4].sa, 31, keys[4].spi);
    foreach (list[i]) burst(list[i], 4);
    env.wait_events(3, 6000);
    burst(keys[2], 1);
    burst(keys[4], 2);
    env.wait_idle();

    // One packet of a key whose insert or delete is in flight
    for (int k = 0; k < 8; k++) begin
      s = keys[2];
      p = gen.next(s);
      p.defer_sa = s.sa;
      if (k % 2 == 0) env.post_insert(s.sa, 31, s.spi);
      else env.post_delete(31, s.spi);
      env.send(p);
      foreach (list[i]) burst(list[i], 1);
      env.wait_events(1, 6000);
      env.wait_idle();
      burst(s, 1);
      env.wait_idle();
    end

    // Many commands on unused keys while traffic runs
    for (int k = 0; k < 40; k++) begin
      spi = $urandom;
      if (k % 8 == 0) begin
        foreach (list[i]) burst(list[i], 2);
      end
      env.post_insert(200 + k, 100 + k % 4, spi);
      env.post_delete(100 + k % 4, spi);
      if (k % 4 == 3) env.wait_events(8, 8000);
    end
    env.wait_idle();
    foreach (list[i]) burst(list[i], 2);
    env.wait_idle();
  endtask

  // The last packet of an SA commits while a conflicting miss evicts its line
  task dr01();
    sk_ing_sa list[$];
    sk_ing_sa x;
    sk_ing_packet last;
    int others[$];
    int fetches;
    int refetched;
    env.mem.set_latency(60, 120, 20, 300);
    env.start();
    stress(100, 0);
    for (int i = 0; i < 9; i++) list.push_back(env.make_sa(5 + 64 * i, i % 3, 1, 1, 0, i % 2, 1));
    env.add_sas(list);
    x = list[0];
    refetched = 0;
    for (int round = 0; round < 16; round++) begin
      // Fill the set with the SA and three others
      for (int k = 1; k < 4; k++) burst(list[1+(round+k)%8], 1, 40);
      burst(x, 2, 60);
      env.wait_idle();
      fetches = env.mem.reads_of.exists(x.sa) ? env.mem.reads_of[x.sa] : 0;

      // The last packet, then four misses in the same set
      last = gen.next(x, size_opts(round % 4 == 0 ? 1400 : 40 + 100 * (round % 4)));
      env.send(last);
      for (int k = 4; k < 8; k++) burst(list[1+(round+k)%8], 1, 40);
      env.wait_idle();

      // A copy after the refetch must drop
      env.send(gen.copy(last, "dr01_replay"));
      burst(x, 1, 40);
      env.wait_idle();
      if (env.mem.reads_of[x.sa] > fetches) refetched++;
    end
    sk_log::info($sformatf("dr01: SA %0d refetched after its last commit in %0d of 16 rounds",
                           x.sa, refetched));
    if (refetched < 8) sk_log::error("dr01: the line was rarely evicted behind the commit");
    env.uninstall_one(x.sa);
    env.wait_cycles(200);
    env.check_context(x.sa);
  endtask

  function sk_esp_opts size_opts(int inner_len);
    sk_esp_opts o = new();
    o.inner_len = inner_len;
    return o;
  endfunction

  // Reset in mid-traffic, an access at once, and the CHECKED_OUT refusal after it
  task reset_traffic();
    bit [31:0] old_spi;
    sk_ing_sa list[$];
    sk_axil_op id_read;
    env.start();
    stress(80, 5);
    for (int i = 0; i < 6; i++) list.push_back(env.random_sa(80 + i, i));
    env.add_sas(list);
    foreach (list[i]) burst(list[i], 3);
    env.wait_idle();
    foreach (list[i]) burst(list[i], 6);
    env.wait_cycles(300);
    sk_log::info($sformatf("reset: %0d packets in flight", env.sb.outstanding()));
    env.driver.q.delete();
    #2;
    env.ctl.rst_n = 0;
    skm_ing_reset();
    env.wait_cycles(10);
    env.sb.reset();
    env.driver.reset();
    env.axil.reset();
    env.pkt_sink.reset();
    @(posedge env.ctl.clk);
    #2;
    env.ctl.rst_n = 1;
    env.release_cycle = env.cycle + 2;
    id_read = env.axil.post_read(SK_REG_ID);
    env.axil.wait_op(id_read, "read");
    if (id_read.data != SK_ID_INGRESS || id_read.accept_cycle > env.release_cycle + 4)
      sk_log::error($sformatf(
                    "reset: ID read 0x%08h accepted %0d cycles after release",
                    id_read.data,
                    id_read.accept_cycle - env.release_cycle
                    ));
    env.bring_up();

    // Contexts fetched before the reset are refused
    foreach (list[i]) begin
      skm_ing_ctx_sync(list[i].sa, image_of(list[i].sa));
      env.post_command(SK_CMD_INSTALL, list[i].sa);
      env.post_insert(list[i].sa, list[i].lai, list[i].spi);
      env.wait_events(2, 4000);
      skm_ing_install(list[i].sa);
      burst(list[i], 1);
      env.wait_idle();
    end

    // New keys work
    foreach (list[i]) begin
      old_spi = list[i].spi;
      list[i] = env.random_sa(list[i].sa, list[i].lai);
      env.write_sa(list[i]);
      env.post_command(SK_CMD_INSTALL, list[i].sa);
      env.post_delete(list[i].lai, old_spi);
      env.wait_events(2, 4000);
      skm_ing_install(list[i].sa);
    end
    foreach (list[i]) env.post_insert(list[i].sa, list[i].lai, list[i].spi);
    env.wait_events(list.size(), 8000);
    foreach (list[i]) burst(list[i], 4);
    env.wait_idle();
  endtask

  // Error responses on a fetch, a state write and a write-back
  task axi_err();
    bit [31:0] old_spi;
    sk_ing_sa list[$];
    env.mem.set_latency(40, 120, 20, 200);
    env.start();
    stress(90, 5);
    list.push_back(env.make_sa(90, 4, 1, 0, 0, 0, 0));
    list.push_back(env.make_sa(91, 4, 0, 1, 1, 1, 1));
    list.push_back(env.make_sa(92, 5, 1, 1, 0, 1, 0));
    for (int k = 1; k <= 4; k++) list.push_back(env.make_sa(92 + 64 * k, 5, 1, 0, 0, 0, 1));
    env.add_sas(list);

    // SLVERR on the fetch, then DECERR on the state write that follows a fetch
    for (int i = 0; i < 2; i++) begin
      env.mem.add_fault(i, list[i].sa, i ? SK_AXI_RESP_DECERR : SK_AXI_RESP_SLVERR);
      env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(list[i].sa), 40'h0});
      skm_ing_fault(list[i].sa);
      burst(list[i], 3);
      env.wait_idle();
      if (env.mem.faults_left() != 0)
        sk_log::error($sformatf("axi_err: error for SA %0d never used", list[i].sa));
      env.install_one(list[i].sa);
      burst(list[i], 4);
      env.wait_idle();
    end

    // DECERR on the write-back at eviction
    burst(list[2], 5);
    env.wait_idle();
    env.mem.add_fault(1, list[2].sa, SK_AXI_RESP_DECERR);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(list[2].sa), 40'h0});
    for (int k = 3; k < 7; k++) burst(list[k], 2);
    env.wait_idle();
    env.wait_cycles(2000);
    env.drain_events();
    if (env.mem.faults_left() != 0) sk_log::error("axi_err: the write-back error was never used");
    skm_ing_fault(list[2].sa);
    burst(list[2], 2);
    env.wait_idle();

    // The refused write-back left CHECKED_OUT set, so only a fresh context works
    env.install_one(list[2].sa);
    burst(list[2], 2);
    env.wait_idle();
    old_spi = list[2].spi;
    list[2] = env.make_sa(92, 5, 1, 1, 0, 1, 0);
    env.write_sa(list[2]);
    env.post_delete(5, old_spi);
    env.post_command(SK_CMD_INSTALL, 92);
    env.post_insert(92, 5, list[2].spi);
    env.wait_events(3, 4000);
    skm_ing_install(92);
    burst(list[2], 4);
    env.wait_idle();
  endtask

  function sk_ctx_img_t image_of(int sa);
    sk_ctx_img_t image;
    env.mem.read_image(sa, image);
    return image;
  endfunction

  // Throughput at the input, Rb = 8N x 450 MHz / M
  function real rate(int len, real m);
    return 8.0 * len * 450.0e6 / m / 1.0e9;
  endfunction

  task perf();
    sk_ing_sa list[$];
    sk_ing_packet stream[$];
    int lens[$] = '{1500, 240, 64};
    longint unsigned first;
    longint unsigned last;
    longint unsigned out_first;
    longint unsigned out_last;
    real m;
    real m_out;
    real rb;
    string verdict;
    string target;
    env.start();
    stress(100, 0);
    for (int sa = 0; sa < 64; sa++) list.push_back(env.make_sa(sa, sa % 8, 1, 1, 0, 0, 1));
    env.add_sas(list);
    foreach (list[i]) burst(list[i], 1, 64);
    env.wait_idle();
    env.sb.keep_done = 1;
    foreach (lens[l]) begin
      stream.delete();
      for (int i = 0; i < 128; i++) begin
        sk_packet plain = gen.inner_gen.valid(1, lens[l]);
        sk_esp_opts o = opts();
        sk_ing_packet p;
        o.inner_ecn = 2;
        o.outer_ecn = 2;
        p = gen.esp(list[i%64], list[i%64].next_number++, o, plain);
        stream.push_back(p);
      end
      env.sb.done_q.delete();
      foreach (stream[i]) env.send(stream[i]);
      env.wait_idle();
      first = stream[0].in_cycle;
      last  = env.driver.last_accept;
      out_first = 0;
      out_last = 0;
      foreach (env.sb.done_q[i]) begin
        if (out_first == 0 || env.sb.done_q[i].out_first < out_first)
          out_first = env.sb.done_q[i].out_first;
        if (env.sb.done_q[i].out_last > out_last) out_last = env.sb.done_q[i].out_last;
      end
      m = real'(last - first + 1) / 128.0;
      m_out = real'(out_last - out_first + 1) / 128.0;
      rb = rate(lens[l], m);
      verdict = "PASS";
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
      $display("perf: N=%0d stream=128 input M=%0.2f Rb=%0.1f Gb/s (output M=%0.2f) target %s %s",
               lens[l], m, rb, m_out, target, verdict);
      if (env.sb.done_q.size() != 128 || env.sb.processed == 0)
        sk_log::error("perf: not every packet of the stream was delivered");
      if (verdict == "FAIL") sk_log::error($sformatf("perf: N=%0d below target", lens[l]));
    end
  endtask
endclass
