// Packet store unit test

module tb_buf;

  localparam int PAGES = 256;
  localparam int MAX_BYTES = 9216;
  localparam int RANDOM_PACKETS = 700;
  localparam int RESET_PACKETS = 120;
  localparam int STREAM_WARMUP = 400;
  localparam int STREAM_WINDOW = 2000;
  localparam int STREAM_SIZES[3] = '{1500, 240, 64};
  localparam logic [31:0] KEEP_ALL = '1;

  // Modes of the stimulus
  localparam int MODE_IDLE = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_STREAM = 2;

  class packet;
    int id;
    int len;
    int handle;
    logic [15:0] user;
    logic [255:0] beats[$];
  endclass

  logic         clk;
  logic         rst_n;
  logic         s_axis_pkt_tvalid;
  wire          s_axis_pkt_tready;
  logic [255:0] s_axis_pkt_tdata;
  logic [ 31:0] s_axis_pkt_tkeep;
  logic         s_axis_pkt_tlast;
  logic [ 15:0] s_axis_pkt_tuser;
  logic         frm_in_hold;
  wire          buf_tap_valid;
  wire  [255:0] buf_tap_data;
  wire  [ 31:0] buf_tap_keep;
  wire          buf_tap_last;
  wire  [ 15:0] buf_tap_user;
  wire          buf_tap_first;
  wire  [  7:0] buf_tap_handle;
  wire          buf_tap_oversize;
  logic         frm_rd_valid;
  wire          buf_rd_ready;
  logic [  7:0] frm_rd_handle;
  logic [ 13:0] frm_rd_len;
  logic         frm_rd_discard;
  wire          buf_rd_tvalid;
  logic         frm_rd_tready;
  wire  [255:0] buf_rd_tdata;
  wire  [ 31:0] buf_rd_tkeep;
  wire          buf_rd_tlast;
  wire  [  8:0] buf_free_pages;

  sk_buf u_buf (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_pkt_tvalid(s_axis_pkt_tvalid),
      .s_axis_pkt_tready(s_axis_pkt_tready),
      .s_axis_pkt_tdata (s_axis_pkt_tdata),
      .s_axis_pkt_tkeep (s_axis_pkt_tkeep),
      .s_axis_pkt_tlast (s_axis_pkt_tlast),
      .s_axis_pkt_tuser (s_axis_pkt_tuser),
      .frm_in_hold      (frm_in_hold),
      .buf_tap_valid    (buf_tap_valid),
      .buf_tap_data     (buf_tap_data),
      .buf_tap_keep     (buf_tap_keep),
      .buf_tap_last     (buf_tap_last),
      .buf_tap_user     (buf_tap_user),
      .buf_tap_first    (buf_tap_first),
      .buf_tap_handle   (buf_tap_handle),
      .buf_tap_oversize (buf_tap_oversize),
      .frm_rd_valid     (frm_rd_valid),
      .buf_rd_ready     (buf_rd_ready),
      .frm_rd_handle    (frm_rd_handle),
      .frm_rd_len       (frm_rd_len),
      .frm_rd_discard   (frm_rd_discard),
      .buf_rd_tvalid    (buf_rd_tvalid),
      .frm_rd_tready    (frm_rd_tready),
      .buf_rd_tdata     (buf_rd_tdata),
      .buf_rd_tkeep     (buf_rd_tkeep),
      .buf_rd_tlast     (buf_rd_tlast),
      .buf_free_pages   (buf_free_pages)
  );

  // Scoreboard state
  int passed;
  int failed;
  int mode;
  int packets_to_send;
  int next_id;
  packet sending;
  int send_beat;
  int gap;
  packet tap_order[$];
  int tap_beat;
  packet ready_pool[$];
  bit handle_busy[PAGES];
  packet offered;
  logic [255:0] expect_data[$];
  logic [31:0] expect_keep[$];
  bit expect_last[$];
  int pause_left;
  int hold_left;
  int ready_weight;
  int discard_weight;
  int cycle;
  int stream_bytes;

  // Statistics
  int full_stalls;
  int hold_stalls;
  int oversize_seen;
  int discards;
  int reads;
  int in_beats;
  int out_beats;

  task automatic check(input string what, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL buf %s at cycle %0d", what, cycle);
    end
  endtask

  function automatic logic [31:0] keep_for(input int bytes);
    int rest;
    rest = bytes % 32;
    return (rest == 0) ? KEEP_ALL : ~(KEEP_ALL << rest);
  endfunction

  function automatic int beats_for(input int bytes);
    return (bytes + 31) / 32;
  endfunction

  function automatic int random_length();
    int pick;
    pick = $urandom_range(99, 0);
    if (mode == MODE_STREAM) return stream_bytes;
    if (pick < 30) return $urandom_range(128, 1);
    if (pick < 70) return $urandom_range(1600, 64);
    if (pick < 90) return $urandom_range(MAX_BYTES, 1600);
    if (pick < 95) return MAX_BYTES + $urandom_range(32, 0);
    return $urandom_range(10000, MAX_BYTES + 1);
  endfunction

  function automatic packet new_packet();
    packet item;
    item = new();
    item.id = next_id++;
    item.len = random_length();
    item.user = 16'($urandom());
    item.handle = -1;
    for (int beat = 0; beat < beats_for(item.len); beat++) begin
      item.beats.push_back({
                           $urandom(),
                           $urandom(),
                           $urandom(),
                           $urandom(),
                           $urandom(),
                           $urandom(),
                           $urandom(),
                           $urandom()
                           });
    end
    return item;
  endfunction

  // Forget every packet, as a reset does
  task automatic clear_state();
    sending = null;
    tap_order.delete();
    tap_beat = 0;
    ready_pool.delete();
    offered = null;
    expect_data.delete();
    expect_keep.delete();
    expect_last.delete();
    for (int page = 0; page < PAGES; page++) handle_busy[page] = 1'b0;
    s_axis_pkt_tvalid = 1'b0;
    frm_rd_valid = 1'b0;
    gap = 0;
  endtask

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Drive inputs after the falling edge, sample handshakes just after
  always @(negedge clk) begin
    cycle++;

    // Drive the input source
    if (sending == null && gap > 0) begin
      gap--;
    end else if (sending == null && packets_to_send > 0 && rst_n) begin
      sending   = new_packet();
      send_beat = 0;
      packets_to_send--;
    end
    if (sending != null) begin
      s_axis_pkt_tvalid = 1'b1;
      s_axis_pkt_tdata  = sending.beats[send_beat];
      s_axis_pkt_tlast  = (send_beat == sending.beats.size() - 1);
      s_axis_pkt_tkeep  = s_axis_pkt_tlast ? keep_for(sending.len) : KEEP_ALL;
      s_axis_pkt_tuser  = sending.user;
    end else begin
      s_axis_pkt_tvalid = 1'b0;
    end

    // Raise the input hold in short bursts
    if (hold_left > 0) begin
      hold_left--;
    end else if (mode == MODE_RANDOM && $urandom_range(199, 0) == 0) begin
      hold_left = $urandom_range(40, 1);
    end
    frm_in_hold = (hold_left > 0);

    // Pause reads now and then to fill the store
    if (pause_left > 0) begin
      pause_left--;
    end else if (mode == MODE_RANDOM && $urandom_range(2999, 0) == 0) begin
      pause_left = $urandom_range(6000, 1000);
    end

    // Offer a read or discard of a random stored packet
    if (offered == null) frm_rd_valid = 1'b0;
    if (offered == null && ready_pool.size() != 0 && pause_left == 0 && rst_n) begin
      int pick;
      pick = (mode == MODE_STREAM) ? 0 : $urandom_range(ready_pool.size() - 1, 0);
      offered = ready_pool[pick];
      ready_pool.delete(pick);
      frm_rd_valid = 1'b1;
      frm_rd_handle = 8'(offered.handle);
      frm_rd_len = 14'((offered.len > MAX_BYTES) ? MAX_BYTES : offered.len);
      frm_rd_discard = (mode == MODE_RANDOM) && ($urandom_range(99, 0) < discard_weight);
    end

    // Apply output backpressure
    if (cycle % 700 == 0) ready_weight = $urandom_range(100, 20);
    frm_rd_tready = (mode == MODE_STREAM) || ($urandom_range(99, 0) < ready_weight);

    #1;

    // Check that nothing is ready in reset
    if (!rst_n) begin
      check("ready low in reset",
            !s_axis_pkt_tready && !buf_rd_ready && !buf_rd_tvalid && !buf_tap_valid);
    end

    // Count stalls by cause
    if (s_axis_pkt_tvalid && !s_axis_pkt_tready && rst_n) begin
      if (buf_free_pages == 0) full_stalls++;
      if (frm_in_hold) hold_stalls++;
    end

    // Match each tap beat to the beat accepted a cycle earlier
    if (buf_tap_valid) begin
      packet item;
      if (tap_order.size() == 0) begin
        check("tap without input", 1'b0);
      end else begin
        item = tap_order[0];
        check("tap data", buf_tap_data == item.beats[tap_beat]);
        check("tap last", buf_tap_last == (tap_beat == item.beats.size() - 1));
        check("tap keep", buf_tap_keep == (buf_tap_last ? keep_for(item.len) : KEEP_ALL));
        check("tap user", buf_tap_user == item.user);
        check("tap first", buf_tap_first == (tap_beat == 0));
        if (tap_beat == 0) begin
          check("fresh handle", !handle_busy[buf_tap_handle]);
          handle_busy[buf_tap_handle] = 1'b1;
          item.handle = int'(buf_tap_handle);
        end else begin
          check("steady handle", int'(buf_tap_handle) == item.handle);
        end
        if (buf_tap_last) begin
          check("oversize flag", buf_tap_oversize == (item.len > MAX_BYTES));
          if (buf_tap_oversize) oversize_seen++;
          void'(tap_order.pop_front());
          ready_pool.push_back(item);
          tap_beat = 0;
        end else begin
          tap_beat++;
        end
      end
    end

    // Advance on the input handshake
    if (s_axis_pkt_tvalid && s_axis_pkt_tready) begin
      in_beats++;
      if (send_beat == 0) tap_order.push_back(sending);
      if (s_axis_pkt_tlast) begin
        sending = null;
        gap = (mode == MODE_RANDOM && $urandom_range(3, 0) == 0) ? $urandom_range(12, 1) : 0;
      end else begin
        send_beat++;
      end
    end

    // Queue expected data on the request handshake
    if (frm_rd_valid && buf_rd_ready) begin
      handle_busy[offered.handle] = 1'b0;
      if (frm_rd_discard) begin
        discards++;
      end else begin
        int stored;
        reads++;
        stored = (offered.len > MAX_BYTES) ? MAX_BYTES : offered.len;
        for (int beat = 0; beat < beats_for(stored); beat++) begin
          expect_data.push_back(offered.beats[beat]);
          expect_keep.push_back((beat == beats_for(stored) - 1) ? keep_for(stored) : KEEP_ALL);
          expect_last.push_back(beat == beats_for(stored) - 1);
        end
      end
      offered = null;
    end

    // Compare read data
    if (buf_rd_tvalid && frm_rd_tready) begin
      out_beats++;
      if (expect_data.size() == 0) begin
        check("unexpected read beat", 1'b0);
      end else begin
        check("read data", buf_rd_tdata == expect_data.pop_front());
        check("read keep", buf_rd_tkeep == expect_keep.pop_front());
        check("read last", buf_rd_tlast == expect_last.pop_front());
      end
    end
  end

  // Wait until every packet has been sent, read and returned
  task automatic drain(input string phase);
    int waited;
    waited = 0;
    while ((packets_to_send > 0 || sending != null || tap_order.size() != 0 ||
            ready_pool.size() != 0 || offered != null || expect_data.size() != 0) &&
           waited < 2000000) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    check({phase, " drained"}, waited < 2000000);
    check({phase, " every page returned"}, buf_free_pages == 9'(PAGES));
    $display("buf: %s drained, %0d free pages, %0d reads, %0d discards", phase, buf_free_pages,
             reads, discards);
  endtask

  initial begin
    int start_cycle;
    int start_in;
    int start_out;
    int window;

    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    mode = MODE_IDLE;
    packets_to_send = 0;
    next_id = 0;
    cycle = 0;
    hold_left = 0;
    pause_left = 0;
    ready_weight = 80;
    discard_weight = 15;
    full_stalls = 0;
    hold_stalls = 0;
    oversize_seen = 0;
    discards = 0;
    reads = 0;
    in_beats = 0;
    out_beats = 0;
    frm_in_hold = 1'b0;
    frm_rd_tready = 1'b0;
    frm_rd_handle = '0;
    frm_rd_len = '0;
    frm_rd_discard = 1'b0;
    s_axis_pkt_tdata = '0;
    s_axis_pkt_tkeep = '0;
    s_axis_pkt_tlast = 1'b0;
    s_axis_pkt_tuser = '0;
    clear_state();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Run random traffic with shuffled reads, discards and full-store stalls
    $display("buf: random traffic, %0d packets", RANDOM_PACKETS);
    mode = MODE_RANDOM;
    packets_to_send = RANDOM_PACKETS;
    drain("random");
    check("store filled at least once", full_stalls > 0);
    check("input hold seen", hold_stalls > 0);
    check("oversize packets seen", oversize_seen > 0);
    $display("buf: %0d full-store stall cycles, %0d hold stall cycles, %0d oversize packets",
             full_stalls, hold_stalls, oversize_seen);

    // Reset in mid-traffic, then offer a beat in the first cycle
    $display("buf: reset in mid-traffic");
    packets_to_send = RESET_PACKETS;
    repeat (3000) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    clear_state();
    packets_to_send = 0;
    repeat (3) @(negedge clk);
    check("pages restored by reset", buf_free_pages == 9'(PAGES));
    s_axis_pkt_tvalid = 1'b1;
    rst_n = 1'b1;
    #1 check("not ready in first cycle after reset", !s_axis_pkt_tready);
    s_axis_pkt_tvalid = 1'b0;
    packets_to_send   = RESET_PACKETS;
    drain("after reset");

    // Stream 1,500-, 240- and 64-byte packets with free output
    mode = MODE_STREAM;
    foreach (STREAM_SIZES[size]) begin
      stream_bytes = STREAM_SIZES[size];
      $display("buf: stream of %0d-byte packets", stream_bytes);
      packets_to_send = (STREAM_WARMUP + STREAM_WINDOW) / beats_for(stream_bytes) + 50;
      repeat (STREAM_WARMUP) @(posedge clk);
      start_cycle = cycle;
      start_in = in_beats;
      start_out = out_beats;
      repeat (STREAM_WINDOW) @(posedge clk);
      window = cycle - start_cycle;
      $display("buf: stream input %0d beats and output %0d beats in %0d cycles",
               in_beats - start_in, out_beats - start_out, window);
      check("input at one beat per cycle", (in_beats - start_in) >= window - 1);
      check("output at one beat per cycle", (out_beats - start_out) >= window - 1);
      drain("stream");
    end

    $display("buf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "buf failed");
    $finish;
  end

endmodule
