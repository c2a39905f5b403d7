// CBC pool unit testbench

module tb_cbh #(
    parameter int DIRECTION = 0
);

  `include "sk_defs.vh"

  localparam int STALL_LIMIT = 40000;
  localparam real CLOCK_GHZ = 0.45;
  localparam real M_LIMIT = 225.0;
  localparam int PERF_WARMUP = 24;

  // One packet with its key job and expected results
  class cbh_item;
    int index;
    bit key256;
    bit esn;
    bit clear;
    int blocks;
    bit [31:0] spi;
    bit [63:0] seq;
    bit forged;
    bit full_keep;
    bit [255:0] rk_pair;
    bit [511:0] hk;
    bit [127:0] iv;
    bit [127:0] icv;
    bit [127:0] icv_in;
    bit [255:0] clear_beat;
    bit [31:0] clear_keep;
    bit [255:0] text_in[$];
    bit [255:0] text_out[$];
    int done_cycle;
    int last_cycle;
    int in_first_cycle;
    int in_last_cycle;

    function int beats();
      return (blocks + 1) / 2;
    endfunction

    function bit [31:0] last_keep();
      return (full_keep || blocks % 2 == 0) ? 32'hffff_ffff : 32'h0000_ffff;
    endfunction
  endclass

  logic clk;
  logic rst_n;

  logic sac_kj_valid = 1'b0;
  logic cbh_kj_ready;
  logic [255:0] job_rk_pair = '0;
  logic job_key256 = 1'b0;
  logic [511:0] job_hk = '0;
  logic [31:0] job_spi = '0;
  logic [63:0] job_seq = '0;
  logic job_esn = 1'b0;
  logic [127:0] job_iv = '0;
  logic [13:0] job_text_len = '0;
  logic frm_fe_tvalid = 1'b0;
  logic cbh_fe_tready;
  logic [255:0] frm_fe_tdata = '0;
  logic [31:0] frm_fe_tkeep = '0;
  logic frm_fe_tlast = 1'b0;
  logic frm_fe_clear = 1'b0;
  logic [1:0] frm_fe_kind = '0;
  logic cbh_be_tvalid;
  logic frm_be_tready = 1'b0;
  logic [255:0] cbh_be_tdata;
  logic [31:0] cbh_be_tkeep;
  logic cbh_be_tlast;
  logic cbh_be_clear;
  logic [1:0] cbh_be_kind;
  logic frm_icv_valid = 1'b0;
  logic cbh_icv_ready;
  logic [127:0] frm_icv = '0;
  logic [127:0] frm_icv_iv = '0;
  logic cbh_pkt_valid;
  logic frm_pkt_ready = 1'b0;
  logic [127:0] cbh_pkt_iv;
  logic [127:0] cbh_pkt_icv;
  logic cbh_pkt_icv_ok;

  int unsigned cycle;
  int passed = 0;
  int failed = 0;
  bit abort = 1'b0;
  int job_gap_pct = 0;
  int beat_gap_pct = 0;
  int stall_pct = 0;
  int pkt_stall_pct = 0;
  int finished = 0;
  int progress_cycle = 0;
  int completions = 0;
  int ring_low = 0;
  int accept_cycle = 0;
  cbh_item items[$];

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle <= cycle + 1;
  end

  sk_cbh #(
      .DIRECTION(DIRECTION)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sac_kj_valid  (sac_kj_valid),
      .cbh_kj_ready  (cbh_kj_ready),
      .job_rk_pair   (job_rk_pair),
      .job_key256    (job_key256),
      .job_hk        (job_hk),
      .job_spi       (job_spi),
      .job_seq       (job_seq),
      .job_esn       (job_esn),
      .job_iv        (job_iv),
      .job_text_len  (job_text_len),
      .frm_fe_tvalid (frm_fe_tvalid),
      .cbh_fe_tready (cbh_fe_tready),
      .frm_fe_tdata  (frm_fe_tdata),
      .frm_fe_tkeep  (frm_fe_tkeep),
      .frm_fe_tlast  (frm_fe_tlast),
      .frm_fe_clear  (frm_fe_clear),
      .frm_fe_kind   (frm_fe_kind),
      .cbh_be_tvalid (cbh_be_tvalid),
      .frm_be_tready (frm_be_tready),
      .cbh_be_tdata  (cbh_be_tdata),
      .cbh_be_tkeep  (cbh_be_tkeep),
      .cbh_be_tlast  (cbh_be_tlast),
      .cbh_be_clear  (cbh_be_clear),
      .cbh_be_kind   (cbh_be_kind),
      .frm_icv_valid (frm_icv_valid),
      .cbh_icv_ready (cbh_icv_ready),
      .frm_icv       (frm_icv),
      .frm_icv_iv    (frm_icv_iv),
      .cbh_pkt_valid (cbh_pkt_valid),
      .frm_pkt_ready (frm_pkt_ready),
      .cbh_pkt_iv    (cbh_pkt_iv),
      .cbh_pkt_icv   (cbh_pkt_icv),
      .cbh_pkt_icv_ok(cbh_pkt_icv_ok)
  );

  function automatic bit [255:0] byte_mask(bit [31:0] keep);
    bit [255:0] mask;
    for (int b = 0; b < 32; b++) mask[8*b+:8] = {8{keep[b]}};
    return mask;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("cbh: FAIL %s at cycle %0d", what, cycle);
    end
  endfunction

  // Read the packets that the vector script wrote
  task automatic load(string name);
    int fd;
    int code;
    string tag;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      check(1'b0, $sformatf("open %s", name));
      return;
    end
    items.delete();
    forever begin
      cbh_item it;
      int key256;
      int esn;
      int clear;
      int forged;
      int full_keep;
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag != "P") break;
      it = new();
      code = $fscanf(
          fd,
          "%d %d %d %d %h %h %d %d",
          key256,
          esn,
          clear,
          it.blocks,
          it.spi,
          it.seq,
          forged,
          full_keep
      );
      it.key256 = 1'(key256);
      it.esn = 1'(esn);
      it.clear = 1'(clear);
      it.forged = 1'(forged);
      it.full_keep = 1'(full_keep);
      code = $fscanf(fd, "%h", it.rk_pair);
      code = $fscanf(fd, "%h", it.hk);
      code = $fscanf(fd, "%h", it.iv);
      code = $fscanf(fd, "%h", it.icv);
      code = $fscanf(fd, "%h", it.icv_in);
      if (it.clear) code = $fscanf(fd, "%h %h", it.clear_beat, it.clear_keep);
      for (int b = 0; b < it.beats(); b++) begin
        bit [255:0] beat;
        code = $fscanf(fd, "%h", beat);
        it.text_in.push_back(beat);
      end
      for (int b = 0; b < it.beats(); b++) begin
        bit [255:0] beat;
        code = $fscanf(fd, "%h", beat);
        it.text_out.push_back(beat);
      end
      it.index = items.size();
      items.push_back(it);
    end
    $fclose(fd);
    check(items.size() != 0 && tag == "E", $sformatf("read %s", name));
  endtask

  // Offer key jobs in order
  task automatic drive_jobs();
    foreach (items[i]) begin
      if (abort) break;
      while (!abort && job_gap_pct != 0 && $urandom_range(
          99
      ) < job_gap_pct) begin
        sac_kj_valid <= 1'b0;
        @(posedge clk);
      end
      sac_kj_valid <= 1'b1;
      job_rk_pair <= items[i].rk_pair;
      job_key256 <= items[i].key256;
      job_hk <= items[i].hk;
      job_spi <= items[i].spi;
      job_seq <= items[i].seq;
      job_esn <= items[i].esn;
      // The ingress pool takes its IV from the ICV channel, so job_iv carries noise
      job_iv <= {$urandom(), $urandom(), $urandom(), $urandom()};
      job_text_len <= 14'(16 * items[i].blocks);
      @(posedge clk);
      while (!cbh_kj_ready && !abort) @(posedge clk);
    end
    sac_kj_valid <= 1'b0;
    finished++;
  endtask

  // Offer received ICVs in order (ingress)
  task automatic drive_icvs();
    if (DIRECTION != 0) begin
      foreach (items[i]) begin
        if (abort) break;
        while (!abort && job_gap_pct != 0 && $urandom_range(
            99
        ) < job_gap_pct) begin
          frm_icv_valid <= 1'b0;
          @(posedge clk);
        end
        frm_icv_valid <= 1'b1;
        frm_icv <= items[i].icv_in;
        frm_icv_iv <= items[i].iv;
        @(posedge clk);
        while (!cbh_icv_ready && !abort) @(posedge clk);
      end
      frm_icv_valid <= 1'b0;
    end
    finished++;
  endtask

  task automatic send_beat(bit [255:0] data, bit [31:0] keep, bit last, bit clear);
    while (!abort && beat_gap_pct != 0 && $urandom_range(
        99
    ) < beat_gap_pct) begin
      frm_fe_tvalid <= 1'b0;
      @(posedge clk);
    end
    frm_fe_tvalid <= 1'b1;
    frm_fe_tdata  <= data;
    frm_fe_tkeep  <= keep;
    frm_fe_tlast  <= last;
    frm_fe_clear  <= clear;
    frm_fe_kind   <= SK_KIND_PROCESS;
    @(posedge clk);
    while (!cbh_fe_tready && !abort) @(posedge clk);
    accept_cycle = cycle;
  endtask

  // Offer the packet stream, clear beat first
  task automatic drive_stream();
    foreach (items[i]) begin
      int beats = items[i].beats();
      if (abort) break;
      if (items[i].clear) send_beat(items[i].clear_beat, items[i].clear_keep, 1'b0, 1'b1);
      for (int b = 0; b < beats && !abort; b++) begin
        send_beat(items[i].text_in[b], b == beats - 1 ? items[i].last_keep() : 32'hffff_ffff,
                  b == beats - 1, 1'b0);
        if (b == 0) items[i].in_first_cycle = accept_cycle;
      end
      items[i].in_last_cycle = accept_cycle;
    end
    frm_fe_tvalid <= 1'b0;
    finished++;
  endtask

  // Check completions in distribution order
  task automatic watch_completions();
    int i = 0;
    while (i < items.size() && !abort) begin
      frm_pkt_ready <= ($urandom_range(99) >= pkt_stall_pct);
      @(posedge clk);
      if (cbh_pkt_valid && frm_pkt_ready) begin
        bit ok = !items[i].forged;
        progress_cycle = cycle;
        items[i].done_cycle = cycle;
        if (cbh_pkt_iv !== items[i].iv || cbh_pkt_icv !== items[i].icv ||
            cbh_pkt_icv_ok !== ok) begin
          $display("cbh: packet %0d completion iv %h icv %h ok %b", i, cbh_pkt_iv, cbh_pkt_icv,
                   cbh_pkt_icv_ok);
          $display("cbh:   expected iv %h icv %h ok %b", items[i].iv, items[i].icv, ok);
        end
        check(cbh_pkt_iv === items[i].iv, $sformatf("IV of packet %0d", i));
        check(cbh_pkt_icv === items[i].icv, $sformatf("ICV of packet %0d", i));
        check(cbh_pkt_icv_ok === ok, $sformatf("ICV verdict of packet %0d", i));
        completions = i + 1;
        i++;
      end
    end
    frm_pkt_ready <= 1'b0;
    finished++;
  endtask

  // Check every output beat against the expected packet
  task automatic watch_output();
    int i = 0;
    int b = 0;
    bit item_ok = 1'b1;
    while (i < items.size() && !abort) begin
      frm_be_tready <= ($urandom_range(99) >= stall_pct);
      @(posedge clk);
      if (cbh_be_tvalid && frm_be_tready) begin
        cbh_item it = items[i];
        int text = b - int'(it.clear);
        bit is_clear = it.clear && b == 0;
        bit last = text == it.beats() - 1;
        bit [31:0] keep = is_clear ? it.clear_keep : last ? it.last_keep() : 32'hffff_ffff;
        bit [255:0] expect_data = is_clear ? it.clear_beat : it.text_out[text];
        bit [255:0] mask = byte_mask(
            is_clear ? keep : last && it.blocks % 2 == 1 ? 32'h0000_ffff : 32'hffff_ffff
        );
        progress_cycle = cycle;
        if (b == 0 && completions <= i) begin
          check(1'b0, $sformatf("completion of packet %0d ahead of its beats", i));
        end
        if ((cbh_be_tdata & mask) !== (expect_data & mask) || cbh_be_tkeep !== keep ||
            cbh_be_tlast !== last || cbh_be_clear !== is_clear ||
            cbh_be_kind !== SK_KIND_PROCESS) begin
          if (item_ok) begin
            $display("cbh: packet %0d beat %0d blocks %0d: got keep %h last %b clear %b data %h",
                     i, b, it.blocks, cbh_be_tkeep, cbh_be_tlast, cbh_be_clear, cbh_be_tdata);
            $display("cbh:   expected keep %h last %b clear %b data %h", keep, last, is_clear,
                     expect_data);
          end
          item_ok = 1'b0;
        end
        if (last) begin
          it.last_cycle = cycle;
          check(item_ok, $sformatf("beats of packet %0d", i));
          item_ok = 1'b1;
          i++;
          b = 0;
        end else begin
          b++;
        end
      end
    end
    frm_be_tready <= 1'b0;
    finished++;
  endtask

  // Give up when nothing moves, and track the free ring space
  task automatic watchdog();
    progress_cycle = cycle;
    ring_low = 2048;
    while (finished < 5 && !abort) begin
      @(posedge clk);
      if (int'(dut.u_dist.free_q) < ring_low) ring_low = int'(dut.u_dist.free_q);
      if (cycle - progress_cycle > STALL_LIMIT) begin
        check(1'b0, "progress");
        abort = 1'b1;
      end
    end
  endtask

  // Check distributor ring writes against accepted beats
  int unsigned ring_writes;
  int unsigned ring_write_errors;
  bit [10:0] ring_next_address;
  bit ring_accepted;

  initial begin
    ring_writes = 0;
    ring_write_errors = 0;
    ring_next_address = '0;
    forever begin
      @(posedge clk);
      ring_accepted = frm_fe_tvalid && cbh_fe_tready;
      if (!rst_n) begin
        ring_next_address = '0;
      end else begin
        if (dut.dist_wr_valid !== ring_accepted ||
            (ring_accepted && (dut.dist_wr_addr !== ring_next_address ||
                               dut.dist_wr_data !== frm_fe_tdata))) begin
          ring_write_errors++;
          if (ring_write_errors <= 5) begin
            check(1'b0, $sformatf(
                  "ring write %b at %h, accepted beat %b, expected address %h",
                  dut.dist_wr_valid,
                  dut.dist_wr_addr,
                  ring_accepted,
                  ring_next_address
                  ));
          end
        end
        if (ring_accepted) begin
          ring_writes++;
          ring_next_address++;
        end
      end
    end
  end

  task automatic run_batch(string name);
    $display("cbh: %s, %0d packets", name, items.size());
    finished = 0;
    completions = 0;
    fork
      drive_jobs();
      drive_icvs();
      drive_stream();
      watch_completions();
      watch_output();
      watchdog();
    join
    repeat (8) @(posedge clk);
    $display("cbh: %s done at cycle %0d, ring space fell to %0d beats", name, cycle, ring_low);
    check(!cbh_be_tvalid && !cbh_pkt_valid, $sformatf("%s leaves nothing behind", name));
  endtask

  // Reset in the middle of a batch
  task automatic reset_during(int delay);
    repeat (delay) @(posedge clk);
    abort = 1'b1;
    rst_n <= 1'b0;
  endtask

  task automatic check_reset_quiet(int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      check(!cbh_kj_ready && !cbh_fe_tready && !cbh_be_tvalid && !cbh_pkt_valid && !cbh_icv_ready,
            "ports closed in reset");
    end
  endtask

  // Full load without gaps or backpressure
  task automatic measure(string name, string label);
    real m;
    real rate;
    int  count;
    int  slowest = 0;
    load(name);
    count = items.size();
    job_gap_pct = 0;
    beat_gap_pct = 0;
    stall_pct = 0;
    pkt_stall_pct = 0;
    run_batch($sformatf("full load, %s 1500 B", label));
    m = real'(items[count-1].last_cycle - items[PERF_WARMUP-1].last_cycle) /
        real'(count - PERF_WARMUP);
    rate = 8.0 * 1500.0 * CLOCK_GHZ / m;
    $display("cbh: %s 1500 B: M = %0.1f cycles, Rb = %0.1f Gb/s", label, m, rate);
    foreach (items[i]) begin
      int span = items[i].in_last_cycle - items[i].in_first_cycle + 1;
      if (span > slowest) slowest = span;
    end
    $display("cbh: %s 1500 B: slowest packet input took %0d cycles for %0d beats", label, slowest,
             items[0].beats());
    if (label == "AES-256")
      check(m <= M_LIMIT, $sformatf("M at most %0.0f with %s", M_LIMIT, label));
  endtask

  initial begin
    string mixed;
    string perf256;
    string perf128;
    if (!$value$plusargs("mixed=%s", mixed)) mixed = "";
    if (!$value$plusargs("perf256=%s", perf256)) perf256 = "";
    if (!$value$plusargs("perf128=%s", perf128)) perf128 = "";

    // Assert reset with an edge, then leave it
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (DIRECTION == 0) $display("cbh: egress build");
    else $display("cbh: ingress build");

    // Mixed packets with gaps and backpressure
    load(mixed);
    job_gap_pct = 20;
    beat_gap_pct = 10;
    stall_pct = 30;
    pkt_stall_pct = 30;
    run_batch("mixed traffic");
    check(ring_low < 289, "ring filled past one largest packet");

    // Heavy output backpressure on the first packets again
    items = items[0:39];
    job_gap_pct = 0;
    beat_gap_pct = 0;
    stall_pct = 85;
    pkt_stall_pct = 70;
    run_batch("backpressure");

    // Reset in mid-traffic, then traffic in the first cycle after it
    items = items[0:29];
    job_gap_pct = 5;
    beat_gap_pct = 5;
    stall_pct = 20;
    pkt_stall_pct = 20;
    $display("cbh: reset in mid-traffic");
    finished = 0;
    fork
      drive_jobs();
      drive_icvs();
      drive_stream();
      watch_completions();
      watch_output();
      reset_during($urandom_range(3000, 500));
    join
    sac_kj_valid  <= 1'b0;
    frm_icv_valid <= 1'b0;
    frm_fe_tvalid <= 1'b0;
    check_reset_quiet(4);
    abort = 1'b0;
    rst_n <= 1'b1;
    run_batch("after reset");

    measure(perf256, "AES-256");
    measure(perf128, "AES-128");

    $display("cbh: %0d ring writes checked against accepted beats", ring_writes);
    check(ring_write_errors == 0, "ring writes match accepted beats");

    $display("cbh: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
