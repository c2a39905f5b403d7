// Ingress testbench environment

class sk_ing_env;
  virtual sk_ctl_if ctl;
  virtual sk_pkt_in_if pkt_in;
  virtual sk_pkt_out_if pkt_out;
  virtual sk_rec_if rec;
  virtual sk_axi_if axi;
  virtual sk_axil_if axil_vif;

  sk_ing_host_mem mem;
  sk_axil_master axil;
  sk_pkt_driver driver;
  sk_pkt_sink pkt_sink;
  sk_rec_sink rec_sink;
  sk_scoreboard sb;
  sk_ing_gen gen;

  longint unsigned cycle;
  longint unsigned release_cycle;
  bit [7:0] tag;
  bit was_in_reset;
  int events_seen;
  int cmd_status[int];

  function new(virtual sk_ctl_if ctl, virtual sk_pkt_in_if pkt_in, virtual sk_pkt_out_if pkt_out,
               virtual sk_rec_if rec, virtual sk_axi_if axi, virtual sk_axil_if axil_vif);
    this.ctl = ctl;
    this.pkt_in = pkt_in;
    this.pkt_out = pkt_out;
    this.rec = rec;
    this.axi = axi;
    this.axil_vif = axil_vif;
    mem = new(axi, ctl);
    mem.ctx_base = 64'h0000_0007_4000_0000;
    mem.trace = $test$plusargs("MEMTRACE");
    axil = new(axil_vif, ctl);
    driver = new(pkt_in, ctl);
    pkt_sink = new(pkt_out, ctl);
    rec_sink = new(rec, ctl);
    sb = new();
    gen = new();
    driver.sb = sb;
    pkt_sink.sb = sb;
    rec_sink.sb = sb;
  endfunction

  function void drive();
    mem.drive(cycle);
    axil.drive(cycle);
    driver.drive(cycle);
    pkt_sink.drive(cycle);
    rec_sink.drive(cycle);
  endfunction

  function void sample ();
    cycle++;
    sb.now = cycle;
    check_reset_outputs();
    if (!ctl.rst_n && !was_in_reset) begin
      driver.reset();
      axil.reset();
    end
    was_in_reset = !ctl.rst_n;
    mem.sample(cycle);
    watch_install();
    axil.sample(cycle);
    driver.sample(cycle);
    pkt_sink.sample(cycle);
    rec_sink.sample(cycle);
  endfunction

  // Tell the memory model when a CMD_WORD write of an install is answered OKAY
  function void watch_install();
    bit [31:0] word;
    if (!ctl.rst_n || !axil_vif.bvalid || !axil_vif.bready || axil.wr_q.size() == 0) return;
    word = axil.wr_q[0].data;
    if ({axil.wr_q[0].addr[15:2], 2'b00} == SK_REG_CMD_WORD && axil_vif.bresp == 2'b00 &&
        word[31:28] == SK_CMD_INSTALL)
      mem.note_install(int'(word[11:0]));
  endfunction

  // Every ready and valid the block drives stays low until the internal reset lets go
  function void check_reset_outputs();
    if (ctl.rst_n && ctl.edges >= 2) return;
    if (pkt_in.tready || pkt_out.tvalid || rec.tvalid || axi.awvalid || axi.wvalid || axi.arvalid ||
        axi.bready || axi.rready || axil_vif.awready || axil_vif.wready || axil_vif.arready ||
        axil_vif.bvalid || axil_vif.rvalid)
      sk_log::error($sformatf("reset: a ready or valid is high %0d edges after rst_n rose",
                              ctl.edges));
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge ctl.clk);
  endtask

  // Registers
  task reg_write(bit [15:0] addr, bit [31:0] data, bit [1:0] want = 2'b00);
    bit [1:0] resp;
    axil.write(addr, data, resp);
    if (resp != want)
      sk_log::error($sformatf("axil: write 0x%04h answered %0d, expected %0d", addr, resp, want));
  endtask

  task reg_read(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil.read(addr, data, resp);
    if (resp != 2'b00) sk_log::error($sformatf("axil: read 0x%04h answered %0d", addr, resp));
  endtask

  task reg_expect(bit [15:0] addr, bit [31:0] want, string name);
    bit [31:0] data;
    reg_read(addr, data);
    if (data != want)
      sk_log::error($sformatf("register %s reads 0x%08h, expected 0x%08h", name, data, want));
  endtask

  // Reset the block, leaving host memory running
  task reset_block(int hold = 10);
    #2;
    ctl.rst_n = 0;
    skm_ing_reset();
    wait_cycles(hold);
    sb.reset();
    driver.reset();
    axil.reset();
    pkt_sink.reset();
    #2;
    ctl.rst_n = 1;
    wait_cycles(2);
    release_cycle = cycle;
  endtask

  task bring_up();
    bit [31:0] data;
    reg_expect(SK_REG_ID, SK_ID_INGRESS, "ID");
    reg_write(SK_REG_CTX_BASE_LO, mem.ctx_base[31:0]);
    reg_write(SK_REG_CTX_BASE_HI, mem.ctx_base[63:32]);
    reg_expect(SK_REG_UDP_PORT, 32'd4500, "UDP_PORT");
    reg_write(SK_REG_CTRL, 32'h1);
    forever begin
      reg_read(SK_REG_STATUS, data);
      if (data[SK_STATUS_READY]) break;
      if (cycle - release_cycle > 4400) begin
        sk_log::error($sformatf("STATUS.READY still 0 %0d cycles after reset", cycle - release_cycle
                      ));
        break;
      end
      wait_cycles(32);
    end
    sk_log::info($sformatf("bring-up: READY after %0d cycles", cycle - release_cycle));
  endtask

  task start(int reset_hold = 10);
    skm_ing_init();
    reset_block(reset_hold);
    bring_up();
  endtask

  // Contexts
  function sk_ing_sa make_sa(int sa, int lai, bit tunnel, bit outer_v6, bit udp, bit esn,
                             bit key256);
    sk_ing_sa c = new(sa, lai);
    c.set_mode(tunnel, outer_v6, udp, esn, key256, 0);
    return c;
  endfunction

  function sk_ing_sa random_sa(int sa, int lai);
    sk_ing_sa c = new(sa, lai);
    c.set_mode(sk_chance(55), sk_chance(50), sk_chance(35), sk_chance(40), sk_chance(50), 0);
    if (c.esn() && sk_chance(50)) c.set_top({32'($urandom_range(3, 0)), 32'hffff_ff00} + 64'(
                                                $urandom_range(200, 0)));
    else if (sk_chance(30)) c.set_top(longint'($urandom_range(32'h7fff_ffff, 0)));
    if (!c.tunnel() && c.udp()) c.nat_adj = 16'($urandom);
    return c;
  endfunction

  // Write a context to host memory and tell the model
  function void write_sa(sk_ing_sa c);
    sk_ctx_img_t image;
    c.to_ing_image(image);
    mem.write_image(c.sa, image);
    skm_ing_ctx_sync(c.sa, image);
    sb.set_context(c);
    sb.new_key(c.sa);
  endfunction

  // Push one command, expecting its done event unless the write is refused
  task post_command(bit [3:0] op, int sa, int lai = 0, bit [31:0] arg = 0, bit [7:0] status = 8'h00,
                    bit [1:0] want = 2'b00);
    if (op == SK_CMD_LKP_INSERT || op == SK_CMD_LKP_DELETE) reg_write(SK_REG_CMD_ARG, arg);
    tag++;
    reg_write(SK_REG_CMD_WORD, {op, tag, 8'(lai), 12'(sa)}, want);
    if (want == 2'b00)
      sb.exp_events.push_back({SK_EVT_CMD_DONE, 4'h0, 12'(sa), tag, status, 20'h0, op});
  endtask

  // SA table commands, with the status the model's table gives
  task post_insert(int sa, int lai, bit [31:0] spi);
    int status;
    status = skm_ing_lkp_insert(int'(spi), lai, sa);
    post_command(SK_CMD_LKP_INSERT, sa, lai, spi, 8'(status));
  endtask

  task post_delete(int lai, bit [31:0] spi, int sa = 0);
    int status;
    status = skm_ing_lkp_delete(int'(spi), lai);
    post_command(SK_CMD_LKP_DELETE, sa, lai, spi, 8'(status));
  endtask

  // Write, install and map SAs, at most a queue full of commands at a time
  task add_sas(sk_ing_sa list[$]);
    int base;
    int count;
    foreach (list[i]) write_sa(list[i]);
    for (base = 0; base < list.size(); base += 4) begin
      count = list.size() - base;
      if (count > 4) count = 4;
      for (int i = 0; i < count; i++) begin
        post_command(SK_CMD_INSTALL, list[base+i].sa);
        post_insert(list[base+i].sa, list[base+i].lai, list[base+i].spi);
      end
      wait_events(2 * count, 4000 + 8 * count);
      for (int i = 0; i < count; i++) skm_ing_install(list[base+i].sa);
    end
  endtask

  task add_one(sk_ing_sa c);
    sk_ing_sa list[$];
    list.push_back(c);
    add_sas(list);
  endtask

  task install_one(int sa);
    post_command(SK_CMD_INSTALL, sa);
    wait_events(1, 4000);
    skm_ing_install(sa);
  endtask

  task uninstall_one(int sa);
    post_command(SK_CMD_UNINSTALL, sa);
    wait_events(1, 8000);
    skm_ing_uninstall(sa);
  endtask

  // Events
  task pop_event(output bit [63:0] ev, output bit got);
    bit [31:0] count;
    bit [31:0] lo;
    bit [31:0] hi;
    reg_read(SK_REG_EVT_COUNT, count);
    got = 0;
    if (count == 0) return;
    reg_read(SK_REG_EVT_LO, lo);
    reg_read(SK_REG_EVT_HI, hi);
    reg_write(SK_REG_EVT_POP, 32'h0);
    ev  = {hi, lo};
    got = 1;
    events_seen++;
    if (!sb.take_event(ev)) sk_log::error($sformatf("event 0x%016h was not expected", ev));
  endtask

  // Wait for count command completions, taking other events on the way
  task wait_events(int count, int timeout);
    bit [63:0] ev;
    bit got;
    longint unsigned limit;
    limit = cycle + timeout;
    while (count > 0) begin
      pop_event(ev, got);
      if (got && ev[63:56] == SK_EVT_CMD_DONE) count--;
      else if (cycle > limit) begin
        sk_log::error($sformatf("events: %0d still missing after %0d cycles", count, timeout));
        return;
      end else wait_cycles(8);
    end
  endtask

  task drain_events();
    bit [63:0] ev;
    bit got;
    do pop_event(ev, got); while (got);
  endtask

  task check_events_done();
    bit [31:0] data;
    drain_events();
    foreach (sb.exp_events[i])
      sk_log::error($sformatf("event 0x%016h expected but never raised", sb.exp_events[i]));
    sb.exp_events.delete();
    reg_read(SK_REG_EVT_LOST, data);
    if (data != 0) sk_log::error($sformatf("EVT_LOST is %0d", data));
  endtask

  // Traffic
  function void send(sk_ing_packet p);
    driver.q.push_back(p);
  endfunction

  task wait_input(int timeout = 200000);
    longint unsigned limit;
    limit = cycle + timeout;
    while (driver.busy() && cycle < limit) wait_cycles(16);
    if (driver.busy()) sk_log::error("driver: input not accepted before the timeout");
  endtask

  // Wait for every disposition, giving up when nothing moves for stall_limit cycles
  task wait_idle(int stall_limit = 40000);
    longint unsigned mark;
    longint unsigned progress;
    longint unsigned last_progress;
    mark = cycle;
    last_progress = 0;
    while (driver.busy() || sb.outstanding() > 0) begin
      wait_cycles(16);
      progress = driver.accepted + sb.passed + sk_log::errors + rec_sink.records + pkt_sink.beats;
      if (progress != last_progress) begin
        last_progress = progress;
        mark = cycle;
      end else if (cycle - mark > stall_limit) begin
        sk_log::error($sformatf(
                      "idle: %0d packets queued and %0d without a disposition, no progress for %0d cycles",
                      driver.q.size() + (driver.cur != null),
                      sb.outstanding(),
                      stall_limit
                      ));
        sb.report_leftovers();
        sb.pending.delete();
        driver.q.delete();
        return;
      end
    end
  endtask

  // Compare host memory with the model's image of an SA after its uninstall
  task check_context(int sa);
    sk_ctx_img_t image;
    sk_ctx_img_t want;
    int at;
    mem.read_image(sa, image);
    at = skm_ing_ctx_compare(sa, image);
    if (at >= 0) begin
      skm_ing_ctx_image(sa, want);
      sk_log::error($sformatf(
                    "context %0d byte 0x%03h is 0x%02h, expected 0x%02h (SEQ %0d, expected %0d)",
                    sa,
                    at,
                    image[at],
                    want[at],
                    sk_sa_ctx::get_le(
                        image, SK_CTX_SEQ, 8
                    ),
                    sk_sa_ctx::get_le(
                        want, SK_CTX_SEQ, 8
                    )
                    ));
    end
  endtask

  task finish(string name);
    wait_idle();
    wait_cycles(200);
    check_events_done();
    sb.report_leftovers();
    if (pkt_sink.mid_packet()) sk_log::error("sink: output packet left unfinished");
    if (pkt_out.tvalid || rec.tvalid)
      sk_log::error("end: output still valid after the last disposition");
    sk_log::info($sformatf(
                 "%s: %0d processed, %0d bypass, %0d exceptions, %0d drops, %0d races, %0d fetches, %0d writes",
                 name,
                 sb.processed,
                 sb.bypassed,
                 sb.exceptions,
                 sb.drops,
                 sb.races,
                 mem.reads,
                 mem.writes
                 ));
    sk_log::info($sformatf(
                 "%s: %0d state writes, %0d write-backs, %0d 6-beat writes with CHECKED_OUT set",
                 name,
                 mem.state_writes,
                 mem.write_backs,
                 mem.long_state_writes
                 ));
    sk_log::info($sformatf("%s: %0d read and %0d write errors answered, %0d writes raised after a fault",
                           name, mem.read_errors, mem.write_errors, mem.writes_after_fault));
    foreach (sb.reasons[r])
      sk_log::info($sformatf("%s: reason 0x%02h seen %0d times", name, r, sb.reasons[r]));
    $display("%s: %0d passed, %0d failed", name, sb.passed, sk_log::errors);
  endtask
endclass
