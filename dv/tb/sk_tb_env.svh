// Testbench environment

class sk_env;
  virtual sk_ctl_if ctl;
  virtual sk_pkt_in_if pkt_in;
  virtual sk_pkt_out_if pkt_out;
  virtual sk_rec_if rec;
  virtual sk_axi_if axi;
  virtual sk_axil_if axil_vif;

  sk_host_mem mem;
  sk_axil_master axil;
  sk_pkt_driver driver;
  sk_pkt_sink pkt_sink;
  sk_rec_sink rec_sink;
  sk_scoreboard sb;
  sk_pkt_gen gen;

  longint unsigned cycle;
  longint unsigned release_cycle;
  bit [7:0] tag;
  bit was_in_reset;
  int events_seen;

  function new(virtual sk_ctl_if ctl, virtual sk_pkt_in_if pkt_in, virtual sk_pkt_out_if pkt_out,
               virtual sk_rec_if rec, virtual sk_axi_if axi, virtual sk_axil_if axil_vif);
    this.ctl = ctl;
    this.pkt_in = pkt_in;
    this.pkt_out = pkt_out;
    this.rec = rec;
    this.axi = axi;
    this.axil_vif = axil_vif;
    mem = new(axi, ctl);
    mem.ctx_base = 64'h0000_0004_2000_0000;
    mem.trace = $test$plusargs("MEMTRACE");
    mem.watch = new();
    axil = new(axil_vif, ctl);
    driver = new(pkt_in, ctl);
    pkt_sink = new(pkt_out, ctl);
    rec_sink = new(rec, ctl);
    sb = new();
    sb.watch = mem.watch;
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
    if (ctl.rst_n) mem.watch.axil_sample(axil_vif, cycle);
    axil.sample(cycle);
    driver.sample(cycle);
    pkt_sink.sample(cycle);
    rec_sink.sample(cycle);
  endfunction

  // Every ready and valid the block drives stays low until the internal reset lets go
  function void check_reset_outputs();
    if (ctl.rst_n && ctl.edges >= 2) return;
    if (pkt_in.tready || pkt_out.tvalid || rec.tvalid || axi.awvalid || axi.wvalid || axi.arvalid ||
        axi.bready || axi.rready || axil_vif.awready || axil_vif.wready || axil_vif.arready ||
        axil_vif.bvalid || axil_vif.rvalid)
      sk_log::error($sformatf(
                    "reset: a ready or valid is high %0d edges after rst_n rose (%b%b%b %b%b%b%b%b %b%b%b%b%b)",
                    ctl.edges,
                    pkt_in.tready,
                    pkt_out.tvalid,
                    rec.tvalid,
                    axi.awvalid,
                    axi.wvalid,
                    axi.arvalid,
                    axi.bready,
                    axi.rready,
                    axil_vif.awready,
                    axil_vif.wready,
                    axil_vif.arready,
                    axil_vif.bvalid,
                    axil_vif.rvalid
                    ));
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
  // Call at a clock edge, as every task here returns there
  task reset_block(int hold = 10);
    #2;
    ctl.rst_n = 0;
    skm_reset();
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

  // Give the model every context as host memory now holds it
  task resync_all();
    sk_ctx_img_t img;
    foreach (sb.ctx[sa]) begin
      mem.read_image(sa, img);
      skm_ctx_sync(sa, img);
      sb.ctx[sa].from_image(img);
    end
  endtask

  task bring_up();
    bit [31:0] data;
    int waited;
    reg_expect(16'h0000, 32'h534B_0100, "ID");
    reg_write(16'h0010, mem.ctx_base[31:0]);
    reg_write(16'h0014, mem.ctx_base[63:32]);
    reg_expect(16'h0010, {mem.ctx_base[31:9], 9'd0}, "CTX_BASE_LO");
    reg_expect(16'h0014, mem.ctx_base[63:32], "CTX_BASE_HI");
    reg_write(16'h0004, 32'h1);
    waited = 0;
    forever begin
      reg_read(16'h0008, data);
      if (data[0]) break;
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
    skm_init(0);
    reset_block(reset_hold);
    bring_up();
  endtask

  // Contexts
  task add_sa(sk_sa_ctx c);
    sk_ctx_img_t img;
    c.to_image(img);
    mem.write_image(c.sa, img);
    skm_ctx_sync(c.sa, img);
    sb.ctx[c.sa] = c;
    sb.new_key(c.sa);
  endtask

  function sk_sa_ctx make_sa(int sa, bit tunnel, bit outer_v6, bit udp, bit esn, bit key256,
                             bit dscp_set = 0);
    sk_sa_ctx c = new(sa);
    c.set_mode(tunnel, outer_v6, udp, esn, key256, dscp_set);
    return c;
  endfunction

  // Push one command, expecting its done event unless the write is refused
  task post_command(bit [3:0] op, int sa, bit [7:0] status = 8'h00, bit [1:0] want = 2'b00);
    tag++;
    reg_write(16'h0030, {op, tag, 8'h00, 12'(sa)}, want);
    if (want == 2'b00)
      sb.exp_events.push_back({SK_EVT_CMD_DONE, 4'h0, 12'(sa), tag, status, 20'h0, op});
  endtask

  // Commands, at most a queue full at a time
  task command(int sa_list[$], bit [3:0] op, bit [7:0] status = 8'h00);
    int base;
    int count;
    for (base = 0; base < sa_list.size(); base += 8) begin
      count = sa_list.size() - base;
      if (count > 8) count = 8;
      for (int i = 0; i < count; i++) post_command(op, sa_list[base+i], status);
      wait_events(count, 2000 + 4 * count);
      for (int i = 0; i < count; i++) begin
        if (op == SK_CMD_INSTALL) skm_install(sa_list[base+i]);
        if (op == SK_CMD_UNINSTALL) skm_uninstall(sa_list[base+i]);
      end
    end
  endtask

  task install(int sa_list[$]);
    command(sa_list, SK_CMD_INSTALL);
  endtask

  task install_one(int sa);
    int sa_list[$];
    sa_list.push_back(sa);
    command(sa_list, SK_CMD_INSTALL);
  endtask

  task uninstall_one(int sa);
    int sa_list[$];
    sa_list.push_back(sa);
    command(sa_list, SK_CMD_UNINSTALL);
  endtask

  // Events
  task pop_event(output bit [63:0] ev, output bit got);
    bit [31:0] count;
    bit [31:0] lo;
    bit [31:0] hi;
    reg_read(16'h004C, count);
    got = 0;
    if (count == 0) return;
    reg_read(16'h0040, lo);
    reg_read(16'h0044, hi);
    reg_write(16'h0048, 32'h0);
    ev  = {hi, lo};
    got = 1;
    events_seen++;
    if (!sb.take_event(ev)) sk_log::error($sformatf("event 0x%016h was not expected", ev));
  endtask

  task wait_events(int count, int timeout);
    bit [63:0] ev;
    bit got;
    longint unsigned limit;
    limit = cycle + timeout;
    while (count > 0) begin
      pop_event(ev, got);
      if (got) count--;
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
    reg_read(16'h0050, data);
    if (data != 0) sk_log::error($sformatf("EVT_LOST is %0d", data));
  endtask

  // Traffic
  function void send(sk_packet p, int sa);
    p.sa = sa;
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
        sb.deferred.delete();
        foreach (sb.windows[sa]) sb.windows[sa].q.delete();
        driver.q.delete();
        return;
      end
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
                 "%s: %0d processed, %0d exceptions, %0d drops, %0d fetches, %0d writes",
                 name,
                 sb.processed,
                 sb.exceptions,
                 sb.drops,
                 mem.reads,
                 mem.writes
                 ));
    foreach (sb.reasons[r])
      sk_log::info($sformatf("%s: reason 0x%02h seen %0d times", name, r, sb.reasons[r]));
    mem.watch.report();
    $display("%s: %0d passed, %0d failed", name, sb.passed, sk_log::errors);
  endtask
endclass
