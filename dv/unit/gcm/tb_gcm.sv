// GCM datapath unit testbench

module tb_gcm #(
    parameter int DIRECTION = 0
);

  `include "sk_defs.vh"

  import "DPI-C" function void gcm_dpi_keys(
    input bit [255:0] key,
    input int key256,
    output bit [1919:0] rk,
    output bit [127:0] h,
    output bit [127:0] h2
  );
  import "DPI-C" function void gcm_dpi_put(
    input int index,
    input bit [255:0] beat
  );
  import "DPI-C" function void gcm_dpi_get(
    input int index,
    output bit [255:0] beat
  );
  import "DPI-C" function void gcm_dpi_seal(
    input bit [255:0] key,
    input int key256,
    input int salt,
    input longint seq,
    input int spi,
    input int esn,
    input int text_len,
    output bit [127:0] tag
  );

  localparam int TEXT_MAX = 9300;
  localparam int STALL_LIMIT = 20000;
  localparam real SHORT_LIMIT = 3.05;
  localparam real LONG_LIMIT = 48.05;

  // One stream item with its key job and expected output
  class gcm_item;
    bit [1:0] kind;
    int text_len;
    bit [255:0] key;
    bit key256;
    bit [31:0] salt;
    bit [31:0] spi;
    bit [63:0] seq;
    bit esn;
    bit [1919:0] rk;
    bit [127:0] h;
    bit [127:0] h2;
    bit [127:0] tag;
    bit [255:0] in_data[$];
    bit [31:0] in_keep[$];
    bit in_clear[$];
    bit [255:0] out_data[$];
    bit [31:0] out_keep[$];
    int last_cycle;
  endclass

  logic clk;
  logic rst_n;

  logic sac_kj_valid = 1'b0;
  logic gcm_kj_ready;
  logic [1919:0] job_rk = '0;
  logic job_key256 = 1'b0;
  logic [31:0] job_salt = '0;
  logic [63:0] job_seq = '0;
  logic [31:0] job_spi = '0;
  logic job_esn = 1'b0;
  logic [127:0] job_h = '0;
  logic [127:0] job_h2 = '0;
  logic [13:0] job_text_len = '0;
  logic frm_fe_tvalid = 1'b0;
  logic gcm_fe_tready;
  logic [255:0] frm_fe_tdata = '0;
  logic [31:0] frm_fe_tkeep = '0;
  logic frm_fe_tlast = 1'b0;
  logic frm_fe_clear = 1'b0;
  logic [1:0] frm_fe_kind = '0;
  logic gcm_be_tvalid;
  logic frm_be_tready = 1'b0;
  logic [255:0] gcm_be_tdata;
  logic [31:0] gcm_be_tkeep;
  logic gcm_be_tlast;
  logic gcm_be_clear;
  logic [1:0] gcm_be_kind;
  logic gcm_tag_valid;
  logic frm_tag_ready = 1'b0;
  logic [127:0] gcm_tag;
  logic gcm_tag_ok;
  logic frm_icv_valid = 1'b0;
  logic gcm_icv_ready;
  logic [127:0] frm_icv = '0;

  int unsigned cycle;
  int passed = 0;
  int failed = 0;
  bit abort = 1'b0;
  int job_gap_pct = 0;
  int beat_gap_pct = 0;
  int stall_pct = 0;
  int tag_stall_pct = 0;
  int finished = 0;
  int progress_cycle = 0;
  gcm_item items[$];

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle <= cycle + 1;
  end

  sk_gcm #(
      .DIRECTION(DIRECTION)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .sac_kj_valid (sac_kj_valid),
      .gcm_kj_ready (gcm_kj_ready),
      .job_rk       (job_rk),
      .job_key256   (job_key256),
      .job_salt     (job_salt),
      .job_seq      (job_seq),
      .job_iv       (job_seq),
      .job_spi      (job_spi),
      .job_esn      (job_esn),
      .job_h        (job_h),
      .job_h2       (job_h2),
      .job_text_len (job_text_len),
      .frm_fe_tvalid(frm_fe_tvalid),
      .gcm_fe_tready(gcm_fe_tready),
      .frm_fe_tdata (frm_fe_tdata),
      .frm_fe_tkeep (frm_fe_tkeep),
      .frm_fe_tlast (frm_fe_tlast),
      .frm_fe_clear (frm_fe_clear),
      .frm_fe_kind  (frm_fe_kind),
      .gcm_be_tvalid(gcm_be_tvalid),
      .frm_be_tready(frm_be_tready),
      .gcm_be_tdata (gcm_be_tdata),
      .gcm_be_tkeep (gcm_be_tkeep),
      .gcm_be_tlast (gcm_be_tlast),
      .gcm_be_clear (gcm_be_clear),
      .gcm_be_kind  (gcm_be_kind),
      .frm_icv_valid(frm_icv_valid),
      .gcm_icv_ready(gcm_icv_ready),
      .frm_icv      (frm_icv),
      .gcm_tag_valid(gcm_tag_valid),
      .frm_tag_ready(frm_tag_ready),
      .gcm_tag      (gcm_tag),
      .gcm_tag_ok   (gcm_tag_ok)
  );

  // Every third ingress packet carries an ICV with one bit flipped
  function automatic bit forged(int i);
    return (i % 3) == 2;
  endfunction

  function automatic bit [127:0] icv_of(int i);
    return forged(i) ? items[i].tag ^ (128'd1 << (i % 128)) : items[i].tag;
  endfunction

  function automatic bit [31:0] keep_of(int bytes);
    return bytes >= 32 ? 32'hffff_ffff : (32'd1 << bytes) - 32'd1;
  endfunction

  function automatic bit [255:0] random_beat();
    bit [255:0] beat;
    for (int word = 0; word < 8; word++) beat[32*word+:32] = $urandom();
    return beat;
  endfunction

  function automatic bit [255:0] byte_mask(bit [31:0] keep);
    bit [255:0] mask;
    for (int b = 0; b < 32; b++) mask[8*b+:8] = {8{keep[b]}};
    return mask;
  endfunction

  // Build a processed packet and its expected output and tag
  // Egress sends plaintext and expects ciphertext. Ingress sends the
  // ciphertext with random bytes past the text and expects the plaintext.
  function automatic gcm_item make_process(int text_len, bit clear_beat, int key_size);
    gcm_item item = new();
    int beats = (text_len + 31) / 32;
    int first_text;
    bit [255:0] plain[$];
    item.kind = SK_KIND_PROCESS;
    item.text_len = text_len;
    item.key = random_beat();
    item.key256 = key_size < 0 ? 1'($urandom_range(1)) : 1'(key_size);
    item.salt = $urandom();
    item.spi = $urandom();
    item.seq = {$urandom(), $urandom()};
    item.esn = 1'($urandom_range(1));
    gcm_dpi_keys(item.key, int'(item.key256), item.rk, item.h, item.h2);

    if (clear_beat) begin
      bit [255:0] header = random_beat();
      bit [ 31:0] keep = keep_of($urandom_range(1) != 0 ? 40 : 20);
      item.in_data.push_back(header);
      item.in_keep.push_back(keep);
      item.in_clear.push_back(1'b1);
    end

    for (int b = 0; b < beats; b++) begin
      bit [255:0] data = random_beat();
      int bytes = text_len - 32 * b > 32 ? 32 : text_len - 32 * b;
      gcm_dpi_put(b, data);
      plain.push_back(data);
      item.in_data.push_back(data);
      item.in_keep.push_back((b == beats - 1 && $urandom_range(3) == 0) ? 32'hffff_ffff : keep_of(
                             bytes));
      item.in_clear.push_back(1'b0);
    end

    gcm_dpi_seal(item.key, int'(item.key256), int'(item.salt), longint'(item.seq), int'(item.spi),
                 int'(item.esn), text_len, item.tag);

    if (clear_beat) begin
      item.out_data.push_back(item.in_data[0]);
      item.out_keep.push_back(item.in_keep[0]);
    end
    first_text = clear_beat ? 1 : 0;
    for (int b = 0; b < beats; b++) begin
      bit [255:0] cipher;
      int bytes = text_len - 32 * b > 32 ? 32 : text_len - 32 * b;
      bit [255:0] mask = byte_mask(keep_of(bytes));
      gcm_dpi_get(b, cipher);
      if (DIRECTION == 0) begin
        item.out_data.push_back(cipher);
      end else begin
        item.in_data[first_text+b] = (cipher & mask) | (random_beat() & ~mask);
        item.out_data.push_back(plain[b]);
      end
      item.out_keep.push_back(keep_of(bytes));
    end
    return item;
  endfunction

  // Build an exception or drop item that passes unchanged
  function automatic gcm_item make_bypass(bit [1:0] kind);
    gcm_item item = new();
    int beats = kind == SK_KIND_DROP ? 1 : $urandom_range(6, 1);
    item.kind = kind;
    for (int b = 0; b < beats; b++) begin
      bit [31:0] keep = kind == SK_KIND_DROP ? 32'd0 : b == beats - 1 ? keep_of(
          $urandom_range(32, 1)
      ) : 32'hffff_ffff;
      item.in_data.push_back(random_beat());
      item.in_keep.push_back(keep);
      item.in_clear.push_back(1'b0);
      item.out_data.push_back(item.in_data[b]);
      item.out_keep.push_back(keep);
    end
    return item;
  endfunction

  function automatic int random_text_len();
    int pick = $urandom_range(99);
    if (pick < 40) return 4 * $urandom_range(32, 1);
    if (pick < 80) return 4 * $urandom_range(400, 33);
    return 4 * $urandom_range(TEXT_MAX / 4, 401);
  endfunction

  function automatic void add_random(int count);
    for (int n = 0; n < count; n++) begin
      int pick = $urandom_range(99);
      if (pick < 70) items.push_back(make_process(random_text_len(), 1'($urandom_range(1)), -1));
      else if (pick < 85) items.push_back(make_bypass(SK_KIND_EXCEPTION));
      else items.push_back(make_bypass(SK_KIND_DROP));
    end
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("gcm: FAIL %s at cycle %0d", what, cycle);
    end
  endfunction

  // Offer key jobs of processed packets in order
  // Valid is lowered only before a gap or at the end. Two nonblocking writes
  // to one signal in the same time step from a resumed task keep the first.
  task automatic drive_jobs();
    for (int i = 0; i < items.size() && !abort; i++) begin
      if (items[i].kind != SK_KIND_PROCESS) continue;
      while (!abort && job_gap_pct != 0 && $urandom_range(
          99
      ) < job_gap_pct) begin
        sac_kj_valid <= 1'b0;
        @(posedge clk);
      end
      sac_kj_valid <= 1'b1;
      job_rk <= items[i].rk;
      job_key256 <= items[i].key256;
      job_salt <= items[i].salt;
      job_seq <= items[i].seq;
      job_spi <= items[i].spi;
      job_esn <= items[i].esn;
      job_h <= items[i].h;
      job_h2 <= items[i].h2;
      job_text_len <= 14'(items[i].text_len);
      @(posedge clk);
      while (!gcm_kj_ready && !abort) @(posedge clk);
    end
    sac_kj_valid <= 1'b0;
    finished++;
  endtask

  // Offer the front stream beat by beat
  task automatic drive_stream();
    for (int i = 0; i < items.size() && !abort; i++) begin
      for (int b = 0; b < items[i].in_data.size() && !abort; b++) begin
        while (!abort && beat_gap_pct != 0 && $urandom_range(
            99
        ) < beat_gap_pct) begin
          frm_fe_tvalid <= 1'b0;
          @(posedge clk);
        end
        frm_fe_tvalid <= 1'b1;
        frm_fe_tdata  <= items[i].in_data[b];
        frm_fe_tkeep  <= items[i].in_keep[b];
        frm_fe_tlast  <= (b == items[i].in_data.size() - 1);
        frm_fe_clear  <= items[i].in_clear[b];
        frm_fe_kind   <= items[i].kind;
        @(posedge clk);
        while (!gcm_fe_tready && !abort) @(posedge clk);
      end
    end
    frm_fe_tvalid <= 1'b0;
    finished++;
  endtask

  // Compare every output beat with the expected item
  task automatic watch_output();
    int i = 0;
    int b = 0;
    bit item_ok = 1'b1;
    while (i < items.size() && !abort) begin
      frm_be_tready <= ($urandom_range(99) >= stall_pct);
      @(posedge clk);
      if (gcm_be_tvalid && frm_be_tready) begin
        bit [255:0] mask = byte_mask(items[i].out_keep[b]);
        bit last = (b == items[i].out_data.size() - 1);
        progress_cycle = cycle;
        if ((gcm_be_tdata & mask) !== (items[i].out_data[b] & mask) ||
            gcm_be_tkeep !== items[i].out_keep[b] || gcm_be_tlast !== last ||
            gcm_be_clear !== items[i].in_clear[b] || gcm_be_kind !== items[i].kind) begin
          if (item_ok) begin
            $display("gcm: item %0d beat %0d kind %0d text %0d: got keep %h last %b data %h", i, b,
                     items[i].kind, items[i].text_len, gcm_be_tkeep, gcm_be_tlast, gcm_be_tdata);
            $display("gcm:   expected keep %h last %b data %h", items[i].out_keep[b], last,
                     items[i].out_data[b]);
          end
          item_ok = 1'b0;
        end
        if (last) begin
          items[i].last_cycle = cycle;
          check(item_ok, $sformatf("output of item %0d", i));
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

  // Offer the received ICVs of processed packets in order (ingress)
  task automatic drive_icvs();
    if (DIRECTION == 0) return;
    for (int i = 0; i < items.size() && !abort; i++) begin
      if (items[i].kind != SK_KIND_PROCESS) continue;
      frm_icv_valid <= 1'b1;
      frm_icv <= icv_of(i);
      @(posedge clk);
      while (!gcm_icv_ready && !abort) @(posedge clk);
    end
    frm_icv_valid <= 1'b0;
  endtask

  // Compare tags in packet order
  task automatic watch_tags();
    int i = 0;
    while (!abort) begin
      while (i < items.size() && items[i].kind != SK_KIND_PROCESS) i++;
      if (i >= items.size()) break;
      frm_tag_ready <= ($urandom_range(99) >= tag_stall_pct);
      @(posedge clk);
      if (gcm_tag_valid && frm_tag_ready) begin
        progress_cycle = cycle;
        if (DIRECTION == 0) begin
          if (gcm_tag !== items[i].tag)
            $display("gcm: item %0d tag %h expected %h", i, gcm_tag, items[i].tag);
          check(gcm_tag === items[i].tag, $sformatf("tag of item %0d", i));
        end else begin
          check(gcm_tag_ok === !forged(i), $sformatf("tag verdict of item %0d", i));
        end
        i++;
      end
    end
    frm_tag_ready <= 1'b0;
    finished++;
  endtask

  // Give up when nothing moves
  task automatic watchdog();
    progress_cycle = cycle;
    while (finished < 4 && !abort) begin
      @(posedge clk);
      if (cycle - progress_cycle > STALL_LIMIT) begin
        check(1'b0, "progress");
        abort = 1'b1;
      end
    end
  endtask

  task automatic run_batch(string name);
    int processed = 0;
    foreach (items[i]) if (items[i].kind == SK_KIND_PROCESS) processed++;
    $display("gcm: %s, %0d items, %0d processed", name, items.size(), processed);
    finished = 0;
    fork
      drive_jobs();
      drive_icvs();
      drive_stream();
      watch_output();
      watch_tags();
      watchdog();
    join
    repeat (8) @(posedge clk);
    check(!gcm_be_tvalid && !gcm_tag_valid, $sformatf("%s leaves nothing behind", name));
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
      check(!gcm_kj_ready && !gcm_fe_tready && !gcm_be_tvalid && !gcm_tag_valid,
            "ports closed in reset");
    end
  endtask

  task automatic measure(int text_len, int count, real limit);
    real per_packet;
    items.delete();
    for (int n = 0; n < count; n++) items.push_back(make_process(text_len, 1'b0, 1));
    job_gap_pct = 0;
    beat_gap_pct = 0;
    stall_pct = 0;
    tag_stall_pct = 0;
    run_batch($sformatf("throughput %0d-byte text", text_len));
    per_packet = real'(items[count-1].last_cycle - items[0].last_cycle) / real'(count - 1);
    $display("gcm: %0d-byte text, %0.2f cycles per packet (limit %0.2f)", text_len, per_packet,
             limit);
    check(per_packet <= limit, $sformatf("throughput at %0d bytes", text_len));
  endtask

  initial begin
    automatic int lengths[] = '{4, 12, 16, 20, 28, 32, 36, 48, 64, 68, 96, 100, 1500, 1504, 9300};

    // Assert reset with an edge, then leave it
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Directed lengths, both key sizes
    if (DIRECTION == 0) $display("gcm: egress build, directed lengths");
    else $display("gcm: ingress build, directed lengths");
    foreach (lengths[n]) begin
      items.push_back(make_process(lengths[n], 1'b0, 0));
      items.push_back(make_process(lengths[n], 1'b1, 1));
    end
    items.push_back(make_bypass(SK_KIND_DROP));
    items.push_back(make_bypass(SK_KIND_EXCEPTION));
    run_batch("directed");

    // Random traffic with gaps and backpressure
    items.delete();
    add_random(800);
    job_gap_pct = 30;
    beat_gap_pct = 20;
    stall_pct = 30;
    tag_stall_pct = 40;
    run_batch("random");

    // Heavy output backpressure
    items.delete();
    add_random(60);
    job_gap_pct = 0;
    beat_gap_pct = 0;
    stall_pct = 80;
    tag_stall_pct = 90;
    run_batch("backpressure");

    // Reset in mid-traffic
    items.delete();
    add_random(60);
    job_gap_pct = 10;
    beat_gap_pct = 10;
    stall_pct = 20;
    tag_stall_pct = 20;
    $display("gcm: reset in mid-traffic");
    finished = 0;
    fork
      drive_jobs();
      drive_icvs();
      drive_stream();
      watch_output();
      watch_tags();
      reset_during($urandom_range(1500, 300));
    join
    sac_kj_valid  <= 1'b0;
    frm_icv_valid <= 1'b0;
    frm_fe_tvalid <= 1'b0;
    check_reset_quiet(4);
    abort = 1'b0;

    // Traffic offered in the first cycle after reset
    items.delete();
    add_random(40);
    rst_n <= 1'b1;
    run_batch("after reset");

    // Back-to-back packets without backpressure
    measure(68, 128, SHORT_LIMIT);
    measure(1500, 48, LONG_LIMIT);

    $display("gcm: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
