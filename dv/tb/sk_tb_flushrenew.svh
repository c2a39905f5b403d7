// Egress flush write refused during renewals

class sk_flushrenew_tests extends sk_tests;
  localparam int FLUSH_SA = 93;
  localparam longint unsigned START = 64'hffff_ffff_ffff_ffff - 64'd20911;
  localparam longint unsigned TOP = 64'hffff_ffff_ffff_ffff;
  localparam int STREAM = 120;
  localparam int SPACING_MIN = 0;
  localparam int SPACING_MAX = 360;
  localparam int HOLD = 300;

  // Flush under way in the current stream
  bit flush_open;
  longint unsigned flush_cmd_cycle;
  bit flush_refused;
  longint unsigned flush_aw_cycle;
  longint unsigned renewal_aw_cycle;
  int writes;
  int refused_writes;
  int flush_status;
  bit [7:0] flush_tag;
  bit flush_done;
  longint unsigned hold_until;
  bit later_released;
  bit released_before_done;
  int fault_events;

  function new(sk_env env);
    super.new(env);
  endfunction

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "flush_renew": flush_renew();
      default: found = 0;
    endcase
  endtask

  // Answer the SA's held writes once their response is due. The first write
  // after the flush command that has a later write behind it is refused. The
  // write behind it is held until the flush completes, so a completion seen
  // while it is held shows that the refused write was the flush write.
  task answer_writes();
    fork
      forever begin
        @(negedge env.ctl.clk);
        if (env.ctl.rst_n) answer_head();
      end
    join_none
  endtask

  function void answer_head();
    sk_wr_burst w;
    bit later;
    if (env.mem.b_q.size() == 0) return;
    w = env.mem.b_q[0];
    if (!w.held || w.due > env.cycle) return;
    if (flush_refused && !later_released) begin
      if (!flush_done && env.cycle < hold_until) return;
      later_released = 1;
      released_before_done = !flush_done;
    end
    later = env.mem.b_q.size() > 1 || env.mem.aw_q.size() > 0 || env.axi.awvalid;
    writes++;
    if (flush_open && !flush_refused && w.aw_cycle > flush_cmd_cycle && later) begin
      flush_refused = 1;
      flush_aw_cycle = w.aw_cycle;
      renewal_aw_cycle = env.mem.b_q.size() > 1 ? env.mem.b_q[1].aw_cycle :
          env.mem.aw_q.size() > 0 ? env.mem.aw_q[0].aw_cycle : env.cycle;
      refused_writes++;
      hold_until = env.cycle + HOLD;
      env.mem.settle(w, SK_AXI_RESP_DECERR);
    end else begin
      env.mem.settle(w, SK_AXI_RESP_OKAY);
    end
  endfunction

  // Read one event, taking the flush completion and the SA's faults apart
  task poll_event(output bit got);
    bit [31:0] count;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [63:0] ev;
    env.reg_read(16'h004C, count);
    got = 0;
    if (count == 0) return;
    env.reg_read(16'h0040, lo);
    env.reg_read(16'h0044, hi);
    env.reg_write(16'h0048, 32'h0);
    ev = {hi, lo};
    got = 1;
    env.events_seen++;
    if (!flush_done && ev[63:56] == SK_EVT_CMD_DONE && ev[51:40] == FLUSH_SA &&
        ev[39:32] == flush_tag && ev[3:0] == SK_CMD_FLUSH) begin
      flush_done = 1;
      flush_status = int'(ev[31:24]);
    end else if (ev[63:56] == SK_EVT_SA_FAULT && ev[51:40] == FLUSH_SA) begin
      fault_events++;
    end else if (!env.sb.take_event(ev)) begin
      sk_log::error($sformatf("event 0x%016h was not expected", ev));
    end
  endtask

  // Pop events until every expected one has been read
  task wait_expected(int timeout);
    bit [63:0] ev;
    bit got;
    longint unsigned limit;
    limit = env.cycle + timeout;
    while (env.sb.exp_events.size() > 0) begin
      env.pop_event(ev, got);
      if (!got) begin
        if (env.cycle > limit) begin
          foreach (env.sb.exp_events[i])
            sk_log::error($sformatf("flush_renew: event 0x%016h not raised within %0d cycles",
                                    env.sb.exp_events[i], timeout));
          env.sb.exp_events.delete();
          return;
        end
        env.wait_cycles(8);
      end
    end
  endtask

  function bit same_image(ref sk_ctx_img_t a, ref sk_ctx_img_t b, output int at);
    at = -1;
    for (int i = 0; i < 512; i++) begin
      if (a[i] != b[i]) begin
        at = i;
        return 0;
      end
    end
    return 1;
  endfunction

  // Streams of one SA near the top of its numbers, each with a flush whose write is refused
  task flush_renew();
    sk_sa_ctx c;
    sk_ctx_img_t held;
    sk_ctx_img_t after;
    int streams;
    int spacing;
    int sent;
    int len;
    int at;
    int refused;
    int okay;
    int followed_renewal;
    int followed_write_back;
    int late_before;
    int late_renewal;
    int late_write_back;
    int overflow_before;
    int base_accepted;
    longint unsigned stream_in;
    int renewal_refused;
    string order_note;
    longint unsigned limit;
    bit got;
    longint unsigned seq;
    longint unsigned lease;
    bit [31:0] state;
    if (!$value$plusargs("STREAMS=%d", streams)) streams = 64;
    env.mem.set_latency(20, 60, 20, 60);
    env.start();
    stress(100, 0);
    env.mem.hold_writes_of[FLUSH_SA] = 1;
    answer_writes();
    sk_log::info($sformatf("flush_renew: %0d streams of %0d packets on SA %0d from S = 2^64 - 20,912",
                           streams, STREAM, FLUSH_SA));

    for (int s = 0; s < streams; s++) begin
      // Write a fresh context near the top and send one packet
      c = env.make_sa(FLUSH_SA, 1, s % 2, 0, 1, (s / 2) % 2);
      c.seq = START;
      c.state[SK_STB_CHECKED_OUT] = 0;
      env.add_sa(c);
      env.install_one(FLUSH_SA);
      env.send(env.gen.valid(0, env.gen.random_len(20, 59)), FLUSH_SA);
      env.wait_idle();

      // Stream back to back and write the flush some cycles in
      flush_open = 0;
      flush_refused = 0;
      flush_done = 0;
      flush_status = -1;
      later_released = 0;
      released_before_done = 0;
      fault_events = 0;
      late_before = env.mem.watch.violations;
      void'(env.sb.open_window(FLUSH_SA));
      env.sb.windows[FLUSH_SA].fault_on_drop = 1;
      base_accepted = env.driver.accepted;
      for (int i = 0; i < STREAM; i++)
        env.send(env.gen.valid(0, env.gen.random_len(20, 59)), FLUSH_SA);
      spacing = sk_between(SPACING_MIN, SPACING_MAX);
      while (env.driver.accepted == base_accepted) env.wait_cycles(1);
      stream_in = env.cycle;
      env.wait_cycles(spacing);
      env.tag++;
      flush_tag = env.tag;
      flush_cmd_cycle = env.cycle;
      flush_open = 1;
      env.reg_write(16'h0030, {SK_CMD_FLUSH, flush_tag, 8'h00, 12'(FLUSH_SA)});

      // Read events while the write behind a refused one is held
      limit = env.cycle + 4000;
      while (!flush_done && env.cycle < limit) begin
        poll_event(got);
        if (!got) env.wait_cycles(8);
      end
      env.wait_idle();
      env.wait_cycles(100);
      flush_open = 0;
      do poll_event(got); while (got);
      env.sb.close_window(FLUSH_SA);

      // A refused flush write faults the SA once and completes with 0x04
      if (!flush_done) sk_log::error($sformatf("flush_renew: stream %0d, the flush never completed", s));
      if (fault_events != (flush_refused ? 1 : 0))
        sk_log::error($sformatf("flush_renew: stream %0d, %0d SA-fault events for %0d refused writes",
                                s, fault_events, flush_refused));
      if (!flush_refused) begin
        okay++;
        if (flush_status != 0)
          sk_log::error($sformatf("flush_renew: stream %0d, flush with no refused write completed with 0x%02h",
                                  s, flush_status));
        sk_log::info($sformatf(
                     "flush_renew: stream %0d, flush %0d cycles after the first packet at cycle %0d, its write answered OKAY with no write behind it, status 0x%02h",
                     s, spacing, stream_in, flush_status));
        continue;
      end
      if (!released_before_done) begin
        refused++;
        if (flush_status != 8'h04)
          sk_log::error($sformatf(
                        "flush_renew: stream %0d, the flush completed with 0x%02h while the write behind its refused write was held",
                        s, flush_status));
      end else begin
        renewal_refused++;
        if (flush_status != 8'h00 && flush_status != 8'h04)
          sk_log::error($sformatf("flush_renew: stream %0d, flush completed with 0x%02h", s,
                                  flush_status));
      end
      skm_fault(FLUSH_SA);
      order_note = released_before_done ? "flush done only after it was answered" :
          "flush done while it was held";

      // Host memory must stay as the last write before the error left it
      late_renewal = env.mem.watch.violations - late_before;
      env.mem.read_image(FLUSH_SA, held);
      env.uninstall_one(FLUSH_SA);
      env.wait_cycles(50);
      late_write_back = env.mem.watch.violations - late_before - late_renewal;
      if (late_renewal > 0) followed_renewal++;
      if (late_write_back > 0) followed_write_back++;
      env.mem.read_image(FLUSH_SA, after);
      if (!same_image(held, after, at))
        sk_log::error($sformatf(
                      "flush_renew: stream %0d, the uninstall changed host memory of SA %0d at byte 0x%03h",
                      s, FLUSH_SA, at));
      seq = sk_sa_ctx::get_le(held, SK_CTX_SEQ, 8);
      lease = sk_sa_ctx::get_le(held, SK_CTX_LEASE, 8);
      state = 32'(sk_sa_ctx::get_le(held, SK_CTX_STATE, 4));
      if (lease != TOP || !state[SK_STB_CHECKED_OUT])
        sk_log::error($sformatf(
                      "flush_renew: stream %0d, host memory holds LEASE 0x%0h CHECKED_OUT %0d after the refused flush",
                      s, lease, state[SK_STB_CHECKED_OUT]));
      sk_log::info($sformatf(
                   "flush_renew: stream %0d, flush %0d cycles after the first packet at cycle %0d, write at cycle %0d refused at cycle %0d, next write raised at cycle %0d, %s, flush status 0x%02h, %0d writes after it before the uninstall and %0d at it, host SEQ S + %0d",
                   s,
                   spacing,
                   stream_in,
                   flush_aw_cycle,
                   env.mem.watch.last_fail(FLUSH_SA),
                   renewal_aw_cycle,
                   order_note,
                   flush_status,
                   late_renewal,
                   late_write_back,
                   seq - START));

      // Install again: with LEASE at 2^64 - 1 no number is left above it
      skm_ctx_sync(FLUSH_SA, held);
      env.sb.ctx[FLUSH_SA].from_image(held);
      env.sb.forget_order(FLUSH_SA);
      overflow_before = env.sb.reasons.exists(8'h0A) ? env.sb.reasons[8'h0A] : 0;
      env.install_one(FLUSH_SA);
      env.send(env.gen.valid(0, env.gen.random_len(20, 59)), FLUSH_SA);
      env.wait_idle();
      wait_expected(1500);
      if ((env.sb.reasons.exists(8'h0A) ? env.sb.reasons[8'h0A] : 0) != overflow_before + 1)
        sk_log::error($sformatf(
                      "flush_renew: stream %0d, the packet after the new install was not dropped for overflow",
                      s));
    end

    sk_log::info($sformatf(
                 "flush_renew: %0d streams, %0d flush writes refused, %0d renewal writes refused ahead of the flush write, %0d followed by a write before the uninstall, %0d by a write at the uninstall, %0d flushes answered OKAY, %0d writes answered",
                 streams, refused, renewal_refused, followed_renewal, followed_write_back, okay,
                 writes));
    if (refused < streams / 4)
      sk_log::error($sformatf(
                    "flush_renew: only %0d of %0d flush writes were refused with a renewal behind them",
                    refused, streams));
  endtask
endclass
