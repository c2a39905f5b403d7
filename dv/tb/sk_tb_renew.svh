// Egress lease renewal error test

class sk_renew_tests extends sk_tests;
  localparam int RENEW_SA = 77;
  localparam longint unsigned START = 64'h0000_0001_7fff_0000;
  localparam longint unsigned LEASE_STEP = 64'd65536;
  localparam int PACKETS = 32768 + 400;
  localparam int AFTER = 24;
  localparam int MEM_LATENCY = 60;

  // State writes of the SA seen on the bus
  longint unsigned write_seq[$];
  longint unsigned write_lease[$];
  bit [31:0] write_state[$];
  longint unsigned write_cycle[$];
  bit [1:0] write_resp[$];
  int aw_count;
  int w_beat;
  longint unsigned cycle;
  longint unsigned fail_at;
  bit failed;
  bit watching;
  bit armed;
  int stray;
  bit [1:0] renew_resp;

  function new(sk_env env);
    super.new(env);
  endfunction

  virtual task run_test(string name, output bit found);
    found = 1;
    case (name)
      "renew_err": renew_err();
      default: found = 0;
    endcase
  endtask

  function bit of_sa(longint unsigned addr);
    return addr >= env.mem.ctx_addr(RENEW_SA) && addr < env.mem.ctx_addr(RENEW_SA) + 512;
  endfunction

  // Follow the write channels of the SA every cycle, between edges
  task watch_writes();
    fork
      forever begin
        @(negedge env.ctl.clk);
        cycle++;
        if (env.ctl.rst_n) sample_writes();
      end
    join_none
  endtask

  function void sample_writes();
    if (env.axi.awvalid && env.axi.awready && of_sa(env.axi.awaddr)) begin
      aw_count++;
      write_cycle.push_back(cycle);
      if (failed && watching) begin
        stray++;
        sk_log::error($sformatf(
                      "renew_err: state write %0d of SA %0d to 0x%0h issued %0d cycles after the failing B",
                      aw_count,
                      RENEW_SA,
                      env.axi.awaddr,
                      cycle - fail_at
                      ));
      end
    end

    // Every write of this test belongs to the SA, so W bursts follow AW order
    if (env.axi.wvalid && env.axi.wready) begin
      if (w_beat == 0) begin
        write_seq.push_back(env.axi.wdata[63:0]);
        write_lease.push_back(env.axi.wdata[127:64]);
      end else begin
        write_state.push_back(env.axi.wdata[31:0]);
      end
      w_beat = env.axi.wlast ? 0 : w_beat + 1;
      if (env.axi.wlast && failed && watching)
        sk_log::error($sformatf(
                      "renew_err: the write after the failing B carries SEQ %0d LEASE %0d STATE 0x%0h (S + %0d, S + %0d)",
                      write_seq[$],
                      write_lease[$],
                      write_state[$],
                      write_seq[$] - START,
                      write_lease[$] - START
                      ));
    end

    if (env.axi.bvalid && env.axi.bready) begin
      write_resp.push_back(env.axi.bresp);
      if (env.axi.bresp != SK_AXI_RESP_OKAY && !failed) begin
        failed  = 1;
        fail_at = cycle;
        sk_log::info($sformatf(
                     "renew_err: B of write %0d answered %0d at cycle %0d", write_resp.size(),
                     env.axi.bresp, cycle));
      end

      // Arm the error for the renewal once the lease write is answered
      if (!armed && write_resp.size() == 1) begin
        armed = 1;
        env.mem.add_fault(1, RENEW_SA, renew_resp);
        sk_log::info("renew_err: lease write answered, error armed for the renewal");
      end
    end
  endfunction

  // Renewal write refused while the SA streams short packets
  task renew_err();
    sk_sa_ctx c;
    sk_sa_ctx held;
    sk_ctx_img_t img;
    longint unsigned resume;
    longint unsigned sent_max;
    int seed;
    int faults;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    renew_resp = (seed % 2) ? SK_AXI_RESP_SLVERR : SK_AXI_RESP_DECERR;
    env.mem.set_latency(MEM_LATENCY, MEM_LATENCY, MEM_LATENCY, MEM_LATENCY);
    env.start();
    stress(100, 0);
    watching = 1;
    watch_writes();

    // Install the SA from SEQ with CHECKED_OUT clear
    c = env.make_sa(RENEW_SA, 1, 0, 0, 1, 0);
    c.seq = START;
    c.state[SK_STB_CHECKED_OUT] = 0;
    env.add_sa(c);
    env.install_one(RENEW_SA);
    sk_log::info($sformatf("renew_err: SA %0d from S = 0x%0h, renewal answered %s", RENEW_SA,
                           START, renew_resp == SK_AXI_RESP_SLVERR ? "SLVERR" : "DECERR"));

    // Stream the packets and let the first drop for the fault fault the model
    env.sb.exp_events.push_back({SK_EVT_SA_FAULT, 4'h0, 12'(RENEW_SA), 40'h0});
    void'(env.sb.open_window(RENEW_SA));
    env.sb.windows[RENEW_SA].fault_on_drop = 1;
    for (int i = 0; i < PACKETS; i++) begin
      env.send(env.gen.valid(0, 20), RENEW_SA);
      if (i % 4096 == 4095) begin
        env.wait_input(400000);
        sk_log::info($sformatf("renew_err: %0d packets sent, %0d checked, %0d state writes",
                               i + 1, env.sb.passed, aw_count));
      end
    end
    env.wait_idle();
    env.wait_events(1, 5000);
    env.wait_cycles(2000);
    env.sb.close_window(RENEW_SA);

    // Writes before the new install
    sk_log::info($sformatf("renew_err: %0d state writes, %0d processed, %0d dropped with 0x09",
                           aw_count, env.sb.processed,
                           env.sb.reasons.exists(9) ? env.sb.reasons[9] : 0));
    foreach (write_seq[i])
      sk_log::info($sformatf(
                   "renew_err: write %0d at cycle %0d SEQ S + %0d LEASE S + %0d STATE 0x%0h B %0d",
                   i + 1,
                   write_cycle[i],
                   write_seq[i] - START,
                   write_lease[i] - START,
                   i < write_state.size() ? write_state[i] : 0,
                   i < write_resp.size() ? write_resp[i] : 2'b00
                   ));
    if (write_seq.size() < 2) begin
      sk_log::error($sformatf("renew_err: %0d state writes before the fault, expected 2",
                              write_seq.size()));
    end else begin
      if (write_seq[0] != START || write_lease[0] != START + LEASE_STEP ||
          !write_state[0][SK_STB_CHECKED_OUT])
        sk_log::error("renew_err: the lease write after the fetch is not SEQ = S, LEASE = S + 65,536 with CHECKED_OUT");
      if (write_lease[1] != START + 2 * LEASE_STEP || !write_state[1][SK_STB_CHECKED_OUT])
        sk_log::error($sformatf("renew_err: the renewal writes LEASE S + %0d, expected S + 131,072",
                                write_lease[1] - START));
      if (write_resp[0] != SK_AXI_RESP_OKAY || write_resp[1] != renew_resp)
        sk_log::error("renew_err: the first two writes were not answered OKAY and then with the error");
    end
    if (!failed) sk_log::error("renew_err: no write was refused");
    if (aw_count != 2)
      sk_log::error($sformatf("renew_err: %0d state writes of SA %0d before the new install, expected 2",
                              aw_count, RENEW_SA));
    if (env.mem.faults_left() != 0) sk_log::error("renew_err: the armed error was never used");

    // Every packet has one disposition, processed ones first
    faults = env.sb.reasons.exists(9) ? env.sb.reasons[9] : 0;
    if (env.sb.processed + faults != PACKETS)
      sk_log::error($sformatf("renew_err: %0d processed and %0d dropped with 0x09, %0d sent",
                              env.sb.processed, faults, PACKETS));
    if (faults == 0) sk_log::error("renew_err: no packet dropped with reason 0x09");
    if (env.sb.processed <= 32768)
      sk_log::error($sformatf("renew_err: only %0d packets processed before the fault",
                              env.sb.processed));

    // Host memory keeps the lease of the fetch
    env.mem.read_image(RENEW_SA, img);
    held = new(RENEW_SA);
    held.from_image(img);
    if (held.seq != START || held.lease != START + LEASE_STEP || !held.state[SK_STB_CHECKED_OUT])
      sk_log::error($sformatf(
                    "renew_err: host memory holds SEQ S + %0d LEASE S + %0d CHECKED_OUT %0d, expected S, S + 65,536, 1",
                    held.seq - START,
                    held.lease - START,
                    held.state[SK_STB_CHECKED_OUT]
                    ));

    // Install again and resume at the lease
    sent_max = env.sb.last_seq.exists(RENEW_SA) ? env.sb.last_seq[RENEW_SA] : 0;
    watching = 0;
    reinstall(RENEW_SA, resume);
    if (resume != START + LEASE_STEP)
      sk_log::error($sformatf("renew_err: new install starts at S + %0d, expected S + 65,536",
                              resume - START));
    burst(RENEW_SA, AFTER, 200);
    env.wait_idle();
    if (!env.sb.last_seq.exists(RENEW_SA) || env.sb.last_seq[RENEW_SA] != START + LEASE_STEP + AFTER)
      sk_log::error($sformatf("renew_err: after the install SA %0d ends at S + %0d, expected S + %0d",
                              RENEW_SA,
                              env.sb.last_seq.exists(RENEW_SA) ? env.sb.last_seq[RENEW_SA] - START : 0,
                              LEASE_STEP + AFTER));
    if (sent_max >= START + LEASE_STEP + 1)
      sk_log::error($sformatf("renew_err: S + %0d was sent before the fault, at or above the new start",
                              sent_max - START));
    sk_log::info($sformatf("renew_err: highest number before the fault S + %0d, resumed at S + %0d",
                           sent_max - START, resume - START + 1));
  endtask
endclass
