// Ingress write queued behind a stalled address when its SA faults

class sk_ing_wbqueue_tests extends sk_ing_cover_tests;
  localparam int FAULT_SA = 23;
  localparam int SET_STRIDE = 64;
  localparam int OTHERS = 4;
  localparam int MEM_LATENCY = 30;
  localparam int WAIT_LIMIT = 4000;
  localparam int QUEUE_SETTLE = 100;
  localparam int SETTLE = 2000;
  localparam bit [7:0] STATUS_FAULTED = 8'h04;

  function new(sk_ing_env env);
    super.new(env);
  endfunction

  task run_test(string name);
    case (name)
      "wbqueue": wbqueue();
      default: sk_log::error($sformatf("no test named %s", name));
    endcase
  endtask

  function int writes_of(int sa);
    return env.mem.writes_of.exists(sa) ? env.mem.writes_of[sa] : 0;
  endfunction

  function int write_backs_of(int sa);
    return env.mem.write_backs_of.exists(sa) ? env.mem.write_backs_of[sa] : 0;
  endfunction

  function int faulted_drops();
    return env.sb.reasons.exists(SK_RSN_SA_FAULTED) ? env.sb.reasons[SK_RSN_SA_FAULTED] : 0;
  endfunction

  // Find the held write response of an SA, or null
  function sk_wr_burst held_write(int sa);
    foreach (env.mem.b_q[i])
      if (env.mem.b_q[i].held && env.mem.ctx_index(env.mem.b_q[i].addr) == sa)
        return env.mem.b_q[i];
    return null;
  endfunction

  // Wait until AWVALID is high with an address of the SA
  task wait_aw_of(int sa, string what, output bit seen);
    longint unsigned limit;
    limit = env.cycle + WAIT_LIMIT;
    seen = 0;
    while (env.cycle < limit) begin
      if (env.mem.vif.awvalid && env.mem.ctx_index(env.mem.vif.awaddr) == sa) begin
        seen = 1;
        return;
      end
      env.wait_cycles(1);
    end
    sk_log::error($sformatf("wbqueue: no write address of SA %0d raised for the %s", sa, what));
  endtask

  // Wait until one other SA of the set leaves the cache
  task wait_victim(sk_ing_sa others[$], sk_ing_sa skip, output sk_ing_sa victim);
    longint unsigned limit;
    limit = env.cycle + WAIT_LIMIT;
    victim = null;
    while (env.cycle < limit) begin
      foreach (others[k])
        if (others[k] != skip && others[k] != others[OTHERS-1] && probe.line(others[k].sa) < 0) begin
          victim = others[k];
          return;
        end
      env.wait_cycles(1);
    end
  endtask

  // Flush refused while an eviction of the same SA waits behind a stalled write address
  task wbqueue();
    int seed;
    bit [1:0] resp;
    sk_ing_sa a;
    sk_ing_sa others[$];
    sk_ing_sa list[$];
    sk_ing_sa stuck;
    sk_ing_sa second;
    sk_wr_burst flush;
    sk_ctx_img_t held;
    sk_ctx_img_t seen;
    bit ok;
    int count;
    int fresh;
    int writes_at_fail;
    int stuck_backs;
    int drops_before;
    int processed_before;
    int stray_before;
    longint unsigned limit;
    longint unsigned fail_at;
    longint unsigned evicted_at;
    string answer;

    // Choose the error response from the seed
    if (!$value$plusargs("SEED=%d", seed)) seed = 80;
    resp = (seed % 2 == 0) ? SK_AXI_RESP_SLVERR : SK_AXI_RESP_DECERR;
    answer = (resp == SK_AXI_RESP_SLVERR) ? "SLVERR" : "DECERR";
    env.mem.set_latency(MEM_LATENCY, MEM_LATENCY, MEM_LATENCY, MEM_LATENCY);
    env.start();
    stress(100, 0);

    // Set up SA a and four SAs of its cache set
    a = env.make_sa(FAULT_SA, 1, 1, seed % 2, 0, seed % 2, 0);
    list.push_back(a);
    for (int k = 1; k <= OTHERS; k++) begin
      others.push_back(env.make_sa((FAULT_SA + SET_STRIDE * k) % 4096, k + 1, 1, k % 2, 0, 0, 0));
      list.push_back(others[k-1]);
    end
    env.add_sas(list);
    sk_log::info($sformatf("wbqueue: SA %0d and SAs %0d %0d %0d %0d in set %0d, flush answered %s",
                           a.sa, others[0].sa, others[1].sa, others[2].sa, others[3].sa,
                           a.sa % 64, answer));

    // Fill the set in the order others[0], a, others[1], others[2]
    count = sk_between(3, 8);
    for (int i = 0; i < count; i++) env.send(clean_packet(others[0], sk_between(40, 600)));
    env.wait_idle();
    for (int i = 0; i < count; i++) env.send(clean_packet(a, sk_between(40, 600)));
    env.wait_idle();
    for (int k = 1; k <= 2; k++) begin
      for (int i = 0; i < count; i++) env.send(clean_packet(others[k], sk_between(40, 600)));
      env.wait_idle();
    end
    if (env.sb.processed != 4 * count)
      sk_log::error($sformatf("wbqueue: %0d of %0d packets delivered", env.sb.processed, 4 * count));
    if (probe.line(a.sa) < 0 || probe.line(others[0].sa) < 0 || probe.line(others[1].sa) < 0 ||
        probe.line(others[2].sa) < 0)
      sk_log::error("wbqueue: the set does not hold the four SAs that were used");
    sk_log::info($sformatf("wbqueue: %0d packets each of SAs %0d %0d %0d %0d delivered", count,
                           others[0].sa, a.sa, others[1].sa, others[2].sa));
    env.mem.read_image(a.sa, held);

    // Flush SA a and hold its write response
    env.mem.hold_writes_of[a.sa] = 1;
    env.mem.flush_open[a.sa] = 1;
    env.post_command(SK_CMD_FLUSH, a.sa, 0, 0, STATUS_FAULTED);
    limit = env.cycle + WAIT_LIMIT;
    flush = held_write(a.sa);
    while (flush == null && env.cycle < limit) begin
      env.wait_cycles(1);
      flush = held_write(a.sa);
    end
    if (flush == null) begin
      sk_log::error("wbqueue: the flush of SA a wrote nothing");
      return;
    end
    sk_log::info($sformatf("wbqueue: flush write of SA %0d taken at cycle %0d, its B held", a.sa,
                           env.cycle));

    // Stall the write address and evict one other SA of the set
    env.mem.aw_ready_pct = 0;
    env.send(clean_packet(others[3], sk_between(40, 600)));
    stuck = null;
    limit = env.cycle + WAIT_LIMIT;
    while (stuck == null && env.cycle < limit) begin
      env.wait_cycles(1);
      if (env.mem.vif.awvalid)
        for (int k = 0; k < 3; k++)
          if (env.mem.ctx_index(env.mem.vif.awaddr) == others[k].sa) stuck = others[k];
      if (env.mem.vif.awvalid && env.mem.ctx_index(env.mem.vif.awaddr) == a.sa) begin
        sk_log::error($sformatf("wbqueue: the first miss chose SA %0d as the victim", a.sa));
        break;
      end
    end
    if (stuck == null) begin
      sk_log::error("wbqueue: no write-back of another SA stalled on the write address");
      env.mem.aw_ready_pct = 100;
      return;
    end
    stuck_backs = write_backs_of(stuck.sa);
    sk_log::info($sformatf("wbqueue: write-back of SA %0d stalled on AWVALID at cycle %0d",
                           stuck.sa, env.cycle));

    // Miss with the evicted SA, then with the SA that miss evicts, so that SA a is chosen next
    env.send(clean_packet(stuck, sk_between(40, 600)));
    wait_victim(others, stuck, second);
    if (second == null) sk_log::error("wbqueue: the second miss chose no victim among the other SAs");
    else begin
      sk_log::info($sformatf("wbqueue: second miss evicted SA %0d at cycle %0d", second.sa,
                             env.cycle));
      env.send(clean_packet(second, sk_between(40, 600)));
    end
    evicted_at = env.cycle;
    env.wait_cycles(QUEUE_SETTLE);

    // Refuse the held flush write, then release the write address
    expect_fault(a.sa);
    writes_at_fail = writes_of(a.sa);
    stray_before = env.mem.writes_after_fault;
    env.mem.settle(flush, resp);
    env.mem.hold_writes_of.delete(a.sa);
    limit = env.cycle + WAIT_LIMIT;
    while (!env.mem.fault_at.exists(a.sa) && env.cycle < limit) env.wait_cycles(1);
    fail_at = env.mem.fault_at.exists(a.sa) ? env.mem.fault_at[a.sa] : 0;
    if (fail_at == 0) sk_log::error("wbqueue: the failing B response was not taken");
    sk_log::info($sformatf("wbqueue: flush write of SA %0d refused with %s at cycle %0d", a.sa,
                           answer, fail_at));
    env.wait_cycles(sk_between(5, 40));
    env.mem.aw_ready_pct = 100;
    sk_log::info($sformatf("wbqueue: write address released at cycle %0d", env.cycle));

    // Report whether the block still held the line of SA a, its eviction queued
    sk_log::info($sformatf("wbqueue: line of SA %0d %s when the B failed, %0d cycles after the third miss",
                           a.sa, probe.line(a.sa) >= 0 ? "still cached" : "already freed",
                           fail_at - evicted_at));

    // Wait for the flush, the fault event and the delivery of the misses
    env.wait_events(1, EVENT_TIMEOUT);
    env.wait_idle();
    env.wait_cycles(SETTLE);
    env.drain_events();
    env.mem.flush_open[a.sa] = 0;
    foreach (env.sb.exp_events[i])
      if (env.sb.exp_events[i][63:56] == SK_EVT_SA_FAULT && env.sb.exp_events[i][51:40] == a.sa)
        sk_log::error($sformatf("wbqueue: no SA-fault event for SA %0d", a.sa));

    // Check that no write of SA a was raised after the failing B
    if (writes_of(a.sa) != writes_at_fail)
      sk_log::error($sformatf("wbqueue: %0d writes of SA %0d raised after the failing B",
                              writes_of(a.sa) - writes_at_fail, a.sa));
    else
      sk_log::info($sformatf("wbqueue: no write of SA %0d after the failing B, its eviction write was held back",
                             a.sa));
    if (env.mem.writes_after_fault != stray_before)
      sk_log::error($sformatf("wbqueue: %0d writes raised after a failing B",
                              env.mem.writes_after_fault - stray_before));

    // Check that the stalled write of the other SA completed
    if (write_backs_of(stuck.sa) != stuck_backs + 1)
      sk_log::error($sformatf("wbqueue: %0d write-backs of SA %0d completed, expected 1",
                              write_backs_of(stuck.sa) - stuck_backs, stuck.sa));
    else sk_log::info($sformatf("wbqueue: stalled write-back of SA %0d completed", stuck.sa));

    // Check host memory of SA a
    env.mem.read_image(a.sa, seen);
    ok = 1;
    for (int i = 0; i < 512; i++)
      if (seen[i] != held[i]) begin
        sk_log::error($sformatf("wbqueue: host memory of SA %0d changed at byte 0x%03h, 0x%02h, expected 0x%02h",
                                a.sa, i, seen[i], held[i]));
        ok = 0;
        break;
      end
    if (ok) sk_log::info($sformatf("wbqueue: host memory of SA %0d kept", a.sa));

    // Packets of SA a now drop with reason 0x09
    drops_before = faulted_drops();
    for (int i = 0; i < 2; i++) env.send(clean_packet(a, sk_between(40, 600)));
    env.wait_idle();
    if (faulted_drops() != drops_before + 2)
      sk_log::error("wbqueue: the packets after the fault did not drop with reason 0x09");

    // Write a new context, install it and deliver packets
    renew(a);
    sk_log::info($sformatf("wbqueue: new context of SA %0d installed", a.sa));
    processed_before = env.sb.processed;
    fresh = sk_between(3, 8);
    for (int i = 0; i < fresh; i++) env.send(clean_packet(a, sk_between(40, 600)));
    env.wait_idle();
    if (env.sb.processed - processed_before != fresh)
      sk_log::error($sformatf("wbqueue: %0d packets delivered after the install, expected %0d",
                              env.sb.processed - processed_before, fresh));

    // The line writes back normally once installed again
    env.uninstall_one(a.sa);
    env.wait_cycles(200);
    env.check_context(a.sa);
    sk_log::info($sformatf("wbqueue: %0d writes raised after a fault in the whole run",
                           env.mem.writes_after_fault));
  endtask
endclass
