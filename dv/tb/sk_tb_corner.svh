// Egress collector and fault-queue tests

class sk_corner_tests extends sk_cover_tests;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam bit [15:0] REG_EVT_LO = 16'h0040;
  localparam bit [15:0] REG_EVT_HI = 16'h0044;
  localparam bit [15:0] REG_EVT_POP = 16'h0048;
  localparam int SLOW_SA = 200;
  localparam int FAST_SA = 201;
  localparam int FAST_SAS = 8;
  localparam int GCM_SA = 210;
  localparam int LONG_LEN = 9000;
  localparam int SHORT_COUNT = 64;
  localparam int HOLD_CYCLES = 14000;
  localparam int LOST_DIRTY = 40;
  localparam int LOST_WRITE = 4;
  localparam int LOST_READ = 8;
  localparam int WAIT_LIMIT = 20000;

  function new(sk_env env);
    super.new(env);
  endfunction

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "cbc_coll_full": cbc_coll_full();
      "fault_lost": fault_lost();
      default: found = 0;
    endcase
  endtask

  // One slow CBC SA with long packets ahead of short packets of other CBC SAs
  task cbc_coll_full();
    sk_sa_ctx list[$];
    int fast[$];
    int longs;
    int beats_before;
    longint unsigned limit;
    env.start();
    stress(100, 0);
    list.push_back(make_cbc(SLOW_SA, 1, 1, 0, 0, 1));
    for (int i = 0; i < FAST_SAS; i++) begin
      list.push_back(make_cbc(FAST_SA + i, i % 2, i / 2 % 2, i / 4 % 2, i % 3 == 0, i % 2 == 0));
      fast.push_back(FAST_SA + i);
    end
    list.push_back(env.make_sa(GCM_SA, 1, 0, 0, 0, 1));
    add_and_install(list);
    foreach (list[i]) env.send(env.gen.valid(0, 100), list[i].sa);
    env.wait_idle();

    for (int round = 0; round < 6; round++) begin
      longs = (round % 2 == 1) ? 3 : 1;

      // Fill most of the hold buffer first in the last rounds, so the long packet stalls on its way out
      if (round >= 4) begin
        env.pkt_sink.ready_pct = 0;
        for (int i = 0; i < 3; i++) env.send(env.gen.valid(0, LONG_LEN - 400 * i), GCM_SA);
      end

      // Queue the long packets, then the short ones behind them
      beats_before = env.pkt_sink.beats;
      for (int i = 0; i < longs; i++) env.send(env.gen.valid(i % 2, LONG_LEN - 16 * i), SLOW_SA);
      for (int i = 0; i < SHORT_COUNT; i++)
        env.send(env.gen.valid(i % 2, sk_between(20, 120)), fast[i%FAST_SAS]);

      // Hold the output for a while once the first long packet starts to leave
      if (round == 2 || round == 3) begin
        limit = env.cycle + WAIT_LIMIT;
        while (env.pkt_sink.beats == beats_before && env.cycle < limit) env.wait_cycles(1);
        env.pkt_sink.ready_pct = 0;
        env.wait_cycles(2000);
      end else if (round >= 4) begin
        env.wait_cycles(HOLD_CYCLES);
      end
      env.pkt_sink.ready_pct = 100;
      env.wait_idle();
      sk_log::info($sformatf("cbc_coll_full: round %0d, %0d long and %0d short packets, %0d checked",
                             round, longs, SHORT_COUNT, env.sb.passed));
    end
  endtask

  // Raise more SA faults in a few cycles than the SA cache's event queue drains
  task fault_lost();
    int offsets[$] = '{0, 6, 12, 18, 24, 30};
    int lost_total;
    int lost;
    int run;
    int longest;
    env.start();
    stress(100, 0);
    lost_total = 0;
    longest = 0;
    foreach (offsets[round]) begin
      lost_round(1024 + 64 * round, offsets[round], lost, run);
      lost_total += lost;
      if (run > longest) longest = run;
    end
    sk_log::info($sformatf("fault_lost: %0d fault events lost over %0d rounds, longest run of back-to-back events %0d cycles",
                           lost_total, offsets.size(), longest));
  endtask

  task lost_round(int base, int offset, output int lost, output int run);
    sk_sa_ctx list[$];
    int dirty[$];
    int writes[$];
    int reads[$];
    int all[$];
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
    run = 0;
    for (int i = 0; i < LOST_DIRTY; i++) dirty.push_back(base + i);
    for (int i = 0; i < LOST_WRITE; i++) writes.push_back(base + LOST_DIRTY + i);
    for (int i = 0; i < LOST_READ; i++) reads.push_back(base + LOST_DIRTY + LOST_WRITE + i);
    all = {dirty, writes, reads};
    foreach (all[i]) begin
      sk_sa_ctx c = env.make_sa(all[i], 0, 0, 0, 0, 0);
      c.random_mode();
      list.push_back(c);
      member[all[i]] = 1;
    end
    add_and_install(list);

    // Make the first group dirty, then break a key word of each of its lines
    foreach (dirty[i]) env.send(env.gen.valid(0, 100), dirty[i]);
    env.wait_idle();
    foreach (dirty[i]) begin
      line = sk_recovery_tests::probe.line(dirty[i]);
      if (line < 0 || !sk_recovery_tests::probe.dirty(line)) begin
        sk_log::error($sformatf("fault_lost: SA %0d is not cached dirty", dirty[i]));
        return;
      end
      sk_recovery_tests::probe.flip(line, RAM_KEY, 3, 6);
      sk_recovery_tests::probe.flip(line, RAM_KEY, 3, 51);
    end
    foreach (all[i]) skm_fault(all[i]);

    // Hold the refused lease writes, which fill every write-back slot
    env.mem.set_latency(20, 60, FAR, FAR);
    foreach (writes[i]) begin
      env.mem.add_fault(1, writes[i], SK_AXI_RESP_SLVERR);
      env.send(env.gen.valid(0, 64), writes[i]);
    end
    limit = env.cycle + WAIT_LIMIT;
    while (env.mem.b_q.size() < LOST_WRITE && env.cycle < limit) env.wait_cycles(4);

    // Hold the refused fetches, which fill every fill slot, with only their last beats left
    env.mem.set_latency(FAR, FAR, FAR, FAR);
    foreach (reads[i]) begin
      env.mem.add_fault(0, reads[i], SK_AXI_RESP_DECERR);
      env.send(env.gen.valid(0, 64), reads[i]);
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

    // Send one-beat packets to the dirty lines and end the held accesses among them
    void'(sk_recovery_tests::probe.fault_burst());
    accepted = env.driver.accepted;
    foreach (dirty[i]) env.send(env.gen.valid(0, 20), dirty[i]);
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
    env.reg_read(REG_EVT_LOST, lost_reg);
    env.reg_read(REG_EVT_COUNT, count);
    faults_read = 0;
    while (count > 0) begin
      env.reg_read(REG_EVT_LO, lo);
      env.reg_read(REG_EVT_HI, hi);
      env.reg_write(REG_EVT_POP, 32'h0);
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
    run = sk_recovery_tests::probe.fault_burst();
    sk_log::info($sformatf("fault_lost: release %0d cycles after the fourth packet, %0d fault events read and %0d lost, longest run %0d cycles",
                           offset, faults_read, lost, run));
    if (faults_read + lost != all.size())
      sk_log::error($sformatf("fault_lost: %0d fault events read and %0d lost, %0d SAs faulted",
                              faults_read, lost, all.size()));
    env.reg_write(REG_EVT_LOST, 32'h0);
    env.reg_write(REG_IRQ_STATUS, 32'h2);

    // Check that every SA stays faulted
    foreach (all[i]) env.send(env.gen.valid(0, 64), all[i]);
    env.wait_idle();
  endtask
endclass
