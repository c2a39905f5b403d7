// Ingress writes of an SA after its flush write failed

class sk_ing_wbfault_tests extends sk_ing_cover_tests;
  localparam int FAULT_SA = 23;
  localparam int SET_STRIDE = 64;
  localparam int OTHERS = 4;
  localparam int ROUNDS = 3;
  localparam int ROUND_PACKETS = 3;
  localparam int MEM_LATENCY = 30;
  localparam int SETTLE = 3000;
  localparam int WINDOW_BACK = 3;
  localparam bit [7:0] STATUS_FAULTED = 8'h04;

  function new(sk_ing_env env);
    super.new(env);
  endfunction

  task run_test(string name);
    case (name)
      "wbfault": wbfault();
      default: sk_log::error($sformatf("no test named %s", name));
    endcase
  endtask

  function int writes_of(int sa);
    return env.mem.writes_of.exists(sa) ? env.mem.writes_of[sa] : 0;
  endfunction

  function string action_name(int action);
    case (action)
      0: return "eviction";
      1: return "uninstall";
      default: return "invalidate";
    endcase
  endfunction

  // Compare two images, optionally leaving out LEASE, and give the first differing byte or -1
  function int first_diff(ref sk_ctx_img_t seen, ref sk_ctx_img_t want, input bit skip_lease);
    for (int i = 0; i < 512; i++) begin
      if (skip_lease && i >= SK_CTX_LEASE && i < SK_CTX_LEASE + 8) continue;
      if (seen[i] != want[i]) return i;
    end
    return -1;
  endfunction

  function string state_text(ref sk_ctx_img_t image);
    return $sformatf("SEQ 0x%0h BYTES %0d PKTS %0d STATE 0x%0h",
                     sk_sa_ctx::get_le(image, SK_CTX_SEQ, 8),
                     sk_sa_ctx::get_le(image, SK_CTX_BYTES, 8),
                     sk_sa_ctx::get_le(image, SK_CTX_PKTS, 8),
                     sk_sa_ctx::get_le(image, SK_CTX_STATE, 4));
  endfunction

  function sk_ing_packet old_number_packet(sk_ing_sa s, longint unsigned n);
    sk_esp_opts o = opts();
    o.inner_len = sk_between(40, 600);
    o.inner_ecn = 2;
    o.outer_ecn = 2;
    return gen.esp(s, n, o);
  endfunction

  // Flush refused by the memory, then eviction, uninstall or invalidate, then a new context
  task wbfault();
    int seed;
    int action;
    bit [1:0] resp;
    bit esn;
    bit cbc;
    sk_ing_sa a;
    sk_ing_sa others[$];
    sk_ing_sa list[$];
    sk_ctx_img_t fetched;
    sk_ctx_img_t held;
    sk_ctx_img_t seen;
    int line;
    int count;
    int fresh;
    int at;
    int writes_before;
    int writes_after;
    int drops_before;
    int processed_before;
    longint unsigned fail_at;
    longint unsigned top;
    longint unsigned old_number;
    string cipher;
    string answer;

    // Choose the variant from the seed
    if (!$value$plusargs("SEED=%d", seed)) seed = 76;
    action = (seed % 4 == 3) ? 0 : seed % 4;
    cbc = (seed % 4 == 3);
    esn = seed % 2;
    resp = (seed % 4 == 0 || seed % 4 == 3) ? SK_AXI_RESP_SLVERR : SK_AXI_RESP_DECERR;
    env.mem.set_latency(MEM_LATENCY, MEM_LATENCY, MEM_LATENCY, MEM_LATENCY);
    env.start();
    stress(100, 0);

    // Set up SA a and four SAs of its cache set
    a = cbc ? cbc_sa(FAULT_SA, 2, 1, seed % 2, 0, esn, 1) :
        env.make_sa(FAULT_SA, 2, 1, seed % 2, 0, esn, seed % 2);
    if (esn) a.set_top({32'h1, 32'hffff_fff0});
    else a.set_top(64'd1000);
    list.push_back(a);
    for (int k = 1; k <= OTHERS; k++) begin
      others.push_back(env.make_sa((FAULT_SA + SET_STRIDE * k) % 4096, k, 1, k % 2, 0, 0, k % 2));
      list.push_back(others[k-1]);
    end
    a.to_ing_image(fetched);
    env.add_sas(list);
    cipher = cbc ? "CBC" : "GCM";
    if (esn) cipher = {cipher, " with ESN"};
    answer = (resp == SK_AXI_RESP_SLVERR) ? "SLVERR" : "DECERR";
    sk_log::info($sformatf("wbfault: SA %0d %s, flush answered %s, then %s", a.sa, cipher, answer,
                           action_name(action)));

    // Deliver packets of SA a so that its window moves
    count = sk_between(3, 22);
    for (int i = 0; i < count; i++) env.send(clean_packet(a, sk_between(40, 600)));
    env.wait_idle();
    if (env.sb.processed != count)
      sk_log::error($sformatf("wbfault: %0d of %0d packets of SA %0d delivered", env.sb.processed,
                              count, a.sa));
    if (skm_ing_top(a.sa) != a.next_number - 1)
      sk_log::error($sformatf("wbfault: model window top 0x%0h, expected 0x%0h", skm_ing_top(a.sa),
                              a.next_number - 1));
    wait_cached(a.sa, "wbfault", line);
    if (line >= 0)
      sk_log::info($sformatf("wbfault: %0d packets delivered, SA %0d in line %0d, dirty %0d", count,
                             a.sa, line, probe.dirty(line)));

    // Check that host memory holds what the fetch's state write left
    env.mem.read_image(a.sa, held);
    fetched[SK_CTX_STATE] = fetched[SK_CTX_STATE] | (8'h1 << SK_STB_CHECKED_OUT);
    at = first_diff(held, fetched, 1);
    if (at >= 0)
      sk_log::error($sformatf("wbfault: after the fetch byte 0x%03h is 0x%02h, expected 0x%02h (%s)",
                              at, held[at], fetched[at], state_text(held)));
    sk_log::info($sformatf("wbfault: host memory before the flush: %s", state_text(held)));

    // Flush with the block idle and refuse its write
    writes_before = writes_of(a.sa);
    env.mem.flush_open[a.sa] = 1;
    env.mem.add_fault(1, a.sa, resp);
    expect_fault(a.sa);
    env.post_command(SK_CMD_FLUSH, a.sa, 0, 0, STATUS_FAULTED);
    env.wait_events(1, EVENT_TIMEOUT);
    env.drain_events();
    env.mem.flush_open[a.sa] = 0;
    if (env.mem.faults_left() != 0) sk_log::error("wbfault: the flush wrote nothing");
    if (!env.mem.flush_writes_of.exists(a.sa) || env.mem.flush_writes_of[a.sa] != 1)
      sk_log::error("wbfault: the flush did not write the state once");
    foreach (env.sb.exp_events[i])
      if (env.sb.exp_events[i][63:56] == SK_EVT_SA_FAULT && env.sb.exp_events[i][51:40] == a.sa)
        sk_log::error($sformatf("wbfault: no SA-fault event for SA %0d after the flush", a.sa));
    fail_at = env.mem.fault_at.exists(a.sa) ? env.mem.fault_at[a.sa] : 0;
    if (fail_at == 0) sk_log::error("wbfault: no failing B response was seen");
    sk_log::info($sformatf("wbfault: flush write refused by the B at cycle %0d, done with 0x04",
                           fail_at));

    // Packets of SA a now drop with reason 0x09
    drops_before = env.sb.reasons.exists(SK_RSN_SA_FAULTED) ? env.sb.reasons[SK_RSN_SA_FAULTED] : 0;
    for (int i = 0; i < 2; i++) env.send(clean_packet(a, sk_between(40, 600)));
    env.wait_idle();
    if ((env.sb.reasons.exists(SK_RSN_SA_FAULTED) ? env.sb.reasons[SK_RSN_SA_FAULTED] : 0) !=
        drops_before + 2)
      sk_log::error("wbfault: the packets after the fault did not drop with reason 0x09");

    // Press the set, or free the line by command
    case (action)
      0: begin
        for (int round = 0; round < ROUNDS; round++) begin
          foreach (others[k])
            for (int i = 0; i < ROUND_PACKETS; i++)
              env.send(clean_packet(others[k], sk_between(40, 600)));
          env.wait_idle();
          sk_log::info($sformatf("wbfault: round %0d of the other SAs done, %0d fetches, %0d writes of SA %0d",
                                 round, env.mem.reads, writes_of(a.sa), a.sa));
        end
      end
      1: begin
        env.post_command(SK_CMD_UNINSTALL, a.sa);
        env.wait_events(1, EVENT_TIMEOUT);
        skm_ing_uninstall(a.sa);
      end
      default: begin
        env.post_command(SK_CMD_INVALIDATE, a.sa);
        env.wait_events(1, EVENT_TIMEOUT);
        skm_ing_invalidate(a.sa);
      end
    endcase
    env.wait_cycles(SETTLE);
    env.drain_events();

    // Check that nothing of SA a was written after the failing B
    writes_after = writes_of(a.sa) - writes_before - 1;
    if (writes_after != 0)
      sk_log::error($sformatf("wbfault: %0d writes of SA %0d issued after the failing B (first %0d cycles after it)",
                              writes_after, a.sa,
                              env.mem.stray_cycle.size() > 0 ? env.mem.stray_cycle[0] - fail_at : 0));
    env.mem.read_image(a.sa, seen);
    at = first_diff(seen, held, 0);
    if (at >= 0)
      sk_log::error($sformatf("wbfault: host memory of SA %0d changed after the %s, byte 0x%03h is 0x%02h, expected 0x%02h (%s, expected %s)",
                              a.sa, action_name(action), at, seen[at], held[at], state_text(seen),
                              state_text(held)));
    else sk_log::info($sformatf("wbfault: host memory of SA %0d kept after the %s", a.sa,
                                action_name(action)));

    // Write a new context, install it and send what its window accepts
    top = a.next_number - 1;
    renew(a);
    sk_log::info($sformatf("wbfault: new context of SA %0d installed with top 0x%0h", a.sa, top));
    processed_before = env.sb.processed;
    fresh = sk_between(3, 8);
    for (int i = 0; i < fresh; i++) env.send(clean_packet(a, sk_between(40, 600)));
    old_number = top - WINDOW_BACK;
    env.send(old_number_packet(a, old_number));
    env.send(replay_of(a, 0));
    env.wait_idle();
    if (env.sb.processed - processed_before != fresh + 1)
      sk_log::error($sformatf("wbfault: %0d packets delivered after the install, expected %0d",
                              env.sb.processed - processed_before, fresh + 1));

    // The line writes back normally once installed again
    env.uninstall_one(a.sa);
    env.wait_cycles(200);
    env.check_context(a.sa);
    sk_log::info($sformatf("wbfault: %0d writes raised after a fault in the whole run",
                           env.mem.writes_after_fault));
  endtask
endclass
