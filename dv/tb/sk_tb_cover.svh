// Egress tests for flow-control limits and rare counters

class sk_cover_tests extends sk_cbc_tests;
  localparam bit [15:0] REG_UDP_PORT = 16'h0018;
  localparam bit [15:0] REG_IRQ_MASK = 16'h0024;
  localparam bit [15:0] REG_CMD_ARG = 16'h0034;
  localparam bit [15:0] REG_EVT_COUNT = 16'h004C;
  localparam bit [15:0] REG_EVT_LOST = 16'h0050;
  localparam bit [15:0] REG_ECC_CORRECTED = 16'h0060;
  localparam int RAM_KEY = 0;
  localparam int RAM_HASH_KEY = 1;
  localparam int RAM_PARAM = 2;
  localparam int RAM_TEMPLATE = 3;
  localparam int RAM_SEQ_STATE = 4;
  localparam int OVERLOAD_SKIP = 24;
  localparam int INSTALL_SA = 77;
  localparam int PILEUP_DIRTY = 24;
  localparam int PILEUP_LEASE = 4;
  localparam int PILEUP_READ = 8;
  localparam longint unsigned FAR = 64'd1000000;

  function new(sk_env env);
    super.new(env);
  endfunction

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "axil_hold": axil_hold();
      "install_park": install_park();
      "install_held": install_held();
      "store_full": store_full();
      "ecc_pair": ecc_pair();
      "cbc_overload": cbc_overload();
      "fault_pileup": fault_pileup();
      default: found = 0;
    endcase
  endtask

  // Hold BREADY and RREADY low, then answer them at random under traffic
  task axil_hold();
    sk_sa_ctx list[$];
    sk_axil_op read_op;
    sk_axil_op write_op;
    bit [31:0] data;
    int held;
    env.start();
    stress(90, 10);
    for (int i = 0; i < 6; i++) begin
      sk_sa_ctx c = env.make_sa(120 + i, 0, 0, 0, 0, 0);
      c.random_mode();
      list.push_back(c);
    end

    // Install with the response channels ready one cycle in four
    env.axil.resp_ready_pct = 25;
    add_and_install(list);

    // Keep a read and a write answered but unaccepted for 40 cycles
    for (int round = 0; round < 4; round++) begin
      env.axil.resp_ready_pct = 0;
      write_op = env.axil.post_write(REG_CMD_ARG, 32'h5a00_0000 + round);
      read_op = env.axil.post_read(REG_UDP_PORT);
      env.wait_cycles(40);
      held = 0;
      if (env.axil_vif.bvalid) held++;
      if (env.axil_vif.rvalid) held++;
      if (write_op.done || read_op.done)
        sk_log::error("axil_hold: an access completed while BREADY and RREADY were low");
      if (held != 2)
        sk_log::error($sformatf("axil_hold: %0d of 2 responses waiting after 40 cycles", held));
      env.axil.resp_ready_pct = 100;
      env.axil.wait_op(write_op, "write");
      env.axil.wait_op(read_op, "read");
      if (write_op.resp != 2'b00 || read_op.resp != 2'b00 || read_op.data != 32'd4500)
        sk_log::error($sformatf("axil_hold: held accesses answered %0d and %0d, UDP_PORT 0x%08h",
                                write_op.resp, read_op.resp, read_op.data));
      env.reg_expect(REG_CMD_ARG, 32'h5a00_0000 + round, "CMD_ARG after a held write");
    end

    // Run registers and traffic with the responses ready 30% of the time
    env.axil.resp_ready_pct = 30;
    foreach (list[i]) burst(list[i].sa, 6, 1500);
    for (int i = 0; i < 40; i++) begin
      env.reg_write(REG_IRQ_MASK, 32'(i % 4));
      env.reg_expect(REG_IRQ_MASK, 32'(i % 4), "IRQ_MASK under response backpressure");
      env.reg_expect(16'h0000, 32'h534B_0100, "ID under response backpressure");
      env.reg_read(REG_EVT_COUNT, data);
      if (data != 0) sk_log::error($sformatf("axil_hold: EVT_COUNT %0d with no event raised", data));
    end
    env.reg_write(REG_IRQ_MASK, 32'h0);
    env.wait_idle();
    env.uninstall_one(list[0].sa);
    env.axil.resp_ready_pct = 100;
    sk_log::info("axil_hold: every held and randomly accepted access answered as expected");
  endtask

  // Park packets behind an install that waits for the lease write of the SA's fetch
  task install_park();
    sk_sa_ctx list[$];
    sk_ctx_img_t img;
    sk_cmd_window window;
    sk_window_cmd command;
    longint unsigned start;
    longint unsigned want;
    int sa;
    int early;
    int late;
    int reads_before;
    int writes_before;
    bit [31:0] count;
    env.mem.set_latency(100, 200, 20, 60);
    env.start();
    stress(90, 10);
    for (int round = 0; round < 3; round++)
      list.push_back(env.make_sa(INSTALL_SA + round, round % 2, 1, 0, 0, 1));
    list.push_back(env.make_sa(INSTALL_SA + 3, 0, 0, 0, 0, 0));
    add_and_install(list);
    env.sb.keep_done = 1;
    env.sb.check_contiguous = 0;

    for (int round = 0; round < 3; round++) begin
      sa = INSTALL_SA + round;
      early = 2 + round;
      late = 3 + round;
      start = list[round].seq;
      env.sb.done_q.delete();

      // Hold the lease write of the fetch, so the early packets park on it
      env.mem.set_latency(100, 200, 3000, 3000);
      reads_before = fetch_reads(sa);
      writes_before = fetch_writes(sa);
      burst(sa, early, 1500);
      while (!write_waiting(sa)) env.wait_cycles(4);
      env.mem.set_latency(100, 200, 20, 60);

      // Install, then send packets that park behind it
      window = env.sb.open_window(sa);
      command = window.add(1, env.cycle);
      env.post_command(SK_CMD_INSTALL, sa);
      env.wait_cycles(40);
      burst(sa, late, 1500);
      burst(INSTALL_SA + 3, 3, 600);
      env.wait_input();
      env.wait_cycles(300);
      env.reg_read(REG_EVT_COUNT, count);
      if (count != 0)
        sk_log::error($sformatf("install_park: install of SA %0d completed with its lease write open", sa));
      env.wait_events(1, 20000);
      command.done = env.cycle;
      env.wait_idle();
      env.sb.close_window(sa);

      // Check that the early packets go on from SEQ and the late ones from the fetched LEASE
      check_numbers("install_park", sa, start, early, start + 65536, late);
      env.mem.read_image(sa, img);
      want = start + 2 * 65536;
      if (fetch_reads(sa) - reads_before != 2 || fetch_writes(sa) - writes_before != 2 ||
          sk_sa_ctx::get_le(img, SK_CTX_SEQ, 8) != start + 65536 ||
          sk_sa_ctx::get_le(img, SK_CTX_LEASE, 8) != want || !img[SK_CTX_STATE][SK_STB_CHECKED_OUT])
        sk_log::error($sformatf(
                      "install_park: SA %0d had %0d fetches and %0d writes, host SEQ %0d LEASE %0d STATE %0d, expected 2, 2, %0d, %0d, 1",
                      sa, fetch_reads(sa) - reads_before, fetch_writes(sa) - writes_before,
                      sk_sa_ctx::get_le(img, SK_CTX_SEQ, 8), sk_sa_ctx::get_le(img, SK_CTX_LEASE, 8),
                      img[SK_CTX_STATE], start + 65536, want));
      sk_log::info($sformatf(
                   "install_park: round %0d, %0d packets parked on the fetch and %0d behind the install, restart at %0d",
                   round, early, late, start + 65536 + 1));
    end
    env.sb.keep_done = 0;
    env.sb.check_contiguous = 1;
  endtask

  // Install while earlier packets of the SA are held at the output
  task install_held();
    sk_sa_ctx list[$];
    sk_ctx_img_t img;
    sk_cmd_window window;
    sk_window_cmd command;
    longint unsigned lease;
    longint unsigned last_before;
    longint unsigned want;
    int sa;
    int writes_before;
    int beats_before;
    int early;
    int late;
    bit [31:0] count;
    env.mem.set_latency(100, 200, 20, 60);
    env.start();
    stress(100, 0);
    sa = INSTALL_SA;
    list.push_back(env.make_sa(sa, 1, 0, 0, 0, 1));
    list.push_back(env.make_sa(sa + 1, 0, 0, 0, 0, 0));
    add_and_install(list);
    env.sb.keep_done = 1;
    env.sb.check_contiguous = 0;

    for (int round = 0; round < 3; round++) begin
      early = 2 + round;
      late  = 3 + round;

      // Leave packets of the SA dispatched but held at the output
      burst(sa, 1, 600);
      env.wait_idle();
      last_before = env.sb.last_seq[sa];
      env.sb.done_q.delete();
      env.pkt_sink.ready_pct = 0;
      env.rec_sink.ready_pct = 0;
      beats_before = env.pkt_sink.beats;
      burst(sa, early, 1500);
      env.wait_input();
      env.wait_cycles(300);
      env.mem.read_image(sa, img);
      lease = sk_sa_ctx::get_le(img, SK_CTX_LEASE, 8);
      writes_before = fetch_writes(sa);

      // Install, then send packets that park behind it
      window = env.sb.open_window(sa);
      command = window.add(1, env.cycle);
      env.post_command(SK_CMD_INSTALL, sa);
      env.wait_cycles(40);
      burst(sa, late, 1500);
      burst(sa + 1, 2, 600);
      env.wait_input();
      env.wait_cycles(400);
      env.reg_read(REG_EVT_COUNT, count);
      if (count != 0)
        sk_log::error($sformatf("install_held: install completed with %0d packets of SA %0d undelivered",
                                early, sa));
      if (env.pkt_sink.beats != beats_before)
        sk_log::error("install_held: output taken while tready was low");

      // Release the output and let the install finish
      env.pkt_sink.ready_pct = 100;
      env.rec_sink.ready_pct = 100;
      env.wait_events(1, 20000);
      command.done = env.cycle;
      env.wait_idle();
      env.sb.close_window(sa);

      // Check that the early packets use the cached copy and the late ones start at LEASE
      check_numbers("install_held", sa, last_before, early, lease, late);
      env.mem.read_image(sa, img);
      want = lease + 65536;
      if (fetch_writes(sa) - writes_before != 1 ||
          sk_sa_ctx::get_le(img, SK_CTX_SEQ, 8) != lease ||
          sk_sa_ctx::get_le(img, SK_CTX_LEASE, 8) != want || !img[SK_CTX_STATE][SK_STB_CHECKED_OUT])
        sk_log::error($sformatf(
                      "install_held: %0d writes after the install, host SEQ %0d LEASE %0d STATE %0d, expected one lease write of SEQ %0d LEASE %0d",
                      fetch_writes(sa) - writes_before, sk_sa_ctx::get_le(img, SK_CTX_SEQ, 8),
                      sk_sa_ctx::get_le(img, SK_CTX_LEASE, 8), img[SK_CTX_STATE], lease, want));
      sk_log::info($sformatf(
                   "install_held: round %0d, %0d packets before the install and %0d behind it, restart at %0d",
                   round, early, late, lease + 1));
    end
    env.sb.keep_done = 0;
    env.sb.check_contiguous = 1;
  endtask

  // A write of the SA whose data is in and whose B response is not yet sent
  function bit write_waiting(int sa);
    foreach (env.mem.b_q[i]) if (env.mem.ctx_index(env.mem.b_q[i].addr) == sa) return 1;
    return 0;
  endfunction

  function int fetch_reads(int sa);
    return env.mem.reads_of.exists(sa) ? env.mem.reads_of[sa] : 0;
  endfunction

  function int fetch_writes(int sa);
    return env.mem.writes_of.exists(sa) ? env.mem.writes_of[sa] : 0;
  endfunction

  // Numbers of the last processed packets of an SA, in output order
  function void check_numbers(string name, int sa, longint unsigned last_before, int early,
                               longint unsigned lease, int late);
    longint unsigned seen[$];
    longint unsigned want;
    foreach (env.sb.done_q[i])
      if (env.sb.done_q[i].sa == sa && env.sb.done_q[i].status == 1)
        seen.push_back(env.sb.done_q[i].seq);
    env.sb.done_q.delete();
    if (seen.size() != early + late) begin
      sk_log::error($sformatf("%s: %0d packets of SA %0d processed, %0d sent", name, seen.size(),
                              sa, early + late));
      return;
    end
    foreach (seen[i]) begin
      want = (i < early) ? last_before + 1 + i : lease + 1 + (i - early);
      if (seen[i] != want)
        sk_log::error($sformatf("%s: packet %0d of SA %0d carried %0d, expected %0d", name, i, sa,
                                seen[i], want));
    end
  endfunction

  // Hold both outputs until the packet store, the ring and the collector fill
  task store_full();
    sk_sa_ctx list[$];
    int gcm_sas[$];
    int cbc_sas[$];
    env.start();
    stress(100, 0);
    for (int i = 0; i < 8; i++) begin
      sk_sa_ctx c = env.make_sa(140 + i, 0, 0, 0, 0, 0);
      c.random_mode();
      if (i >= 4) c.set_cbc(1);
      list.push_back(c);
      if (i < 4) gcm_sas.push_back(c.sa);
      else cbc_sas.push_back(c.sa);
    end
    add_and_install(list);
    foreach (list[i]) env.send(env.gen.valid(0, 200), list[i].sa);
    env.wait_idle();

    // Fill the packet store with long GCM packets
    hold_and_send("long GCM packets", gcm_sas, 16, 8000, 9216, 12000);

    // Fill the ring with long CBC packets
    hold_and_send("long CBC packets", cbc_sas, 20, 8000, 9216, 16000);

    // Fill the hold buffer with short and then with full-size CBC packets
    hold_and_send("short CBC packets", cbc_sas, 100, 20, 100, 12000);
    hold_and_send("1,500-byte CBC packets", cbc_sas, 80, 1500, 1500, 16000);
  endtask

  task hold_and_send(string what, int sas[$], int count, int min_len, int max_len, int hold);
    int beats_before;
    int records_before;
    int accepted_before;
    stress(0, 0);
    beats_before = env.pkt_sink.beats;
    records_before = env.rec_sink.records;
    accepted_before = env.driver.accepted;
    for (int i = 0; i < count; i++)
      env.send(env.gen.valid(sk_chance(50), sk_between(min_len, max_len)), sas[i % sas.size()]);
    env.wait_cycles(hold);

    // Check that nothing left and that the input is held at the end
    if (env.pkt_sink.beats != beats_before || env.rec_sink.records != records_before)
      sk_log::error($sformatf("store_full: output taken while tready was low (%s)", what));
    if (!env.driver.busy())
      sk_log::error($sformatf("store_full: every one of the %s accepted with the outputs held", what));
    else if (env.driver.stall_run < 2000)
      sk_log::error($sformatf("store_full: input held for only the last %0d cycles (%s)",
                              env.driver.stall_run, what));
    sk_log::info($sformatf("store_full: %0d of %0d %s accepted during a %0d-cycle hold",
                           env.driver.accepted - accepted_before, count, what, hold));

    // Release and check every disposition
    stress(100, 0);
    env.wait_idle();
    sk_log::info($sformatf("store_full: released after the %s, %0d checked", what, env.sb.passed));
  endtask

  // Two corrected words reported together, in one packet or in two back to back
  task ecc_pair();
    sk_sa_ctx list[$];
    int rams[$] = '{RAM_KEY, RAM_HASH_KEY, RAM_PARAM, RAM_TEMPLATE};
    int words[$] = '{3, 2, 0, 5};
    int line_a;
    int line_b;
    int sa_a;
    int sa_b;
    int expected;
    bit [31:0] data;
    if (sk_recovery_tests::probe == null) begin
      sk_log::error("ecc_pair: the SA cache probe is not connected");
      return;
    end
    env.start();
    stress(100, 0);
    for (int i = 0; i < 4; i++) list.push_back(env.make_sa(160 + i, i % 2, 0, 0, 0, 1));
    add_and_install(list);
    foreach (list[i]) burst(list[i].sa, 1, 200);
    env.wait_idle();
    expected = 0;

    // Break a context word and the state word of one line, then send one packet
    foreach (rams[r]) begin
      sa_a = list[r].sa;
      line_a = sk_recovery_tests::probe.line(sa_a);
      if (line_a < 0) begin
        sk_log::error($sformatf("ecc_pair: SA %0d is not cached", sa_a));
        return;
      end
      sk_recovery_tests::probe.flip(line_a, rams[r], words[r], 5 + 9 * r);
      sk_recovery_tests::probe.flip(line_a, RAM_SEQ_STATE, 0, 17 + r);
      expected += 2;
      burst(sa_a, 1, 600);
      env.wait_idle();
      env.reg_read(REG_ECC_CORRECTED, data);
      if (data != expected)
        sk_log::error($sformatf("ecc_pair: ECC_CORRECTED %0d after context and state errors of SA %0d, expected %0d",
                                data, sa_a, expected));
    end

    // Break one word in each of two lines and send their packets back to back
    for (int gap = 0; gap < 12; gap++) begin
      sa_a = list[gap % 4].sa;
      sa_b = list[(gap + 1) % 4].sa;
      line_a = sk_recovery_tests::probe.line(sa_a);
      line_b = sk_recovery_tests::probe.line(sa_b);
      if (line_a < 0 || line_b < 0) begin
        sk_log::error($sformatf("ecc_pair: SA %0d or %0d is not cached", sa_a, sa_b));
        return;
      end
      sk_recovery_tests::probe.flip(line_a, (gap % 3 == 0) ? RAM_SEQ_STATE : rams[gap % 4],
                                    (gap % 3 == 0) ? 0 : words[gap % 4], 30 + gap);
      sk_recovery_tests::probe.flip(line_b, (gap % 3 == 1) ? RAM_SEQ_STATE : rams[(gap + 1) % 4],
                                    (gap % 3 == 1) ? 0 : words[(gap + 1) % 4], 44 + gap);
      expected += 2;
      env.send(env.gen.valid(0, 20 + 32 * (gap / 2)), sa_a);
      env.send(env.gen.valid(0, 20 + 32 * (gap % 2)), sa_b);
      env.wait_idle();
      env.reg_read(REG_ECC_CORRECTED, data);
      if (data != expected)
        sk_log::error($sformatf("ecc_pair: ECC_CORRECTED %0d after errors in SAs %0d and %0d, expected %0d",
                                data, sa_a, sa_b, expected));
    end
    sk_log::info($sformatf("ecc_pair: ECC_CORRECTED %0d as predicted", expected));
  endtask

  // CBC packets faster than the pool, mixed with GCM packets of other SAs
  task cbc_overload();
    sk_sa_ctx list[$];
    int every[$] = '{2, 3};
    env.start();
    stress(100, 0);
    env.sb.keep_done = 1;
    for (int sa = 0; sa < PERF_SAS; sa++) begin
      list.push_back(make_cbc(sa, 1, 1, 0, 0, 1));
      list.push_back(env.make_sa(PERF_SAS + sa, 1, 1, 0, 0, 1));
    end
    add_and_install(list);
    foreach (list[i]) env.send(env.gen.valid(1, 64), list[i].sa);
    env.wait_idle();
    foreach (every[k]) overload_stream(every[k]);
  endtask

  // Steady rate of one kind of packet, skipping the first outputs while the pool fills
  function real kind_m(bit cbc, int skip, output int counted);
    longint unsigned ends[$];
    foreach (env.sb.done_q[i])
      if (env.sb.done_q[i].status == 1 && env.sb.done_q[i].cbc == cbc)
        ends.push_back(env.sb.done_q[i].out_last);
    ends.sort();
    counted = ends.size() - 1 - skip;
    if (counted < 1) return 0.0;
    return real'(ends[ends.size()-1] - ends[skip]) / counted;
  endfunction

  // CBC and GCM rates of one stream, each over its own steady span
  task overload_stream(int every);
    int cbc_sent;
    int gcm_sent;
    int cbc_count;
    int gcm_count;
    real cbc_m;
    real gcm_m;
    real cbc_rb;
    real gcm_rb;
    env.sb.done_q.delete();
    cbc_sent = 0;
    gcm_sent = 0;
    for (int i = 0; i < 96 * every; i++) begin
      if (i % every == 0) env.send(env.gen.valid(1, 1500), cbc_sent++ % PERF_SAS);
      else env.send(env.gen.valid(1, 1500), PERF_SAS + gcm_sent++ % PERF_SAS);
    end
    env.wait_idle();

    cbc_m = kind_m(1, OVERLOAD_SKIP, cbc_count);
    gcm_m = kind_m(0, OVERLOAD_SKIP * (every - 1), gcm_count);
    if (cbc_count + OVERLOAD_SKIP + 1 != cbc_sent || gcm_count + OVERLOAD_SKIP * (every - 1) + 1 != gcm_sent)
      sk_log::error($sformatf("cbc_overload: %0d CBC and %0d GCM packets measured of %0d and %0d sent",
                              cbc_count, gcm_count, cbc_sent, gcm_sent));
    cbc_rb = cbc_m > 0.0 ? rate(1500, cbc_m) : 0.0;
    gcm_rb = gcm_m > 0.0 ? rate(1500, gcm_m) : 0.0;
    $display("perf: CBC overload 1 in %0d, CBC AES-256 N=1500 stream=%0d steady over %0d M=%0.2f Rb=%0.1f Gb/s target >= 24 Gb/s %s",
             every, cbc_sent, cbc_count, cbc_m, cbc_rb, cbc_rb >= CBC_TARGET_GBPS ? "PASS" : "FAIL");
    $display("perf: CBC overload 1 in %0d, GCM-256 N=1500 stream=%0d steady over %0d M=%0.2f Rb=%0.1f Gb/s target none",
             every, gcm_sent, gcm_count, gcm_m, gcm_rb);
    if (cbc_rb < CBC_TARGET_GBPS)
      sk_log::error($sformatf("cbc_overload: CBC at %0.1f Gb/s with 1 packet in %0d CBC", cbc_rb,
                              every));
  endtask
  // Raise SA faults from read errors, write errors and dirty-line ECC errors in one short burst
  task fault_pileup();
    int offsets[$] = '{2, 10, 18};
    env.start();
    stress(100, 0);
    foreach (offsets[round]) pileup_round(1000 + 100 * round, offsets[round]);
  endtask

  task pileup_round(int base, int offset);
    sk_sa_ctx list[$];
    int dirty[$];
    int lease[$];
    int reads[$];
    int all[$];
    bit member[int];
    bit seen[int];
    int line;
    int accepted;
    int waiting;
    int index;
    int faults_read;
    longint unsigned release_at;
    longint unsigned limit;
    bit [31:0] count;
    bit [31:0] lost;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [63:0] ev;
    for (int i = 0; i < PILEUP_DIRTY; i++) dirty.push_back(base + i);
    for (int i = 0; i < PILEUP_LEASE; i++) lease.push_back(base + 32 + i);
    for (int i = 0; i < PILEUP_READ; i++) reads.push_back(base + 40 + i);
    all = {dirty, lease, reads};
    foreach (all[i]) begin
      sk_sa_ctx c = env.make_sa(all[i], 0, 0, 0, 0, 0);
      c.random_mode();
      list.push_back(c);
      member[all[i]] = 1;
    end
    add_and_install(list);

    // Make the first group dirty, then break a key word of each line
    foreach (dirty[i]) env.send(env.gen.valid(0, 100), dirty[i]);
    env.wait_idle();
    foreach (dirty[i]) begin
      line = sk_recovery_tests::probe.line(dirty[i]);
      if (line < 0 || !sk_recovery_tests::probe.dirty(line)) begin
        sk_log::error($sformatf("fault_pileup: SA %0d is not cached dirty", dirty[i]));
        return;
      end
      sk_recovery_tests::probe.flip(line, RAM_KEY, 2, 5);
      sk_recovery_tests::probe.flip(line, RAM_KEY, 2, 40);
    end
    foreach (all[i]) skm_fault(all[i]);

    // Leave lease writes refused and unanswered
    env.mem.set_latency(20, 60, FAR, FAR);
    foreach (lease[i]) begin
      env.mem.add_fault(1, lease[i], SK_AXI_RESP_SLVERR);
      env.send(env.gen.valid(0, 64), lease[i]);
    end
    limit = env.cycle + 5000;
    while (env.mem.b_q.size() < PILEUP_LEASE && env.cycle < limit) env.wait_cycles(4);

    // Leave refused fetches unanswered
    env.mem.set_latency(FAR, FAR, FAR, FAR);
    foreach (reads[i]) begin
      env.mem.add_fault(0, reads[i], SK_AXI_RESP_DECERR);
      env.send(env.gen.valid(0, 64), reads[i]);
    end
    limit = env.cycle + 3000;
    while (env.mem.rd_q.size() < PILEUP_READ && env.cycle < limit) env.wait_cycles(4);
    sk_log::info($sformatf("fault_pileup: %0d write responses and %0d fetches held", env.mem.b_q.size(),
                           env.mem.rd_q.size()));

    // Send one-beat packets to the dirty lines and release the held responses among them
    accepted = env.driver.accepted;
    foreach (dirty[i]) env.send(env.gen.valid(0, 20), dirty[i]);
    limit = env.cycle + 2000;
    while (env.driver.accepted < accepted + 4 && env.cycle < limit) env.wait_cycles(1);
    release_at = env.cycle + offset;
    env.mem.reorder = 0;
    waiting = env.mem.rd_q.size();
    foreach (env.mem.rd_q[i]) begin
      env.mem.rd_q[i].err_beat = 0;
      env.mem.rd_q[i].due = release_at + waiting - 1 - i;
    end
    foreach (env.mem.b_q[i]) env.mem.b_q[i].due = release_at;
    env.wait_idle();
    env.mem.reorder = 1;
    env.mem.set_latency(20, 60, 2, 20);
    if (env.mem.faults_left() != 0)
      sk_log::error($sformatf("fault_pileup: %0d errors never used", env.mem.faults_left()));

    // Count the fault events read and lost
    env.wait_cycles(100);
    env.reg_read(REG_EVT_LOST, lost);
    env.reg_read(REG_EVT_COUNT, count);
    faults_read = 0;
    while (count > 0) begin
      env.reg_read(16'h0040, lo);
      env.reg_read(16'h0044, hi);
      env.reg_write(16'h0048, 32'h0);
      count--;
      ev = {hi, lo};
      index = int'(ev[51:40]);
      if (ev[63:56] == SK_EVT_SA_FAULT && ev[39:0] == 0 && member.exists(index) && !seen.exists(index)) begin
        seen[index] = 1;
        faults_read++;
      end else begin
        sk_log::error($sformatf("event 0x%016h was not expected", ev));
      end
    end
    sk_log::info($sformatf("fault_pileup: release %0d cycles after the fourth packet, %0d fault events read and %0d lost",
                           offset, faults_read, lost));
    if (faults_read + lost != all.size())
      sk_log::error($sformatf("fault_pileup: %0d fault events read and %0d lost, %0d SAs faulted",
                              faults_read, lost, all.size()));
    env.reg_write(REG_EVT_LOST, 32'h0);
    env.reg_write(16'h0020, 32'h2);

    // Check that every SA stays faulted
    foreach (all[i]) env.send(env.gen.valid(0, 64), all[i]);
    env.wait_idle();
  endtask
endclass
