// SA table unit test

module tb_lkp;

  localparam [1:0] KIND_PROCESS = 2'd0;
  localparam [1:0] KIND_EXCEPTION = 2'd1;
  localparam [1:0] KIND_DROP = 2'd2;
  localparam [1:0] KIND_BYPASS = 2'd3;
  localparam [7:0] RSN_NONE = 8'h00;
  localparam [7:0] RSN_NO_SA = 8'h06;
  localparam [3:0] OP_INSTALL = 4'h1;
  localparam [3:0] OP_INSERT = 4'h5;
  localparam [3:0] OP_DELETE = 4'h6;
  localparam [7:0] ST_OK = 8'h00;
  localparam [7:0] ST_BAD_OP = 8'h01;
  localparam [7:0] ST_SET_FULL = 8'h02;
  localparam [7:0] ST_NOT_FOUND = 8'h03;
  localparam [7:0] ST_EXISTS = 8'h05;
  localparam SETS = 1024;
  localparam WAYS = 4;

  typedef logic [39:0] key_t;

  typedef struct {
    bit          hit;
    logic [11:0] sa;
  } result_t;

  typedef struct {
    logic [7:0]  handle;
    logic [13:0] len;
    logic [15:0] ord;
    logic        v6;
    logic [6:0]  hlen;
    logic [7:0]  proto;
    logic [7:0]  tos;
    logic [1:0]  kind;
    logic [7:0]  rsn;
    logic [31:0] seq;
    logic [63:0] iv;
    logic        udp;
    logic [13:0] text_len;
    key_t        key;
  } dsc_t;

  typedef struct {
    dsc_t    dsc;
    int      low;
    result_t first;
  } look_t;

  typedef struct {
    key_t    key;
    result_t old_result;
    result_t new_result;
  } change_t;

  typedef struct {
    logic [3:0]  op;
    logic [11:0] sa;
    logic [7:0]  tag;
    key_t        key;
  } cmd_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Connect the device under test
  logic        frm_dsc_valid = 1'b0;
  logic        lkp_dsc_ready;
  logic [ 7:0] frm_dsc_handle = '0;
  logic [13:0] frm_dsc_len = '0;
  logic [11:0] frm_dsc_sa = '0;
  logic [15:0] frm_dsc_ord = '0;
  logic        frm_dsc_v6 = 1'b0;
  logic [ 6:0] frm_dsc_hlen = '0;
  logic [ 7:0] frm_dsc_proto = '0;
  logic [ 7:0] frm_dsc_tos = '0;
  logic [ 1:0] frm_dsc_kind = '0;
  logic [ 7:0] frm_dsc_rsn = '0;
  logic [31:0] frm_dsc_spi = '0;
  logic [ 7:0] frm_dsc_lai = '0;
  logic [31:0] frm_dsc_seq_lo = '0;
  logic [63:0] frm_dsc_iv = '0;
  logic        frm_dsc_udp = 1'b0;
  logic [13:0] frm_dsc_text_len = '0;
  logic        lkp_dsc_valid;
  logic        sac_dsc_ready = 1'b1;
  logic [ 7:0] lkp_dsc_handle;
  logic [13:0] lkp_dsc_len;
  logic [11:0] lkp_dsc_sa;
  logic [15:0] lkp_dsc_ord;
  logic        lkp_dsc_v6;
  logic [ 6:0] lkp_dsc_hlen;
  logic [ 7:0] lkp_dsc_proto;
  logic [ 7:0] lkp_dsc_tos;
  logic [ 1:0] lkp_dsc_kind;
  logic [ 7:0] lkp_dsc_rsn;
  logic [31:0] lkp_dsc_seq_lo;
  logic [63:0] lkp_dsc_iv;
  logic        lkp_dsc_udp;
  logic [13:0] lkp_dsc_text_len;
  logic        evt_cmd_valid = 1'b0;
  logic        lkp_cmd_ready;
  logic [ 3:0] evt_cmd_op = '0;
  logic [11:0] evt_cmd_sa = '0;
  logic [ 7:0] evt_cmd_tag = '0;
  logic [31:0] evt_cmd_arg = '0;
  logic [ 7:0] evt_cmd_lai = '0;
  logic        lkp_cmd_done;
  logic [ 7:0] lkp_cmd_done_tag;
  logic [ 7:0] lkp_cmd_done_status;
  logic [ 3:0] lkp_cmd_done_op;
  logic [11:0] lkp_cmd_done_sa;

  sk_lkp dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .frm_dsc_valid      (frm_dsc_valid),
      .lkp_dsc_ready      (lkp_dsc_ready),
      .frm_dsc_handle     (frm_dsc_handle),
      .frm_dsc_len        (frm_dsc_len),
      .frm_dsc_sa         (frm_dsc_sa),
      .frm_dsc_ord        (frm_dsc_ord),
      .frm_dsc_v6         (frm_dsc_v6),
      .frm_dsc_hlen       (frm_dsc_hlen),
      .frm_dsc_proto      (frm_dsc_proto),
      .frm_dsc_tos        (frm_dsc_tos),
      .frm_dsc_kind       (frm_dsc_kind),
      .frm_dsc_rsn        (frm_dsc_rsn),
      .frm_dsc_spi        (frm_dsc_spi),
      .frm_dsc_lai        (frm_dsc_lai),
      .frm_dsc_seq_lo     (frm_dsc_seq_lo),
      .frm_dsc_iv         (frm_dsc_iv),
      .frm_dsc_udp        (frm_dsc_udp),
      .frm_dsc_text_len   (frm_dsc_text_len),
      .lkp_dsc_valid      (lkp_dsc_valid),
      .sac_dsc_ready      (sac_dsc_ready),
      .lkp_dsc_handle     (lkp_dsc_handle),
      .lkp_dsc_len        (lkp_dsc_len),
      .lkp_dsc_sa         (lkp_dsc_sa),
      .lkp_dsc_ord        (lkp_dsc_ord),
      .lkp_dsc_v6         (lkp_dsc_v6),
      .lkp_dsc_hlen       (lkp_dsc_hlen),
      .lkp_dsc_proto      (lkp_dsc_proto),
      .lkp_dsc_tos        (lkp_dsc_tos),
      .lkp_dsc_kind       (lkp_dsc_kind),
      .lkp_dsc_rsn        (lkp_dsc_rsn),
      .lkp_dsc_seq_lo     (lkp_dsc_seq_lo),
      .lkp_dsc_iv         (lkp_dsc_iv),
      .lkp_dsc_udp        (lkp_dsc_udp),
      .lkp_dsc_text_len   (lkp_dsc_text_len),
      .evt_cmd_valid      (evt_cmd_valid),
      .lkp_cmd_ready      (lkp_cmd_ready),
      .evt_cmd_op         (evt_cmd_op),
      .evt_cmd_sa         (evt_cmd_sa),
      .evt_cmd_tag        (evt_cmd_tag),
      .evt_cmd_arg        (evt_cmd_arg),
      .evt_cmd_lai        (evt_cmd_lai),
      .lkp_cmd_done       (lkp_cmd_done),
      .lkp_cmd_done_tag   (lkp_cmd_done_tag),
      .lkp_cmd_done_status(lkp_cmd_done_status),
      .lkp_cmd_done_op    (lkp_cmd_done_op),
      .lkp_cmd_done_sa    (lkp_cmd_done_sa)
  );

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    failed++;
    $display("  FAIL @%0d %s", cycle, text);
  endtask

  // Reference table: a key map for lookups and a way map for placement
  logic [11:0] model_sa[key_t];
  bit          way_used[ SETS] [WAYS];
  key_t        way_key [ SETS] [WAYS];

  function automatic int set_of(key_t key);
    logic [31:0] spi = key[39:8];
    logic [ 7:0] lai = key[7:0];
    logic [ 9:0] set;
    set = spi[9:0] ^ spi[19:10] ^ spi[29:20] ^ {spi[31:30], lai};
    return int'(set);
  endfunction

  function automatic result_t model_result(key_t key);
    result_t r;
    r.hit = model_sa.exists(key);
    r.sa  = r.hit ? model_sa[key] : 12'd0;
    return r;
  endfunction

  // Build a key that falls in a chosen set
  function automatic key_t key_in_set(int set);
    logic [31:0] spi = $urandom;
    logic [ 9:0] fold;
    fold = spi[9:0] ^ spi[19:10] ^ spi[29:20] ^ 10'(set);
    spi[31:30] = fold[9:8];
    return {spi, fold[7:0]};
  endfunction

  // Table versions since reset: changes[i] is what command i did
  change_t changes[$];
  int accepted_cmds = 0;
  int done_cmds = 0;
  bit cmd_busy = 0;
  cmd_t cmd_now;
  logic [7:0] cmd_status_now;
  int status_seen[int];
  int races = 0;
  int reset_epoch = 0;

  // Apply a command to the model when it is accepted, since commands run
  // one at a time and their outcome is fixed by then
  function automatic logic [7:0] model_apply(cmd_t c);
    change_t ch;
    int set = set_of(c.key);
    logic [7:0] status;
    ch.key = c.key;
    ch.old_result = model_result(c.key);
    if (c.op == OP_INSERT) begin
      if (model_sa.exists(c.key)) begin
        status = ST_EXISTS;
      end else begin
        int way = -1;
        for (int w = WAYS - 1; w >= 0; w--) if (!way_used[set][w]) way = w;
        if (way < 0) begin
          status = ST_SET_FULL;
        end else begin
          status = ST_OK;
          way_used[set][way] = 1;
          way_key[set][way] = c.key;
          model_sa[c.key] = c.sa;
        end
      end
    end else if (c.op == OP_DELETE) begin
      if (!model_sa.exists(c.key)) begin
        status = ST_NOT_FOUND;
      end else begin
        status = ST_OK;
        model_sa.delete(c.key);
        for (int w = 0; w < WAYS; w++) begin
          if (way_used[set][w] && way_key[set][w] == c.key) way_used[set][w] = 0;
        end
      end
    end else begin
      status = ST_BAD_OP;
    end
    ch.new_result = model_result(c.key);
    changes.push_back(ch);
    return status;
  endfunction

  // Lookups in flight, oldest first
  look_t looks[$];

  // Results a lookup may give: the table when it was accepted, or after
  // any command accepted before it left
  function automatic bit allowed(look_t l, result_t got, output int choices);
    bit ok = (got == l.first);
    choices = 1;
    for (int i = l.low; i < accepted_cmds; i++) begin
      if (changes[i].key == l.dsc.key) begin
        if (changes[i].new_result != l.first) choices++;
        if (got == changes[i].new_result) ok = 1;
      end
    end
    return ok;
  endfunction

  // Monitor handshakes in a fixed order each cycle: completions, outputs,
  // command accepts, descriptor accepts
  int looks_out = 0;
  int looks_in = 0;
  int cmds_done_total = 0;
  bit dsc_accepted = 0;
  bit cmd_accepted = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      looks.delete();
      changes.delete();
      model_sa.delete();
      foreach (way_used[s, w]) way_used[s][w] = 0;
      accepted_cmds = 0;
      done_cmds = 0;
      cmd_busy = 0;
    end else begin
      if (lkp_cmd_done) begin
        if (!cmd_busy) begin
          fail("command done without a command");
        end else begin
          int set;
          bit ok;
          logic [3:0] used;
          set = set_of(cmd_now.key);
          for (int w = 0; w < WAYS; w++) used[w] = way_used[set][w];
          ok = (lkp_cmd_done_tag == cmd_now.tag) && (lkp_cmd_done_op == cmd_now.op)
              && (lkp_cmd_done_sa == cmd_now.sa) && (lkp_cmd_done_status == cmd_status_now);
          if (cmd_now.op == OP_INSERT || cmd_now.op == OP_DELETE) begin
            ok = ok && (dut.valid_bits[set*WAYS+:WAYS] == used);
          end
          if (ok) begin
            passed++;
          end else begin
            fail($sformatf(
                 "command op %0d key %h: done tag %h op %0d sa %h status %h ways %b",
                 cmd_now.op,
                 cmd_now.key,
                 lkp_cmd_done_tag,
                 lkp_cmd_done_op,
                 lkp_cmd_done_sa,
                 lkp_cmd_done_status,
                 dut.valid_bits[set*WAYS+:WAYS]
                 ));
            $display("       want tag %h op %0d sa %h status %h ways %b", cmd_now.tag, cmd_now.op,
                     cmd_now.sa, cmd_status_now, used);
          end
          status_seen[{cmd_now.op, cmd_status_now}]++;
          done_cmds++;
          cmds_done_total++;
          cmd_busy = 0;
        end
      end

      if (lkp_dsc_valid && sac_dsc_ready) begin
        if (looks.size() == 0) begin
          fail($sformatf("unexpected descriptor ord %0d", lkp_dsc_ord));
        end else begin
          look_t   l;
          dsc_t    d;
          result_t got;
          bit      ok;
          int      choices;
          l = looks.pop_front();
          d = l.dsc;
          ok = (lkp_dsc_handle == d.handle) && (lkp_dsc_len == d.len) && (lkp_dsc_ord == d.ord)
              && (lkp_dsc_v6 == d.v6) && (lkp_dsc_hlen == d.hlen) && (lkp_dsc_proto == d.proto)
              && (lkp_dsc_tos == d.tos) && (lkp_dsc_seq_lo == d.seq) && (lkp_dsc_iv == d.iv)
              && (lkp_dsc_udp == d.udp) && (lkp_dsc_text_len == d.text_len);
          if (d.kind == KIND_PROCESS) begin
            got.hit = (lkp_dsc_kind == KIND_PROCESS);
            got.sa  = lkp_dsc_sa;
            if (got.hit) begin
              ok = ok && (lkp_dsc_rsn == d.rsn);
            end else begin
              ok = ok && (lkp_dsc_kind == KIND_DROP) && (lkp_dsc_rsn == RSN_NO_SA)
                  && (lkp_dsc_sa == 12'd0);
            end
            ok = ok && allowed(l, got, choices);
            if (choices > 1) races++;
          end else begin
            ok = ok && (lkp_dsc_kind == d.kind) && (lkp_dsc_rsn == d.rsn) && (lkp_dsc_sa == 12'd0);
          end
          if (ok) begin
            passed++;
          end else begin
            fail($sformatf(
                 "ord %0d key %h kind %0d: got kind %0d rsn %h sa %h, first %0d/%h",
                 d.ord,
                 d.key,
                 d.kind,
                 lkp_dsc_kind,
                 lkp_dsc_rsn,
                 lkp_dsc_sa,
                 l.first.hit,
                 l.first.sa
                 ));
          end
          looks_out++;
        end
      end

      if (evt_cmd_valid && lkp_cmd_ready) begin
        cmd_t c;
        c.op  = evt_cmd_op;
        c.sa  = evt_cmd_sa;
        c.tag = evt_cmd_tag;
        c.key = {evt_cmd_arg, evt_cmd_lai};
        if (cmd_busy) fail("command accepted while another runs");
        cmd_now = c;
        cmd_status_now = model_apply(c);
        accepted_cmds++;
        cmd_busy = 1;
        cmd_accepted = 1;
      end

      if (frm_dsc_valid && lkp_dsc_ready) begin
        look_t l;
        l.dsc.handle = frm_dsc_handle;
        l.dsc.len = frm_dsc_len;
        l.dsc.ord = frm_dsc_ord;
        l.dsc.v6 = frm_dsc_v6;
        l.dsc.hlen = frm_dsc_hlen;
        l.dsc.proto = frm_dsc_proto;
        l.dsc.tos = frm_dsc_tos;
        l.dsc.kind = frm_dsc_kind;
        l.dsc.rsn = frm_dsc_rsn;
        l.dsc.seq = frm_dsc_seq_lo;
        l.dsc.iv = frm_dsc_iv;
        l.dsc.udp = frm_dsc_udp;
        l.dsc.text_len = frm_dsc_text_len;
        l.dsc.key = {frm_dsc_spi, frm_dsc_lai};
        l.low = done_cmds;
        l.first = model_result(l.dsc.key);
        if (accepted_cmds > done_cmds && changes[done_cmds].key == l.dsc.key) begin
          l.first = changes[done_cmds].old_result;
        end
        looks.push_back(l);
        looks_in++;
        dsc_accepted = 1;
      end
    end
  end

  // Keys: a few crowded sets and a spread of single keys
  key_t pool[$];
  int hot_sets[$];

  task automatic build_pool();
    pool.delete();
    hot_sets.delete();
    for (int i = 0; i < 8; i++) begin
      int set = $urandom_range(SETS - 1);
      hot_sets.push_back(set);
      for (int k = 0; k < 6; k++) pool.push_back(key_in_set(set));
    end
    for (int i = 0; i < 40; i++) pool.push_back({32'($urandom), 8'($urandom)});
  endtask

  function automatic key_t pick_key(int pool_pct);
    if ($urandom_range(99) < pool_pct && pool.size() != 0)
      return pool[$urandom_range(pool.size()-1)];
    return {32'($urandom), 8'($urandom)};
  endfunction

  // Descriptor source: random traffic, a forced key, or a directed queue
  int dsc_pct = 0;
  int process_pct = 85;
  int pool_pct = 75;
  bit force_key_on = 0;
  key_t force_key;
  dsc_t directed[$];
  logic [15:0] next_ord = 0;

  function automatic dsc_t random_dsc();
    dsc_t d;
    d.handle = 8'($urandom);
    d.len = 14'($urandom_range(40, 9216));
    d.ord = next_ord;
    d.v6 = $urandom_range(1);
    d.hlen = d.v6 ? 7'd40 : 7'd20;
    d.proto = $urandom_range(1) ? 8'd50 : 8'd17;
    d.tos = 8'($urandom);
    if ($urandom_range(99) < process_pct) begin
      d.kind = KIND_PROCESS;
      d.rsn  = RSN_NONE;
    end else begin
      case ($urandom_range(
          2
      ))
        0: d.kind = KIND_EXCEPTION;
        1: d.kind = KIND_DROP;
        default: d.kind = KIND_BYPASS;
      endcase
      d.rsn = (d.kind == KIND_BYPASS) ? RSN_NONE : 8'($urandom_range(1, 5));
    end
    d.seq = $urandom;
    d.iv = {$urandom, $urandom};
    d.udp = $urandom_range(1);
    d.text_len = 14'($urandom);
    d.key = force_key_on ? force_key : pick_key(pool_pct);
    return d;
  endfunction

  task automatic drive_dsc(dsc_t d);
    frm_dsc_valid    <= 1'b1;
    frm_dsc_handle   <= d.handle;
    frm_dsc_len      <= d.len;
    frm_dsc_ord      <= d.ord;
    frm_dsc_v6       <= d.v6;
    frm_dsc_hlen     <= d.hlen;
    frm_dsc_proto    <= d.proto;
    frm_dsc_tos      <= d.tos;
    frm_dsc_kind     <= d.kind;
    frm_dsc_rsn      <= d.rsn;
    frm_dsc_spi      <= d.key[39:8];
    frm_dsc_lai      <= d.key[7:0];
    frm_dsc_seq_lo   <= d.seq;
    frm_dsc_iv       <= d.iv;
    frm_dsc_udp      <= d.udp;
    frm_dsc_text_len <= d.text_len;
    next_ord++;
  endtask

  always @(negedge clk) begin
    if (!frm_dsc_valid || dsc_accepted) begin
      dsc_accepted = 0;
      if (directed.size() != 0) begin
        dsc_t d;
        d = directed.pop_front();
        d.ord = next_ord;
        drive_dsc(d);
      end else if ($urandom_range(99) < dsc_pct) begin
        drive_dsc(random_dsc());
      end else begin
        frm_dsc_valid <= 1'b0;
      end
    end
  end

  // Output backpressure
  int ready_pct = 100;

  always @(negedge clk) begin
    sac_dsc_ready <= ($urandom_range(99) < ready_pct);
  end

  // Run one command to completion; a reset abandons it
  task automatic run_cmd(input logic [3:0] op, input key_t key, input logic [11:0] sa);
    int epoch = reset_epoch;
    @(negedge clk);
    evt_cmd_valid <= 1'b1;
    evt_cmd_op    <= op;
    evt_cmd_sa    <= sa;
    evt_cmd_tag   <= 8'($urandom);
    evt_cmd_arg   <= key[39:8];
    evt_cmd_lai   <= key[7:0];
    cmd_accepted = 0;
    do @(negedge clk); while (!cmd_accepted && epoch == reset_epoch);
    evt_cmd_valid <= 1'b0;
    while (cmd_busy && epoch == reset_epoch) @(negedge clk);
  endtask

  // Random command stream: inserts, deletes, duplicates and full sets
  bit cmd_stream_on = 0;
  int cmd_gap_max = 8;

  task automatic random_cmd();
    key_t key = pick_key(90);
    if ($urandom_range(99) < 60) run_cmd(OP_INSERT, key, 12'($urandom));
    else run_cmd(OP_DELETE, key, 12'($urandom));
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (cmd_stream_on && rst_n) begin
        random_cmd();
        repeat ($urandom_range(0, cmd_gap_max)) @(negedge clk);
      end
    end
  end

  // Wait until every descriptor and command has come out
  task automatic drain(input string phase);
    int wait_cycles = 0;
    while ((looks.size() != 0 || cmd_busy || frm_dsc_valid || directed.size() != 0)
           && wait_cycles < 4000) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (looks.size() != 0 || cmd_busy) begin
      fail($sformatf("%s: %0d descriptors or a command missing", phase, looks.size()));
      looks.delete();
    end
    $display("  %s done: %0d passed, %0d failed so far", phase, passed, failed);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    reset_epoch++;
    repeat (cycles) begin
      @(negedge clk);
      if (lkp_dsc_ready || lkp_cmd_ready || lkp_dsc_valid || lkp_cmd_done) begin
        fail("ready or valid driven in reset");
      end
    end
  endtask

  task automatic count_status(input logic [3:0] op, input logic [7:0] status, input string name);
    if (status_seen.exists({op, status}) && status_seen[{op, status}] > 0) begin
      passed++;
      $display("  %s seen %0d times", name, status_seen[{op, status}]);
    end else begin
      fail($sformatf("%s never seen", name));
    end
  endtask

  // Measure the descriptor rate over a window with continuous input
  task automatic measure_rate(input string name, input int window);
    int start_in = looks_in;
    int taken;
    repeat (window) @(negedge clk);
    taken = looks_in - start_in;
    $display("  %s: %0d descriptors in %0d cycles", name, taken, window);
    if (taken >= window / 2 - 1) passed++;
    else fail($sformatf("%s: rate below one every two cycles", name));
  endtask

  initial begin
    key_t key;
    key_t keys[$];

    $display("lkp: reset");
    build_pool();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Insert, find, refuse a duplicate, delete and miss one key
    $display("lkp: directed commands");
    key = {32'h1234_5678, 8'h9A};
    run_cmd(OP_DELETE, key, 12'h000);
    run_cmd(OP_INSERT, key, 12'hABC);
    run_cmd(OP_INSERT, key, 12'h123);
    begin
      dsc_t d;
      force_key_on = 1;
      force_key = key;
      d = random_dsc();
      d.kind = KIND_PROCESS;
      d.rsn = RSN_NONE;
      directed.push_back(d);
      force_key_on = 0;
    end
    drain("directed insert");
    run_cmd(OP_DELETE, key, 12'h000);
    run_cmd(OP_DELETE, key, 12'h000);
    run_cmd(OP_INSTALL, key, 12'h001);

    // Fill one set, overflow it, free the middle way and refill it
    keys.delete();
    for (int i = 0; i < 5; i++) keys.push_back(key_in_set(777));
    for (int i = 0; i < 5; i++) run_cmd(OP_INSERT, keys[i], 12'(100 + i));
    run_cmd(OP_DELETE, keys[1], 12'h000);
    run_cmd(OP_INSERT, keys[4], 12'h104);
    run_cmd(OP_INSERT, keys[1], 12'h101);
    foreach (keys[i]) begin
      dsc_t d;
      force_key_on = 1;
      force_key = keys[i];
      d = random_dsc();
      d.kind = KIND_PROCESS;
      d.rsn = RSN_NONE;
      directed.push_back(d);
    end
    force_key_on = 0;
    drain("directed set");

    // Look up at full rate with no commands
    $display("lkp: full-rate lookups");
    dsc_pct   = 100;
    ready_pct = 100;
    measure_rate("lookups alone", 400);
    dsc_pct = 0;
    drain("full-rate lookups");

    // Keep lookups at full rate while commands run back to back
    $display("lkp: full-rate lookups with commands");
    dsc_pct = 100;
    cmd_gap_max = 0;
    cmd_stream_on = 1;
    begin
      int start_done;
      start_done = cmds_done_total;
      measure_rate("lookups beside commands", 2000);
      $display("  %0d commands completed beside them", cmds_done_total - start_done);
      if (cmds_done_total - start_done >= 100) passed++;
      else fail("commands starved by lookups");
    end
    cmd_stream_on = 0;
    dsc_pct = 0;
    drain("lookups with commands");

    // Random traffic, commands and output stalls
    $display("lkp: random traffic with backpressure");
    dsc_pct = 70;
    ready_pct = 60;
    cmd_gap_max = 6;
    cmd_stream_on = 1;
    repeat (20000) @(negedge clk);
    cmd_stream_on = 0;
    dsc_pct = 0;
    ready_pct = 100;
    drain("random traffic");

    // Stall the output for long stretches
    $display("lkp: long output stalls");
    dsc_pct = 100;
    cmd_stream_on = 1;
    for (int i = 0; i < 20; i++) begin
      ready_pct = 0;
      repeat ($urandom_range(5, 60)) @(negedge clk);
      ready_pct = 100;
      repeat ($urandom_range(1, 20)) @(negedge clk);
    end
    cmd_stream_on = 0;
    dsc_pct = 0;
    drain("long stalls");

    // Look a key up on every slot while it is inserted and deleted
    $display("lkp: lookups meeting commands on their key");
    begin
      int start_races;
      start_races = races;
      dsc_pct = 100;
      process_pct = 100;
      for (int i = 0; i < 40; i++) begin
        int set;
        do set = $urandom_range(SETS - 1); while (set inside {hot_sets} || set == 777);
        key = key_in_set(set);
        force_key = key;
        force_key_on = 1;
        repeat ($urandom_range(0, 3)) @(negedge clk);
        run_cmd(OP_INSERT, key, 12'($urandom));
        repeat ($urandom_range(0, 3)) @(negedge clk);
        run_cmd(OP_DELETE, key, 12'h000);
      end
      force_key_on = 0;
      dsc_pct = 0;
      process_pct = 85;
      drain("lookups meeting commands");
      $display("  %0d lookups could see either side of a command", races - start_races);
      if (races - start_races >= 40) passed++;
      else fail("too few lookups met a command");
    end

    // Reset in mid-traffic, then look up and insert in the first cycle
    $display("lkp: reset in mid-traffic");
    build_pool();
    keys.delete();
    for (int i = 0; i < 4; i++) keys.push_back(pool[i]);
    for (int i = 0; i < 4; i++) run_cmd(OP_INSERT, keys[i], 12'(200 + i));
    dsc_pct = 80;
    ready_pct = 70;
    cmd_gap_max = 2;
    cmd_stream_on = 1;
    repeat ($urandom_range(200, 400)) @(negedge clk);
    cmd_stream_on = 0;
    do_reset(3);
    dsc_pct   = 0;
    ready_pct = 100;
    begin
      dsc_t d;
      force_key_on = 1;
      force_key = keys[0];
      d = random_dsc();
      force_key_on = 0;
      d.kind = KIND_PROCESS;
      d.rsn = RSN_NONE;
      directed.push_back(d);
      @(negedge clk);
      evt_cmd_valid <= 1'b1;
      evt_cmd_op    <= OP_INSERT;
      evt_cmd_sa    <= 12'h3A5;
      evt_cmd_tag   <= 8'h77;
      evt_cmd_arg   <= keys[1][39:8];
      evt_cmd_lai   <= keys[1][7:0];
      cmd_accepted = 0;
      rst_n = 1'b1;
      do @(negedge clk); while (!cmd_accepted);
      evt_cmd_valid <= 1'b0;
      while (cmd_busy) @(negedge clk);
    end
    drain("first cycles after reset");
    foreach (keys[i]) begin
      dsc_t d;
      force_key_on = 1;
      force_key = keys[i];
      d = random_dsc();
      d.kind = KIND_PROCESS;
      d.rsn = RSN_NONE;
      directed.push_back(d);
    end
    force_key_on = 0;
    drain("after reset");

    // Reset during a command write
    $display("lkp: reset during commands");
    for (int i = 0; i < 10; i++) begin
      fork
        run_cmd(OP_INSERT, pick_key(90), 12'($urandom));
        begin
          repeat ($urandom_range(1, 5)) @(negedge clk);
          do_reset(2);
          rst_n = 1'b1;
        end
      join
      evt_cmd_valid <= 1'b0;
      dsc_pct = 50;
      repeat (20) @(negedge clk);
      random_cmd();
      dsc_pct = 0;
      drain("reset during a command");
    end

    // Every status must have come up
    $display("lkp: command outcomes");
    count_status(OP_INSERT, ST_OK, "insert done");
    count_status(OP_INSERT, ST_SET_FULL, "insert set full");
    count_status(OP_INSERT, ST_EXISTS, "insert key exists");
    count_status(OP_DELETE, ST_OK, "delete done");
    count_status(OP_DELETE, ST_NOT_FOUND, "delete not found");
    count_status(OP_INSTALL, ST_BAD_OP, "other op refused");
    $display("  %0d lookups checked, %0d met a command", looks_out, races);

    $display("lkp: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #20000000;
    $display("lkp: timeout");
    $display("lkp: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
