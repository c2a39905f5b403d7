// Parser unit test

module tb_frm_parse;

  localparam [1:0] KIND_PROCESS = 2'd0;
  localparam [1:0] KIND_EXCEPTION = 2'd1;
  localparam [1:0] KIND_DROP = 2'd2;
  localparam [1:0] KIND_BYPASS = 2'd3;
  localparam [7:0] RSN_NONE = 8'h00;
  localparam [7:0] RSN_MALFORMED = 8'h01;
  localparam [7:0] RSN_OVERSIZE = 8'h02;
  localparam [7:0] RSN_FRAGMENT = 8'h03;
  localparam [7:0] RSN_OPTIONS = 8'h04;
  localparam [7:0] RSN_EXT = 8'h05;
  localparam MAX_LEN = 9216;
  localparam ESP_FIXED = 32;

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
    logic [31:0] spi;
    logic [7:0]  lai;
    logic [31:0] seq;
    logic [63:0] iv;
    logic        udp;
    logic [13:0] text_len;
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
  logic [ 15:0] evt_udp_port = 16'd4500;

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
      .frm_dsc_rsn     (frm_dsc_rsn),
      .frm_dsc_spi     (),
      .frm_dsc_lai     (),
      .frm_dsc_seq_lo  (),
      .frm_dsc_iv      (),
      .frm_dsc_udp     (),
      .frm_dsc_text_len(),
      .evt_udp_port    (evt_udp_port)
  );

  // Connect an ingress parser to the same tap
  logic        ing_in_hold;
  logic        ing_dsc_valid;
  logic        ing_dsc_ready = 1'b1;
  logic [ 7:0] ing_dsc_handle;
  logic [13:0] ing_dsc_len;
  logic [11:0] ing_dsc_sa;
  logic [15:0] ing_dsc_ord;
  logic        ing_dsc_v6;
  logic [ 6:0] ing_dsc_hlen;
  logic [ 7:0] ing_dsc_proto;
  logic [ 7:0] ing_dsc_tos;
  logic [ 1:0] ing_dsc_kind;
  logic [ 7:0] ing_dsc_rsn;
  logic [31:0] ing_dsc_spi;
  logic [ 7:0] ing_dsc_lai;
  logic [31:0] ing_dsc_seq_lo;
  logic [63:0] ing_dsc_iv;
  logic        ing_dsc_udp;
  logic [13:0] ing_dsc_text_len;

  sk_frm_parse #(
      .DIRECTION(1)
  ) dut_ing (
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
      .frm_in_hold     (ing_in_hold),
      .frm_dsc_valid   (ing_dsc_valid),
      .sac_dsc_ready   (ing_dsc_ready),
      .frm_dsc_handle  (ing_dsc_handle),
      .frm_dsc_len     (ing_dsc_len),
      .frm_dsc_sa      (ing_dsc_sa),
      .frm_dsc_ord     (ing_dsc_ord),
      .frm_dsc_v6      (ing_dsc_v6),
      .frm_dsc_hlen    (ing_dsc_hlen),
      .frm_dsc_proto   (ing_dsc_proto),
      .frm_dsc_tos     (ing_dsc_tos),
      .frm_dsc_kind    (ing_dsc_kind),
      .frm_dsc_rsn     (ing_dsc_rsn),
      .frm_dsc_spi     (ing_dsc_spi),
      .frm_dsc_lai     (ing_dsc_lai),
      .frm_dsc_seq_lo  (ing_dsc_seq_lo),
      .frm_dsc_iv      (ing_dsc_iv),
      .frm_dsc_udp     (ing_dsc_udp),
      .frm_dsc_text_len(ing_dsc_text_len),
      .evt_udp_port    (evt_udp_port)
  );

  int passed = 0;
  int failed = 0;
  dsc_t expected[$];
  logic [15:0] next_ord = 0;
  logic [7:0] next_handle = 0;
  int ready_pct = 100;
  int cycle = 0;

  // Check the ingress parser instead of the egress one
  bit ing_mode = 0;
  int kind_count[4];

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

  // Build an ESP packet, UDP-encapsulated to port dst_port when udp is set
  function automatic void make_esp(ref byte unsigned pkt[$], input bit v6, input bit udp,
                                   input int text_len, input logic [31:0] spi,
                                   input logic [31:0] seq, input logic [63:0] iv,
                                   input int dst_port = 4500, input byte unsigned tos = 0);
    int hlen = v6 ? 40 : 20;
    int len = hlen + (udp ? 8 : 0) + ESP_FIXED + text_len;
    int at = hlen;
    if (v6) make_v6(pkt, len, udp ? 17 : 50, tos);
    else make_v4(pkt, len, udp ? 17 : 50, tos);
    if (udp) begin
      pkt[hlen+2] = 8'(dst_port >> 8);
      pkt[hlen+3] = 8'(dst_port);
      pkt[hlen+4] = 8'((len - hlen) >> 8);
      pkt[hlen+5] = 8'(len - hlen);
      pkt[hlen+6] = 0;
      pkt[hlen+7] = 0;
      at += 8;
    end
    for (int i = 0; i < 4; i++) begin
      pkt[at+i]   = spi[31-8*i-:8];
      pkt[at+4+i] = seq[31-8*i-:8];
    end
    for (int i = 0; i < 8; i++) pkt[at+8+i] = iv[63-8*i-:8];
  endfunction

  // Build a UDP packet with the given payload length
  function automatic void make_udp(ref byte unsigned pkt[$], input bit v6, input int payload,
                                   input int dst_port, input bit zero_marker);
    int hlen = v6 ? 40 : 20;
    int len = hlen + 8 + payload;
    if (v6) make_v6(pkt, len, 17, 0);
    else make_v4(pkt, len, 17, 0);
    pkt[hlen+2] = 8'(dst_port >> 8);
    pkt[hlen+3] = 8'(dst_port);
    pkt[hlen+4] = 8'((len - hlen) >> 8);
    pkt[hlen+5] = 8'(len - hlen);
    for (int i = 0; i < 4 && i < payload; i++) begin
      if (zero_marker) pkt[hlen+8+i] = 0;
      else if (i == 0) pkt[hlen+8] = 8'hFF;
    end
  endfunction

  function automatic logic [31:0] get_be32(const ref byte unsigned pkt[$], input int at);
    return {pkt[at], pkt[at+1], pkt[at+2], pkt[at+3]};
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

  // Classify an ingress packet from the specification
  function automatic dsc_t reference_ing(const ref byte unsigned pkt[$], input bit oversize,
                                         input bit keep_bad, input logic [7:0] lai,
                                         input string name);
    dsc_t d;
    int   len = pkt.size();
    int   hlen;
    int   at;
    int   text;
    bit   esp = 0;
    bit   udp = 0;
    bit   bad = 0;
    d = reference(pkt, oversize, keep_bad, 12'd0, name);
    d.lai = lai;
    d.spi = 0;
    d.seq = 0;
    d.iv = 0;
    d.udp = 0;
    d.text_len = 0;
    if (d.kind != KIND_PROCESS) return d;
    hlen = d.v6 ? 40 : 20;
    at   = hlen;
    if (d.proto == 50) begin
      esp = 1;
    end else if (d.proto == 17 && len >= hlen + 12 && {pkt[hlen+2], pkt[hlen+3]} == evt_udp_port
                 && get_be32(
            pkt, hlen + 8
        ) != 0) begin
      esp = 1;
      udp = 1;
      at  = hlen + 8;
    end
    if (!esp) begin
      d.kind = KIND_BYPASS;
      return d;
    end
    text = len - at - ESP_FIXED;
    if (text < 4 || text % 4 != 0) bad = 1;
    if (udp && int'({pkt[hlen+4], pkt[hlen+5]}) != len - hlen) bad = 1;
    if (bad) begin
      d.kind = KIND_DROP;
      d.rsn  = RSN_MALFORMED;
      return d;
    end
    d.spi = get_be32(pkt, at);
    d.seq = get_be32(pkt, at + 4);
    d.iv = {get_be32(pkt, at + 8), get_be32(pkt, at + 12)};
    d.udp = udp;
    d.text_len = 14'(text);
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
    while (ing_mode ? ing_in_hold : frm_in_hold) @(negedge clk);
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
    if (ing_mode) d = reference_ing(pkt, oversize, keep_bad, sa[7:0], name);
    else d = reference(pkt, oversize, keep_bad, sa, name);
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

  // Check descriptors as they leave the parser under test; the other one
  // always drains
  always @(negedge clk) begin
    if (rst_n) begin
      sac_dsc_ready <= ing_mode || ($urandom_range(99) < ready_pct);
      ing_dsc_ready <= !ing_mode || ($urandom_range(99) < ready_pct);
    end
  end

  function automatic dsc_t observed();
    dsc_t o;
    if (ing_mode) begin
      o.handle = ing_dsc_handle;
      o.len = ing_dsc_len;
      o.sa = ing_dsc_sa;
      o.ord = ing_dsc_ord;
      o.v6 = ing_dsc_v6;
      o.hlen = ing_dsc_hlen;
      o.proto = ing_dsc_proto;
      o.tos = ing_dsc_tos;
      o.kind = ing_dsc_kind;
      o.rsn = ing_dsc_rsn;
      o.spi = ing_dsc_spi;
      o.lai = ing_dsc_lai;
      o.seq = ing_dsc_seq_lo;
      o.iv = ing_dsc_iv;
      o.udp = ing_dsc_udp;
      o.text_len = ing_dsc_text_len;
    end else begin
      o.handle = frm_dsc_handle;
      o.len = frm_dsc_len;
      o.sa = frm_dsc_sa;
      o.ord = frm_dsc_ord;
      o.v6 = frm_dsc_v6;
      o.hlen = frm_dsc_hlen;
      o.proto = frm_dsc_proto;
      o.tos = frm_dsc_tos;
      o.kind = frm_dsc_kind;
      o.rsn = frm_dsc_rsn;
    end
    return o;
  endfunction

  always @(posedge clk) begin
    if (rst_n && (ing_mode ? (ing_dsc_valid && ing_dsc_ready) : (frm_dsc_valid && sac_dsc_ready))) begin
      dsc_t o;
      o = observed();
      if (expected.size() == 0) begin
        $display("  FAIL unexpected descriptor ord %0d", o.ord);
        failed++;
      end else begin
        dsc_t d;
        bit   ok;
        d = expected.pop_front();
        ok = (o.handle == d.handle) && (o.len == d.len) && (o.sa == d.sa) && (o.ord == d.ord)
            && (o.kind == d.kind) && (o.rsn == d.rsn);
        if (d.kind == KIND_PROCESS || d.kind == KIND_BYPASS) begin
          ok = ok && (o.v6 == d.v6) && (o.hlen == d.hlen) && (o.proto == d.proto) && (o.tos == d.tos);
        end
        if (ing_mode) begin
          ok = ok && (o.lai == d.lai);
          if (d.kind == KIND_PROCESS) begin
            ok = ok && (o.spi == d.spi) && (o.seq == d.seq) && (o.iv == d.iv) && (o.udp == d.udp)
                && (o.text_len == d.text_len);
          end
        end
        if (ok) begin
          passed++;
          kind_count[d.kind]++;
        end else begin
          failed++;
          $display(
              "  FAIL %s: got h%0d len %0d sa %0d ord %0d kind %0d rsn %0d v6 %0d hlen %0d proto %0d tos %0d",
              d.name, o.handle, o.len, o.sa, o.ord, o.kind, o.rsn, o.v6, o.hlen, o.proto, o.tos);
          $display(
              "       want h%0d len %0d sa %0d ord %0d kind %0d rsn %0d v6 %0d hlen %0d proto %0d tos %0d",
              d.handle, d.len, d.sa, d.ord, d.kind, d.rsn, d.v6, d.hlen, d.proto, d.tos);
          if (ing_mode) begin
            $display("       got  lai %h spi %h seq %h iv %h udp %0d text %0d", o.lai, o.spi,
                     o.seq, o.iv, o.udp, o.text_len);
            $display("       want lai %h spi %h seq %h iv %h udp %0d text %0d", d.lai, d.spi,
                     d.seq, d.iv, d.udp, d.text_len);
          end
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

    // Switch to the ingress parser
    ing_mode = 1;
    ready_pct = 100;
    tap_latency = 1;

    // Classify ESP, UDP-encapsulated ESP and bypass traffic
    $display("frm_parse: ingress directed classes");
    make_esp(pkt, 0, 0, 4, 32'h0000_1001, 32'h0000_0001, 64'h0102_0304_0506_0708);
    send(pkt, 12'h0A1, 0, -1, "v4 esp shortest");
    make_esp(pkt, 0, 0, 100, 32'hDEAD_BEEF, 32'hFFFF_FFFF, 64'hA1A2_A3A4_A5A6_A7A8, 4500, 8'hB9);
    send(pkt, 12'h0A2, 0, -1, "v4 esp");
    make_esp(pkt, 0, 0, 0, 32'h1, 32'h1, 64'h1);
    send(pkt, 12'h0A3, 0, -1, "v4 esp no text");
    make_esp(pkt, 0, 0, 6, 32'h1, 32'h1, 64'h1);
    send(pkt, 12'h0A4, 0, -1, "v4 esp text 6");
    make_v4(pkt, 30, 50, 0);
    send(pkt, 12'h0A5, 0, -1, "v4 esp one beat");
    make_esp(pkt, 1, 0, 4, 32'h8000_0001, 32'h1234_5678, 64'hFEDC_BA98_7654_3210, 4500, 8'h03);
    send(pkt, 12'h0A6, 0, -1, "v6 esp shortest");
    make_esp(pkt, 1, 0, 1400, 32'h0BAD_F00D, 32'h0000_0100, 64'h1111_2222_3333_4444);
    send(pkt, 12'h0A7, 0, -1, "v6 esp 1400");
    make_esp(pkt, 1, 0, 2, 32'h1, 32'h1, 64'h1);
    send(pkt, 12'h0A8, 0, -1, "v6 esp text 2");
    make_esp(pkt, 0, 1, 8, 32'h0000_0100, 32'h0000_0005, 64'h5555_6666_7777_8888);
    send(pkt, 12'h0A9, 0, -1, "v4 udp esp");
    make_esp(pkt, 1, 1, 8, 32'hC0C1_C2C3, 32'hD0D1_D2D3, 64'hE0E1_E2E3_E4E5_E6E7);
    send(pkt, 12'h0AA, 0, -1, "v6 udp esp, header to byte 63");
    make_esp(pkt, 1, 1, 0, 32'h1, 32'h1, 64'h1);
    send(pkt, 12'h0AB, 0, -1, "v6 udp esp 64 bytes");
    make_esp(pkt, 0, 1, 40, 32'h77, 32'h1, 64'h1);
    pkt[25] = pkt[25] + 8'd4;
    send(pkt, 12'h0AC, 0, -1, "v4 udp length wrong");
    make_esp(pkt, 1, 1, 40, 32'h77, 32'h1, 64'h1);
    pkt[44] = 8'h01;
    send(pkt, 12'h0AD, 0, -1, "v6 udp length wrong");
    make_udp(pkt, 0, 60, 4500, 1);
    send(pkt, 12'h0AE, 0, -1, "v4 ike non-esp marker");
    make_udp(pkt, 0, 1, 4500, 0);
    send(pkt, 12'h0AF, 0, -1, "v4 nat keepalive");
    make_udp(pkt, 0, 3, 4500, 0);
    send(pkt, 12'h0B0, 0, -1, "v4 udp payload 3");
    make_udp(pkt, 0, 4, 4500, 0);
    send(pkt, 12'h0B1, 0, -1, "v4 udp payload 4, one beat");
    make_udp(pkt, 1, 200, 4500, 1);
    send(pkt, 12'h0B2, 0, -1, "v6 ike non-esp marker");
    make_udp(pkt, 1, 3, 4500, 0);
    send(pkt, 12'h0B3, 0, -1, "v6 udp payload 3");
    make_esp(pkt, 0, 1, 40, 32'h77, 32'h1, 64'h1, 4501);
    send(pkt, 12'h0B4, 0, -1, "v4 udp other port");
    make_esp(pkt, 0, 1, 40, 32'h77, 32'h1, 64'h1, 4500);
    pkt[20] = 8'h11;
    pkt[21] = 8'h94;
    pkt[22] = 8'h00;
    pkt[23] = 8'h35;
    send(pkt, 12'h0B5, 0, -1, "v4 udp source port 4500");
    make_v4(pkt, 24, 17, 0);
    pkt[22] = 8'h11;
    pkt[23] = 8'h94;
    send(pkt, 12'h0B6, 0, -1, "v4 udp header cut");
    make_v4(pkt, 120, 6, 8'h10);
    send(pkt, 12'h0B7, 0, -1, "v4 tcp");
    make_v6(pkt, 120, 6, 8'h10);
    send(pkt, 12'h0B8, 0, -1, "v6 tcp");
    make_v4(pkt, 84, 1, 8'h00);
    send(pkt, 12'h0B9, 0, -1, "v4 icmp");
    make_esp(pkt, 0, 0, 0, 32'h0, 32'h0, 64'h0);
    send(pkt, 12'h0BA, 0, -1, "v4 esp all zero, no text");
    make_esp(pkt, 0, 0, 8, 32'h0, 32'h0, 64'h0);
    send(pkt, 12'h0BB, 0, -1, "v4 esp spi 0");
    drain("ingress directed classes");

    // Apply the IP checks ahead of ESP
    $display("frm_parse: ingress exceptions and drops");
    make_esp(pkt, 0, 0, 64, 32'h5, 32'h5, 64'h5);
    pkt[6] = 8'h20;
    send(pkt, 12'h0C0, 0, -1, "v4 esp fragment");
    make_esp(pkt, 0, 1, 64, 32'h5, 32'h5, 64'h5);
    pkt[7] = 8'h10;
    send(pkt, 12'h0C1, 0, -1, "v4 udp esp fragment");
    make_esp(pkt, 0, 0, 64, 32'h5, 32'h5, 64'h5);
    pkt[0] = 8'h46;
    send(pkt, 12'h0C2, 0, -1, "v4 esp options");
    make_v6(pkt, 120, 44, 0);
    send(pkt, 12'h0C3, 0, -1, "v6 fragment header");
    make_v6(pkt, 120, 0, 0);
    send(pkt, 12'h0C4, 0, -1, "v6 hop-by-hop");
    make_esp(pkt, 0, 0, 64, 32'h5, 32'h5, 64'h5);
    pkt[3] = pkt[3] + 8'd1;
    send(pkt, 12'h0C5, 0, -1, "v4 esp total length");
    make_esp(pkt, 1, 0, 64, 32'h5, 32'h5, 64'h5);
    pkt[5] = pkt[5] - 8'd4;
    send(pkt, 12'h0C6, 0, -1, "v6 esp payload length");
    make_esp(pkt, 0, 0, 1200, 32'h5, 32'h5, 64'h5);
    send(pkt, 12'h0C7, 1, -1, "v4 esp oversize");
    make_esp(pkt, 1, 1, 64, 32'h5, 32'h5, 64'h5);
    send(pkt, 12'h0C8, 0, 1, "v6 udp esp keep hole");
    make_esp(pkt, 0, 0, 8, 32'h5, 32'h5, 64'h5);
    pkt[0] = 8'h55;
    send(pkt, 12'h0C9, 0, -1, "esp version 5");
    drain("ingress exceptions and drops");

    // Follow the configured UDP port
    $display("frm_parse: ingress UDP port 4501");
    evt_udp_port = 16'd4501;
    make_esp(pkt, 0, 1, 16, 32'h4501, 32'h1, 64'h1, 4501);
    send(pkt, 12'h0D0, 0, -1, "v4 udp esp on 4501");
    make_esp(pkt, 1, 1, 16, 32'h4501, 32'h1, 64'h1, 4501);
    send(pkt, 12'h0D1, 0, -1, "v6 udp esp on 4501");
    make_esp(pkt, 0, 1, 16, 32'h4500, 32'h1, 64'h1, 4500);
    send(pkt, 12'h0D2, 0, -1, "v4 udp to 4500 now bypass");
    drain("ingress UDP port 4501");
    evt_udp_port = 16'd4500;

    // Send the shortest ESP packets on every cycle
    $display("frm_parse: ingress back-to-back");
    begin
      int start_cycle;
      start_cycle = cycle;
      for (int i = 0; i < 64; i++) begin
        make_esp(pkt, 0, i % 2, (i % 2) ? 4 : 12, 32'(i), 32'(i * 3), 64'(i * 5));
        send(pkt, 12'(i), 0, -1, "two-beat esp");
      end
      $display("  64 two-beat ESP packets took %0d cycles", cycle - start_cycle);
      if (cycle - start_cycle <= 130) begin
        passed++;
      end else begin
        $display("  FAIL two-beat packets stalled the input");
        failed++;
      end
      start_cycle = cycle;
      for (int i = 0; i < 64; i++) begin
        make_udp(pkt, 0, 4, 4500, i % 2);
        send(pkt, 12'(i), 0, -1, "one-beat udp");
      end
      $display("  64 one-beat UDP packets took %0d cycles", cycle - start_cycle);
      if (cycle - start_cycle <= 66) begin
        passed++;
      end else begin
        $display("  FAIL one-beat packets stalled the input");
        failed++;
      end
    end
    drain("ingress back-to-back");

    // Stall the output so that the hold acts on ingress traffic
    $display("frm_parse: ingress hold under backpressure");
    ready_pct   = 0;
    tap_latency = 3;
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          make_esp(pkt, i % 2, i % 3 == 0, 4 * (i % 5 + 1), 32'(i + 7), 32'(i), 64'(i));
          send(pkt, 12'(i), 0, -1, "ingress held");
        end
      end
      begin
        repeat (200) @(negedge clk);
        ready_pct = 30;
      end
    join
    drain("ingress hold");
    ready_pct   = 100;
    tap_latency = 1;

    // Mix random ingress traffic with random stalls
    $display("frm_parse: ingress random mix");
    kind_count = '{default: 0};
    ready_pct  = 60;
    for (int i = 0; i < 600; i++) begin
      int choice;
      bit v6;
      int text;
      choice = $urandom_range(99);
      v6 = $urandom_range(1);
      text = ($urandom_range(3) == 0) ? $urandom_range(0, 40) : 4 * $urandom_range(1, 300);
      if (choice < 35) begin
        make_esp(pkt, v6, 0, text, $urandom, $urandom, {$urandom, $urandom}, 4500, 8'($urandom));
      end else if (choice < 65) begin
        make_esp(pkt, v6, 1, text, $urandom, $urandom, {$urandom, $urandom}, ($urandom_range(9
                 ) == 0) ? $urandom_range(4499, 4501) : 4500, 8'($urandom));
        if ($urandom_range(9) == 0) pkt[(v6?40 : 20)+5] ^= 8'(1 << $urandom_range(7));
        if ($urandom_range(9) == 0) begin
          for (int k = 0; k < 4; k++) pkt[(v6?40 : 20)+8+k] = 0;
        end
      end else if (choice < 80) begin
        make_udp(pkt, v6, $urandom_range(0, 300), ($urandom_range(1) != 0) ? 4500 : $urandom,
                 $urandom_range(1));
      end else if (choice < 95) begin
        if (v6) make_v6(pkt, $urandom_range(40, 700), 8'($urandom), 8'($urandom));
        else make_v4(pkt, $urandom_range(20, 700), 8'($urandom), 8'($urandom));
      end else begin
        pkt.delete();
        for (int k = 0; k < $urandom_range(1, 200); k++) pkt.push_back(8'($urandom));
      end
      if (!v6 && pkt.size() > 7 && $urandom_range(29) == 0) pkt[6] |= 8'h20;
      send(pkt, 12'($urandom), ($urandom_range(49) == 0), ($urandom_range(29) == 0) ? 0 : -1,
           "ingress random", $urandom_range(1) ? 0 : 30);
    end
    drain("ingress random");
    $display("  ingress kinds: %0d process, %0d bypass, %0d exception, %0d drop",
             kind_count[KIND_PROCESS], kind_count[KIND_BYPASS], kind_count[KIND_EXCEPTION],
             kind_count[KIND_DROP]);

    // Reset the ingress parser in mid-traffic
    $display("frm_parse: ingress reset in mid-traffic");
    tap_latency = 0;
    ready_pct   = 50;
    fork
      begin
        for (int i = 0; i < 100; i++) begin
          make_esp(pkt, 1, i % 2, 4 * $urandom_range(1, 100), $urandom, $urandom, {
                   $urandom, $urandom});
          send(pkt, 12'(i), 0, -1, "ingress before reset");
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
      if (ing_dsc_valid || ing_in_hold) begin
        $display("  FAIL ingress descriptor or hold driven in reset");
        failed++;
      end
    end
    rst_n = 1'b1;
    for (int i = 0; i < 20; i++) begin
      make_esp(pkt, 0, i % 2, 4 * $urandom_range(1, 50), $urandom, $urandom, {$urandom, $urandom});
      send(pkt, 12'(i), 0, -1, "ingress after reset");
    end
    drain("ingress after reset");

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
