// Limit, backpressure, command and fault-burst tests

class sk_stress_tests extends sk_tests;
  localparam bit [15:0] REG_CMD_SPACE = 16'h0038;
  localparam bit [15:0] REG_EVT_LO = 16'h0040;
  localparam bit [15:0] REG_EVT_HI = 16'h0044;
  localparam bit [15:0] REG_EVT_POP = 16'h0048;
  localparam bit [15:0] REG_EVT_COUNT = 16'h004C;
  localparam bit [15:0] REG_EVT_LOST = 16'h0050;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam longint unsigned TOP32 = 64'h0000_0000_ffff_ffff;
  localparam longint unsigned TOP64 = 64'hffff_ffff_ffff_ffff;
  localparam int EVENT_QUEUE = 64;
  localparam bit [3:0] OP_FETCH_WAIT = 4'h0;

  function new(sk_env env);
    super.new(env);
  endfunction

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "limits": limits();
      "seq_top": seq_top();
      "ordinal_wrap": ordinal_wrap();
      "backpressure": backpressure();
      "cmd_traffic": cmd_traffic();
      "fault_burst": fault_burst();
      default: super.run_test(name, found);
    endcase
  endtask

  function int reason_count(int reason);
    return env.sb.reasons.exists(reason) ? env.sb.reasons[reason] : 0;
  endfunction

  // tkeep violations, oversize input and packets of exactly 9,216 bytes
  task limits();
    sk_sa_ctx list[$];
    sk_packet p;
    int sas[$] = '{60, 61, 62, 63};
    int over_lens[$] = '{9217, 9248, 9249, 12000, 20000};
    int malformed;
    env.start();
    stress(80, 10);
    list.push_back(env.make_sa(60, 1, 1, 0, 0, 1));
    list.push_back(env.make_sa(61, 0, 0, 0, 1, 0));
    list.push_back(env.make_sa(62, 1, 0, 1, 0, 1, 1));
    list.push_back(env.make_sa(63, 1, 1, 1, 1, 0));
    add_and_install(list);

    // Send each violation between good packets of the same and other SAs
    malformed = 0;
    for (int i = 0; i < 45; i++) begin
      env.send(env.gen.random_valid(1500), sas[$urandom_range(3, 0)]);
      env.send(env.gen.tkeep_violation(i % 3, sk_between(20, 1500)), sas[i%4]);
      env.send(env.gen.random_valid(1500), sas[i%4]);
      malformed++;
    end

    // Break tkeep on one-beat packets, once with every byte disabled
    p = env.gen.valid(0, 20);
    p.keep.push_back(32'h0);
    p.kind = "tkeep_zero";
    env.send(p, 60);
    p = env.gen.valid(1, 40);
    env.gen.break_keep(p, 0);
    env.send(p, 61);
    malformed += 2;

    // Break tkeep on a fragment, which must still be malformed
    p = env.gen.fragment(300);
    env.gen.break_keep(p, 1);
    env.send(p, 62);
    malformed++;
    burst(62, 3, 1500);
    env.wait_idle();
    sk_log::info($sformatf("limits: %0d tkeep violations done", malformed));

    // Send packets with no tlast within their first 9,216 bytes
    foreach (over_lens[i]) begin
      p = env.gen.valid(i % 2, over_lens[i]);
      p.kind = "oversize";
      env.send(p, sas[i%4]);
      env.send(env.gen.random_valid(1500), sas[(i+1)%4]);
    end

    // Send packets of exactly 9,216 bytes in every mode
    foreach (sas[i]) begin
      env.send(env.gen.valid(0, 9216), sas[i]);
      env.send(env.gen.valid(1, 9216), sas[i]);
      env.send(env.gen.valid(1, 9215), sas[i]);
      env.send(env.gen.random_valid(600), sas[i]);
    end
    env.wait_idle();

    if (reason_count(8'h01) != malformed)
      sk_log::error($sformatf(
                    "limits: %0d malformed drops, %0d violations sent", reason_count(1), malformed
                    ));
    if (reason_count(8'h02) != over_lens.size())
      sk_log::error($sformatf(
                    "limits: %0d oversize drops, %0d sent", reason_count(2), over_lens.size()));
  endtask

  // Numbers at the top of the 32-bit and 64-bit spaces, from SEQ and from LEASE
  task seq_top();
    sk_sa_ctx list[$];
    sk_sa_ctx c;
    sk_ctx_img_t img;
    int sas[$] = '{70, 71, 72, 73, 74, 75};
    int legal[$] = '{3, 1, 3, 1, 0, 0};
    longint unsigned tops[$] = '{TOP32, TOP32, TOP64, TOP64, TOP64, TOP32};
    int offset;
    env.start();
    stress(85, 10);

    c = env.make_sa(70, 1, 0, 0, 0, 1);
    c.seq = TOP32 - 3;
    list.push_back(c);
    c = env.make_sa(71, 0, 0, 0, 0, 0);
    c.seq = 7;
    c.lease = TOP32 - 1;
    c.state[SK_STB_CHECKED_OUT] = 1;
    list.push_back(c);
    c = env.make_sa(72, 1, 1, 0, 1, 1);
    c.seq = TOP64 - 3;
    list.push_back(c);
    c = env.make_sa(73, 0, 0, 1, 1, 0);
    c.seq = 9;
    c.lease = TOP64 - 1;
    c.state[SK_STB_CHECKED_OUT] = 1;
    list.push_back(c);
    c = env.make_sa(74, 1, 1, 1, 1, 1);
    c.seq = TOP64;
    list.push_back(c);
    c = env.make_sa(75, 0, 0, 0, 0, 1);
    c.seq = TOP32;
    list.push_back(c);
    list.push_back(env.make_sa(76, 1, 0, 0, 0, 0));
    add_and_install(list);

    // Run every SA past its last number beside ordinary traffic
    for (int round = 0; round < 6; round++) begin
      foreach (sas[i]) env.send(env.gen.valid(sk_chance(50), env.gen.random_len(20, 1500)), sas[i]);
      burst(76, 2, 1500);
    end
    env.wait_idle();

    // Check that the last legal number left once, as the last of its SA
    foreach (sas[i]) begin
      if (legal[i] == 0) begin
        if (env.sb.last_seq.exists(sas[i]))
          sk_log::error(
              $sformatf(
              "seq_top: SA %0d sent %0d with no number left", sas[i], env.sb.last_seq[sas[i]]));
      end else if (!env.sb.last_seq.exists(
              sas[i]
          ) || env.sb.last_seq[sas[i]] != tops[i] ||
              env.sb.first_seq[sas[i]] != tops[i] - legal[i] + 1) begin
        sk_log::error($sformatf(
                      "seq_top: SA %0d sent %0d to %0d, expected %0d to %0d",
                      sas[i],
                      env.sb.first_seq.exists(
                          sas[i]
                      ) ? env.sb.first_seq[sas[i]] : 0,
                      env.sb.last_seq.exists(
                          sas[i]
                      ) ? env.sb.last_seq[sas[i]] : 0,
                      tops[i] - legal[i] + 1,
                      tops[i]
                      ));
      end
    end
    if (reason_count(8'h0A) != 6 * 6 - 8)
      sk_log::error($sformatf(
                    "seq_top: %0d overflow drops, expected %0d", reason_count(8'h0A), 6 * 6 - 8));

    // Check the top number and HARD_EXPIRED in host memory after uninstall
    foreach (sas[i]) begin
      env.uninstall_one(sas[i]);
      env.wait_cycles(200);
      env.mem.read_image(sas[i], img);
      offset = skm_ctx_compare(sas[i], img);
      if (offset != -1)
        sk_log::error($sformatf(
                      "seq_top: context %0d byte 0x%03h differs from the model (SEQ %0d LEASE %0d STATE %0d)",
                      sas[i],
                      offset,
                      sk_sa_ctx::get_le(
                          img, SK_CTX_SEQ, 8
                      ),
                      sk_sa_ctx::get_le(
                          img, SK_CTX_LEASE, 8
                      ),
                      img[SK_CTX_STATE]
                      ));
      if (sk_sa_ctx::get_le(img, SK_CTX_SEQ, 8) != tops[i] || img[SK_CTX_STATE][2:0] != 3'b100)
        sk_log::error($sformatf(
                      "seq_top: context %0d holds SEQ %0d STATE %0d",
                      sas[i],
                      sk_sa_ctx::get_le(
                          img, SK_CTX_SEQ, 8
                      ),
                      img[SK_CTX_STATE]
                      ));
    end

    // Install again and check the SA still overflows without a second event
    env.install(sas);
    foreach (sas[i]) burst(sas[i], 2, 600);
    burst(76, 4, 1500);
    env.wait_idle();
  endtask

  // More than 65,536 short packets, so the input ordinal wraps under traffic
  task ordinal_wrap();
    sk_sa_ctx list[$];
    sk_packet p;
    int total;
    int sa;
    if (!$value$plusargs("PACKETS=%d", total)) total = 66000;
    env.start();
    stress(100, 0);
    for (int i = 0; i < 8; i++)
      list.push_back(env.make_sa(80 + i, i >= 6, i == 7, i == 3, i % 2, i % 3 == 0));
    add_and_install(list);
    for (int i = 0; i < total; i++) begin
      sa = 80 + $urandom_range(7, 0);
      if (sk_chance(2)) begin
        p = sk_chance(50) ? env.gen.fragment(sk_between(28, 64)) : env.gen.malformed();
        if (p.len() > 64) p = env.gen.valid(0, 64);
      end else begin
        p = env.gen.valid(sk_chance(50), sk_between(20, 64));
      end
      env.send(p, sa);
      while (env.driver.q.size() > 256) env.wait_cycles(32);
      if (i % 8192 == 8191)
        sk_log::info($sformatf("ordinal_wrap: %0d packets sent, %0d checked", i + 1, env.sb.passed
                     ));
    end
    env.wait_idle();
    if (env.driver.accepted != total || env.driver.accepted <= 65536)
      sk_log::error($sformatf(
                    "ordinal_wrap: %0d packets accepted of %0d", env.driver.accepted, total));
  endtask

  // Random and held output backpressure
  task backpressure();
    sk_sa_ctx list[$];
    sk_sa_ctx c;
    int pcts[$] = '{10, 50, 90};
    int counts[$] = '{60, 200, 300};
    int sa;
    env.start();

    // Five SAs share set 26, so evictions and fetches run under the backpressure
    for (int i = 0; i < 8; i++) begin
      c = env.make_sa(i < 5 ? 90 + 64 * i : 100 + i, 0, 0, 0, 0, 0);
      c.random_mode();
      list.push_back(c);
    end
    add_and_install(list);

    // Drop tready of both output streams at random
    foreach (pcts[k]) begin
      stress(pcts[k], 10);
      for (int i = 0; i < counts[k]; i++) begin
        sa = list[$urandom_range(7, 0)].sa;
        if (sk_chance(8)) env.send(env.gen.malformed(), sa);
        else env.send(env.gen.random_valid(1500), sa);
      end
      env.wait_idle();
      sk_log::info($sformatf(
                   "backpressure: %0d%% ready done, %0d checked, input stalled %0d cycles",
                   pcts[k],
                   env.sb.passed,
                   env.driver.stall_cycles
                   ));
    end

    // Hold both outputs under large and then under small packets
    hold_outputs("large packets", 120, 1400, 1500, list);
    hold_outputs("small packets", 600, 20, 64, list);
  endtask

  task hold_outputs(string what, int count, int min_len, int max_len, sk_sa_ctx list[$]);
    int beats_before;
    int records_before;
    int accepted_before;
    int sa;
    sk_packet p;
    stress(0, 0);
    beats_before = env.pkt_sink.beats;
    records_before = env.rec_sink.records;
    accepted_before = env.driver.accepted;
    for (int i = 0; i < count; i++) begin
      sa = list[$urandom_range(7, 0)].sa;
      p  = env.gen.valid(sk_chance(50), sk_between(min_len, max_len));
      if (i % 50 == 49) p = env.gen.malformed();
      env.send(p, sa);
    end
    env.wait_cycles(10000);

    // Check that nothing left and that the input was held at the end
    if (env.pkt_sink.beats != beats_before || env.rec_sink.records != records_before)
      sk_log::error($sformatf("backpressure: output taken while tready was low (%s)", what));
    if (!env.driver.busy())
      sk_log::error($sformatf("backpressure: all %0d %s accepted with the outputs held", count, what
                    ));
    else if (env.driver.stall_run < 2000)
      sk_log::error($sformatf(
                    "backpressure: s_axis_pkt_tready low for only the last %0d cycles of the hold (%s)",
                    env.driver.stall_run,
                    what
                    ));
    sk_log::info($sformatf(
                 "backpressure: %0d of %0d %s accepted during a 10,000-cycle hold",
                 env.driver.accepted - accepted_before,
                 count,
                 what
                 ));

    // Release the outputs and wait for every disposition
    stress(70, 0);
    env.wait_idle();
    sk_log::info($sformatf(
                 "backpressure: released after the hold with %s, %0d checked", what, env.sb.passed
                 ));
  endtask

  // Install and uninstall commands on other SAs under 100 Gb/s traffic
  task cmd_traffic();
    sk_sa_ctx list[$];
    sk_sa_ctx c;
    int cached_sas[$];
    int fresh_sas[$];
    int busy_sas[$] = '{5, 37};
    int quiet_sas[$];
    bit [3:0] ops[2][$];
    int op_sas[2][$];
    string plan[2];
    int offset;
    int count;
    int idle_count;
    int fresh_count;
    sk_ctx_img_t img;
    longint unsigned t_start[2];
    longint unsigned t_end[2];
    real m;

    // Slow host memory down as in perf_miss, so commands that wait for it take long
    env.mem.set_latency(500, 500, 400, 600);
    env.start();
    stress(100, 0);

    // Set up the 64 traffic SAs of perf and 10 more cached beside them
    for (int sa = 0; sa < 64; sa++) list.push_back(env.make_sa(sa, 1, 1, 0, 0, 1));
    for (int k = 0; k < 10; k++) begin
      c = env.make_sa(64 + k, 0, 0, 0, 0, 0);
      c.random_mode();
      list.push_back(c);
      cached_sas.push_back(64 + k);
    end
    add_and_install(list);
    foreach (list[i]) env.send(env.gen.valid(1, 64), list[i].sa);
    env.wait_idle();

    // Write 10 more SAs to host memory without installing them
    for (int k = 0; k < 10; k++) begin
      c = env.make_sa(200 + 3 * k, 0, 0, 0, 0, 0);
      c.random_mode();
      env.add_sa(c);
      fresh_sas.push_back(200 + 3 * k);
    end

    // Two bursts of 16 commands. Letters are uninstall (U) and install (I) of
    // SA 5 (a) or 37 (b), uninstall of an idle cached SA (c) and install of a
    // new SA (f). W waits for the install before it, sends the SA a packet
    // unless the SA was fetched since, and holds the burst until that fetch
    // is seen, so the uninstall that follows finds the SA fetching. SAs 5 and
    // 37 stay uninstalled between the bursts.
    plan[0] = "UaUbIfUcIaWaUaIbWbUbUcIfUcIfUcIfUcIf";
    plan[1] = "IaWaUaUcIfIbWbUbIfUcIfIaIbUcIfUcIfUc";
    idle_count = 0;
    fresh_count = 0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < plan[b].len(); i += 2) begin
        case (plan[b][i])
          "I": ops[b].push_back(SK_CMD_INSTALL);
          "U": ops[b].push_back(SK_CMD_UNINSTALL);
          default: ops[b].push_back(OP_FETCH_WAIT);
        endcase
        case (plan[b][i+1])
          "a": op_sas[b].push_back(busy_sas[0]);
          "b": op_sas[b].push_back(busy_sas[1]);
          "c": op_sas[b].push_back(cached_sas[idle_count++]);
          default: op_sas[b].push_back(fresh_sas[fresh_count++]);
        endcase
      end
    end
    foreach (busy_sas[i]) void'(env.sb.open_window(busy_sas[i]));

    // Send every sixteenth packet to SA 5 or 37, few enough that their drops
    // leave the input faster than the output
    env.sb.keep_done = 1;
    env.sb.done_q.delete();
    for (int sa = 0; sa < 64; sa++) begin
      if (sa != busy_sas[0] && sa != busy_sas[1]) quiet_sas.push_back(sa);
    end
    count = 0;
    for (int i = 0; i < 960; i++) begin
      if (i % 16 == 1) begin
        env.send(env.gen.valid(1, 1500), busy_sas[(i/16)%2]);
      end else begin
        env.send(env.gen.valid(1, 1500), quiet_sas[count%quiet_sas.size()]);
        count++;
      end
    end

    // Wait for full rate, then issue each burst
    while (env.sb.processed < 64 + list.size()) env.wait_cycles(8);
    for (int b = 0; b < 2; b++) begin
      if (b == 1) env.wait_cycles(6000);
      t_start[b] = env.cycle;
      issue_commands(ops[b], op_sas[b]);
      t_end[b] = env.cycle;
      sk_log::info($sformatf(
                   "cmd_traffic: burst %0d of %0d commands from cycle %0d to %0d",
                   b,
                   ops[b].size(),
                   t_start[b],
                   t_end[b]
                   ));
    end
    if (env.driver.q.size() < 64)
      sk_log::error("cmd_traffic: the stream ran dry before the last burst ended");
    env.wait_idle();
    env.sb.keep_done = 0;

    // Measure the traffic SAs that no command touched
    for (int b = 0; b < 3; b++) begin
      if (b < 2) measure(t_start[b], t_end[b], busy_sas, m, count);
      else measure(0, 0, busy_sas, m, count);
      $display("perf: N=1500 %s M=%0.2f Rb=%0.1f Gb/s over %0d packets target >= 100 Gb/s %s",
               b < 2 ? $sformatf("command burst %0d", b) : "whole stream", m, rate(1500, m), count,
               (count > 0 && rate(1500, m) >= 100.0) ? "PASS" : "FAIL");
      if ((count == 0 || rate(1500, m) < 100.0) && b < 2)
        sk_log::error($sformatf("cmd_traffic: traffic SAs below 100 Gb/s during burst %0d", b));
      if ((count == 0 || rate(1500, m) < 100.0) && b == 2)
        sk_log::error("cmd_traffic: traffic SAs below 100 Gb/s over the stream");
    end
    foreach (busy_sas[i]) begin
      sk_cmd_window w = env.sb.windows[busy_sas[i]];
      sk_log::info($sformatf(
                   "cmd_traffic: SA %0d under command, %0d processed and %0d dropped",
                   busy_sas[i],
                   w.processed,
                   w.dropped
                   ));
      if (w.dropped == 0)
        sk_log::error($sformatf("cmd_traffic: SA %0d saw no packet while uninstalled", busy_sas[i]
                      ));
      env.sb.close_window(busy_sas[i]);
    end

    // Check host memory of the uninstalled SAs and send them a packet each
    foreach (cached_sas[i]) begin
      env.mem.read_image(cached_sas[i], img);
      offset = skm_ctx_compare(cached_sas[i], img);
      if (offset != -1)
        sk_log::error(
            $sformatf(
            "cmd_traffic: context %0d byte 0x%03h differs from the model", cached_sas[i], offset));
      env.send(env.gen.random_valid(600), cached_sas[i]);
    end

    // Send traffic to the new SAs and the SAs under command
    foreach (fresh_sas[i]) burst(fresh_sas[i], 2, 1500);
    foreach (busy_sas[i]) burst(busy_sas[i], 2, 1500);
    env.wait_idle();
  endtask

  function int fetch_count(int sa);
    return env.mem.reads_of.exists(sa) ? env.mem.reads_of[sa] : 0;
  endfunction

  // Push commands back to back as the queue takes them and read their events
  task issue_commands(bit [3:0] ops[$], int op_sas[$]);
    sk_window_cmd wcmd[int];
    int index_of[int];
    int next;
    int posted;
    int done;
    int total;
    int last_done;
    int fetches[int];
    int seen;
    bit waiting;
    bit [31:0] space;
    bit [31:0] count;
    bit [63:0] ev;
    bit got;
    longint unsigned limit;
    int index;
    sk_packet p;
    next = 0;
    posted = 0;
    done = 0;
    last_done = -1;
    waiting = 0;
    total = 0;
    foreach (ops[i]) if (ops[i] != OP_FETCH_WAIT) total++;
    limit = env.cycle + 100000;
    while (done < total) begin
      if (next < ops.size()) begin
        env.reg_read(REG_CMD_SPACE, space);
        while (next < ops.size()) begin

          // Wait for an empty queue and a fetch since the install, sending a packet if none came
          if (ops[next] == OP_FETCH_WAIT) begin
            seen = fetch_count(op_sas[next]);
            if (done < posted) break;
            if (!waiting && seen == fetches[op_sas[next]]) begin
              p = env.gen.valid(1, 1500);
              p.sa = op_sas[next];
              env.driver.q.push_front(p);
              waiting = 1;
            end
            if (seen == fetches[op_sas[next]]) break;
            waiting = 0;
            next++;
            continue;
          end

          if (space == 0) break;
          if (ops[next] == SK_CMD_INSTALL) fetches[op_sas[next]] = fetch_count(op_sas[next]);
          if (env.sb.windows.exists(op_sas[next]))
            wcmd[next] = env.sb.windows[op_sas[next]].add(ops[next] == SK_CMD_INSTALL, env.cycle);
          env.post_command(ops[next], op_sas[next]);
          index_of[int'(env.tag)] = next;
          next++;
          posted++;
          space--;
        end
      end

      // Read every queued event and note when each command finished
      env.reg_read(REG_EVT_COUNT, count);
      while (count > 0) begin
        env.pop_event(ev, got);
        count--;
        if (!got || ev[63:56] != SK_EVT_CMD_DONE || !index_of.exists(int'(ev[39:32]))) continue;
        index = index_of[int'(ev[39:32])];
        if (index <= last_done)
          sk_log::error($sformatf("commands: command %0d done after command %0d", index, last_done
                        ));
        last_done = index;
        done++;
        if (wcmd.exists(index)) wcmd[index].done = env.cycle;
        else if (ops[index] == SK_CMD_UNINSTALL) skm_uninstall(op_sas[index]);
        else skm_install(op_sas[index]);
      end
      if (env.cycle > limit) begin
        sk_log::error($sformatf("commands: %0d of %0d done after 100,000 cycles", done, total));
        return;
      end
      env.wait_cycles(4);
    end
  endtask

  // Cycles per packet of the processed traffic SAs outside skip, over the
  // packets whose output overlaps [from, to] (all when to is 0). Output cycles
  // of processed packets of the skipped SAs inside that span do not count.
  function void measure(longint unsigned from, longint unsigned to, int skip[$], output real m,
                        output int count);
    longint unsigned first;
    longint unsigned last;
    longint unsigned others;
    sk_expect e;
    bit skipped[int];
    first  = 0;
    last   = 0;
    count  = 0;
    others = 0;
    foreach (skip[k]) skipped[skip[k]] = 1;
    foreach (env.sb.done_q[i]) begin
      e = env.sb.done_q[i];
      if (skipped.exists(e.sa) || e.sa >= 64 || e.status != 1 || e.pkt.len() != 1500) continue;
      if (to != 0 && (e.out_last < from || e.out_first > to)) continue;
      if (first == 0 || e.out_first < first) first = e.out_first;
      if (e.out_last > last) last = e.out_last;
      count++;
    end
    foreach (env.sb.done_q[i]) begin
      e = env.sb.done_q[i];
      if (!skipped.exists(e.sa) || e.status != 1 || e.out_first < first || e.out_last > last)
        continue;
      others += e.out_last - e.out_first + 1;
    end
    m = (count == 0) ? 0.0 : real'(last - first + 1 - others) / count;
  endfunction

  // Fault 32 SAs in one burst beside traffic of healthy SAs, first into an
  // empty event queue, then into one already holding 48 events
  task fault_burst();
    sk_sa_ctx list[$];
    sk_sa_ctx c;
    int first_set[$];
    int second_set[$];
    int healthy[$];
    env.start();
    stress(100, 0);
    for (int k = 0; k < 32; k++) begin
      first_set.push_back(300 + 3 * k);
      second_set.push_back(1300 + 5 * k);
    end
    foreach (first_set[k]) begin
      c = env.make_sa(first_set[k], 0, 0, 0, 0, 0);
      c.random_mode();
      list.push_back(c);
      c = env.make_sa(second_set[k], 0, 0, 0, 0, 0);
      c.random_mode();
      list.push_back(c);
    end
    for (int k = 0; k < 16; k++) begin
      list.push_back(env.make_sa(k, 1, 1, 0, 0, 1));
      healthy.push_back(k);
    end
    add_and_install(list);
    foreach (healthy[k]) env.send(env.gen.valid(1, 64), healthy[k]);
    env.wait_idle();
    fault_round(first_set, healthy, 0, 0);
    fault_round(second_set, healthy, 48, 1);
  endtask

  // Half the SAs fail their lease write instead of their fetch when writes is set
  task fault_round(int sas[$], int healthy[$], int backlog, bit writes);
    bit [31:0] space;
    bit [31:0] count;
    bit [31:0] lost;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [63:0] ev;
    bit seen[int];
    bit member[int];
    int faults_read;
    int posted;
    int want_lost;

    // Fill the event queue with command completions
    posted = 0;
    while (posted < backlog) begin
      env.reg_read(REG_CMD_SPACE, space);
      for (int i = 0; i < space && posted < backlog; i++) begin
        env.post_command(4'hf, 4000 + posted, 8'h01);
        posted++;
      end
    end
    if (backlog > 0) begin
      env.wait_cycles(200);
      env.reg_expect(REG_EVT_COUNT, backlog, "EVT_COUNT before the faults");
    end

    // Arm one error per SA and send two packets each between 1,500-byte
    // packets of healthy SAs, without reading events
    foreach (sas[i]) begin
      member[sas[i]] = 1;
      env.mem.add_fault(writes && i % 4 >= 2, sas[i],
                        (i % 2) ? SK_AXI_RESP_SLVERR : SK_AXI_RESP_DECERR);
      skm_fault(sas[i]);
    end
    foreach (sas[i]) begin
      repeat (2) env.send(env.gen.valid(sk_chance(50), sk_between(40, 300)), sas[i]);
      repeat (2) env.send(env.gen.valid(1, 1500), healthy[$urandom_range(healthy.size()-1, 0)]);
    end
    env.wait_idle();
    env.wait_cycles(200);
    if (env.mem.faults_left() != 0)
      sk_log::error($sformatf("fault_burst: %0d errors never used", env.mem.faults_left()));

    // Count fault events read and lost
    want_lost = backlog + sas.size() > EVENT_QUEUE ? backlog + sas.size() - EVENT_QUEUE : 0;
    env.reg_read(REG_EVT_LOST, lost);
    env.reg_read(REG_EVT_COUNT, count);
    sk_log::info($sformatf(
                 "fault_burst: %0d events queued and %0d lost after %0d faults on %0d queued",
                 count,
                 lost,
                 sas.size(),
                 backlog
                 ));
    faults_read = 0;
    while (count > 0) begin
      env.reg_read(REG_EVT_LO, lo);
      env.reg_read(REG_EVT_HI, hi);
      env.reg_write(REG_EVT_POP, 32'h0);
      count--;
      ev = {hi, lo};
      if (ev[63:56] == SK_EVT_CMD_DONE) begin
        if (!env.sb.take_event(ev)) sk_log::error($sformatf("event 0x%016h was not expected", ev));
      end else if (ev[63:56] == SK_EVT_SA_FAULT && ev[39:0] == 0 && member.exists(
              int'(ev[51:40])
          ) && !seen.exists(
              int'(ev[51:40])
          )) begin
        seen[int'(ev[51:40])] = 1;
        faults_read++;
      end else begin
        sk_log::error($sformatf("event 0x%016h was not expected", ev));
      end
    end
    if (faults_read + lost != sas.size())
      sk_log::error($sformatf(
                    "fault_burst: %0d fault events read and %0d lost, %0d SAs faulted",
                    faults_read,
                    lost,
                    sas.size()
                    ));
    if (lost != want_lost)
      sk_log::error($sformatf(
                    "fault_burst: EVT_LOST %0d, the queue overflows by %0d", lost, want_lost));
    env.reg_write(REG_EVT_LOST, 32'h0);
    env.reg_write(REG_IRQ_STATUS, 32'h2);

    // Check that each SA stays faulted
    foreach (sas[i]) env.send(env.gen.valid(sk_chance(50), sk_between(40, 300)), sas[i]);
    env.wait_idle();
  endtask
endclass
