// Egress command fences, refetch bursts and set waits

class sk_fence_tests extends sk_cover_tests;
  localparam bit [15:0] REG_ECC_UNCORRECTABLE = 16'h0064;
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
  localparam int RESUME_MARGIN = 64;
  localparam int FILL_SETTLE = 200;
  localparam int SET_SAS = 5;
  localparam int WAIT_SET = 40;
  localparam int CACHED_SAS = 32;
  localparam int STREAM = 360;
  localparam int MISS_AT = 80;
  localparam int LEN = 1500;
  localparam int MEM_LATENCY = 500;
  localparam real TARGET_GBPS = 90.0;

  longint unsigned irq_at;
  bit irq_armed;

  function new(sk_env env);
    super.new(env);
  endfunction

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "cmd_fence": cmd_fence();
      "ecc_six": ecc_six();
      "set_wait": set_wait();
      default: found = 0;
    endcase
  endtask

  function string op_name(bit [3:0] op);
    case (op)
      SK_CMD_INSTALL: return "install";
      SK_CMD_UNINSTALL: return "uninstall";
      SK_CMD_INVALIDATE: return "invalidate";
      default: return "command";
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
  function longint unsigned left_at(sk_packet list[$]);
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
    sk_sa_ctx list[$];
    sk_sa_ctx c;
    bit [3:0] ops[$] = '{SK_CMD_INSTALL, SK_CMD_INVALIDATE, SK_CMD_UNINSTALL};
    env.mem.set_latency(100, 200, 20, 60);
    env.start();
    stress(100, 0);
    list.push_back(env.make_sa(FENCE_GCM, 1, 0, 0, 0, 1));
    c = env.make_sa(FENCE_CBC, 1, 1, 0, 1, 1);
    c.set_cbc(1);
    list.push_back(c);
    list.push_back(env.make_sa(FENCE_OTHER, 0, 0, 0, 0, 0));
    add_and_install(list);
    env.reg_write(REG_IRQ_MASK, 32'h1);
    env.sb.keep_done = 1;
    watch_irq();
    for (int round = 0; round < 6; round++) fence_round(list[round%2], ops[round/2], round);
    env.reg_write(REG_IRQ_MASK, 32'h0);
    env.sb.keep_done = 0;
  endtask

  task fence_round(sk_sa_ctx c, bit [3:0] op, int round);
    sk_cmd_window window;
    sk_window_cmd command;
    sk_packet early[$];
    sk_packet late[$];
    sk_ctx_img_t img;
    sk_ctx_img_t want;
    longint unsigned hold_end;
    longint unsigned last_before;
    longint unsigned lease;
    longint unsigned left;
    string kind;
    int sa;
    int beats_before;
    int records_before;
    sa = c.sa;
    kind = c.cbc() ? "CBC" : "GCM";
    window = null;
    command = null;

    // Settle the SA in the cache
    burst(sa, 1, 600);
    env.wait_idle();
    env.drain_events();
    last_before = env.sb.last_seq[sa];
    env.mem.read_image(sa, img);
    lease = sk_sa_ctx::get_le(img, SK_CTX_LEASE, 8);
    env.sb.done_q.delete();
    env.sb.check_contiguous = (op != SK_CMD_INSTALL);

    // Hold both outputs with packets of the SA inside
    env.pkt_sink.ready_pct = 0;
    env.rec_sink.ready_pct = 0;
    hold_end = env.cycle + HOLD_CYCLES;
    beats_before = env.pkt_sink.beats;
    records_before = env.rec_sink.records;
    for (int i = 0; i < EARLY; i++) begin
      early.push_back(env.gen.valid(i % 2, sk_between(1000, 1500)));
      env.send(early[$], sa);
    end
    burst(FENCE_OTHER, 2, 600);
    env.wait_input();
    env.wait_cycles(300);

    // Post the command, then packets that arrive behind it
    if (op != SK_CMD_INVALIDATE) begin
      window = env.sb.open_window(sa);
      command = window.add(op == SK_CMD_INSTALL, env.cycle);
    end
    irq_at = 0;
    irq_armed = 1;
    env.post_command(op, sa);
    if (op != SK_CMD_INVALIDATE) begin
      for (int i = 0; i < LATE; i++) begin
        late.push_back(env.gen.valid(i % 2, sk_between(200, 900)));
        env.send(late[$], sa);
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
                    op_name(op), kind, sa, irq_at, EARLY));

    // Release the outputs and let the command finish
    env.pkt_sink.ready_pct = 100;
    env.rec_sink.ready_pct = 100;
    env.wait_events(1, 20000);
    if (command != null) command.done = env.cycle;
    irq_armed = 0;

    // Compare the invalidate write-back before the SA sends again
    if (op == SK_CMD_INVALIDATE) begin
      env.mem.read_image(sa, img);
      skm_ctx_image(sa, want);
      compare_image(sa, img, want, 1);
    end
    env.wait_idle();
    if (window != null) env.sb.close_window(sa);

    // Check that the done event came after the last earlier packet left
    left = left_at(early);
    sk_log::info($sformatf(
                 "cmd_fence: round %0d, %s of %s SA %0d, last earlier packet out at %0d, done event at %0d",
                 round, op_name(op), kind, sa, left, irq_at));
    if (left == 0) sk_log::error($sformatf("cmd_fence: an earlier packet of SA %0d never left", sa));
    else if (irq_at == 0)
      sk_log::error($sformatf("cmd_fence: done event of SA %0d not seen on irq", sa));
    else if (irq_at < left)
      sk_log::error($sformatf(
                    "cmd_fence: %s of SA %0d done at cycle %0d, before its earlier packet left at %0d",
                    op_name(op), sa, irq_at, left));

    // Check numbers and host memory as each command defines them
    case (op)
      SK_CMD_INSTALL: check_numbers("cmd_fence", sa, last_before, EARLY, lease, LATE);
      SK_CMD_UNINSTALL: begin
        env.mem.read_image(sa, img);
        skm_ctx_image(sa, want);
        compare_image(sa, img, want, 1);
        env.install_one(sa);
      end
      default: ;
    endcase
    env.sb.check_contiguous = 1;
  endtask

  // A write of the mutable part with CHECKED_OUT set, waiting for its B response
  function bit lease_waiting(int sa);
    foreach (env.mem.b_q[i])
    if (env.mem.ctx_index(env.mem.b_q[i].addr) == sa &&
        env.mem.b_q[i].data[1][SK_STB_CHECKED_OUT])
      return 1;
    return 0;
  endfunction

  function bit read_open(int sa);
    foreach (env.mem.rd_q[i]) if (env.mem.ctx_index(env.mem.rd_q[i].addr) == sa) return 1;
    return 0;
  endfunction

  // Uncorrectable words on the clean lines of six SAs at once, beside traffic
  task ecc_six();
    sk_sa_ctx list[$];
    int sas[$];
    int background[$];
    int fill[int];
    int fetched[int];
    int resume;
    int refetches;
    int waiting;
    int worst;
    int line;
    bit [31:0] count_before;
    bit [31:0] count_after;
    longint unsigned limit;
    sk_ctx_img_t img;
    sk_ctx_img_t want;
    int rams[$] = '{RAM_KEY, RAM_HASH_KEY, RAM_PARAM, RAM_TEMPLATE, RAM_SEQ_STATE, RAM_KEY};
    if (sk_recovery_tests::probe == null) begin
      sk_log::error("ecc_six: the SA cache probe is not connected");
      return;
    end
    env.mem.set_latency(MEM_LATENCY, MEM_LATENCY, MEM_LATENCY, MEM_LATENCY);
    env.mem.reorder = 0;
    env.start();
    stress(100, 0);
    for (int k = 0; k < ECC_SAS; k++) begin
      sas.push_back(ECC_FIRST + k);
      list.push_back(env.make_sa(ECC_FIRST + k, k % 2, k % 3 == 1, k == 2, k == 4, 1));
    end
    for (int k = 0; k < BACKGROUND_SAS; k++) begin
      background.push_back(8 + k);
      list.push_back(env.make_sa(8 + k, 1, 1, 0, 0, 1));
    end
    add_and_install(list);
    foreach (background[i]) burst(background[i], 1, 200);
    env.wait_idle();

    // Time an ordinary fetch of each SA, all six at once
    foreach (sas[i]) env.send(env.gen.valid(1, 64), sas[i]);
    env.wait_idle();
    foreach (sas[i]) begin
      fill[sas[i]] = sk_recovery_tests::probe.fill_cycles(sas[i]);
      if (fill[sas[i]] < 0)
        sk_log::error($sformatf("ecc_six: no fill latency measured for SA %0d", sas[i]));
    end
    foreach (sas[i]) env.post_command(SK_CMD_INVALIDATE, sas[i]);
    env.wait_events(ECC_SAS, 20000);

    // Miss on all six at once and park packets on the fetches, between other traffic
    env.reg_read(REG_ECC_UNCORRECTABLE, count_before);
    refetches = sk_recovery_tests::probe.refetches();
    foreach (sas[i]) fetched[sas[i]] = fetch_reads(sas[i]);
    foreach (sas[i]) env.send(env.gen.valid(1, 64), sas[i]);
    for (int i = 0; i < 4; i++) begin
      foreach (sas[k]) env.send(env.gen.random_valid(1500), sas[k]);
      foreach (background[k]) env.send(env.gen.valid(1, 1500), background[k]);
    end
    for (int i = 0; i < 40; i++) env.send(env.gen.valid(1, 1500), background[i%BACKGROUND_SAS]);

    // Wait until every fetch has its data and the first lease write waits for its B response.
    // Lease writes beyond the write slots wait for a slot, so only some of them are out.
    limit = env.cycle + 20000;
    do begin
      env.wait_cycles(1);
      waiting = 0;
      foreach (sas[i]) if (fetch_reads(sas[i]) > fetched[sas[i]] && !read_open(sas[i])) waiting++;
    end while (waiting < ECC_SAS && env.cycle < limit);
    env.wait_cycles(FILL_SETTLE);
    waiting = 0;
    foreach (sas[i]) if (lease_waiting(sas[i])) waiting++;
    sk_log::info($sformatf("ecc_six: six fetches read, %0d lease writes waiting for B", waiting));
    if (waiting == 0) sk_log::error("ecc_six: no lease write waiting when the lines are broken");

    // Break one word of each clean line, all within 20 cycles
    sk_log::info($sformatf("ecc_six: breaking six clean lines from cycle %0d", env.cycle));
    foreach (sas[i]) begin
      line = sk_recovery_tests::probe.line(sas[i]);
      if (line < 0 || sk_recovery_tests::probe.dirty(line)) begin
        sk_log::error($sformatf("ecc_six: SA %0d has no clean line", sas[i]));
        continue;
      end
      sk_recovery_tests::probe.flip(line, rams[i], i % 2, 6);
      sk_recovery_tests::probe.flip(line, rams[i], i % 2, 45);
      env.wait_cycles(ECC_SPREAD);
    end
    env.wait_idle();

    // Check one refetch per SA, the count and every resume time
    env.reg_read(REG_ECC_UNCORRECTABLE, count_after);
    sk_log::info($sformatf("ecc_six: %0d refetches, ECC_UNCORRECTABLE +%0d",
                           sk_recovery_tests::probe.refetches() - refetches, count_after - count_before));
    if (sk_recovery_tests::probe.refetches() - refetches != ECC_SAS)
      sk_log::error($sformatf("ecc_six: %0d refetches, expected %0d",
                              sk_recovery_tests::probe.refetches() - refetches, ECC_SAS));
    if (count_after - count_before != ECC_SAS)
      sk_log::error($sformatf("ecc_six: ECC_UNCORRECTABLE counted %0d, expected %0d", count_after - count_before,
                              ECC_SAS));
    worst = 0;
    foreach (sas[i]) begin
      resume = sk_recovery_tests::probe.resume_cycles(sas[i]);
      $display("resume: egress SA %0d %0d cycles, fill latency %0d cycles (%s word)", sas[i],
               resume, fill[sas[i]], ram_name(rams[i]));
      if (fetch_reads(sas[i]) != fetched[sas[i]] + 2)
        sk_log::error($sformatf("ecc_six: SA %0d read %0d times, expected a fetch and a refetch",
                                sas[i], fetch_reads(sas[i]) - fetched[sas[i]]));
      if (resume < 0) sk_log::error($sformatf("ecc_six: SA %0d never resumed", sas[i]));
      else if (resume > fill[sas[i]] + RESUME_MARGIN)
        sk_log::error($sformatf("ecc_six: SA %0d resumed after %0d cycles, fill latency %0d + %0d",
                                sas[i], resume, fill[sas[i]], RESUME_MARGIN));
      if (i == 0 || resume - fill[sas[i]] > worst) worst = resume - fill[sas[i]];
    end
    $display("resume: egress six SAs, worst resume minus fill latency %0d cycles", worst);

    // Compare host memory of every SA with the model after its uninstall
    foreach (sas[i]) begin
      env.uninstall_one(sas[i]);
      env.wait_cycles(200);
      env.mem.read_image(sas[i], img);
      skm_ctx_image(sas[i], want);
      compare_image(sas[i], img, want, 1);
    end
  endtask

  function string ram_name(int ram);
    case (ram)
      RAM_KEY: return "key";
      RAM_HASH_KEY: return "hash key";
      RAM_PARAM: return "parameter";
      RAM_TEMPLATE: return "template";
      default: return "sequence state";
    endcase
  endfunction

  // Five SAs of one cache set miss together while 32 cached SAs stream
  task set_wait();
    sk_sa_ctx list[$];
    sk_packet stream[$];
    int waiting[$];
    int reads_before[int];
    bit in_set[int];
    int cached_count;
    int port_cycles;
    int delivered;
    longint unsigned window_start;
    longint unsigned window_end;
    longint unsigned from;
    longint unsigned upto;
    real m;
    real rb;
    env.mem.set_latency(MEM_LATENCY, MEM_LATENCY, 20, 60);
    env.start();
    stress(100, 0);
    for (int sa = 0; sa < CACHED_SAS; sa++) list.push_back(env.make_sa(sa, 1, 1, 0, 0, 1));
    for (int k = 0; k < SET_SAS; k++) begin
      waiting.push_back(WAIT_SET + 64 * k);
      in_set[WAIT_SET + 64 * k] = 1;
      list.push_back(env.make_sa(WAIT_SET + 64 * k, 1, 1, 0, 0, 1));
    end
    add_and_install(list);
    for (int sa = 0; sa < CACHED_SAS; sa++) env.send(env.gen.valid(1, 64), sa);
    env.wait_idle();
    foreach (list[i]) reads_before[list[i].sa] = fetch_reads(list[i].sa);

    // Build the stream, with a packet of each waiting SA after 80, 95 and 110 cached ones
    for (int i = 0; i < STREAM; i++) begin
      if (i >= MISS_AT && (i - MISS_AT) % 15 == 0 && i < MISS_AT + 45) begin
        foreach (waiting[k]) begin
          stream.push_back(env.gen.valid(1, LEN));
          stream[$].sa = waiting[k];
        end
      end
      stream.push_back(env.gen.valid(1, LEN));
      stream[$].sa = i % CACHED_SAS;
    end
    cached_count = STREAM;
    sk_log::info($sformatf("set_wait: %0d packets to %0d cached SAs, %0d to SAs %0d to %0d of set %0d",
                           cached_count, CACHED_SAS, 3 * SET_SAS, waiting[0], waiting[SET_SAS-1],
                           WAIT_SET));

    // Send the stream and wait for every disposition
    env.sb.keep_done = 1;
    env.sb.done_q.delete();
    foreach (stream[i]) env.send(stream[i], stream[i].sa);
    env.wait_idle();

    // Take the window from the first waiting packet in to the last one out
    window_start = 0;
    window_end = 0;
    foreach (env.sb.done_q[i]) begin
      if (!in_set.exists(env.sb.done_q[i].sa)) continue;
      if (window_start == 0 || env.sb.done_q[i].pkt.in_cycle < window_start)
        window_start = env.sb.done_q[i].pkt.in_cycle;
      if (env.sb.done_q[i].out_last > window_end) window_end = env.sb.done_q[i].out_last;
    end

    // Count cached packets out in the window, leaving out the port cycles of the waiting SAs
    cached_count = 0;
    port_cycles = 0;
    delivered = 0;
    foreach (env.sb.done_q[i]) begin
      if (env.sb.done_q[i].status == 1) delivered++;
      if (env.sb.done_q[i].status != 1) continue;
      if (in_set.exists(env.sb.done_q[i].sa)) begin
        from = env.sb.done_q[i].out_first > window_start ? env.sb.done_q[i].out_first : window_start;
        upto = env.sb.done_q[i].out_last;
        if (upto >= from) port_cycles += int'(upto - from + 1);
      end else if (env.sb.done_q[i].out_last >= window_start &&
                   env.sb.done_q[i].out_last <= window_end) begin
        cached_count++;
      end
    end
    if (delivered != STREAM + 3 * SET_SAS)
      sk_log::error($sformatf("set_wait: %0d of %0d packets processed", delivered,
                              STREAM + 3 * SET_SAS));
    foreach (list[i]) begin
      int reads = fetch_reads(list[i].sa) - reads_before[list[i].sa];
      if (in_set.exists(list[i].sa))
        sk_log::info($sformatf("set_wait: SA %0d fetched %0d times", list[i].sa, reads));
      if (in_set.exists(list[i].sa) && reads == 0)
        sk_log::error($sformatf("set_wait: SA %0d never fetched", list[i].sa));
      if (!in_set.exists(list[i].sa) && reads != 0)
        sk_log::error($sformatf("set_wait: cached SA %0d fetched again", list[i].sa));
    end
    if (cached_count == 0 || window_end <= window_start) begin
      sk_log::error("set_wait: no cached packet left during the misses");
      return;
    end
    m  = real'(window_end - window_start + 1 - port_cycles) / real'(cached_count);
    rb = rate(LEN, m);
    $display("set_wait: egress window %0d cycles, %0d cycles of waiting SAs, %0d cached packets, M = %0.2f, Rb = %0.1f Gb/s, target >= %0.0f Gb/s %s",
             window_end - window_start + 1, port_cycles, cached_count, m, rb, TARGET_GBPS,
             rb >= TARGET_GBPS ? "PASS" : "FAIL");
    if (rb < TARGET_GBPS)
      sk_log::error($sformatf("set_wait: cached SAs at %0.1f Gb/s during the misses", rb));
    env.sb.keep_done = 0;
  endtask
endclass
