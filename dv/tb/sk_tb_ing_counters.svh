// Counter, register, first-access and queue tests of the ingress build

class sk_ing_counter_tests extends sk_ing_tests;
  localparam int BUILD = 1;
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_CTRL = 16'h0004;
  localparam bit [15:0] REG_STATUS = 16'h0008;
  localparam bit [15:0] REG_CTX_BASE_LO = 16'h0010;
  localparam bit [15:0] REG_CTX_BASE_HI = 16'h0014;
  localparam bit [15:0] REG_UDP_PORT = 16'h0018;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam bit [15:0] REG_IRQ_MASK = 16'h0024;
  localparam bit [15:0] REG_CMD_WORD = 16'h0030;
  localparam bit [15:0] REG_CMD_ARG = 16'h0034;
  localparam bit [15:0] REG_CMD_SPACE = 16'h0038;
  localparam bit [15:0] REG_EVT_LO = 16'h0040;
  localparam bit [15:0] REG_EVT_HI = 16'h0044;
  localparam bit [15:0] REG_EVT_POP = 16'h0048;
  localparam bit [15:0] REG_EVT_COUNT = 16'h004C;
  localparam bit [15:0] REG_EVT_LOST = 16'h0050;
  localparam bit [15:0] REG_ECC_CORRECTED = 16'h0060;
  localparam bit [15:0] REG_ECC_UNCORRECTABLE = 16'h0064;
  localparam bit [15:0] REG_SA_DROP_INDEX = 16'h0070;
  localparam bit [15:0] REG_SA_DROP_COUNT = 16'h0074;
  localparam bit [31:0] ID_INGRESS = 32'h534B_0101;
  localparam bit [3:0] OP_INSTALL = 4'd1;
  localparam bit [3:0] OP_UNINSTALL = 4'd2;
  localparam bit [3:0] OP_INVALIDATE = 4'd3;
  localparam bit [3:0] OP_FLUSH = 4'd4;
  localparam bit [3:0] OP_INSERT = 4'd5;
  localparam bit [3:0] OP_DELETE = 4'd6;
  localparam bit [3:0] OP_UNKNOWN = 4'd7;
  localparam bit [7:0] EVT_SA_FAULT = 8'd3;
  localparam bit [7:0] EVT_CMD_DONE = 8'd4;
  localparam bit [7:0] STATUS_BAD_OP = 8'h01;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam int FLAG_VALID = 0;
  localparam int FLAG_INGRESS = 1;
  localparam int FLAG_CBC = 2;
  localparam int CMD_DEPTH = 8;
  localparam int EVT_DEPTH = 64;
  localparam int SWEEP_CYCLES = 4096;
  localparam int READY_LIMIT = 4200;

  sk_counter_check counters;

  function new(sk_ing_env env);
    super.new(env);
    counters = new(env.axil, BUILD);
  endfunction

  task run_test(string name);
    case (name)
      "counters": counter_traffic();
      "regs": regs();
      "first_access": first_access();
      "cmd_full": cmd_full();
      "evt_overflow": evt_overflow();
      default: sk_log::error($sformatf("no test named %s", name));
    endcase
  endtask

  // Read and pop the oldest event, without matching it
  task next_event(output bit [63:0] ev, output bit got);
    bit [31:0] count;
    bit [31:0] low;
    bit [31:0] high;
    env.reg_read(REG_EVT_COUNT, count);
    got = 0;
    if (count == 0) return;
    env.reg_read(REG_EVT_LO, low);
    env.reg_read(REG_EVT_HI, high);
    env.reg_write(REG_EVT_POP, 32'h0);
    ev  = {high, low};
    got = 1;
  endtask

  task raise_events(int count);
    bit [31:0] space;
    int posted;
    posted = 0;
    while (posted < count) begin
      env.reg_read(REG_CMD_SPACE, space);
      if (space == 0) continue;
      env.post_command(OP_UNKNOWN, 300 + posted, 0, 0, STATUS_BAD_OP);
      posted++;
    end
  endtask

  task wait_event_count(int want, int timeout);
    bit [31:0] count;
    longint unsigned limit;
    limit = env.cycle + timeout;
    do begin
      env.reg_read(REG_EVT_COUNT, count);
      if (count >= want) break;
      env.wait_cycles(16);
    end while (env.cycle < limit);
    if (count != want)
      sk_log::error($sformatf("events: EVT_COUNT is %0d, expected %0d", count, want));
  endtask

  function void forget_lost(int lost);
    repeat (lost) void'(env.sb.exp_events.pop_back());
  endfunction

  function sk_ing_sa special_sa(int sa, int lai, int flag_bit, bit value);
    sk_ing_sa c = env.make_sa(sa, lai, 1, 0, 0, 0, 0);
    c.flags[flag_bit] = value;
    return c;
  endfunction

  // One packet that fails a check after the ICV, or a dummy
  function sk_ing_packet trailer_failure(sk_ing_sa s);
    sk_esp_opts o = opts();
    sk_ing_packet p;
    sk_packet plain;
    int pick;
    pick = $urandom_range(s.tunnel() ? 5 : 3);
    case (pick)
      0: begin
        o.inner_len = sk_between(60, 600);
        o.pad = ((4 - (o.inner_len + 2) % 4) % 4) + 4 * sk_between(1, 20);
        o.corrupt = sk_between(0, o.pad - 1);
        p = gen.esp(s, s.next_number, o);
        p.kind = "pad";
      end
      1: begin
        o.next_header = s.tunnel() ? 6 : 41;
        p = gen.esp(s, s.next_number, o);
        p.kind = "next_header";
      end
      2: begin
        o.next_header = 59;
        o.inner_len = sk_between(40, 300);
        p = gen.next(s, o);
        p.kind = "dummy";
      end
      3: begin
        p = gen.forged(gen.esp(s, s.next_number));
      end
      4: begin
        o.raw_inner = 1;
        plain = gen.inner_gen.valid(0, sk_between(60, 400));
        plain.data[3] = plain.data[3] + 1;
        p = gen.esp(s, s.next_number, o, plain);
        p.kind = "inner_length";
      end
      default: begin
        o.outer_ecn = 3;
        o.inner_ecn = 0;
        p = gen.esp(s, s.next_number, o);
        p.kind = "ecn";
      end
    endcase
    return p;
  endfunction

  // One round of traffic, each part after the previous one has left
  task traffic_round(sk_ing_sa good[$], sk_ing_sa others[$], sk_ing_sa ghost, sk_ing_sa hard);
    sk_ing_sa s;
    foreach (good[i]) begin
      s = good[i];
      burst(s, sk_between(1, 3), sk_chance(20) ? sk_between(1000, 3000) : -1);
      repeat (sk_between(1, 2)) env.send(trailer_failure(s));
      if (sk_chance(40)) env.send(bypass_packet(sk_between(0, 255)));
      if (sk_chance(30)) env.send(gen.plain(gen.inner_gen.parser_case(), s.lai, "parser"));
      if (sk_chance(20)) env.send(gen.esp(ghost, ghost.next_number++));
    end
    foreach (others[i]) if (sk_chance(60)) env.send(gen.next(others[i]));
    env.wait_idle();

    // Replays and numbers below the window, with no commit of the SA in flight
    foreach (good[i]) begin
      s = good[i];
      if (sk_chance(50)) env.send(replay_of(s, sk_between(0, 2)));
      if (sk_chance(30)) begin
        s.next_number += 1100;
        env.send(gen.next(s));
      end
    end
    env.send(gen.next(hard));
    env.wait_idle();
    foreach (good[i]) begin
      s = good[i];
      if (s.next_number > 1100 && sk_chance(40)) env.send(gen.esp(s, s.next_number - 1100));
    end
    env.wait_idle();
  endtask

  task note_ports();
    while (counters.noting) begin
      @(posedge env.ctl.clk);
      counters.note(env.cycle, env.driver.accepted, env.rec_sink.records);
    end
  endtask

  // Compare reads and clears under traffic with the port tallies, then clear both again
  task live_phase(sk_ing_sa good[$], sk_ing_sa ghost);
    longint unsigned records_base;
    longint unsigned in_base;
    counters.noting = 1;
    fork
      note_ports();
    join_none
    env.wait_cycles(4);
    for (int i = 0; i < 25; i++) begin
      foreach (good[k]) burst(good[k], 1, sk_between(40, 800));
      env.send(bypass_packet(sk_between(0, 255)));
      env.send(gen.plain(gen.inner_gen.parser_case(), 2, "parser"));
      env.send(gen.esp(ghost, ghost.next_number++));
    end
    env.wait_cycles(300);
    counters.clear_live(16'h0240, records_base);
    counters.clear_live(16'h0200, in_base);
    while (env.driver.busy()) begin
      counters.check_live(16'h0240, records_base, "under traffic");
      counters.check_live(16'h0200, in_base, "under traffic");
      env.wait_cycles($urandom_range(30, 1));
    end
    env.wait_idle();
    env.wait_cycles(50);
    counters.check_live(16'h0240, records_base, "after the traffic");
    counters.check_live(16'h0200, in_base, "after the traffic");
    counters.noting = 0;
    env.wait_cycles(2);
    counters.clear(16'h0240);
    counters.clear(16'h0200);
    env.drain_events();
    sk_log::info($sformatf(
                 "counters: %0d reads under traffic match the port tallies, %0d with a transfer next to the AR cycle",
                 counters.live_reads, counters.edge_reads));
  endtask

  // Counters under traffic with every ingress reason, a clear and a second count
  task counter_traffic();
    sk_ing_sa good[$];
    sk_ing_sa others[$];
    sk_ing_sa list[$];
    sk_ing_sa ghost;
    sk_ing_sa hard;
    sk_ing_sa c;
    int sas[$];
    int rounds;
    env.start();
    stress(80, 10);
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    counters.check_all("after reset");

    // Six good SAs on four LAIs, one with soft limits
    for (int i = 0; i < 6; i++) begin
      c = env.random_sa(60 + i, i % 4);
      good.push_back(c);
      list.push_back(c);
    end
    good[0].soft_pkts = 5;

    // SAs that fail the SA checks or raise a fault, and a CBC SA
    others.push_back(special_sa(67, 5, FLAG_VALID, 0));
    others.push_back(special_sa(68, 5, FLAG_INGRESS, 0));
    others.push_back(special_sa(69, 5, FLAG_CBC, 1));
    others.push_back(env.make_sa(71, 6, 1, 1, 0, 0, 1));
    foreach (others[i]) list.push_back(others[i]);
    hard = env.make_sa(70, 6, 0, 0, 1, 1, 0);
    hard.hard_pkts = 3;
    list.push_back(hard);
    env.add_sas(list);
    env.mem.add_fault(0, 71, RESP_SLVERR);
    env.sb.exp_events.push_back({EVT_SA_FAULT, 4'h0, 12'd71, 40'h0});
    skm_ing_fault(71);

    // SA 66 is in the table but not installed, and SA 72 has no table entry
    c = env.make_sa(66, 7, 1, 0, 0, 0, 0);
    env.write_sa(c);
    env.post_insert(66, 7, c.spi);
    env.wait_events(1, 4000);
    others.push_back(c);
    ghost = env.make_sa(72, 7, 1, 0, 0, 0, 0);
    env.sb.set_context(ghost);
    for (int sa = 60; sa <= 72; sa++) sas.push_back(sa);
    sas.push_back(0);
    sas.push_back(4095);

    // First count
    sk_log::info($sformatf("counters: %0d rounds of traffic", rounds));
    for (int r = 0; r < rounds; r++) traffic_round(good, others, ghost, hard);
    env.wait_cycles(50);
    env.drain_events();
    counters.check_all("after traffic");
    counters.check_sa(sas, "after traffic");
    counters.check_all("on a second read");

    // Clear by either word, with and without strobes
    counters.clear(16'h0200);
    counters.clear(16'h0224, 32'hffff_ffff);
    counters.clear(16'h0218, 32'h0000_1234, 4'h0);
    counters.clear(16'h0238, 32'h0, 4'h2);
    counters.clear(16'h0240);
    counters.clear(16'h0318);
    counters.clear(16'h0338, 32'h5a5a_5a5a, 4'h0);
    counters.clear(16'h0350);
    counters.clear(16'h0064);
    counters.clear_sa(60);
    counters.clear_sa(70, 32'hffff_ffff, 4'h0);
    counters.check_all("after clears");
    counters.check_sa(sas, "after clears");

    // Second count
    for (int r = 0; r < (rounds + 2) / 3; r++) traffic_round(good, others, ghost, hard);
    env.wait_cycles(50);
    env.drain_events();
    counters.check_all("after more traffic");
    counters.check_sa(sas, "after more traffic");

    // Clear and read RECORDS and IN_PKTS under traffic
    live_phase(good, ghost);

    // Lose five events
    raise_events(EVT_DEPTH + 5);
    wait_event_count(EVT_DEPTH, 4000);
    env.wait_cycles(100);
    forget_lost(5);
    skm_count_add(BUILD, int'(REG_EVT_LOST), 5);
    env.reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after the loss");
    counters.check_all("with five events lost");
    counters.clear(REG_EVT_LOST, 32'h0, 4'h0);
    env.reg_write(REG_IRQ_STATUS, 32'h2);
    env.drain_events();
    counters.check_all("at the end");
    if (env.sb.races != 0)
      sk_log::error($sformatf("counters: %0d drops took another reason, so RSN counts can differ",
                              env.sb.races));
    if (counters.mismatches != 0)
      sk_log::error($sformatf("counters: %0d counter reads differ from the model",
                              counters.mismatches));
  endtask

  // Expect a register value in the bits of mask
  task expect_masked(bit [15:0] addr, bit [31:0] want, bit [31:0] mask, string name);
    bit [31:0] data;
    env.reg_read(addr, data);
    if ((data & mask) != (want & mask))
      sk_log::error($sformatf("regs: %s reads 0x%08h, expected 0x%08h in bits 0x%08h", name, data,
                              want, mask));
  endtask

  task write_strobes(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
    sk_axil_op op = env.axil.post_write(addr, data, strb);
    env.axil.wait_op(op, "write");
    if (op.resp != 2'b00)
      sk_log::error($sformatf("regs: write 0x%04h strobes %b answered %0d", addr, strb, op.resp));
  endtask

  // Reset values, access types, strobes and unlisted addresses
  task regs();
    bit [15:0] read_only[$] = '{REG_ID, REG_STATUS, REG_CMD_SPACE, REG_EVT_LO, REG_EVT_HI,
                               REG_EVT_COUNT};
    bit [15:0] unlisted[$] = '{16'h000C, 16'h001C, 16'h0028, 16'h002C, 16'h003C, 16'h0054,
                              16'h0058, 16'h0068, 16'h006C, 16'h0078, 16'h0100, 16'h01FC,
                              16'h0248, 16'h0300, 16'h0354, 16'h0400, 16'h1000, 16'hFFFC};
    bit [31:0] held[$];
    bit [31:0] data;
    sk_axil_op op;
    longint unsigned answered;
    skm_ing_init();
    env.reset_block();

    // Reset values while the sweep runs
    env.reg_expect(REG_STATUS, 32'h4, "STATUS at reset");
    env.reg_expect(REG_ID, ID_INGRESS, "ID");
    env.reg_expect(REG_CTRL, 32'h0, "CTRL");
    env.reg_expect(REG_CTX_BASE_LO, 32'h0, "CTX_BASE_LO");
    env.reg_expect(REG_CTX_BASE_HI, 32'h0, "CTX_BASE_HI");
    env.reg_expect(REG_UDP_PORT, 32'd4500, "UDP_PORT");
    env.reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    env.reg_expect(REG_IRQ_MASK, 32'h0, "IRQ_MASK");
    env.reg_expect(REG_CMD_WORD, 32'h0, "CMD_WORD (write only)");
    env.reg_expect(REG_CMD_ARG, 32'h0, "CMD_ARG");
    env.reg_expect(REG_CMD_SPACE, 32'd8, "CMD_SPACE");
    env.reg_expect(REG_EVT_LO, 32'h0, "EVT_LO");
    env.reg_expect(REG_EVT_HI, 32'h0, "EVT_HI");
    env.reg_expect(REG_EVT_POP, 32'h0, "EVT_POP (write only)");
    env.reg_expect(REG_EVT_COUNT, 32'h0, "EVT_COUNT");
    env.reg_expect(REG_EVT_LOST, 32'h0, "EVT_LOST");
    env.reg_expect(REG_ECC_CORRECTED, 32'h0, "ECC_CORRECTED");
    env.reg_expect(REG_ECC_UNCORRECTABLE, 32'h0, "ECC_UNCORRECTABLE");
    env.reg_expect(REG_SA_DROP_INDEX, 32'h0, "SA_DROP_INDEX");
    env.reg_expect(REG_STATUS, 32'h4, "STATUS after the reset reads");

    // A read of SA_DROP_COUNT waits for the end of the sweep
    op = env.axil.post_read(REG_SA_DROP_COUNT);
    env.wait_cycles(100);
    if (op.done) sk_log::error("regs: SA_DROP_COUNT answered while the sweep runs");
    wait_long(op, 6000);
    answered = op.done_cycle - env.release_cycle;
    if (!op.done || op.data != 0 || answered < SWEEP_CYCLES || answered > READY_LIMIT + 40)
      sk_log::error($sformatf("regs: SA_DROP_COUNT before READY answered %0d with 0x%08h after %0d cycles",
                              op.done, op.data, answered));
    else
      sk_log::info($sformatf("regs: SA_DROP_COUNT read before READY answered %0d cycles after reset",
                             answered));
    env.reg_expect(REG_STATUS, 32'h5, "STATUS once the sweep is done");
    for (int addr = 16'h0200; addr <= 16'h0244; addr += 4)
      env.reg_expect(16'(addr), 32'h0, $sformatf("traffic counter 0x%04h", addr));
    for (int r = 1; r <= 8'h14; r++) env.reg_expect(16'(16'h0300 + 4 * r), 32'h0, $sformatf("RSN_%02h", r));
    env.bring_up();
    sk_log::info("regs: reset values checked");

    // Read-write fields, whole words and single strobes
    env.reg_write(REG_CTX_BASE_LO, 32'hffff_ffff);
    env.reg_expect(REG_CTX_BASE_LO, 32'hffff_fe00, "CTX_BASE_LO bits 8:0 read as 0");
    env.reg_write(REG_CTX_BASE_HI, 32'h89ab_cdef);
    env.reg_expect(REG_CTX_BASE_HI, 32'h89ab_cdef, "CTX_BASE_HI");
    write_strobes(REG_CTX_BASE_HI, 32'h1122_3344, 4'b0100);
    env.reg_expect(REG_CTX_BASE_HI, 32'h8922_cdef, "CTX_BASE_HI after a write of byte 2");
    write_strobes(REG_UDP_PORT, 32'h0000_5678, 4'b0001);
    expect_masked(REG_UDP_PORT, 32'h0000_1178, 32'h0000_ffff, "UDP_PORT after a write of byte 0");
    env.reg_write(REG_UDP_PORT, 32'h0000_abcd);
    expect_masked(REG_UDP_PORT, 32'h0000_abcd, 32'h0000_ffff, "UDP_PORT");
    env.reg_write(REG_CMD_ARG, 32'ha5c3_0f96);
    env.reg_expect(REG_CMD_ARG, 32'ha5c3_0f96, "CMD_ARG");
    write_strobes(REG_CMD_ARG, 32'h0000_0000, 4'b1010);
    env.reg_expect(REG_CMD_ARG, 32'h00c3_0096, "CMD_ARG after a write of bytes 1 and 3");
    env.reg_write(REG_IRQ_MASK, 32'h0000_0003);
    expect_masked(REG_IRQ_MASK, 32'h3, 32'h3, "IRQ_MASK");
    env.reg_write(REG_IRQ_MASK, 32'h0);
    env.reg_write(REG_SA_DROP_INDEX, 32'hffff_ffff);
    expect_masked(REG_SA_DROP_INDEX, 32'hfff, 32'hfff, "SA_DROP_INDEX");
    env.reg_write(REG_SA_DROP_INDEX, 32'h0000_0a5c);
    expect_masked(REG_SA_DROP_INDEX, 32'ha5c, 32'hfff, "SA_DROP_INDEX");
    write_strobes(REG_CTRL, 32'h0, 4'b0000);
    expect_masked(REG_CTRL, 32'h1, 32'h1, "CTRL after a write without strobes");
    env.reg_write(REG_CTRL, 32'h0);
    expect_masked(REG_CTRL, 32'h0, 32'h1, "CTRL");
    env.reg_write(REG_CTRL, 32'h1);

    // Address bits 1:0 are ignored
    env.reg_expect(REG_ID + 16'd3, ID_INGRESS, "ID at 0x0003");
    env.reg_write(REG_UDP_PORT + 16'd2, 32'd4501);
    expect_masked(REG_UDP_PORT, 32'd4501, 32'hffff, "UDP_PORT written at 0x001A");
    env.reg_write(REG_UDP_PORT, 32'd4500);
    env.reg_write(REG_CTX_BASE_LO, env.mem.ctx_base[31:0]);
    env.reg_write(REG_CTX_BASE_HI, env.mem.ctx_base[63:32]);
    sk_log::info("regs: read-write fields and strobes checked");

    // Read-only registers keep their value, with one event queued
    env.post_command(OP_UNKNOWN, 5, 0, 0, STATUS_BAD_OP);
    wait_event_count(1, 2000);
    held.delete();
    foreach (read_only[i]) begin
      env.reg_read(read_only[i], data);
      held.push_back(data);
    end
    foreach (read_only[i]) env.reg_write(read_only[i], 32'hffff_ffff);
    foreach (read_only[i])
      env.reg_expect(read_only[i], held[i], $sformatf("read-only 0x%04h after a write",
                                                         read_only[i]));
    env.drain_events();
    env.reg_expect(REG_EVT_COUNT, 32'h0, "EVT_COUNT after the pop");
    env.reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the pop");

    // EVENT is read only and a read of EVT_POP does not pop
    env.post_command(OP_UNKNOWN, 6, 0, 0, STATUS_BAD_OP);
    wait_event_count(1, 2000);
    env.reg_write(REG_IRQ_STATUS, 32'h1);
    env.reg_expect(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after writing 1 to EVENT");
    env.reg_expect(REG_EVT_POP, 32'h0, "EVT_POP read");
    env.reg_expect(REG_EVT_COUNT, 32'h1, "EVT_COUNT after a read of EVT_POP");
    env.reg_expect(REG_STATUS, 32'h1, "STATUS with an event queued");
    env.reg_write(REG_IRQ_MASK, 32'h1);
    env.wait_cycles(4);
    if (env.ctl.irq !== 1'b1) sk_log::error("regs: irq low with EVENT set and enabled");
    env.drain_events();
    env.wait_cycles(4);
    if (env.ctl.irq !== 1'b0) sk_log::error("regs: irq high with an empty event queue");
    env.reg_write(REG_IRQ_MASK, 32'h0);

    // Unsupported ops complete with status 0x01
    env.post_command(4'd0, 7, 0, 0, STATUS_BAD_OP);
    env.post_command(OP_UNKNOWN, 8, 0, 0, STATUS_BAD_OP);
    env.post_command(4'd8, 9, 0, 0, STATUS_BAD_OP);
    env.post_command(4'd15, 10, 0, 0, STATUS_BAD_OP);
    env.wait_events(4, 3000);
    sk_log::info("regs: read-only registers and unsupported ops checked");

    // Unlisted addresses read 0, ignore writes and answer OKAY
    foreach (unlisted[i]) begin
      env.reg_write(unlisted[i], 32'hffff_ffff);
      env.reg_expect(unlisted[i], 32'h0, $sformatf("unlisted 0x%04h", unlisted[i]));
    end
    env.reg_expect(REG_CTRL, 32'h1, "CTRL after writes to unlisted addresses");
    env.reg_expect(REG_UDP_PORT, 32'd4500, "UDP_PORT after writes to unlisted addresses");
    env.reg_expect(REG_IRQ_MASK, 32'h0, "IRQ_MASK after writes to unlisted addresses");
    env.reg_expect(REG_CMD_SPACE, 32'd8, "CMD_SPACE after writes to unlisted addresses");
    env.reg_expect(REG_EVT_COUNT, 32'h0, "EVT_COUNT after writes to unlisted addresses");
    sk_log::info($sformatf("regs: %0d unlisted addresses checked", unlisted.size()));

    // Traffic still works
    list_traffic();
  endtask

  task list_traffic();
    sk_ing_sa list[$];
    list.push_back(env.make_sa(10, 1, 1, 0, 0, 0, 0));
    list.push_back(env.make_sa(11, 2, 0, 1, 1, 1, 1));
    env.add_sas(list);
    foreach (list[i]) burst(list[i], 3);
    env.send(bypass_packet(4));
    env.wait_idle();
  endtask

  task wait_long(sk_axil_op op, int timeout);
    longint unsigned limit;
    limit = env.cycle + timeout;
    while (!op.done && env.cycle < limit) env.wait_cycles(1);
  endtask

  // Accesses from the first cycle after a reset, and input only once the sweep is done.
  // With sweep_read set, a SA_DROP_COUNT read is posted too, and reads behind it wait.
  task access_after_reset(string when, bit sweep_read);
    sk_axil_op id_read;
    sk_axil_op ctrl_write;
    sk_axil_op drop_read;
    sk_axil_op status_read;
    longint unsigned last_not_ready;
    longint unsigned ready_seen;
    longint unsigned answered;
    int accepted;
    accepted = env.driver.accepted;
    env.send(bypass_packet(3));

    @(posedge env.ctl.clk);
    #2;
    env.ctl.rst_n = 1;
    env.release_cycle = env.cycle + 2;
    id_read = env.axil.post_read(REG_ID);
    ctrl_write = env.axil.post_write(REG_CTRL, 32'h1);
    if (sweep_read) drop_read = env.axil.post_read(REG_SA_DROP_COUNT);
    env.axil.wait_op(id_read, "read");
    env.axil.wait_op(ctrl_write, "write");
    if (id_read.data != ID_INGRESS || id_read.resp != 0 || ctrl_write.resp != 0)
      sk_log::error($sformatf("%s: ID read 0x%08h resp %0d, CTRL write resp %0d", when,
                              id_read.data, id_read.resp, ctrl_write.resp));
    if (id_read.accept_cycle > env.release_cycle + 4 || ctrl_write.accept_cycle > env.release_cycle + 4)
      sk_log::error($sformatf("%s: AXI4-Lite accepted %0d and %0d cycles after release", when,
                              id_read.accept_cycle - env.release_cycle,
                              ctrl_write.accept_cycle - env.release_cycle));
    sk_log::info($sformatf("%s: read accepted %0d and write %0d cycles after release", when,
                           id_read.accept_cycle - env.release_cycle,
                           ctrl_write.accept_cycle - env.release_cycle));

    // The SA_DROP_COUNT read is answered when the sweep ends
    last_not_ready = 0;
    ready_seen = 0;
    if (sweep_read) begin
      wait_long(drop_read, 6000);
      answered = drop_read.done_cycle - env.release_cycle;
      if (!drop_read.done || drop_read.data != 0 || drop_read.resp != 0 ||
          answered < SWEEP_CYCLES - 8 || answered > READY_LIMIT + 40)
        sk_log::error($sformatf("%s: SA_DROP_COUNT read done %0d with 0x%08h after %0d cycles",
                                when, drop_read.done, drop_read.data, answered));
      else
        sk_log::info($sformatf("%s: SA_DROP_COUNT read answered %0d cycles after release", when,
                               answered));
      last_not_ready = env.release_cycle + SWEEP_CYCLES - 8;
    end

    // The packet waits for STATUS.READY
    while (ready_seen == 0 && env.cycle < env.release_cycle + 5000) begin
      status_read = env.axil.post_read(REG_STATUS);
      env.axil.wait_op(status_read, "read");
      if (status_read.data[0]) ready_seen = status_read.accept_cycle;
      else last_not_ready = status_read.accept_cycle;
      env.wait_cycles(8);
    end
    if (ready_seen == 0 || ready_seen > env.release_cycle + READY_LIMIT + 40)
      sk_log::error($sformatf("%s: STATUS.READY not seen within 4,200 cycles", when));
    env.wait_input(1000);
    if (env.driver.accepted == accepted) sk_log::error($sformatf("%s: packet never accepted", when));
    else if (env.driver.last_accept < last_not_ready)
      sk_log::error($sformatf("%s: packet accepted at %0d, before the sweep could end at %0d", when,
                              env.driver.last_accept, last_not_ready));
    else
      sk_log::info($sformatf("%s: READY read %0d and packet accepted %0d cycles after release",
                             when, ready_seen - env.release_cycle,
                             env.driver.last_accept - env.release_cycle));
    env.wait_idle();
    env.reg_write(REG_CTX_BASE_LO, env.mem.ctx_base[31:0]);
    env.reg_write(REG_CTX_BASE_HI, env.mem.ctx_base[63:32]);
  endtask

  // From random initial state, and again after a reset in mid-traffic
  task first_access();
    sk_ing_sa list[$];
    skm_ing_init();
    env.wait_cycles(10);
    access_after_reset("first access", 0);
    list_traffic();

    // Reset with packets and commands in flight
    list.delete();
    for (int i = 0; i < 4; i++) list.push_back(env.random_sa(20 + i, i));
    env.add_sas(list);
    env.mem.set_latency(300, 600, 20, 200);
    foreach (list[i]) burst(list[i], 6);
    env.post_command(OP_UNKNOWN, 99, 0, 0, STATUS_BAD_OP);
    for (int i = 0; i < 3000 && env.sb.outstanding() < 6; i++) env.wait_cycles(1);
    env.wait_cycles(20);
    sk_log::info($sformatf("first access: reset with %0d packets in flight", env.sb.outstanding()));
    env.driver.q.delete();
    #2;
    env.ctl.rst_n = 0;
    skm_ing_reset();
    env.wait_cycles(10);
    env.sb.reset();
    env.driver.reset();
    env.axil.reset();
    env.pkt_sink.reset();
    access_after_reset("mid-traffic reset", 1);
    env.mem.set_latency(20, 60, 2, 20);
    env.reg_expect(REG_EVT_COUNT, 32'h0, "EVT_COUNT after the reset");
    counters.check_all("after the mid-traffic reset");

    // Contexts fetched before the reset hold CHECKED_OUT, so use new SAs
    list.delete();
    for (int i = 0; i < 4; i++) list.push_back(env.random_sa(30 + i, 8 + i));
    env.add_sas(list);
    foreach (list[i]) burst(list[i], 3);
    env.wait_idle();
  endtask

  // A full command queue refuses the ninth command, and the eight run in order
  task cmd_full();
    sk_ing_sa list[$];
    bit [31:0] data;
    bit [1:0] resp;
    bit [63:0] ev;
    bit [63:0] mask;
    bit got;
    bit [3:0] ops[CMD_DEPTH];
    bit [31:0] args[CMD_DEPTH];
    int sas[CMD_DEPTH];
    bit [7:0] status[CMD_DEPTH];
    bit [63:0] want[$];
    bit [31:0] spi_a;
    bit [31:0] spi_b;
    env.start();
    for (int i = 0; i < 5; i++) list.push_back(env.make_sa(100 + i, 9, i % 2, 0, 0, 0, 0));
    env.add_sas(list);
    burst(list[1], 2);
    burst(list[3], 2);
    env.wait_idle();

    // Hold the queue behind an uninstall of SA 100, whose fetch is slow
    env.mem.set_latency(4000, 4000, 2, 20);
    burst(list[0], 1);
    env.wait_input();
    env.wait_cycles(50);
    env.tag++;
    want.push_back({EVT_CMD_DONE, 4'h0, 12'd100, env.tag, 8'h00, 20'h0, OP_UNINSTALL});
    env.axil.write(REG_CMD_WORD, {OP_UNINSTALL, env.tag, 8'h00, 12'd100}, resp);
    if (resp != 2'b00) sk_log::error($sformatf("cmd_full: uninstall answered %0d", resp));
    env.wait_cycles(20);
    env.reg_expect(REG_CMD_SPACE, 32'd8, "CMD_SPACE with the uninstall started");

    // Eight commands, table commands each with its own argument
    spi_a = 32'h0bad_0001;
    spi_b = 32'h0bad_0002;
    ops = '{OP_INSERT, OP_INSERT, OP_INSERT, OP_DELETE, OP_DELETE, OP_FLUSH, OP_INVALIDATE,
            OP_INSTALL};
    args = '{spi_a, spi_b, spi_a, spi_a, spi_a, 0, 0, 0};
    sas = '{110, 111, 112, 0, 0, 101, 101, 102};
    for (int i = 0; i < CMD_DEPTH; i++) begin
      case (ops[i])
        OP_INSERT: status[i] = 8'(skm_ing_lkp_insert(int'(args[i]), 9, sas[i]));
        OP_DELETE: status[i] = 8'(skm_ing_lkp_delete(int'(args[i]), 9));
        OP_FLUSH: begin
          env.mem.flush_open[sas[i]] = 1;
          status[i] = 8'(skm_ing_flush(sas[i]));
        end
        default: status[i] = 8'h00;
      endcase
      if (ops[i] == OP_INSERT || ops[i] == OP_DELETE) env.reg_write(REG_CMD_ARG, args[i]);
      env.tag++;
      env.axil.write(REG_CMD_WORD, {ops[i], env.tag, 8'd9, 12'(sas[i])}, resp);
      if (resp != 2'b00)
        sk_log::error($sformatf("cmd_full: command %0d answered %0d with %0d free", i, resp,
                                CMD_DEPTH - i));
      want.push_back({EVT_CMD_DONE, 4'h0, 12'(sas[i]), env.tag, status[i], 20'h0, ops[i]});
      env.reg_expect(REG_CMD_SPACE, 32'(CMD_DEPTH - 1 - i), "CMD_SPACE while filling");
    end
    env.reg_read(REG_STATUS, data);
    if (data[1] !== 1'b1) sk_log::error($sformatf("cmd_full: STATUS 0x%08h without CMD_FULL", data));
    sk_log::info("cmd_full: queue holds 8 commands behind the uninstall");

    // The ninth is refused and never runs
    env.reg_write(REG_CMD_ARG, spi_b);
    env.axil.write(REG_CMD_WORD, {OP_DELETE, 8'hee, 8'd9, 12'd0}, resp);
    if (resp != RESP_SLVERR)
      sk_log::error($sformatf("cmd_full: write to a full queue answered %0d, expected SLVERR", resp));
    env.reg_expect(REG_CMD_SPACE, 32'd0, "CMD_SPACE after the refused write");
    env.reg_expect(REG_EVT_COUNT, 32'd0, "EVT_COUNT while the uninstall waits");

    // Completions in queue order, with their tags and statuses
    for (int i = 0; i <= CMD_DEPTH; i++) begin
      longint unsigned limit = env.cycle + 12000;
      do begin
        next_event(ev, got);
        if (!got) env.wait_cycles(16);
      end while (!got && env.cycle < limit);
      if (!got) begin
        sk_log::error($sformatf("cmd_full: completion %0d of %0d never came", i, CMD_DEPTH + 1));
        break;
      end

      // The SA index of a delete is not used, so it is not compared
      mask = (want[i][3:0] == OP_DELETE) ? 64'hff00_00ff_ffff_ffff : '1;
      if ((ev & mask) != (want[i] & mask))
        sk_log::error($sformatf("cmd_full: event %0d is 0x%016h, expected 0x%016h", i, ev, want[i]));
      else
        sk_log::info($sformatf("cmd_full: tag 0x%02h op %0d status 0x%02h in order", ev[39:32],
                               ev[3:0], ev[31:24]));
    end
    skm_ing_uninstall(100);
    skm_ing_install(102);
    env.mem.set_latency(20, 60, 2, 20);
    env.wait_idle();
    env.reg_expect(REG_CMD_SPACE, 32'd8, "CMD_SPACE at the end");

    // The refused delete did not run, so spi_b still finds SA 111
    env.post_delete(9, spi_b, 111);
    env.wait_events(1, 4000);
    burst(list[1], 2);
    burst(list[0], 1);
    env.wait_idle();
  endtask

  // Overflow the event queue without reading it, under traffic
  task evt_overflow();
    sk_ing_sa list[$];
    sk_ing_sa expiring[$];
    sk_ing_sa c;
    longint unsigned start_cycle;
    longint unsigned span_empty;
    longint unsigned span_full;
    int lost;
    sk_axil_op op;
    env.start();
    for (int i = 0; i < 4; i++) list.push_back(env.make_sa(80 + i, i, 1, i % 2, 0, 0, 1));
    for (int i = 0; i < 8; i++) begin
      c = env.make_sa(90 + i, 4, 0, 0, 0, 0, 0);
      c.soft_pkts = 1;
      expiring.push_back(c);
    end
    env.add_sas(list);
    env.add_sas(expiring);

    // Reference rate with an empty queue
    env.reg_write(REG_IRQ_MASK, 32'h0);
    start_cycle = env.cycle;
    for (int i = 0; i < 30; i++) foreach (list[k]) burst(list[k], 1, 1000);
    env.wait_idle();
    span_empty = env.cycle - start_cycle;

    // Fill the queue, with irq masked
    raise_events(EVT_DEPTH);
    wait_event_count(EVT_DEPTH, 4000);
    env.reg_expect(REG_EVT_LOST, 32'd0, "EVT_LOST with the queue just full");
    env.reg_expect(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS with the queue full");
    if (env.ctl.irq !== 1'b0) sk_log::error("evt_overflow: irq high with IRQ_MASK 0");

    // Traffic runs at the same rate while its events are lost
    start_cycle = env.cycle;
    foreach (expiring[k]) burst(expiring[k], 1, 300);
    for (int i = 0; i < 30; i++) foreach (list[k]) burst(list[k], 1, 1000);
    env.wait_idle();
    span_full = env.cycle - start_cycle;
    sk_log::info($sformatf("evt_overflow: 120 packets took %0d cycles with the queue empty, %0d full",
                           span_empty, span_full));
    if (span_full > span_empty + span_empty / 4 + 1000)
      sk_log::error("evt_overflow: traffic slowed down while the event queue was full");
    env.wait_cycles(50);
    forget_lost(8);
    lost = 8;

    // Five more commands, also lost
    raise_events(5);
    env.wait_cycles(200);
    forget_lost(5);
    lost += 5;
    env.reg_expect(REG_EVT_COUNT, 32'd64, "EVT_COUNT after the losses");
    env.reg_expect(REG_EVT_LOST, 32'(lost), "EVT_LOST");
    env.reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after the losses");
    env.reg_expect(REG_STATUS, 32'h1, "STATUS with a full event queue");

    // irq follows IRQ_STATUS and IRQ_MASK
    env.reg_write(REG_IRQ_MASK, 32'h2);
    env.wait_cycles(4);
    if (env.ctl.irq !== 1'b1) sk_log::error("evt_overflow: irq low with OVERFLOW set and enabled");
    env.reg_write(REG_IRQ_MASK, 32'h1);
    env.wait_cycles(4);
    if (env.ctl.irq !== 1'b1) sk_log::error("evt_overflow: irq low with EVENT set and enabled");
    env.reg_write(REG_IRQ_MASK, 32'h0);
    env.wait_cycles(4);
    if (env.ctl.irq !== 1'b0) sk_log::error("evt_overflow: irq high with IRQ_MASK 0");

    // OVERFLOW stays until a 1 is written to it with its strobe
    env.reg_write(REG_IRQ_STATUS, 32'h1);
    env.reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after writing 1 to EVENT");
    op = env.axil.post_write(REG_IRQ_STATUS, 32'h2, 4'h0);
    env.axil.wait_op(op, "write");
    env.reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after a write without strobes");
    env.drain_events();
    env.reg_expect(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS with the queue drained");
    env.reg_expect(REG_EVT_LOST, 32'(lost), "EVT_LOST after the drain");

    // The queue takes events again, and EVT_LOST stays
    raise_events(3);
    wait_event_count(3, 2000);
    env.reg_expect(REG_EVT_LOST, 32'(lost), "EVT_LOST after new events");
    env.reg_write(REG_IRQ_MASK, 32'h2);
    env.reg_write(REG_IRQ_STATUS, 32'h2);
    env.reg_expect(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after W1C");
    env.wait_cycles(4);
    if (env.ctl.irq !== 1'b0) sk_log::error("evt_overflow: irq high after OVERFLOW was cleared");
    env.reg_expect(REG_EVT_LOST, 32'(lost), "EVT_LOST after OVERFLOW was cleared");
    env.reg_write(REG_EVT_LOST, 32'h1234_5678);
    env.reg_expect(REG_EVT_LOST, 32'd0, "EVT_LOST after a write");
    env.drain_events();
    env.reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS at the end");
  endtask
endclass
