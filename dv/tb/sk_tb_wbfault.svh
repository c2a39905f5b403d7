// Egress write-back after a refused flush

class sk_wbfault_tests extends sk_tests;
  localparam longint unsigned LEASE_STEP = 64'd65536;
  localparam int MEM_LATENCY = 30;
  localparam int ROUNDS = 3;
  localparam int PER_SA = 3;
  localparam int AFTER = 6;

  typedef enum int {
    FOLLOW_EVICT,
    FOLLOW_UNINSTALL,
    FOLLOW_INVALIDATE
  } follow_t;

  int sa;
  longint unsigned start;

  // Every write on the bus, in AW order, and its data in W order
  int aw_sa[$];
  longint unsigned aw_cycle[$];
  longint unsigned w_seq[$];
  longint unsigned w_lease[$];
  longint unsigned w_bytes[$];
  longint unsigned w_pkts[$];
  bit [31:0] w_state[$];
  int w_beat;

  // Failing response and the writes of the SA that follow it
  longint unsigned cycle;
  longint unsigned fail_at;
  bit failed;
  bit watching;
  bit aw_open_at_fail;
  bit aw_prev;
  int stray;
  int reads_after;

  function new(sk_env env);
    super.new(env);
  endfunction

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "wb_fault": wb_fault();
      default: found = 0;
    endcase
  endtask

  function bit of_sa(longint unsigned addr);
    return addr >= env.mem.ctx_addr(sa) && addr < env.mem.ctx_addr(sa) + 512;
  endfunction

  // Follow the AXI write and read channels every cycle, between edges
  task watch_bus();
    fork
      forever begin
        @(negedge env.ctl.clk);
        cycle = env.cycle;
        if (env.ctl.rst_n) sample_bus();
      end
    join_none
  endtask

  function void sample_bus();
    bit aw_here;
    aw_here = env.axi.awvalid && of_sa(env.axi.awaddr);

    // Flag a write address of the SA raised after the failing B
    if (failed && watching && aw_here && !(aw_prev && aw_open_at_fail)) begin
      stray++;
      sk_log::error($sformatf(
                    "wb_fault: AW of SA %0d to 0x%0h at cycle %0d, %0d cycles after the failing B at cycle %0d",
                    sa,
                    env.axi.awaddr,
                    cycle,
                    cycle - fail_at,
                    fail_at
                    ));
      aw_open_at_fail = 1;
    end
    aw_prev = aw_here && !env.axi.awready;
    if (!aw_prev) aw_open_at_fail = 0;

    if (env.axi.awvalid && env.axi.awready) begin
      aw_sa.push_back(env.mem.ctx_index(env.axi.awaddr));
      aw_cycle.push_back(cycle);
    end
    if (failed && watching && env.axi.arvalid && env.axi.arready && of_sa(env.axi.araddr))
      reads_after++;

    // Collect the two data beats of every state write
    if (env.axi.wvalid && env.axi.wready) begin
      if (w_beat == 0) begin
        w_seq.push_back(env.axi.wdata[63:0]);
        w_lease.push_back(env.axi.wdata[127:64]);
        w_bytes.push_back(env.axi.wdata[191:128]);
        w_pkts.push_back(env.axi.wdata[255:192]);
      end else begin
        w_state.push_back(env.axi.wdata[31:0]);
      end
      w_beat = env.axi.wlast ? 0 : w_beat + 1;
    end

    // Note the first error response to a write of the SA
    if (env.axi.bvalid && env.axi.bready && env.mem.b_show != null &&
        of_sa(env.mem.b_show.addr) && env.axi.bresp != SK_AXI_RESP_OKAY && !failed) begin
      failed = 1;
      fail_at = cycle;
      aw_open_at_fail = env.axi.awvalid && !env.axi.awready && of_sa(env.axi.awaddr);
      sk_log::info($sformatf("wb_fault: B of the flush write of SA %0d answered %0d at cycle %0d",
                             sa, env.axi.bresp, cycle));
    end
  endfunction

  // Print the writes of the SA seen so far, from index first
  function void show_writes(int first, string when);
    for (int k = first; k < aw_sa.size(); k++) begin
      if (aw_sa[k] != sa) continue;
      sk_log::info($sformatf(
                   "wb_fault: %s write of SA %0d at cycle %0d%s SEQ S + %0d LEASE S + %0d STATE 0x%0h",
                   when,
                   sa,
                   aw_cycle[k],
                   failed && aw_cycle[k] > fail_at ?
                       $sformatf(" (failing B + %0d)", aw_cycle[k] - fail_at) : "",
                   k < w_seq.size() ? w_seq[k] - start : 0,
                   k < w_lease.size() ? w_lease[k] - start : 0,
                   k < w_state.size() ? w_state[k] : 0
                   ));
    end
  endfunction

  function int writes_of_sa();
    int n;
    n = 0;
    foreach (aw_sa[k]) if (aw_sa[k] == sa) n++;
    return n;
  endfunction

  task wait_memory_idle(int limit);
    longint unsigned deadline;
    deadline = env.cycle + limit;
    while (env.mem.outstanding() > 0 && env.cycle < deadline) env.wait_cycles(4);
    if (env.mem.outstanding() > 0)
      sk_log::error($sformatf("wb_fault: memory still busy after %0d cycles", limit));
  endtask

  // Flush refused at its B, a follow-up that could write the line, then a new context
  task wb_fault();
    sk_sa_ctx c;
    sk_sa_ctx list[$];
    sk_ctx_img_t img;
    sk_ctx_img_t want;
    int others[$];
    int seed;
    int sent;
    int writes_before;
    int first_index;
    int index;
    follow_t follow;
    bit [1:0] resp;
    bit [7:0] status;
    bit [3:0] op;
    longint unsigned byte_start;
    longint unsigned pkt_start;
    longint unsigned resume;
    longint unsigned first_number;
    longint unsigned sent_max;
    string follow_name;
    string cipher_name;
    string number_name;
    string resp_name;

    // Choose the variant from the seed
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    case (seed % 4)
      1: follow = FOLLOW_UNINSTALL;
      2: follow = FOLLOW_INVALIDATE;
      default: follow = FOLLOW_EVICT;
    endcase
    if ($test$plusargs("FOLLOW=evict")) follow = FOLLOW_EVICT;
    if ($test$plusargs("FOLLOW=uninstall")) follow = FOLLOW_UNINSTALL;
    if ($test$plusargs("FOLLOW=invalidate")) follow = FOLLOW_INVALIDATE;
    follow_name = follow == FOLLOW_EVICT ? "eviction" :
        follow == FOLLOW_UNINSTALL ? "uninstall" : "invalidate";
    resp = (seed[0] ^ seed[1]) ? SK_AXI_RESP_SLVERR : SK_AXI_RESP_DECERR;
    sa = sk_between(0, 4095);

    env.mem.set_latency(MEM_LATENCY, MEM_LATENCY, MEM_LATENCY, MEM_LATENCY);
    env.start();
    stress(100, 0);
    watching = 1;
    watch_bus();

    // Build SA a and four others of its set
    c = env.make_sa(sa, 1, sk_chance(50), sk_chance(30), seed[1], sk_chance(50));
    c.set_cbc(seed[0]);
    if (c.esn()) start = {32'($urandom_range(32'hffff, 1)), 32'($urandom)};
    else start = longint'($urandom_range(32'h7fff_ffff, 1000));
    c.seq = start;
    c.lease = start + 5;
    c.state = 0;
    c.byte_count = longint'(sk_between(0, 100000));
    c.pkt_count = longint'(sk_between(0, 1000));
    byte_start = c.byte_count;
    pkt_start = c.pkt_count;
    list.push_back(c);
    for (int k = 1; k <= 4; k++) begin
      sk_sa_ctx other = new((sa + 64 * k) % 4096);
      other.random_mode();
      if (sk_chance(25)) other.set_cbc(1);
      list.push_back(other);
      others.push_back(other.sa);
    end
    add_and_install(list);
    cipher_name = c.cbc() ? "CBC" : "GCM";
    number_name = c.esn() ? "ESN" : "32-bit";
    resp_name = resp == SK_AXI_RESP_SLVERR ? "SLVERR" : "DECERR";
    sk_log::info($sformatf(
                 "wb_fault: SA %0d (%s, %s) from S = 0x%0h, others %0d %0d %0d %0d, flush answered %s, then %s",
                 sa,
                 cipher_name,
                 number_name,
                 start,
                 others[0],
                 others[1],
                 others[2],
                 others[3],
                 resp_name,
                 follow_name
                 ));

    // Send packets of the SA and let every one leave
    sent = sk_between(3, 22);
    for (int i = 0; i < sent; i++) env.send(env.gen.random_valid(600), sa);
    env.wait_idle();
    wait_memory_idle(2000);
    sent_max = env.sb.last_seq.exists(sa) ? env.sb.last_seq[sa] : 0;
    if (sent_max != start + sent)
      sk_log::error($sformatf("wb_fault: %0d packets of SA %0d end at S + %0d", sent, sa,
                              sent_max - start));
    if (writes_of_sa() != 1 || w_seq.size() < 1 || w_seq[0] != start ||
        w_lease[0] != start + LEASE_STEP || !w_state[0][SK_STB_CHECKED_OUT])
      sk_log::error($sformatf("wb_fault: %0d writes of SA %0d before the flush, expected the lease write",
                              writes_of_sa(), sa));
    show_writes(0, "lease");
    sk_log::info($sformatf("wb_fault: %0d packets of SA %0d left, S + 1 to S + %0d", sent, sa,
                           sent_max - start));

    // Flush with the block idle and refuse its state write
    writes_before = aw_sa.size();
    env.mem.add_fault(1, sa, resp);
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(sa), 40'h0});
    env.post_command(SK_CMD_FLUSH, sa, 8'h04);
    env.wait_events(2, 3000);
    if (env.mem.faults_left() != 0) sk_log::error("wb_fault: the flush wrote nothing");
    if (!failed) sk_log::error("wb_fault: no write of the SA was refused");
    if (aw_sa.size() <= writes_before || aw_sa[writes_before] != sa ||
        w_seq.size() <= writes_before || w_state.size() <= writes_before) begin
      sk_log::error($sformatf("wb_fault: no flush write of SA %0d", sa));
    end else if (w_seq[writes_before] != start + sent ||
                 w_lease[writes_before] != start + LEASE_STEP ||
                 !w_state[writes_before][SK_STB_CHECKED_OUT]) begin
      sk_log::error($sformatf(
                    "wb_fault: flush write carries SEQ S + %0d LEASE S + %0d STATE 0x%0h, expected S + %0d, S + 65,536, CHECKED_OUT",
                    w_seq[writes_before] - start,
                    w_lease[writes_before] - start,
                    w_state[writes_before],
                    sent
                    ));
    end
    if (env.sb.exp_events.size() != 0)
      sk_log::error($sformatf("wb_fault: %0d events of the flush missing", env.sb.exp_events.size()));
    skm_fault(sa);
    sk_log::info($sformatf("wb_fault: flush done with status 0x04 and one SA-fault event, %0d cycles after the failing B",
                           cycle - fail_at));

    // Later packets of the SA drop with reason 0x09
    for (int i = 0; i < 2; i++) env.send(env.gen.random_valid(300), sa);
    env.wait_idle();
    if (!env.sb.reasons.exists(9) || env.sb.reasons[9] != 2)
      sk_log::error("wb_fault: packets after the fault did not drop with reason 0x09");

    // Run the follow-up
    case (follow)
      FOLLOW_EVICT: begin
        for (int round = 0; round < ROUNDS; round++) begin
          foreach (others[k]) burst(others[k], PER_SA, 600);
          env.wait_idle();
          sk_log::info($sformatf("wb_fault: eviction round %0d done at cycle %0d, %0d fetches", round,
                                 cycle, env.mem.reads));
        end
      end
      default: begin
        op = follow == FOLLOW_UNINSTALL ? SK_CMD_UNINSTALL : SK_CMD_INVALIDATE;
        status = 8'h00;
        env.post_command(op, sa, status);
        env.wait_events(1, 3000);
        if (follow == FOLLOW_UNINSTALL) skm_uninstall(sa);
        sk_log::info($sformatf("wb_fault: %s of SA %0d done at cycle %0d", follow_name, sa, cycle));
      end
    endcase
    env.send(env.gen.random_valid(300), sa);
    env.wait_idle();
    wait_memory_idle(2000);
    env.wait_cycles(400);

    // Host memory still holds the lease write
    show_writes(writes_before, "flush or later");
    env.mem.read_image(sa, img);
    c.seq = start;
    c.lease = start + LEASE_STEP;
    c.state = 0;
    c.state[SK_STB_CHECKED_OUT] = 1;
    c.byte_count = byte_start;
    c.pkt_count = pkt_start;
    c.to_image(want);
    foreach (img[i]) begin
      if (img[i] != want[i]) begin
        sk_log::error($sformatf(
                      "wb_fault: host memory of SA %0d holds SEQ S + %0d LEASE S + %0d BYTES %0d PKTS %0d STATE 0x%0h, expected S, S + 65,536, %0d, %0d, 0x1 (first difference at byte 0x%03h)",
                      sa,
                      sk_sa_ctx::get_le(
                          img, SK_CTX_SEQ, 8
                      ) - start,
                      sk_sa_ctx::get_le(
                          img, SK_CTX_LEASE, 8
                      ) - start,
                      sk_sa_ctx::get_le(
                          img, SK_CTX_BYTES, 8
                      ),
                      sk_sa_ctx::get_le(
                          img, SK_CTX_PKTS, 8
                      ),
                      sk_sa_ctx::get_le(
                          img, SK_CTX_STATE, 4
                      ),
                      byte_start,
                      pkt_start,
                      i
                      ));
        break;
      end
    end

    // Write a new context at the base, keeping the state host memory holds
    c.from_image(img);
    c.to_image(want);
    env.mem.write_image(sa, want);
    sk_log::info($sformatf("wb_fault: new context of SA %0d written at cycle %0d", sa, cycle));
    env.wait_cycles(200);

    // The image must be intact when the install is written
    env.mem.read_image(sa, img);
    foreach (img[i]) begin
      if (img[i] != want[i]) begin
        sk_log::error($sformatf("wb_fault: the new context of SA %0d changed at byte 0x%03h before the install",
                                sa, i));
        break;
      end
    end
    if (stray != 0)
      sk_log::error($sformatf("wb_fault: %0d writes of SA %0d issued after the failing B", stray, sa));
    if (reads_after != 0)
      sk_log::info($sformatf("wb_fault: %0d fetches of SA %0d after the failing B", reads_after, sa));

    // Install and resume at the lease of the new context
    first_index = aw_sa.size();
    watching = 0;
    reinstall(sa, resume);
    if (!c.state[SK_STB_CHECKED_OUT] || resume != c.lease)
      sk_log::error("wb_fault: the new context does not start from its LEASE");
    env.send(env.gen.random_valid(600), sa);
    env.wait_idle();
    first_number = env.sb.last_seq.exists(sa) ? env.sb.last_seq[sa] : 0;
    if (first_number != c.lease + 1 || first_number != start + LEASE_STEP + 1)
      sk_log::error($sformatf(
                    "wb_fault: first number after the install S + %0d, expected LEASE + 1 = S + %0d and S + 65,537",
                    first_number - start,
                    c.lease + 1 - start
                    ));
    if (first_number <= sent_max)
      sk_log::error($sformatf("wb_fault: first number after the install S + %0d is not above S + %0d",
                              first_number - start, sent_max - start));
    burst(sa, AFTER, 600);
    env.wait_idle();
    wait_memory_idle(2000);
    if (!env.sb.last_seq.exists(sa) || env.sb.last_seq[sa] != first_number + AFTER)
      sk_log::error($sformatf("wb_fault: SA %0d ends at S + %0d after the install, expected S + %0d",
                              sa,
                              env.sb.last_seq.exists(sa) ? env.sb.last_seq[sa] - start : 0,
                              first_number + AFTER - start));

    // The first write after the install is the lease write of its fetch
    index = -1;
    for (int k = first_index; k < aw_sa.size(); k++) begin
      if (aw_sa[k] == sa) begin
        index = k;
        break;
      end
    end
    if (index < 0 || index >= w_seq.size() || index >= w_state.size()) begin
      sk_log::error($sformatf("wb_fault: no lease write of SA %0d after the install", sa));
    end else if (w_seq[index] != c.lease || w_lease[index] != c.lease + LEASE_STEP ||
                 !w_state[index][SK_STB_CHECKED_OUT]) begin
      sk_log::error($sformatf(
                    "wb_fault: first write after the install carries SEQ S + %0d LEASE S + %0d STATE 0x%0h, expected S + 65,536, S + 131,072, CHECKED_OUT",
                    w_seq[index] - start,
                    w_lease[index] - start,
                    w_state[index]
                    ));
    end
    show_writes(first_index, "post-install");

    // Uninstall leaves the exact state the model expects
    env.uninstall_one(sa);
    wait_memory_idle(2000);
    env.mem.read_image(sa, img);
    skm_ctx_image(sa, want);
    compare_image(sa, img, want);
    sk_log::info($sformatf(
                 "wb_fault: %s variant, %0d packets before the flush, numbers S + 1 to S + %0d, then S + %0d to S + %0d",
                 follow_name,
                 sent,
                 sent_max - start,
                 first_number - start,
                 first_number + AFTER - start
                 ));
  endtask
endclass
