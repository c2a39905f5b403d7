// AXI4-Lite master

class sk_axil_op;
  bit [15:0] addr;
  bit [31:0] data;
  bit [3:0] strb;
  bit [1:0] resp;
  bit addr_done;
  bit data_done;
  bit done;
  longint unsigned issue_cycle;
  longint unsigned accept_cycle;
  longint unsigned done_cycle;
endclass

class sk_axil_master;
  virtual sk_axil_if vif;
  virtual sk_ctl_if ctl;
  sk_axil_op wr_q[$];
  sk_axil_op rd_q[$];
  int resp_ready_pct = 100;
  longint unsigned now;

  // Slave outputs held while waiting
  bit b_wait;
  bit [1:0] b_prev;
  bit r_wait;
  bit [33:0] r_prev;

  function new(virtual sk_axil_if vif, virtual sk_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function void idle();
    vif.awvalid = 0;
    vif.wvalid  = 0;
    vif.arvalid = 0;
    vif.bready  = 0;
    vif.rready  = 0;
    vif.awaddr  = 0;
    vif.wdata   = 0;
    vif.wstrb   = 0;
    vif.araddr  = 0;
  endfunction

  function sk_axil_op post_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    sk_axil_op op = new();
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    op.issue_cycle = now;
    wr_q.push_back(op);
    return op;
  endfunction

  function sk_axil_op post_read(bit [15:0] addr);
    sk_axil_op op = new();
    op.addr = addr;
    op.issue_cycle = now;
    rd_q.push_back(op);
    return op;
  endfunction

  function void drive(longint unsigned cycle);
    now = cycle;
    if (wr_q.size() > 0) begin
      vif.awaddr  = wr_q[0].addr;
      vif.awvalid = !wr_q[0].addr_done;
      vif.wdata   = wr_q[0].data;
      vif.wstrb   = wr_q[0].strb;
      vif.wvalid  = !wr_q[0].data_done;
    end else begin
      vif.awvalid = 0;
      vif.wvalid  = 0;
    end
    if (rd_q.size() > 0) begin
      vif.araddr  = rd_q[0].addr;
      vif.arvalid = !rd_q[0].addr_done;
    end else begin
      vif.arvalid = 0;
    end
    vif.bready = sk_chance(resp_ready_pct);
    vif.rready = sk_chance(resp_ready_pct);
  endfunction

  function void sample (longint unsigned cycle);
    now = cycle;
    if (!ctl.rst_n) begin
      b_wait = 0;
      r_wait = 0;
      return;
    end
    if (b_wait && (!vif.bvalid || vif.bresp != b_prev))
      sk_log::error("axil: B changed before it was accepted");
    if (r_wait && (!vif.rvalid || {vif.rresp, vif.rdata} != r_prev))
      sk_log::error("axil: R changed before it was accepted");
    b_wait = vif.bvalid && !vif.bready;
    b_prev = vif.bresp;
    r_wait = vif.rvalid && !vif.rready;
    r_prev = {vif.rresp, vif.rdata};

    // Write channel
    if (wr_q.size() > 0) begin
      if (vif.awvalid && vif.awready) begin
        wr_q[0].addr_done = 1;
        wr_q[0].accept_cycle = cycle;
      end
      if (vif.wvalid && vif.wready) wr_q[0].data_done = 1;
    end
    if (vif.bvalid && vif.bready) begin
      if (wr_q.size() == 0 || !wr_q[0].addr_done || !wr_q[0].data_done) begin
        sk_log::error("axil: B without a complete write");
      end else begin
        wr_q[0].resp = vif.bresp;
        wr_q[0].done = 1;
        wr_q[0].done_cycle = cycle;
        void'(wr_q.pop_front());
      end
    end

    // Read channel
    if (rd_q.size() > 0 && vif.arvalid && vif.arready) begin
      rd_q[0].addr_done = 1;
      rd_q[0].accept_cycle = cycle;
    end
    if (vif.rvalid && vif.rready) begin
      if (rd_q.size() == 0 || !rd_q[0].addr_done) begin
        sk_log::error("axil: R without a read");
      end else begin
        rd_q[0].data = vif.rdata;
        rd_q[0].resp = vif.rresp;
        rd_q[0].done = 1;
        rd_q[0].done_cycle = cycle;
        void'(rd_q.pop_front());
      end
    end
  endfunction

  // Drop what was in flight when the block went into reset
  function void reset();
    wr_q.delete();
    rd_q.delete();
    b_wait = 0;
    r_wait = 0;
  endfunction

  task wait_op(sk_axil_op op, string what);
    int cycles;
    cycles = 0;
    while (!op.done) begin
      @(posedge vif.clk);
      cycles++;
      if (cycles == 2000) begin
        sk_log::error($sformatf("axil: %s of 0x%04h not answered in 2000 cycles", what, op.addr));
        return;
      end
    end
  endtask

  task write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp);
    sk_axil_op op = post_write(addr, data);
    wait_op(op, "write");
    resp = op.resp;
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    sk_axil_op op = post_read(addr);
    wait_op(op, "read");
    data = op.data;
    resp = op.resp;
  endtask
endclass
