// Parser unit test

module tb_frm_parse;

  localparam [1:0] KIND_PROCESS = 2'd0;
  localparam [1:0] KIND_EXCEPTION = 2'd1;
  localparam [1:0] KIND_DROP = 2'd2;
  localparam [7:0] RSN_NONE = 8'h00;
  localparam [7:0] RSN_MALFORMED = 8'h01;
  localparam [7:0] RSN_OVERSIZE = 8'h02;
  localparam [7:0] RSN_FRAGMENT = 8'h03;
  localparam [7:0] RSN_OPTIONS = 8'h04;
  localparam [7:0] RSN_EXT = 8'h05;
  localparam MAX_LEN = 9216;

  typedef struct {
    logic [7:0]  handle;
    logic [13:0] len;
    logic [11:0] sa;
    logic [15:0] ord;
    logic        v6;
    logic [6:0]  hlen;
    logic [7:0]  proto;
    logic [7:0]  tos;
    logic [1:0]  kind;
    logic [7:0]  rsn;
    string       name;
  } dsc_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Connect the device under test
  logic         buf_tap_valid = 1'b0;
  logic [255:0] buf_tap_data = '0;
  logic [ 31:0] buf_tap_keep = '0;
  logic         buf_tap_last = 1'b0;
  logic [ 15:0] buf_tap_user = '0;
  logic         buf_tap_first = 1'b0;
  logic [  7:0] buf_tap_handle = '0;
  logic         buf_tap_oversize = 1'b0;
  logic         frm_in_hold;
  logic         frm_dsc_valid;
  logic         sac_dsc_ready = 1'b1;
  logic [  7:0] frm_dsc_handle;
  logic [ 13:0] frm_dsc_len;
  logic [ 11:0] frm_dsc_sa;
  logic [ 15:0] frm_dsc_ord;
  logic         frm_dsc_v6;
  logic [  6:0] frm_dsc_hlen;
  logic [  7:0] frm_dsc_proto;
  logic [  7:0] frm_dsc_tos;
  logic [  1:0] frm_dsc_kind;
  logic [  7:0] frm_dsc_rsn;

  sk_frm_parse #(
      .DIRECTION(0)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .buf_tap_valid   (buf_tap_valid),
      .buf_tap_data    (buf_tap_data),
      .buf_tap_keep    (buf_tap_keep),
      .buf_tap_last    (buf_tap_last),
      .buf_tap_user    (buf_tap_user),
      .buf_tap_first   (buf_tap_first),
      .buf_tap_handle  (buf_tap_handle),
      .buf_tap_oversize(buf_tap_oversize),
      .frm_in_hold     (frm_in_hold),
      .frm_dsc_valid   (frm_dsc_valid),
      .sac_dsc_ready   (sac_dsc_ready),
      .frm_dsc_handle  (frm_dsc_handle),
      .frm_dsc_len     (frm_dsc_len),
      .frm_dsc_sa      (frm_dsc_sa),
      .frm_dsc_ord     (frm_dsc_ord),
      .frm_dsc_v6      (frm_dsc_v6),
      .frm_dsc_hlen    (frm_dsc_hlen),
      .frm_dsc_proto   (frm_dsc_proto),
      .frm_dsc_tos     (frm_dsc_tos),
      .frm_dsc_kind    (frm_dsc_kind),
      .frm_dsc_rsn     (frm_dsc_rsn)
  );

  int passed = 0;
  int failed = 0;
  dsc_t expected[$];
  logic [15:0] next_ord = 0;
  logic [7:0] next_handle = 0;
  int ready_pct = 100;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Build packet images
  function automatic void make_v4(ref byte unsigned pkt[$], input int len,
                                  input byte unsigned proto, input byte unsigned tos);
    pkt.delete();
    for (int i = 0; i < len; i++) pkt.push_back(8'($urandom));
    if (len > 0) pkt[0] = 8'h45;
    if (len > 1) pkt[1] = tos;
    if (len > 3) begin
      pkt[2] = 8'(len >> 8);
      pkt[3] = 8'(len);
    end
    if (len > 7) begin
      pkt[6] = 8'h40;
      pkt[7] = 8'h00;
    end
    if (len > 9) pkt[9] = proto;
  endfunction

  function automatic void make_v6(ref byte unsigned pkt[$], input int len,
                                  input byte unsigned next_hdr, input byte unsigned tclass);
    pkt.delete();
    for (int i = 0; i < len; i++) pkt.push_back(8'($urandom));
    if (len > 0) pkt[0] = 8'h60 | 8'(tclass >> 4);
    if (len > 1) pkt[1] = 8'(tclass << 4) | (pkt[1] & 8'h0F);
    if (len > 5) begin
      pkt[4] = 8'((len - 40) >> 8);
      pkt[5] = 8'(len - 40);
    end
    if (len > 6) pkt[6] = next_hdr;
  endfunction

  // Classify from the specification
  function automatic dsc_t reference(const ref byte unsigned pkt[$], input bit oversize,
                                     input bit keep_bad, input logic [11:0] sa, input string name);
    dsc_t d;
    int   len = pkt.size();
    int   version = (len > 0) ? pkt[0] >> 4 : 0;
    int   ihl = (len > 0) ? pkt[0] & 15 : 0;
    bit   v6 = (version == 6);
    bit   malformed;
    d.name = name;
    d.sa = sa;
    d.v6 = v6;
    d.hlen = v6 ? 7'd40 : 7'd20;
    d.proto = v6 ? pkt[6] : pkt[9];
    d.tos = v6 ? {pkt[0][3:0], pkt[1][7:4]} : pkt[1];
    d.len = (oversize || len > MAX_LEN) ? 14'(MAX_LEN) : 14'(len);
    malformed = keep_bad;
    if (version == 4) begin
      if (ihl < 5 || len < 20 || ((pkt[2] << 8) | pkt[3]) != len) malformed = 1;
    end else if (version == 6) begin
      if (len < 40 || ((pkt[4] << 8) | pkt[5]) + 40 != len) malformed = 1;
    end else begin
      malformed = 1;
    end
    if (oversize || len > MAX_LEN) begin
      d.kind = KIND_DROP;
      d.rsn  = RSN_OVERSIZE;
    end else if (malformed) begin
      d.kind = KIND_DROP;
      d.rsn  = RSN_MALFORMED;
    end else if (version == 4 && ((pkt[6] & 8'h20) != 0 || (pkt[6] & 8'h1F) != 0 || pkt[7] != 0)) begin
      d.kind = KIND_EXCEPTION;
      d.rsn  = RSN_FRAGMENT;
    end else if (version == 4 && ihl > 5) begin
      d.kind = KIND_EXCEPTION;
      d.rsn  = RSN_OPTIONS;
    end else if (version == 6 && pkt[6] inside {0, 43, 44, 51, 60, 135, 139, 140, 253, 254}) begin
      d.kind = KIND_EXCEPTION;
      d.rsn  = RSN_EXT;
    end else begin
      d.kind = KIND_PROCESS;
      d.rsn  = RSN_NONE;
    end
    return d;
  endfunction

  // Delay tap beats to model the cycles between sk_buf taking a beat and
  // the beat reaching the tap
  typedef struct {
    logic [255:0] data;
    logic [31:0]  keep;
    logic         first;
    logic         last;
    logic         oversize;
    logic [15:0]  user;
    logic [7:0]   handle;
    int           due;
  } tap_t;

  tap_t tap_queue[$];
  int tap_latency = 0;

  always @(negedge clk) begin
    if (tap_queue.size() != 0 && tap_queue[0].due <= cycle) begin
      tap_t t;
      t = tap_queue.pop_front();
      buf_tap_valid = 1'b1;
      buf_tap_data = t.data;
      buf_tap_keep = t.keep;
      buf_tap_first = t.first;
      buf_tap_last = t.last;
      buf_tap_oversize = t.oversize;
      buf_tap_user = t.user;
      buf_tap_handle = t.handle;
    end else begin
      buf_tap_valid = 1'b0;
    end
  end

  // Take one packet as sk_buf does, waiting for the hold at its start. Idle
  // cycles can be inserted between beats.
  task automatic send(const ref byte unsigned pkt[$], input logic [11:0] sa, input bit oversize,
                      input int keep_fault_beat, input string name, input int gap_pct = 0);
    int   len = pkt.size();
    int   beats = (len + 31) / 32;
    dsc_t d;
    bit   keep_bad = 0;
    if (beats == 0) beats = 1;
    @(negedge clk);
    while (frm_in_hold) @(negedge clk);
    for (int b = 0; b < beats; b++) begin
      tap_t t;
      t.keep = '0;
      for (int k = 0; k < 32; k++) begin
        int idx = 32 * b + k;
        t.data[8*k+:8] = (idx < len) ? pkt[idx] : 8'($urandom);
        t.keep[k] = (idx < len);
      end
      if (b == keep_fault_beat) begin
        t.keep[0] = 1'b0;
        keep_bad  = 1;
      end
      t.first = (b == 0);
      t.last = (b == beats - 1);
      t.oversize = oversize && (b == beats - 1);
      t.user = {4'hF, sa};
      t.handle = (b == 0) ? next_handle : 8'($urandom);
      t.due = cycle + tap_latency;
      tap_queue.push_back(t);
      if (b != beats - 1) begin
        @(negedge clk);
        while (gap_pct > 0 && $urandom_range(99) < gap_pct) @(negedge clk);
      end
    end
    d = reference(pkt, oversize, keep_bad, sa, name);
    if (keep_fault_beat == beats - 1 && !(oversize || len > MAX_LEN)) begin
      d.len = 14'(len - 1);
    end
    d.handle = next_handle;
    d.ord = next_ord;
    next_ord++;
    next_handle++;
    expected.push_back(d);
  endtask

  task automatic idle_tap();
    @(negedge clk);
  endtask

  // Check descriptors as they leave
  always @(negedge clk) begin
    if (rst_n) sac_dsc_ready <= ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && frm_dsc_valid && sac_dsc_ready) begin
      if (expected.size() == 0) begin
        $display("  FAIL unexpected descriptor ord %0d", frm_dsc_ord);
        failed++;
      end else begin
        dsc_t d;
        bit   ok;
        d = expected.pop_front();
        ok = (frm_dsc_handle == d.handle) && (frm_dsc_len == d.len) && (frm_dsc_sa == d.sa)
              && (frm_dsc_ord == d.ord) && (frm_dsc_kind == d.kind) && (frm_dsc_rsn == d.rsn);
        if (d.kind == KIND_PROCESS) begin
          ok = ok && (frm_dsc_v6 == d.v6) && (frm_dsc_hlen == d.hlen) && (frm_dsc_proto == d.proto)
            && (frm_dsc_tos == d.tos);
        end
        if (ok) begin
          passed++;
        end else begin
          failed++;
          $display(
              "  FAIL %s: got h%0d len %0d sa %0d ord %0d kind %0d rsn %0d v6 %0d hlen %0d proto %0d tos %0d",
              d.name, frm_dsc_handle, frm_dsc_len, frm_dsc_sa, frm_dsc_ord, frm_dsc_kind,
              frm_dsc_rsn, frm_dsc_v6, frm_dsc_hlen, frm_dsc_proto, frm_dsc_tos);
          $display(
              "       want h%0d len %0d sa %0d ord %0d kind %0d rsn %0d v6 %0d hlen %0d proto %0d tos %0d",
              d.handle, d.len, d.sa, d.ord, d.kind, d.rsn, d.v6, d.hlen, d.proto, d.tos);
        end
      end
    end
  end

  task automatic drain(input string phase);
    int wait_cycles = 0;
    idle_tap();
    while (expected.size() != 0 && wait_cycles < 2000) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (expected.size() != 0) begin
      $display("  FAIL %s: %0d descriptors missing", phase, expected.size());
      failed += expected.size();
      expected.delete();
    end
    $display("  %s done: %0d passed, %0d failed so far", phase, passed, failed);
  endtask

  byte unsigned pkt[$];

  initial begin
    $display("frm_parse: reset");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Classify one packet of every class
    $display("frm_parse: directed classes");
    make_v4(pkt, 64, 6, 8'hB8);
    send(pkt, 12'h123, 0, -1, "v4 process");
    make_v6(pkt, 100, 17, 8'h2A);
    send(pkt, 12'hABC, 0, -1, "v6 process");
    make_v6(pkt, 40, 50, 8'h00);
    send(pkt, 12'h001, 0, -1, "v6 header only");
    make_v4(pkt, 20, 1, 8'h00);
    send(pkt, 12'h002, 0, -1, "v4 header only");
    make_v4(pkt, 1500, 17, 8'h00);
    send(pkt, 12'h003, 1, -1, "oversize flag");
    make_v4(pkt, 9216, 17, 8'h04);
    send(pkt, 12'h004, 0, -1, "v4 9216");
    make_v4(pkt, 64, 6, 0);
    pkt[0] = 8'h55;
    send(pkt, 12'h005, 0, -1, "version 5");
    make_v4(pkt, 64, 6, 0);
    pkt[0] = 8'h44;
    send(pkt, 12'h006, 0, -1, "ihl 4");
    make_v4(pkt, 64, 6, 0);
    pkt[3] = 8'd65;
    send(pkt, 12'h007, 0, -1, "v4 length");
    make_v4(pkt, 10, 6, 0);
    send(pkt, 12'h008, 0, -1, "v4 short");
    make_v6(pkt, 30, 6, 0);
    send(pkt, 12'h009, 0, -1, "v6 short");
    make_v6(pkt, 90, 6, 0);
    pkt[5] = 8'd51;
    send(pkt, 12'h00A, 0, -1, "v6 length");
    make_v4(pkt, 100, 6, 0);
    send(pkt, 12'h00B, 0, 1, "keep hole");
    make_v4(pkt, 100, 6, 0);
    send(pkt, 12'h00C, 0, 3, "keep last gap");
    make_v4(pkt, 64, 6, 0);
    pkt[6] = 8'h20;
    send(pkt, 12'h00D, 0, -1, "v4 MF");
    make_v4(pkt, 64, 6, 0);
    pkt[6] = 8'h00;
    pkt[7] = 8'h08;
    send(pkt, 12'h00E, 0, -1, "v4 offset");
    make_v4(pkt, 64, 6, 0);
    pkt[6] = 8'h01;
    send(pkt, 12'h00F, 0, -1, "v4 offset high");
    make_v4(pkt, 64, 6, 0);
    pkt[0] = 8'h46;
    send(pkt, 12'h010, 0, -1, "v4 options");
    begin
      byte unsigned ext_list[10] = '{0, 43, 44, 51, 60, 135, 139, 140, 253, 254};
      foreach (ext_list[i]) begin
        make_v6(pkt, 80, ext_list[i], 8'h11);
        send(pkt, 12'h020 + 12'(i), 0, -1, $sformatf("v6 ext %0d", ext_list[i]));
      end
    end
    make_v6(pkt, 80, 50, 8'h11);
    send(pkt, 12'h030, 0, -1, "v6 nh 50");
    drain("directed classes");

    // Check precedence between reasons
    $display("frm_parse: precedence");
    make_v4(pkt, 64, 6, 0);
    pkt[0] = 8'h75;
    send(pkt, 12'h040, 1, -1, "oversize over malformed");
    make_v4(pkt, 64, 6, 0);
    pkt[6] = 8'h20;
    pkt[3] = 8'd63;
    send(pkt, 12'h041, 0, -1, "malformed over fragment");
    make_v4(pkt, 64, 6, 0);
    pkt[6] = 8'h20;
    pkt[0] = 8'h47;
    send(pkt, 12'h042, 0, -1, "fragment over options");
    make_v6(pkt, 80, 0, 0);
    send(pkt, 12'h043, 0, 0, "keep over extension");
    drain("precedence");

    // Send single-beat packets on every cycle
    $display("frm_parse: back-to-back single beats");
    begin
      int start_cycle;
      start_cycle = cycle;
      for (int i = 0; i < 64; i++) begin
        make_v4(pkt, 20 + (i % 13), 8'(i), 8'(i));
        pkt[2] = 0;
        pkt[3] = 8'(20 + (i % 13));
        send(pkt, 12'(i), 0, -1, "single beat");
      end
      $display("  64 single-beat packets took %0d cycles", cycle - start_cycle);
      if (cycle - start_cycle <= 66) begin
        passed++;
      end else begin
        $display("  FAIL single-beat packets stalled the input");
        failed++;
      end
    end
    drain("back-to-back");

    // Stall the descriptor output so the hold must act, with single-beat
    // packets and the longest tap delay the hold covers
    $display("frm_parse: hold under backpressure, tap delay 3");
    ready_pct   = 0;
    tap_latency = 3;
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          make_v4(pkt, 20 + 4 * (i % 3), 6, 8'(i));
          send(pkt, 12'(100 + i), 0, -1, "held");
        end
      end
      begin
        repeat (200) @(negedge clk);
        ready_pct = 30;
      end
    join
    drain("hold");
    ready_pct   = 100;
    tap_latency = 1;

    // Mix random packets with random stalls
    $display("frm_parse: random mix");
    ready_pct = 60;
    for (int i = 0; i < 400; i++) begin
      int len;
      int choice;
      len = $urandom_range(1, 600);
      choice = $urandom_range(9);
      if (choice < 4) make_v4(pkt, len < 20 ? 20 : len, 8'($urandom), 8'($urandom));
      else if (choice < 8) make_v6(pkt, len < 40 ? 40 : len, 8'($urandom), 8'($urandom));
      else begin
        pkt.delete();
        for (int k = 0; k < len; k++) pkt.push_back(8'($urandom));
      end
      send(pkt, 12'($urandom), ($urandom_range(49) == 0), ($urandom_range(19) == 0) ? 0 : -1,
           "random", $urandom_range(1) ? 0 : 30);
    end
    drain("random");

    // Reset in mid-traffic, then start again from ordinal 0
    $display("frm_parse: reset in mid-traffic");
    tap_latency = 0;
    ready_pct   = 50;
    fork
      begin
        for (int i = 0; i < 100; i++) begin
          make_v6(pkt, $urandom_range(40, 700), 6, 8'(i));
          send(pkt, 12'(i), 0, -1, "before reset");
        end
      end
      begin
        repeat (150) @(negedge clk);
      end
    join_any
    disable fork;
    rst_n = 1'b0;
    tap_queue.delete();
    expected.delete();
    next_ord = 0;
    repeat (3) begin
      @(negedge clk);
      if (frm_dsc_valid || frm_in_hold) begin
        $display("  FAIL descriptor or hold driven in reset");
        failed++;
      end
    end
    rst_n = 1'b1;
    for (int i = 0; i < 20; i++) begin
      make_v4(pkt, $urandom_range(20, 300), 17, 8'(i));
      send(pkt, 12'(i), 0, -1, "after reset");
    end
    drain("after reset");

    $display("frm_parse: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #5000000;
    $display("frm_parse: timeout");
    $display("frm_parse: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
