// CBC/HMAC engine testbench

module tb_cbh_eng;

  parameter int DIRECTION = 0;

  localparam int TIMEOUT = 2_000_000;
  localparam int PHASE_RANDOM = 0;
  localparam int PHASE_AES256 = 1;
  localparam int PHASE_AES128 = 2;

  logic         clk;
  logic         rst_n;
  logic         job_valid;
  wire          eng_job_ready;
  logic [255:0] job_rk_pair;
  logic         job_key256;
  logic [255:0] job_ipad;
  logic [255:0] job_opad;
  logic [ 31:0] job_spi;
  logic [ 63:0] job_seq;
  logic         job_esn;
  logic [127:0] job_iv;
  logic [127:0] job_icv;
  logic [  9:0] job_blocks;
  logic [  7:0] job_tag;
  logic         in_valid;
  wire          eng_in_ready;
  logic [255:0] in_data;
  wire          eng_out_valid;
  logic         out_ready;
  wire  [255:0] eng_out_data;
  wire          eng_done_valid;
  logic         done_ready;
  wire  [  7:0] eng_done_tag;
  wire  [127:0] eng_done_iv;
  wire  [127:0] eng_done_icv;
  wire          eng_done_icv_ok;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  sk_cbh_eng #(
      .DIRECTION(DIRECTION)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (job_valid),
      .eng_job_ready  (eng_job_ready),
      .job_rk_pair    (job_rk_pair),
      .job_key256     (job_key256),
      .job_ipad       (job_ipad),
      .job_opad       (job_opad),
      .job_spi        (job_spi),
      .job_seq        (job_seq),
      .job_esn        (job_esn),
      .job_iv         (job_iv),
      .job_icv        (job_icv),
      .job_blocks     (job_blocks),
      .job_tag        (job_tag),
      .in_valid       (in_valid),
      .eng_in_ready   (eng_in_ready),
      .in_data        (in_data),
      .eng_out_valid  (eng_out_valid),
      .out_ready      (out_ready),
      .eng_out_data   (eng_out_data),
      .eng_done_valid (eng_done_valid),
      .done_ready     (done_ready),
      .eng_done_tag   (eng_done_tag),
      .eng_done_iv    (eng_done_iv),
      .eng_done_icv   (eng_done_icv),
      .eng_done_icv_ok(eng_done_icv_ok)
  );

  // Jobs from the vector file
  int            job_count;
  int            job_phase                                              [$];
  logic          job_key256s                                            [$];
  logic          job_esns                                               [$];
  int            job_lengths                                            [$];
  logic  [  7:0] job_tags                                               [$];
  logic  [ 31:0] job_spis                                               [$];
  logic  [ 63:0] job_seqs                                               [$];
  logic  [255:0] job_rk_pairs                                           [$];
  logic  [255:0] job_ipads                                              [$];
  logic  [255:0] job_opads                                              [$];
  logic  [127:0] job_ivs                                                [$];
  logic  [127:0] job_icv_rx                                             [$];
  logic  [127:0] job_icv_exp                                            [$];
  logic          job_ok_exp                                             [$];
  int            job_first                                              [$];
  logic  [127:0] text_in                                                [$];
  logic  [127:0] text_out                                               [$];

  string         direction_name = DIRECTION == 0 ? "egress" : "ingress";
  int            forged;
  int            passed = 0;
  int            failed = 0;
  int            cycle;
  int            done_cycles                                            [$];
  bit            stress;
  bit            in_reset;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    failed++;
    if (failed <= 20) $display("cbheng: FAIL at cycle %0d: %s", cycle, message);
  endtask

  task automatic read_vectors(input string path);
    int file;
    string word;
    int phase, blocks;
    logic key256, esn, ok;
    logic [  7:0] tag;
    logic [ 31:0] spi;
    logic [ 63:0] seq;
    logic [255:0] rk_pair;
    logic [255:0] ipad, opad;
    logic [127:0] iv, icv_rx, icv_exp, block_in, block_out;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cbheng: cannot open %s", path);
    while ($fscanf(
        file, "%s", word
    ) == 1) begin
      if (word != "job") $fatal(1, "cbheng: bad vector record %s", word);
      void'($fscanf(file, "%h %h %h %h %h %h %h", phase, key256, esn, blocks, tag, spi, seq));
      void'($fscanf(file, "%h %h %h", rk_pair, ipad, opad));
      void'($fscanf(file, "%h %h %h %h", iv, icv_rx, icv_exp, ok));
      job_phase.push_back(phase);
      job_key256s.push_back(key256);
      job_esns.push_back(esn);
      job_lengths.push_back(blocks);
      job_tags.push_back(tag);
      job_spis.push_back(spi);
      job_seqs.push_back(seq);
      job_rk_pairs.push_back(rk_pair);
      job_ipads.push_back(ipad);
      job_opads.push_back(opad);
      job_ivs.push_back(iv);
      job_icv_rx.push_back(icv_rx);
      job_icv_exp.push_back(icv_exp);
      job_ok_exp.push_back(ok);
      job_first.push_back(text_in.size());
      for (int index = 0; index < blocks; index++) begin
        void'($fscanf(file, "%h %h", block_in, block_out));
        text_in.push_back(block_in);
        text_out.push_back(block_out);
      end
    end
    $fclose(file);
    job_count = job_phase.size();
  endtask

  // Signals change at the falling edge, and a transfer is counted when valid
  // and ready are both high there, so the order of processes at the rising
  // edge does not matter.
  task automatic wait_transfer(input bit is_job);
    bit fire;
    do begin
      fire = is_job ? eng_job_ready : eng_in_ready;
      @(negedge clk);
    end while (!fire);
  endtask

  // Offer jobs in order, with random gaps under stress
  task automatic drive_jobs(input int first, input int last);
    for (int job = first; job <= last; job++) begin
      if (stress) repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 40) : 0) @(negedge clk);
      job_valid   = 1'b1;
      job_rk_pair = job_rk_pairs[job];
      job_key256  = job_key256s[job];
      job_ipad    = job_ipads[job];
      job_opad    = job_opads[job];
      job_spi     = job_spis[job];
      job_seq     = job_seqs[job];
      job_esn     = job_esns[job];
      job_iv      = DIRECTION == 0 ? 128'(job ^ 32'h5a5a5a5a) : job_ivs[job];
      job_icv     = DIRECTION == 0 ? 128'(job ^ 32'ha5a5a5a5) : job_icv_rx[job];
      job_blocks  = 10'(job_lengths[job]);
      job_tag     = job_tags[job];
      wait_transfer(1'b1);
      job_valid = 1'b0;
    end
  endtask

  // Offer text beats in job order, with random gaps under stress
  task automatic drive_input(input int first, input int last);
    for (int job = first; job <= last; job++) begin
      for (int block = 0; block < job_lengths[job]; block += 2) begin
        int base = job_first[job] + block;
        // Leave short gaps often and long ones that starve the SHA unit
        if (stress && $urandom_range(0, 3) == 0) begin
          in_valid = 1'b0;
          repeat ($urandom_range(
              0, 15
          ) == 0 ? $urandom_range(
              50, 300
          ) : $urandom_range(
              1, 12
          ))
          @(negedge clk);
        end
        in_valid = 1'b1;
        in_data  = {block + 1 < job_lengths[job] ? text_in[base+1] : 128'(~block), text_in[base]};
        wait_transfer(1'b0);
        in_valid = 1'b0;
      end
    end
  endtask

  // Check result beats against the reference text
  task automatic check_output(input int first, input int last);
    for (int job = first; job <= last; job++) begin
      for (int block = 0; block < job_lengths[job]; block += 2) begin
        int base = job_first[job] + block;
        bit fire;

        // Stop the output for long stretches now and then to hold the AES unit
        if (stress && $urandom_range(0, 15) == 0) begin
          out_ready = 1'b0;
          repeat ($urandom_range(50, 400)) @(negedge clk);
        end
        do begin
          out_ready = stress ? $urandom_range(0, 2) != 0 : 1'b1;
          fire = eng_out_valid && out_ready;
          if (fire) begin
            if (eng_out_data[127:0] !== text_out[base]) begin
              fail($sformatf(
                   "job %0d block %0d text %h, expected %h",
                   job,
                   block,
                   eng_out_data[127:0],
                   text_out[base]
                   ));
            end
            if (block + 1 < job_lengths[job] && eng_out_data[255:128] !== text_out[base+1]) begin
              fail($sformatf(
                   "job %0d block %0d text %h, expected %h",
                   job,
                   block + 1,
                   eng_out_data[255:128],
                   text_out[base+1]
                   ));
            end
          end
          @(negedge clk);
        end while (!fire);
      end
    end
    out_ready = 1'b0;
  endtask

  // Check completions: tag, IV, ICV and the ICV verdict
  task automatic check_done(input int first, input int last);
    for (int job = first; job <= last; job++) begin
      bit fire;
      do begin
        done_ready = stress ? $urandom_range(0, 1) != 0 : 1'b1;
        fire = eng_done_valid && done_ready;
        if (fire) begin
          done_cycles.push_back(cycle);
          if (eng_done_tag !== job_tags[job] || eng_done_iv !== job_ivs[job] ||
              eng_done_icv !== job_icv_exp[job] || eng_done_icv_ok !== job_ok_exp[job]) begin
            fail($sformatf(
                 "job %0d done tag %h iv %h icv %h ok %0d, expected %h %h %h %0d",
                 job,
                 eng_done_tag,
                 eng_done_iv,
                 eng_done_icv,
                 eng_done_icv_ok,
                 job_tags[job],
                 job_ivs[job],
                 job_icv_exp[job],
                 job_ok_exp[job]
                 ));
          end else begin
            passed++;
          end
        end
        @(negedge clk);
      end while (!fire);
    end
    done_ready = 1'b0;
  endtask

  // Run a range of jobs to completion
  task automatic run_jobs(input int first, input int last);
    fork
      drive_jobs(first, last);
      drive_input(first, last);
      check_output(first, last);
      check_done(first, last);
    join
  endtask

  // Nothing is offered or accepted while reset is held
  always @(posedge clk) begin
    if (in_reset && (eng_job_ready || eng_in_ready || eng_out_valid || eng_done_valid)) begin
      fail("handshake active during reset");
    end
  end

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    in_reset = 1'b1;
    job_valid = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    done_ready = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  // Count the stall and restart conditions the random jobs must reach
  int cover_ring_full;
  int cover_slots_full;
  int cover_sha_restart;
  int cover_aes_held;

  always @(posedge clk) begin
    if (rst_n && stress) begin
      if (u_dut.ring_used == 5'd16) cover_ring_full <= cover_ring_full + 1;
      if (u_dut.slot_valid == 2'b11) cover_slots_full <= cover_slots_full + 1;
      if (u_dut.u_sha.idle_start && u_dut.u_sha.fetch_block != 0)
        cover_sha_restart <= cover_sha_restart + 1;
      if (u_dut.u_aes.block_done && !u_dut.u_aes.deliver) cover_aes_held <= cover_aes_held + 1;
    end
  end

  task automatic report_cover();
    $display("cbheng: ring full %0d, both slots busy %0d, SHA restarts %0d, AES held %0d cycles",
             cover_ring_full, cover_slots_full, cover_sha_restart, cover_aes_held);
    if (cover_ring_full == 0 || cover_slots_full == 0 || cover_sha_restart == 0 ||
        cover_aes_held == 0) begin
      fail("a stall or restart condition was never reached");
    end
  endtask

  // Steady-state cycles per packet over the later completions
  task automatic measure(input int first, input int last, input string label);
    real per_packet;
    int  sha_blocks;
    done_cycles.delete();
    run_jobs(first, last);
    per_packet = real'(done_cycles[done_cycles.size()-1] - done_cycles[2]) /
        real'(done_cycles.size() - 3);
    $display("cbheng: %s %s, %0d blocks: %.1f cycles per packet", direction_name, label,
             job_lengths[first], per_packet);
    if (per_packet > 1800.0) fail($sformatf("%s takes %.1f cycles per packet", label, per_packet));

    // SHA-256 sets the period: 64 cycles for each inner and outer block, and
    // no more than 4 cycles of turnaround per packet
    sha_blocks = (6 + 4 * job_lengths[first] + 18) / 16 + 1;
    if (per_packet > real'(64 * sha_blocks + 4)) begin
      fail(
          $sformatf(
          "%s leaves idle rounds: %.1f cycles for %0d SHA-256 blocks", label, per_packet, sha_blocks
          ));
    end
  endtask

  initial begin
    string path;
    int random_last;
    int perf256_first;
    int perf128_first;

    // Assert reset before the first clock edge
    rst_n = 1'b1;
    job_valid = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    done_ready = 1'b0;
    #0.25 rst_n = 1'b0;
    job_rk_pair = '0;
    job_key256 = 1'b0;
    job_ipad = '0;
    job_opad = '0;
    job_spi = '0;
    job_seq = '0;
    job_esn = 1'b0;
    job_iv = '0;
    job_icv = '0;
    job_blocks = 10'd1;
    job_tag = '0;
    in_data = '0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "cbheng: no +vectors file");
    read_vectors(path);
    random_last   = -1;
    perf256_first = -1;
    perf128_first = -1;
    for (int job = 0; job < job_count; job++) begin
      if (job_phase[job] == PHASE_RANDOM) random_last = job;
      if (!job_ok_exp[job]) forged++;
      if (job_phase[job] == PHASE_AES256 && perf256_first < 0) perf256_first = job;
      if (job_phase[job] == PHASE_AES128 && perf128_first < 0) perf128_first = job;
    end
    $display("cbheng: %s, %0d jobs, %0d with a forged ICV", direction_name, job_count, forged);

    fork
      begin
        repeat (TIMEOUT) @(negedge clk);
        $display("cbheng: timeout at cycle %0d", cycle);
        $display("cbheng: %0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "cbheng: timeout");
      end
    join_none

    @(negedge clk);
    apply_reset(4);

    // Reset in mid-traffic, then offer a job in the first cycle after reset
    $display("cbheng: reset during traffic");
    stress = 1'b1;
    fork
      begin
        fork
          run_jobs(0, random_last);
          repeat ($urandom_range(2000, 6000)) @(negedge clk);
        join_any
        disable fork;
      end
    join
    apply_reset($urandom_range(1, 6));
    done_cycles.delete();
    passed = 0;

    $display("cbheng: random jobs with gaps and backpressure");
    run_jobs(0, random_last);
    $display("cbheng: random jobs done at cycle %0d", cycle);
    report_cover();

    stress = 1'b0;
    measure(perf256_first, perf128_first - 1, "AES-256");
    measure(perf128_first, job_count - 1, "AES-128");

    $display("cbheng: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed != job_count) $fatal(1, "cbheng: failed");
    $finish;
  end

endmodule
