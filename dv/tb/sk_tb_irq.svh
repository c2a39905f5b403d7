// Egress interrupt latency test

class sk_irq_tests extends sk_tests;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam bit [15:0] REG_IRQ_MASK = 16'h0024;
  localparam bit [15:0] REG_CMD_SPACE = 16'h0038;
  localparam bit [15:0] REG_EVT_LO = 16'h0040;
  localparam bit [15:0] REG_EVT_HI = 16'h0044;
  localparam bit [15:0] REG_EVT_POP = 16'h0048;
  localparam bit [15:0] REG_EVT_COUNT = 16'h004C;
  localparam bit [15:0] REG_EVT_LOST = 16'h0050;
  localparam bit [3:0] OP_UNSUPPORTED = 4'd7;
  localparam int QUEUE_DEPTH = 64;
  localparam int EXTRA_EVENTS = 3;
  localparam int FETCH_SA = 40;
  localparam int WRITE_SA = 41;
  localparam int RISE_LIMIT = 3000;

  // Expected level of irq, sampled between edges every cycle
  longint unsigned cycle;
  bit level;
  int mismatches;
  int sampled;
  int transitions;

  // A write armed to switch the level, and the handshakes of the write on the bus
  bit armed;
  bit armed_level;
  bit aw_seen;
  bit w_seen;
  bit b_seen;
  longint unsigned aw_at;
  longint unsigned w_at;
  longint unsigned switch_at;
  string armed_what;

  // One rise allowed at a cycle that the ports do not show
  bit free_rise;
  longint unsigned rise_at;
  longint unsigned error_at;

  // Register state known to the test
  bit [1:0] mask;
  bit overflow;
  int queued;

  function new(sk_env env);
    super.new(env);
  endfunction

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "irq_latency": irq_latency();
      default: found = 0;
    endcase
  endtask

  task watch_irq();
    fork
      forever begin
        @(negedge env.ctl.clk);
        cycle++;
        sample_irq();
      end
    join_none
  endtask

  function void sample_irq();
    longint unsigned later;
    sampled++;

    // Write handshakes of the armed write
    if (armed && env.ctl.rst_n) begin
      if (!aw_seen && env.axil_vif.awvalid && env.axil_vif.awready) begin
        aw_seen = 1;
        aw_at   = cycle;
      end
      if (!w_seen && env.axil_vif.wvalid && env.axil_vif.wready) begin
        w_seen = 1;
        w_at   = cycle;
      end
      if (aw_seen && w_seen && switch_at == 0) begin
        // The handshake completes at the edge after this sample, BVALID follows at the next edge
        // and irq at the one after
        later = aw_at > w_at ? aw_at : w_at;
        switch_at = later + 3;
      end
      if (aw_seen && w_seen && !b_seen && env.axil_vif.bvalid) begin
        b_seen = 1;
        if (cycle + 1 != switch_at)
          sk_log::error($sformatf(
                        "irq: BVALID of the %s write first high at cycle %0d, %0d cycles after the later handshake",
                        armed_what, cycle, cycle + 3 - switch_at));
      end
      if (switch_at != 0 && cycle >= switch_at) begin
        if (level != armed_level) transitions++;
        level = armed_level;
        armed = 0;
      end
    end

    // A rise that the test allows without knowing its cycle
    if (free_rise && !level && env.ctl.irq === 1'b1) begin
      level = 1;
      free_rise = 0;
      rise_at = cycle;
      transitions++;
    end

    if (env.ctl.irq !== level) begin
      mismatches++;
      sk_log::error($sformatf(
                    "irq: %b at cycle %0d, expected %b%s",
                    env.ctl.irq,
                    cycle,
                    level,
                    armed && switch_at != 0 ?
                        $sformatf(" (%s write, later handshake at cycle %0d, switch due at cycle %0d)",
                                  armed_what, switch_at - 3, switch_at) : ""
                    ));
    end

    // Error responses that raise a fault event
    if (env.ctl.rst_n && error_at == 0 &&
        ((env.axi.rvalid && env.axi.rready && env.axi.rresp != SK_AXI_RESP_OKAY) ||
         (env.axi.bvalid && env.axi.bready && env.axi.bresp != SK_AXI_RESP_OKAY)))
      error_at = cycle;
  endfunction

  function bit expected_level();
    return (queued > 0 && mask[0]) || (overflow && mask[1]);
  endfunction

  // Write a register whose write switches irq to the level that follows from the test's state
  task switching_write(bit [15:0] addr, bit [31:0] data, string what);
    armed_what = what;
    aw_seen = 0;
    w_seen = 0;
    b_seen = 0;
    switch_at = 0;
    armed_level = expected_level();
    armed = 1;
    env.reg_write(addr, data);
    env.wait_cycles(3);
    if (armed) sk_log::error($sformatf("irq: the %s write never switched the level", what));
    armed = 0;
    env.wait_cycles(sk_between(4, 20));
  endtask

  task set_mask(bit [1:0] value);
    mask = value;
    switching_write(REG_IRQ_MASK, {30'd0, value}, $sformatf("IRQ_MASK = %0d", value));
  endtask

  task clear_overflow();
    overflow = 0;
    switching_write(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS.OVERFLOW clear");
  endtask

  // Pop the oldest event with an exact irq check on the pop
  task pop_checked();
    bit [31:0] lo;
    bit [31:0] hi;
    env.reg_read(REG_EVT_LO, lo);
    env.reg_read(REG_EVT_HI, hi);
    queued--;
    switching_write(REG_EVT_POP, 32'h0, $sformatf("EVT_POP leaving %0d", queued));
    env.events_seen++;
    if (!env.sb.take_event({hi, lo}))
      sk_log::error($sformatf("event 0x%016h was not expected", {hi, lo}));
  endtask

  task wait_count(int want, string what);
    bit [31:0] data;
    longint unsigned limit;
    limit = env.cycle + RISE_LIMIT;
    do begin
      env.reg_read(REG_EVT_COUNT, data);
      if (data == want) return;
      env.wait_cycles(8);
    end while (env.cycle < limit);
    sk_log::error($sformatf("irq: EVT_COUNT %0d after %s, expected %0d", data, what, want));
  endtask

  // Queue command completions of an unsupported op, the last lost ones dropped from the expectations
  task fill_queue(int count);
    bit [31:0] space;
    int posted;
    int lost;
    posted = 0;
    while (posted < count) begin
      env.reg_read(REG_CMD_SPACE, space);
      if (space == 0) continue;
      env.post_command(OP_UNSUPPORTED, 300 + posted, 8'h01);
      posted++;
    end
    lost = queued + count - QUEUE_DEPTH;
    if (lost < 0) lost = 0;
    queued += count - lost;
    repeat (lost) void'(env.sb.exp_events.pop_back());
  endtask

  // An SA fault raised by an AXI error while EVENT is enabled and the queue is empty
  task traffic_fault(int sa, bit write, bit [1:0] resp);
    longint unsigned limit;
    error_at = 0;
    rise_at = 0;
    env.mem.add_fault(write, sa, resp);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(sa), 40'h0});
    skm_fault(sa);
    free_rise = 1;
    burst(sa, 2, 200);
    env.wait_idle();
    limit = env.cycle + RISE_LIMIT;
    while (rise_at == 0 && env.cycle < limit) env.wait_cycles(4);
    free_rise = 0;
    queued++;
    if (rise_at == 0) begin
      sk_log::error($sformatf("irq: no rise within %0d cycles of the fault of SA %0d", RISE_LIMIT, sa));
    end else begin
      sk_log::info($sformatf("irq: fault of SA %0d, error response at cycle %0d, irq rose at cycle %0d",
                             sa, error_at, rise_at));
      if (error_at == 0 || rise_at < error_at + 2)
        sk_log::error($sformatf(
                      "irq: rose at cycle %0d, before the second edge after the error response at cycle %0d",
                      rise_at, error_at));
    end
    wait_count(1, "the fault");
    pop_checked();
  endtask

  task irq_latency();
    sk_sa_ctx list[$];
    watch_irq();
    env.start();
    list.push_back(env.make_sa(FETCH_SA, 1, 0, 0, 0, 0));
    list.push_back(env.make_sa(WRITE_SA, 0, 0, 0, 1, 1));
    add_and_install(list);
    env.reg_expect(REG_IRQ_MASK, 32'h0, "IRQ_MASK");

    // Mask writes with one event queued
    sk_log::info("irq: mask writes with one event queued");
    env.post_command(OP_UNSUPPORTED, 7, 8'h01);
    queued = 1;
    wait_count(1, "one command");
    env.wait_cycles(40);
    set_mask(2'd1);
    set_mask(2'd0);
    set_mask(2'd3);
    set_mask(2'd2);
    set_mask(2'd1);

    // A second event while irq is high, then pops down to empty
    sk_log::info("irq: pops with EVENT enabled");
    env.post_command(OP_UNSUPPORTED, 8, 8'h01);
    wait_count(2, "a second command");
    queued = 2;
    pop_checked();
    pop_checked();
    env.reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the pops");

    // Events raised by traffic
    sk_log::info("irq: SA faults from AXI errors");
    traffic_fault(FETCH_SA, 0, SK_AXI_RESP_SLVERR);
    traffic_fault(WRITE_SA, 1, SK_AXI_RESP_DECERR);

    // Overflow with irq masked, then the mask and the clear
    sk_log::info("irq: overflow with irq masked");
    set_mask(2'd0);
    fill_queue(QUEUE_DEPTH + EXTRA_EVENTS);
    wait_count(QUEUE_DEPTH, "filling the queue");
    env.wait_cycles(40);
    overflow = 1;
    env.reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after the overflow");
    env.reg_expect(REG_EVT_LOST, EXTRA_EVENTS, "EVT_LOST");
    set_mask(2'd2);
    set_mask(2'd0);
    set_mask(2'd3);
    set_mask(2'd2);
    clear_overflow();
    env.reg_write(REG_EVT_LOST, 32'h0);

    // Drain with EVENT enabled, the last pop dropping irq
    sk_log::info("irq: drain with EVENT enabled");
    set_mask(2'd1);
    while (queued > 0) pop_checked();

    // Overflow while OVERFLOW is enabled, at a cycle the ports do not show
    sk_log::info("irq: overflow with OVERFLOW enabled");
    set_mask(2'd2);
    rise_at = 0;
    free_rise = 1;
    fill_queue(QUEUE_DEPTH + 1);
    wait_count(QUEUE_DEPTH, "filling the queue again");
    env.wait_cycles(40);
    free_rise = 0;
    overflow = 1;
    if (rise_at == 0) sk_log::error("irq: no rise for OVERFLOW");
    clear_overflow();
    set_mask(2'd0);
    env.drain_events();
    queued = 0;
    env.reg_write(REG_EVT_LOST, 32'h0);
    env.wait_cycles(20);
    sk_log::info($sformatf("irq: %0d cycles sampled, %0d level changes, %0d mismatches", sampled,
                           transitions, mismatches));
  endtask
endclass
