// SA cache memory side testbench

module tb_sacmem #(
    parameter int DIRECTION = 0
);

  import "DPI-C" function void sacmem_ref_keys(
    input bit [255:0] key_bytes,
    input int key256,
    output bit [1919:0] rk,
    output bit [127:0] h,
    output bit [127:0] h2
  );

  import "DPI-C" function void sacmem_ref_pads(
    input bit [255:0] key_bytes,
    output bit [255:0] ipad,
    output bit [255:0] opad
  );

  localparam int FILL_BEATS = DIRECTION ? 12 : 8;
  localparam int MAX_LATENCY = 600;
  localparam int ERROR_PERCENT = 4;
  localparam bit [63:0] CTX_BASE = {43'h2A5_A5A5_A5A5, 12'hFF0, 9'h000};
  localparam int RANDOM_CYCLES = 400000;
  localparam int READ_BOUND = 200;
  localparam int ENGINE_BOUND = 40;
  localparam int CBC_ENGINE_BOUND = 160;

  typedef bit [11:0][255:0] beats_t;

  typedef struct {
    int sa;
    int line;
    int kind;
    bit [511:0] mut;
    bit [1023:0] win;
    bit win_en;
    bit err;
    bit cancel;
  } write_t;

  typedef struct {
    int id;
    int sa;
    int beat;
    longint ready;
    beats_t data;
    int err_beat;
    bit [1:0] err_resp;
  } read_t;

  typedef struct {
    int len;
    int index;
    longint addr;
    int beat;
  } wburst_t;

  typedef struct {
    longint ready;
    int index;
  } bresp_t;

  typedef struct {
    bit [255:0] data;
    bit last;
  } wbeat_t;

  // Clock, reset and counters
  bit clk = 1'b0;
  bit rst_n = 1'b1;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;

  always #1 clk = ~clk;

  // DUT ports
  logic [   3:0] m_axi_awid;
  logic [  63:0] m_axi_awaddr;
  logic [   7:0] m_axi_awlen;
  logic [   2:0] m_axi_awsize;
  logic [   1:0] m_axi_awburst;
  logic          m_axi_awvalid;
  logic          m_axi_awready = 1'b0;
  logic [ 255:0] m_axi_wdata;
  logic [  31:0] m_axi_wstrb;
  logic          m_axi_wlast;
  logic          m_axi_wvalid;
  logic          m_axi_wready = 1'b0;
  logic [   3:0] m_axi_bid = '0;
  logic [   1:0] m_axi_bresp = '0;
  logic          m_axi_bvalid = 1'b0;
  logic          m_axi_bready;
  logic [   3:0] m_axi_arid;
  logic [  63:0] m_axi_araddr;
  logic [   7:0] m_axi_arlen;
  logic [   2:0] m_axi_arsize;
  logic [   1:0] m_axi_arburst;
  logic          m_axi_arvalid;
  logic          m_axi_arready = 1'b0;
  logic [   3:0] m_axi_rid = '0;
  logic [ 255:0] m_axi_rdata = '0;
  logic [   1:0] m_axi_rresp = '0;
  logic          m_axi_rlast = 1'b0;
  logic          m_axi_rvalid = 1'b0;
  logic          m_axi_rready;

  logic          ctl_fill_valid = 1'b0;
  logic          mem_fill_ready;
  logic [  11:0] ctl_fill_sa = '0;
  logic [   7:0] ctl_fill_line = '0;

  logic          mem_fd_valid;
  logic          ctl_fd_ready = 1'b0;
  logic [   7:0] mem_fd_line;
  logic [  11:0] mem_fd_sa;
  logic          mem_fd_err;
  logic [  31:0] mem_fd_flags;
  logic [  31:0] mem_fd_spi;
  logic [  31:0] mem_fd_salt;
  logic [ 255:0] mem_fd_limits;
  logic [1919:0] mem_fd_rk;
  logic [ 511:0] mem_fd_hk;
  logic [ 511:0] mem_fd_tpl;
  logic [ 511:0] mem_fd_mut;
  logic [1023:0] mem_fd_win;

  logic          ctl_wr_valid = 1'b0;
  logic          mem_wr_ready;
  logic [  11:0] ctl_wr_sa = '0;
  logic [   7:0] ctl_wr_line = '0;
  logic [   1:0] ctl_wr_kind = '0;
  logic [ 511:0] ctl_wr_mut = '0;
  logic [1023:0] ctl_wr_win = '0;
  logic          ctl_wr_win_en = 1'b0;
  logic          ctl_wr_faulted = 1'b0;
  logic [   4:0] ctl_flt_valid = '0;
  logic [  59:0] ctl_flt_sa = '0;

  logic          mem_wd_valid;
  logic [   7:0] mem_wd_line;
  logic [  11:0] mem_wd_sa;
  logic [   1:0] mem_wd_kind;
  logic          mem_wd_err;
  logic          mem_wd_cancel;

  sk_sac_mem #(
      .DIRECTION(DIRECTION)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .evt_ctx_base  (CTX_BASE),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .ctl_fill_valid(ctl_fill_valid),
      .mem_fill_ready(mem_fill_ready),
      .ctl_fill_sa   (ctl_fill_sa),
      .ctl_fill_line (ctl_fill_line),
      .mem_fd_valid  (mem_fd_valid),
      .ctl_fd_ready  (ctl_fd_ready),
      .mem_fd_line   (mem_fd_line),
      .mem_fd_sa     (mem_fd_sa),
      .mem_fd_err    (mem_fd_err),
      .mem_fd_flags  (mem_fd_flags),
      .mem_fd_spi    (mem_fd_spi),
      .mem_fd_salt   (mem_fd_salt),
      .mem_fd_limits (mem_fd_limits),
      .mem_fd_rk     (mem_fd_rk),
      .mem_fd_hk     (mem_fd_hk),
      .mem_fd_tpl    (mem_fd_tpl),
      .mem_fd_mut    (mem_fd_mut),
      .mem_fd_win    (mem_fd_win),
      .ctl_wr_valid  (ctl_wr_valid),
      .mem_wr_ready  (mem_wr_ready),
      .ctl_wr_sa     (ctl_wr_sa),
      .ctl_wr_line   (ctl_wr_line),
      .ctl_wr_kind   (ctl_wr_kind),
      .ctl_wr_mut    (ctl_wr_mut),
      .ctl_wr_win    (ctl_wr_win),
      .ctl_wr_win_en (ctl_wr_win_en),
      .ctl_wr_faulted(ctl_wr_faulted),
      .ctl_flt_valid (ctl_flt_valid),
      .ctl_flt_sa    (ctl_flt_sa),
      .mem_wd_valid  (mem_wd_valid),
      .mem_wd_line   (mem_wd_line),
      .mem_wd_sa     (mem_wd_sa),
      .mem_wd_kind   (mem_wd_kind),
      .mem_wd_err    (mem_wd_err),
      .mem_wd_cancel (mem_wd_cancel),
      .mem_ar_issue  (),
      .mem_ar_sa     ()
  );

  // Host memory, one 256-bit word per beat address
  bit [255:0] host_mem[longint];

  // Scoreboard state
  write_t writes[$];
  int aw_index = 0;
  int w_index = 0;
  int wd_index = 0;
  int wr_issued[int];
  int wr_done[int];

  bit fill_open[int];
  int fill_line[int];
  int fill_need[int];
  bit fill_read[int];
  bit fill_err[int];
  longint fill_clear[int];
  beats_t fill_snap[int];
  int fills_in_dut = 0;
  int writes_in_dut = 0;

  read_t reads[$];
  int r_current = -1;
  wburst_t wbursts[$];
  wbeat_t wbeats[$];
  bresp_t bresps[$];
  longint last_b_ready = 0;
  int reads_open = 0;
  int writes_open = 0;

  bit gen_fill = 1'b0;
  bit direct_fill = 1'b0;
  int direct_fill_sa = 0;
  bit direct_write = 1'b0;
  int direct_write_sa = 0;
  bit gen_write = 1'b0;
  int sa_span = 16;
  int fill_percent = 20;
  int write_percent = 15;

  // Coverage counters
  int stat_fills = 0;
  int stat_cbc_fills = 0;
  int stat_fill_errors = 0;
  int stat_writes = 0;
  int stat_write_errors = 0;
  int stat_write_cancels = 0;
  int stat_fault_pulses = 0;
  int stat_waited = 0;
  int stat_interleaved = 0;
  int stat_fill_full = 0;
  int stat_write_full = 0;
  int stat_max_reads = 0;
  int stat_max_writes = 0;
  int last_r_id = -1;
  int since_reset = 0;
  longint rlast_cycle = 0;
  longint fd_rise_cycle = 0;
  bit fd_valid_seen = 1'b0;

  // Failing B response of the last cycle, which cancels a write of its SA taken now
  bit fail_last = 1'b0;
  int fail_last_sa = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("[%0d] FAIL %s", cycle, what);
      end
    end
  endfunction

  function automatic int pick(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit [511:0] random512();
    bit [511:0] value;
    for (int i = 0; i < 16; i++) begin
      value[32*i+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic bit [255:0] random256();
    bit [255:0] value;
    for (int i = 0; i < 8; i++) begin
      value[32*i+:32] = $urandom;
    end
    return value;
  endfunction

  // Read a host-memory beat, creating random content on first touch
  function automatic bit [255:0] mem_beat(longint beat_addr);
    if (!host_mem.exists(beat_addr)) begin
      host_mem[beat_addr] = random256();
    end
    return host_mem[beat_addr];
  endfunction

  function automatic longint ctx_addr(int sa);
    return longint'(CTX_BASE) + longint'(sa) * 512;
  endfunction

  function automatic bit [7:0] snap_byte(beats_t snap, int offset);
    return snap[offset/32][8*(offset%32)+:8];
  endfunction

  // Compare one fill done against the data the memory returned
  task automatic check_fill();
    int sa = int'(mem_fd_sa);
    beats_t snap;
    bit [31:0] flags;
    bit [31:0] spi;
    bit [31:0] salt;
    bit [255:0] limits;
    bit [511:0] tpl;
    bit [511:0] mut;
    bit [1023:0] win;
    bit [255:0] key;
    bit [255:0] hmac_key;
    bit [1919:0] rk;
    bit [127:0] h;
    bit [127:0] h2;
    bit [255:0] ipad;
    bit [255:0] opad;

    check(fill_open.exists(sa) && fill_open[sa], $sformatf(
          "fill done for SA %0d without a request", sa));
    if (!(fill_open.exists(sa) && fill_open[sa])) return;
    check(fill_read[sa], $sformatf("fill done for SA %0d before its read", sa));
    check(int'(mem_fd_line) == fill_line[sa], $sformatf(
          "fill SA %0d line %0d, expected %0d", sa, mem_fd_line, fill_line[sa]));
    check(mem_fd_err == fill_err[sa], $sformatf(
          "fill SA %0d err %0b, expected %0b", sa, mem_fd_err, fill_err[sa]));
    fill_open[sa] = 1'b0;
    fills_in_dut--;
    stat_fills++;
    if (fill_err[sa]) begin
      stat_fill_errors++;
      return;
    end

    snap = fill_snap[sa];
    for (int b = 0; b < 4; b++) begin
      flags[8*b+:8] = snap_byte(snap, b);
      spi[8*b+:8] = snap_byte(snap, 4 + b);
      salt[31-8*b-:8] = snap_byte(snap, 8 + b);
    end
    for (int b = 0; b < 32; b++) begin
      limits[8*b+:8] = snap_byte(snap, 'h10 + b);
      key[8*b+:8] = snap_byte(snap, 'h40 + b);
      hmac_key[8*b+:8] = snap_byte(snap, 'h60 + b);
    end
    for (int b = 0; b < 64; b++) begin
      tpl[8*b+:8] = snap_byte(snap, 'h80 + b);
      mut[8*b+:8] = snap_byte(snap, 'hC0 + b);
    end
    win = '0;
    if (DIRECTION != 0) begin
      for (int b = 0; b < 128; b++) begin
        win[8*b+:8] = snap_byte(snap, 'h100 + b);
      end
    end

    check(mem_fd_flags == flags, $sformatf("fill SA %0d flags", sa));
    check(mem_fd_spi == spi, $sformatf("fill SA %0d spi", sa));
    check(mem_fd_salt == salt, $sformatf("fill SA %0d salt", sa));
    check(mem_fd_limits == limits, $sformatf("fill SA %0d limits", sa));
    check(mem_fd_tpl == tpl, $sformatf("fill SA %0d template", sa));
    check(mem_fd_mut == mut, $sformatf("fill SA %0d mutable part", sa));
    check(mem_fd_win == win, $sformatf("fill SA %0d window", sa));

    sacmem_ref_keys(key, int'(flags[3]), rk, h, h2);
    check(mem_fd_rk == rk, $sformatf("fill SA %0d round keys (key256 %0b)", sa, flags[3]));

    // CBC SAs carry the opad state above the ipad state
    if (flags[2]) begin
      stat_cbc_fills++;
      sacmem_ref_pads(hmac_key, ipad, opad);
      check(mem_fd_hk[255:0] == ipad, $sformatf("fill SA %0d ipad state %h, expected %h", sa,
            mem_fd_hk[255:0], ipad));
      check(mem_fd_hk[511:256] == opad, $sformatf("fill SA %0d opad state", sa));
    end else begin
      check(mem_fd_hk[127:0] == h, $sformatf("fill SA %0d H %h, expected %h", sa,
            mem_fd_hk[127:0], h));
      check(mem_fd_hk[255:128] == h2, $sformatf("fill SA %0d H squared", sa));
      check(mem_fd_hk[511:256] == '0, $sformatf("fill SA %0d upper hash key not zero", sa));
    end
  endtask

  // Drop all traffic state, as the isolation bridge does at a reset
  task automatic clear_state();
    reads.delete();
    wbursts.delete();
    wbeats.delete();
    bresps.delete();
    writes.delete();
    fill_open.delete();
    fill_read.delete();
    wr_issued.delete();
    wr_done.delete();
    aw_index = 0;
    w_index = 0;
    wd_index = 0;
    r_current = -1;
    fills_in_dut = 0;
    writes_in_dut = 0;
    reads_open = 0;
    writes_open = 0;
    last_b_ready = 0;
    fail_last = 1'b0;
  endtask

  // Cancel every write of an SA whose address is not out yet
  function automatic void cancel_sa(int sa);
    int first = aw_index + ((m_axi_awvalid && !m_axi_awready) ? 1 : 0);
    for (int j = first; j < writes.size(); j++) begin
      if (writes[j].sa == sa) writes[j].cancel = 1'b1;
    end
  endfunction

  // Move the address index past cancelled writes
  function automatic void skip_cancelled();
    while (aw_index < writes.size() && writes[aw_index].cancel) aw_index++;
  endfunction

  // Pick a fill SA with no fill open
  function automatic int free_fill_sa();
    for (int tries = 0; tries < 8; tries++) begin
      int sa = (tries < 6) ? ($urandom % sa_span) : 4095 - ($urandom % 4);
      if (!(fill_open.exists(sa) && fill_open[sa])) return sa;
    end
    return -1;
  endfunction

  // Control side and memory model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    since_reset <= rst_n ? since_reset + 1 : 0;

    // Drop requests at reset, then allow directed ones during reset
    if (!rst_n) begin
      ctl_fill_valid <= 1'b0;
      ctl_wr_valid   <= 1'b0;
      ctl_flt_valid  <= '0;
    end
    if (direct_fill && !ctl_fill_valid) begin
      ctl_fill_valid <= 1'b1;
      ctl_fill_sa <= 12'(direct_fill_sa);
      ctl_fill_line <= 8'(direct_fill_sa);
      direct_fill = 1'b0;
    end
    if (direct_write && !ctl_wr_valid) begin
      ctl_wr_valid <= 1'b1;
      ctl_wr_sa <= 12'(direct_write_sa);
      ctl_wr_line <= 8'(direct_write_sa);
      ctl_wr_kind <= 2'd1;
      ctl_wr_mut <= random512();
      ctl_wr_win <= {random512(), random512()};
      ctl_wr_win_en <= 1'b1;
      direct_write = 1'b0;
    end

    if (rst_n) begin
      // Write request taken
      if (ctl_wr_valid && mem_wr_ready) begin
        automatic write_t entry;
        entry.sa = int'(ctl_wr_sa);
        entry.line = int'(ctl_wr_line);
        entry.kind = int'(ctl_wr_kind);
        entry.mut = ctl_wr_mut;
        entry.win = ctl_wr_win;
        entry.win_en = (DIRECTION != 0) && ctl_wr_win_en;
        entry.err = 1'b0;
        entry.cancel = ctl_wr_faulted || (fail_last && entry.sa == fail_last_sa);
        writes.push_back(entry);
        wr_issued[entry.sa] = (wr_issued.exists(entry.sa) ? wr_issued[entry.sa] : 0) + 1;
        writes_in_dut++;
        stat_writes++;
        ctl_wr_valid <= 1'b0;
      end

      // Fill request taken, counting a write taken in the same cycle as earlier
      if (ctl_fill_valid && mem_fill_ready) begin
        automatic int sa = int'(ctl_fill_sa);
        fill_open[sa]  = 1'b1;
        fill_read[sa]  = 1'b0;
        fill_line[sa]  = int'(ctl_fill_line);
        fill_need[sa]  = wr_issued.exists(sa) ? wr_issued[sa] : 0;
        fill_err[sa]   = 1'b0;
        fill_clear[sa] = -1;
        fills_in_dut++;
        ctl_fill_valid <= 1'b0;
        if (fill_need[sa] > (wr_done.exists(sa) ? wr_done[sa] : 0)) begin
          stat_waited++;
        end
      end

      // A fill whose earlier writes are all answered must read soon
      foreach (fill_open[sa]) begin
        if (fill_open[sa] && !fill_read[sa]) begin
          if (fill_clear[sa] < 0) begin
            if ((wr_done.exists(sa) ? wr_done[sa] : 0) >= fill_need[sa]) fill_clear[sa] = cycle;
          end else begin
            check(cycle - fill_clear[sa] < READ_BOUND, $sformatf(
                  "fill of SA %0d not read %0d cycles after its writes", sa, READ_BOUND));
            if (cycle - fill_clear[sa] >= READ_BOUND) fill_clear[sa] = cycle;
          end
        end
      end

      // Ready only when slots are free, after the first two cycles out of reset
      if (ctl_fill_valid && !mem_fill_ready && since_reset > 2) begin
        stat_fill_full++;
        check(fills_in_dut >= 7, $sformatf("fill refused with %0d fills in the unit", fills_in_dut
              ));
      end
      if (ctl_wr_valid && !mem_wr_ready && since_reset > 2) begin
        stat_write_full++;
        check(writes_in_dut >= 4, $sformatf(
              "write refused with %0d writes in the unit", writes_in_dut));
      end

      // Fill done
      if (mem_fd_valid && !fd_valid_seen) fd_rise_cycle = cycle;
      fd_valid_seen = mem_fd_valid && !ctl_fd_ready;
      if (mem_fd_valid && ctl_fd_ready) begin
        check_fill();
      end
      ctl_fd_ready <= pick(70);

      // Write done pulse, in issue order
      if (mem_wd_valid) begin
        check(wd_index < writes.size(), "write done without a write");
        if (wd_index < writes.size()) begin
          automatic write_t entry = writes[wd_index];
          check(
              int'(mem_wd_sa) == entry.sa && int'(mem_wd_line) == entry.line &&
                int'(mem_wd_kind) == entry.kind,
              $sformatf(
              "write done %0d names SA %0d line %0d kind %0d, expected %0d %0d %0d",
              wd_index,
              mem_wd_sa,
              mem_wd_line,
              mem_wd_kind,
              entry.sa,
              entry.line,
              entry.kind
              ));
          check(mem_wd_err == (entry.err || entry.cancel), $sformatf(
                "write done %0d err %0b", wd_index, mem_wd_err));
          check(mem_wd_cancel == entry.cancel, $sformatf(
                "write done %0d cancel %0b", wd_index, mem_wd_cancel));
          if (entry.err) stat_write_errors++;
          if (entry.cancel) begin
            // A cancelled write has no B response, and a later fill waits only for its slot
            wr_done[entry.sa] = (wr_done.exists(entry.sa) ? wr_done[entry.sa] : 0) + 1;
            stat_write_cancels++;
          end
          wd_index++;
          writes_in_dut--;
        end
      end

      // New write request
      if (gen_write && (!ctl_wr_valid || mem_wr_ready) && pick(write_percent)) begin
        ctl_wr_valid <= 1'b1;
        ctl_wr_sa <= ($urandom % 4 == 0) ? 12'(4095 - ($urandom % 4)) : 12'($urandom % sa_span);
        ctl_wr_line <= 8'($urandom);
        ctl_wr_kind <= 2'($urandom % 3);
        ctl_wr_mut <= random512();
        ctl_wr_win <= {random512(), random512()};
        ctl_wr_win_en <= 1'($urandom);
        ctl_wr_faulted <= pick(2);
      end

      // Fault pulse on one source of the bus
      ctl_flt_valid <= '0;
      if (gen_write && pick(1)) begin
        automatic int source = $urandom % 5;
        ctl_flt_valid[source] <= 1'b1;
        ctl_flt_sa[12*source+:12] <= ($urandom % 2 == 0) ? 12'(4095 - ($urandom % 4)) :
            12'($urandom % sa_span);
      end

      // New fill request
      if (gen_fill && (!ctl_fill_valid || mem_fill_ready) && pick(fill_percent)) begin
        automatic int sa = free_fill_sa();
        if (sa >= 0 && !(ctl_fill_valid && int'(ctl_fill_sa) == sa)) begin
          ctl_fill_valid <= 1'b1;
          ctl_fill_sa <= 12'(sa);
          ctl_fill_line <= 8'($urandom);
        end
      end

      // Read address
      if (m_axi_arvalid && m_axi_arready) begin
        automatic read_t burst;
        automatic longint offset = longint'(m_axi_araddr) - longint'(CTX_BASE);
        automatic int sa = int'(offset / 512);
        check(offset >= 0 && offset % 512 == 0 && sa < 4096, $sformatf(
              "read address %h", m_axi_araddr));
        check(int'(m_axi_arlen) == FILL_BEATS - 1, "read length");
        check(fill_open.exists(sa) && fill_open[sa] && !fill_read[sa], $sformatf(
              "read of SA %0d without a fill", sa));
        check((wr_done.exists(sa) ? wr_done[sa] : 0) >= (fill_need.exists(sa) ? fill_need[sa] : 0),
              $sformatf("read of SA %0d before the B of an earlier write", sa));
        burst.id = int'(m_axi_arid);
        burst.sa = sa;
        burst.beat = 0;
        burst.ready = cycle + 1 + ($urandom % MAX_LATENCY);
        for (int b = 0; b < 12; b++) begin
          burst.data[b] = (b < FILL_BEATS) ? mem_beat((longint'(m_axi_araddr) >> 5) + b) : '0;
        end
        burst.err_beat = pick(ERROR_PERCENT) ? int'($urandom % FILL_BEATS) : -1;
        burst.err_resp = pick(50) ? 2'b10 : 2'b11;
        fill_read[sa]  = 1'b1;
        fill_snap[sa]  = burst.data;
        fill_err[sa]   = (burst.err_beat >= 0);
        reads.push_back(burst);
        reads_open++;
        if (reads_open > stat_max_reads) stat_max_reads = reads_open;
        check(reads_open <= 8, "more than eight reads open");
      end
      m_axi_arready <= pick(70);

      // Read data, interleaved across IDs
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) rlast_cycle = cycle;
        reads[r_current].beat++;
        if (reads[r_current].beat == FILL_BEATS) begin
          reads.delete(r_current);
          reads_open--;
        end
        r_current = -1;
        m_axi_rvalid <= 1'b0;
      end
      if ((r_current < 0) && pick(80)) begin
        automatic int ready_list[$];
        foreach (reads[i]) begin
          if (reads[i].ready <= cycle) ready_list.push_back(i);
        end
        if (ready_list.size() > 0) begin
          automatic int i = ready_list[$urandom%ready_list.size()];
          r_current = i;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= 4'(reads[i].id);
          m_axi_rdata <= reads[i].data[reads[i].beat];
          m_axi_rresp <= (reads[i].beat == reads[i].err_beat) ? reads[i].err_resp : 2'b00;
          m_axi_rlast <= (reads[i].beat == FILL_BEATS - 1);
          if (last_r_id >= 0 && last_r_id != reads[i].id && reads[i].beat != 0) stat_interleaved++;
          last_r_id = reads[i].id;
        end
      end

      // Write address, checked against the issue order
      if (m_axi_awvalid && m_axi_awready) begin
        automatic wburst_t burst;
        check(aw_index < writes.size(), "write address without a write request");
        if (aw_index < writes.size()) begin
          automatic write_t entry = writes[aw_index];
          automatic int len = entry.win_en ? 6 : 2;
          check(longint'(m_axi_awaddr) == ctx_addr(entry.sa) + 'hC0, $sformatf(
                "write %0d address %h, expected SA %0d", aw_index, m_axi_awaddr, entry.sa));
          check(int'(m_axi_awlen) == len - 1, $sformatf(
                "write %0d length %0d", aw_index, m_axi_awlen));
          check(m_axi_awid == 4'd0, "write ID not zero");
          burst.len   = len;
          burst.index = aw_index;
          burst.addr  = longint'(m_axi_awaddr);
          burst.beat  = 0;
          wbursts.push_back(burst);
          aw_index++;
          writes_open++;
          if (writes_open > stat_max_writes) stat_max_writes = writes_open;
          check(writes_open <= 4, "more than four writes open");
        end
      end
      m_axi_awready <= pick(60);

      // Write data, which the slave may take ahead of its address
      if (m_axi_wvalid && m_axi_wready) begin
        automatic wbeat_t beat;
        beat.data = m_axi_wdata;
        beat.last = m_axi_wlast;
        check(m_axi_wstrb == '1, "write strobes");
        wbeats.push_back(beat);
      end
      m_axi_wready <= pick(70);

      // Match buffered beats with taken addresses
      while (wbeats.size() > 0 && wbursts.size() > 0) begin
        automatic wbeat_t beat = wbeats.pop_front();
        automatic wburst_t burst = wbursts[0];
        automatic write_t entry = writes[burst.index];
        automatic bit [255:0] expect_data;
        expect_data = (burst.beat < 2) ? entry.mut[256*burst.beat+:256] : entry.win[256*(burst.beat-2)+:256];
        check(beat.data == expect_data, $sformatf("write %0d beat %0d data", burst.index, burst.beat
              ));
        check(beat.last == (burst.beat == burst.len - 1), $sformatf(
              "write %0d beat %0d wlast", burst.index, burst.beat));
        host_mem[(burst.addr>>5)+burst.beat] = beat.data;
        wbursts[0].beat++;
        if (wbursts[0].beat == burst.len) begin
          automatic bresp_t response;
          wbursts.pop_front();
          response.index = burst.index;
          response.ready = cycle + 1 + ($urandom % MAX_LATENCY);
          if (response.ready < last_b_ready) response.ready = last_b_ready;
          last_b_ready = response.ready;
          bresps.push_back(response);
          w_index++;
        end
      end

      // Cancel the waiting writes of an SA named by a fault or a failing B response
      fail_last = 1'b0;
      for (int source = 0; source < 5; source++) begin
        if (ctl_flt_valid[source]) begin
          cancel_sa(int'(ctl_flt_sa[12*source+:12]));
          stat_fault_pulses++;
        end
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00) begin
        fail_last = 1'b1;
        fail_last_sa = writes[bresps[0].index].sa;
        cancel_sa(fail_last_sa);
      end
      skip_cancelled();

      // Write response, delayed and in order
      if (m_axi_bvalid && m_axi_bready) begin
        automatic bresp_t response = bresps.pop_front();
        automatic int sa = writes[response.index].sa;
        writes[response.index].err = (m_axi_bresp != 2'b00);
        wr_done[sa] = (wr_done.exists(sa) ? wr_done[sa] : 0) + 1;
        writes_open--;
        m_axi_bvalid <= 1'b0;
      end else if (!m_axi_bvalid && bresps.size() > 0 && bresps[0].ready <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid <= 4'd0;
        m_axi_bresp <= pick(ERROR_PERCENT) ? (pick(50) ? 2'b10 : 2'b11) : 2'b00;
      end
    end else begin
      // The bridge drops every response while the unit is in reset
      m_axi_rvalid  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
    end
  end

  // Quiet ports during reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_bready && !m_axi_rready &&
            !mem_fill_ready && !mem_wr_ready && !mem_fd_valid && !mem_wd_valid,
          "valid or ready high during reset");
    end
  end

  // Place one context with a given key
  task automatic put_context(int sa, bit [31:0] flags, bit [255:0] key_nist);
    longint beat_addr = ctx_addr(sa) >> 5;
    bit [255:0] beat0 = random256();
    bit [255:0] beat2;
    beat0[31:0] = flags;
    for (int b = 0; b < 32; b++) begin
      beat2[8*b+:8] = key_nist[255-8*b-:8];
    end
    host_mem[beat_addr]   = beat0;
    host_mem[beat_addr+2] = beat2;
  endtask

  // Place the HMAC key of a context, byte 0 at offset 0x060
  task automatic put_hmac_key(int sa, bit [255:0] key_bytes);
    host_mem[(ctx_addr(sa)>>5)+3] = key_bytes;
  endtask

  // Run one fill and wait for its done
  task automatic directed_fill(int sa, int bound = ENGINE_BOUND);
    int start_fills = stat_fills;
    @(posedge clk);
    direct_fill_sa = sa;
    direct_fill = 1'b1;
    for (int i = 0; i < 2000 && stat_fills == start_fills; i++) @(posedge clk);
    check(stat_fills > start_fills, $sformatf("directed fill of SA %0d finished", sa));
    $display("sacmem: SA %0d fill engine took %0d cycles from the last read beat to fill done", sa,
             fd_rise_cycle - rlast_cycle);
    check(fd_rise_cycle - rlast_cycle <= bound, $sformatf(
          "fill engine latency within %0d cycles", bound));
  endtask

  task automatic wait_idle(int limit, string phase);
    int i;
    for (i = 0; i < limit; i++) begin
      @(posedge clk);
      if (fills_in_dut == 0 && writes_in_dut == 0 && !ctl_fill_valid && !ctl_wr_valid) break;
    end
    check(i < limit, $sformatf(
          "%s drained (fills %0d, writes %0d)", phase, fills_in_dut, writes_in_dut));
  endtask

  task automatic reset_cycles(int count);
    rst_n <= 1'b0;
    repeat (count) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    int seed;
    bit [1919:0] rk;
    bit [127:0] h;
    bit [127:0] h2;
    bit [255:0] ipad;
    bit [255:0] opad;
    bit [255:0] hmac_key;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("sacmem: direction %0d, seed %0d", DIRECTION, seed);

    // Reset from power-up, with a falling edge so that flops start from random values
    #0.2 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // FIPS-197 and GCM zero-key vectors, with a quick memory
    $display("sacmem: directed key vectors");
    put_context(1, 32'h0000_0001, {128'h2b7e151628aed2a6abf7158809cf4f3c, 128'h0});
    put_context(2, 32'h0000_0009,
                256'h603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4);
    put_context(3, 32'h0000_0001, 256'h0);
    put_context(4, 32'h0000_0009, 256'h0);
    directed_fill(1);
    check(mem_fd_rk[128*10+:128] == 128'hd014f9a8c9ee2589e13f0cc8b6630ca6,
          "FIPS-197 AES-128 round key 10");
    directed_fill(2);
    check(mem_fd_rk[128*14+:128] == 128'hfe4890d1e6188d0b046df344706c631e,
          "FIPS-197 AES-256 round key 14");
    directed_fill(3);
    check(mem_fd_hk[127:0] == 128'h66e94bd4ef8a2c3b884cfa59ca342b2e, "H for the zero AES-128 key");
    sacmem_ref_keys('0, 0, rk, h, h2);
    check(h == 128'h66e94bd4ef8a2c3b884cfa59ca342b2e, "reference H for the zero AES-128 key");
    directed_fill(4);
    check(mem_fd_hk[127:0] == 128'hdc95c078a2408989ad48a21492842087, "H for the zero AES-256 key");

    // Pad states for the HMAC key 00 01 .. 1f, typed in from a Python SHA-256 run
    $display("sacmem: directed CBC fills");
    for (int b = 0; b < 32; b++) hmac_key[8*b+:8] = 8'(b);
    put_context(7, 32'h0000_0005, {128'h2b7e151628aed2a6abf7158809cf4f3c, 128'h0});
    put_hmac_key(7, hmac_key);
    put_context(8, 32'h0000_000D,
                256'h603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4);
    put_hmac_key(8, hmac_key);
    sacmem_ref_pads(hmac_key, ipad, opad);
    check(ipad == 256'h82a26513761c632fbc26416e638933010a68c71d1fe0fa8dae920cf900f3f280 &&
          opad == 256'h2367d3671fd96f8babce4f4dfcaef265bc99abd9c4550ac474cb6365b8eef166,
          "reference pad states for key 00 01 .. 1f");
    directed_fill(7, CBC_ENGINE_BOUND);
    check(mem_fd_hk[255:0] == 256'h82a26513761c632fbc26416e638933010a68c71d1fe0fa8dae920cf900f3f280,
          "ipad state for key 00 01 .. 1f");
    check(mem_fd_hk[511:256] ==
          256'h2367d3671fd96f8babce4f4dfcaef265bc99abd9c4550ac474cb6365b8eef166,
          "opad state for key 00 01 .. 1f");
    check(mem_fd_rk[128*10+:128] == 128'hd014f9a8c9ee2589e13f0cc8b6630ca6,
          "CBC SA keeps the FIPS-197 AES-128 round key 10");
    directed_fill(8, CBC_ENGINE_BOUND);
    check(mem_fd_hk[255:0] == ipad && mem_fd_hk[511:256] == opad,
          "pad states of an AES-256 CBC SA");
    check(mem_fd_rk[128*14+:128] == 128'hfe4890d1e6188d0b046df344706c631e,
          "CBC SA keeps the FIPS-197 AES-256 round key 14");

    // Random fills and writes
    $display("sacmem: random traffic, %0d cycles", RANDOM_CYCLES);
    gen_fill  = 1'b1;
    gen_write = 1'b1;
    repeat (RANDOM_CYCLES / 2) @(posedge clk);
    $display("sacmem: %0d fills, %0d writes so far", stat_fills, stat_writes);

    // Burst of requests to fill every slot
    fill_percent = 90;
    write_percent = 60;
    sa_span = 64;
    repeat (RANDOM_CYCLES / 4) @(posedge clk);
    fill_percent = 20;
    write_percent = 15;
    sa_span = 16;
    repeat (RANDOM_CYCLES / 4) @(posedge clk);
    gen_fill  = 1'b0;
    gen_write = 1'b0;
    wait_idle(20000, "random traffic");
    $display("sacmem: %0d fills, %0d writes after drain", stat_fills, stat_writes);

    // Reset in mid-traffic, then a request in the first cycle after it
    $display("sacmem: reset under traffic");
    gen_fill = 1'b1;
    gen_write = 1'b1;
    fill_percent = 60;
    write_percent = 40;
    repeat (3000) @(posedge clk);
    gen_fill  = 1'b0;
    gen_write = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    clear_state();
    repeat (4) @(posedge clk);
    direct_fill_sa = 5;
    direct_fill = 1'b1;
    direct_write_sa = 6;
    direct_write = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    fill_percent = 20;
    write_percent = 15;
    gen_fill = 1'b1;
    gen_write = 1'b1;
    repeat (RANDOM_CYCLES / 4) @(posedge clk);
    gen_fill  = 1'b0;
    gen_write = 1'b0;
    wait_idle(20000, "traffic after reset");

    $display("sacmem: fills %0d (errors %0d, waited on a write %0d), writes %0d (errors %0d)",
             stat_fills, stat_fill_errors, stat_waited, stat_writes, stat_write_errors);
    $display(
        "sacmem: interleaved beats %0d, refused fills %0d, refused writes %0d, peak reads %0d, peak writes %0d",
        stat_interleaved, stat_fill_full, stat_write_full, stat_max_reads, stat_max_writes);
    $display("sacmem: CBC fills %0d, fault pulses %0d, cancelled writes %0d", stat_cbc_fills,
             stat_fault_pulses, stat_write_cancels);
    check(stat_write_cancels > 10, "writes cancelled after a fault");
    check(stat_cbc_fills > 50, "CBC fills checked");
    check(stat_waited > 10, "fills that waited on a write");
    check(stat_fill_errors > 5 && stat_write_errors > 5, "errors injected and reported");
    check(stat_max_reads == 8 && stat_max_writes == 4, "eight reads and four writes in flight");
    check(stat_interleaved > 100, "interleaved read data");
    $display("sacmem: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
