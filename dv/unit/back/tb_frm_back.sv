// Back editor unit testbench

module tb_frm_back;

  timeunit 1ns; timeprecision 1ps;

  localparam int KIND_PROCESS = 0;
  localparam int KIND_EXCEPTION = 1;
  localparam int KIND_DROP = 2;

  typedef bit [7:0] bytes_t[$];

  // Describe one job and its stream item
  class back_item;
    int kind;
    bit tunnel;
    bit outer_v6;
    bit inner_v6;
    bit udp;
    bit dscp_set;
    bit esn;
    int len;
    int hlen;
    int text_len;
    bit [7:0] tos;
    bit [7:0] rsn;
    bit [11:0] sa;
    bit [15:0] ord;
    bit [31:0] spi;
    bit [63:0] seq;
    bit [7:0] tpl[64];
    bit [7:0] tag[16];
    bit cbc;
    bit [7:0] line;
    bit [7:0] iv[16];
    bytes_t packet;
    bytes_t text;
  endclass

  // Drive clock, reset and DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic         sac_bj_valid = 1'b0;
  logic         frm_bj_ready;
  logic [  1:0] job_kind = '0;
  logic [  7:0] job_rsn = '0;
  logic [ 13:0] job_len = '0;
  logic [ 13:0] job_text_len = '0;
  logic         job_v6 = 1'b0;
  logic [  6:0] job_hlen = '0;
  logic [  7:0] job_tos = '0;
  logic [ 11:0] job_sa = '0;
  logic [ 15:0] job_ord = '0;
  logic         job_tunnel = 1'b0;
  logic         job_outer_v6 = 1'b0;
  logic         job_udp = 1'b0;
  logic         job_esn = 1'b0;
  logic         job_dscp_set = 1'b0;
  logic [ 31:0] job_spi = '0;
  logic [ 63:0] job_seq = '0;
  logic [511:0] job_tpl = '0;
  logic         job_cbc = 1'b0;
  logic [  7:0] job_line = '0;
  logic         frm_rel_valid;
  logic [  7:0] frm_rel_line;
  logic         frm_fe_tap_valid = 1'b0;
  logic [255:0] frm_fe_tdata = '0;
  logic [ 31:0] frm_fe_tkeep = '0;
  logic         frm_fe_tlast = 1'b0;
  logic         frm_fe_clear = 1'b0;
  logic         gcm_be_tvalid = 1'b0;
  logic         frm_be_tready;
  logic [255:0] gcm_be_tdata = '0;
  logic [ 31:0] gcm_be_tkeep = '0;
  logic         gcm_be_tlast = 1'b0;
  logic         gcm_be_clear = 1'b0;
  logic [  1:0] gcm_be_kind = '0;
  logic         gcm_tag_valid = 1'b0;
  logic         frm_tag_ready;
  logic [127:0] gcm_tag = '0;
  logic         cbh_pkt_valid = 1'b0;
  logic         frm_pkt_ready;
  logic [127:0] cbh_pkt_iv = '0;
  logic [127:0] cbh_pkt_icv = '0;
  logic         cbh_be_tvalid = 1'b0;
  logic         frm_pool_tready;
  logic [255:0] cbh_be_tdata = '0;
  logic [ 31:0] cbh_be_tkeep = '0;
  logic         cbh_be_tlast = 1'b0;
  logic         cbh_be_clear = 1'b0;
  logic [  1:0] cbh_be_kind = '0;
  logic         m_axis_pkt_tvalid;
  logic         m_axis_pkt_tready = 1'b0;
  logic [255:0] m_axis_pkt_tdata;
  logic [ 31:0] m_axis_pkt_tkeep;
  logic         m_axis_pkt_tlast;
  logic [ 31:0] m_axis_pkt_tuser;
  logic         frm_rec_valid;
  logic         evt_rec_ready = 1'b0;
  logic [ 63:0] frm_rec_data;

  sk_frm_back #(
      .DIRECTION(0)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sac_bj_valid     (sac_bj_valid),
      .frm_bj_ready     (frm_bj_ready),
      .job_kind         (job_kind),
      .job_rsn          (job_rsn),
      .job_len          (job_len),
      .job_text_len     (job_text_len),
      .job_v6           (job_v6),
      .job_hlen         (job_hlen),
      .job_tos          (job_tos),
      .job_sa           (job_sa),
      .job_ord          (job_ord),
      .job_tunnel       (job_tunnel),
      .job_outer_v6     (job_outer_v6),
      .job_udp          (job_udp),
      .job_esn          (job_esn),
      .job_dscp_set     (job_dscp_set),
      .job_spi          (job_spi),
      .job_seq          (job_seq),
      .job_tpl          (job_tpl),
      .job_cbc          (job_cbc),
      .job_line         (job_line),
      .frm_rel_valid    (frm_rel_valid),
      .frm_rel_line     (frm_rel_line),
      .frm_fe_tap_valid (frm_fe_tap_valid),
      .frm_fe_tdata     (frm_fe_tdata),
      .frm_fe_tkeep     (frm_fe_tkeep),
      .frm_fe_tlast     (frm_fe_tlast),
      .frm_fe_clear     (frm_fe_clear),
      .gcm_be_tvalid    (gcm_be_tvalid),
      .frm_be_tready    (frm_be_tready),
      .gcm_be_tdata     (gcm_be_tdata),
      .gcm_be_tkeep     (gcm_be_tkeep),
      .gcm_be_tlast     (gcm_be_tlast),
      .gcm_be_clear     (gcm_be_clear),
      .gcm_be_kind      (gcm_be_kind),
      .gcm_tag_valid    (gcm_tag_valid),
      .frm_tag_ready    (frm_tag_ready),
      .gcm_tag          (gcm_tag),
      .cbh_pkt_valid    (cbh_pkt_valid),
      .frm_pkt_ready    (frm_pkt_ready),
      .cbh_pkt_iv       (cbh_pkt_iv),
      .cbh_pkt_icv      (cbh_pkt_icv),
      .cbh_be_tvalid    (cbh_be_tvalid),
      .frm_pool_tready  (frm_pool_tready),
      .cbh_be_tdata     (cbh_be_tdata),
      .cbh_be_tkeep     (cbh_be_tkeep),
      .cbh_be_tlast     (cbh_be_tlast),
      .cbh_be_clear     (cbh_be_clear),
      .cbh_be_kind      (cbh_be_kind),
      .m_axis_pkt_tvalid(m_axis_pkt_tvalid),
      .m_axis_pkt_tready(m_axis_pkt_tready),
      .m_axis_pkt_tdata (m_axis_pkt_tdata),
      .m_axis_pkt_tkeep (m_axis_pkt_tkeep),
      .m_axis_pkt_tlast (m_axis_pkt_tlast),
      .m_axis_pkt_tuser (m_axis_pkt_tuser),
      .frm_rec_valid    (frm_rec_valid),
      .evt_rec_ready    (evt_rec_ready),
      .frm_rec_data     (frm_rec_data)
  );

  // Track test state
  back_item items[$];
  back_item want_pkt[$];
  back_item want_pool[$];
  bit [63:0] want_rec[$];
  int tag_queue[$];

  int passed = 0;
  int failed = 0;
  int jobs_sent;
  int items_sent;
  int pkts_seen;
  int recs_seen;
  int job_gap_pct;
  int beat_gap_pct;
  int tag_delay_max;
  int ready_pct;
  int rec_ready_pct;
  bit abort;
  bit [15:0] id_model;
  bit [15:0] next_ord;
  longint cycle = 0;
  longint tlast_cycle[$];
  int job_stalls;
  int beat_stalls;
  int tag_stalls;
  int max_jobs;
  int max_hold;
  int open_after;
  bit stream_early;
  int no_job_stalls;
  int pool_gap_pct;
  int taps_sent;
  int pool_sent;
  int max_pool_jobs;
  int pool_pkts_seen;
  int rels_seen;
  bit [7:0] want_rel[$];
  longint want_rel_cycle[$];
  int switches;
  bit last_from_pool;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("back: FAIL %s", what);
    end
  endfunction

  // Sum a byte string in one's complement, network-order words
  function automatic bit [31:0] ones_sum(bytes_t data);
    bit [31:0] sum = 0;
    for (int n = 0; n < data.size(); n += 2) begin
      sum += {data[n], (n + 1 < data.size()) ? data[n+1] : 8'h00};
    end
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return sum;
  endfunction

  function automatic void put16(ref bytes_t data, input int at, input bit [15:0] value);
    data[at]   = value[15:8];
    data[at+1] = value[7:0];
  endfunction

  // Build the expected output of a process item
  function automatic bytes_t build_expected(back_item it);
    bytes_t out;
    bytes_t ip;
    bytes_t udp_hdr;
    bytes_t esp;
    bytes_t pseudo;
    bit out_v6 = it.tunnel ? it.outer_v6 : it.inner_v6;
    int ip_len = out_v6 ? 40 : 20;
    int iv_len = it.cbc ? 16 : 8;
    int udp_len = 8 + 8 + iv_len + it.text_len + 16;
    int total = ip_len + (it.udp ? 8 : 0) + udp_len - 8;
    bit [7:0] proto = it.udp ? 8'd17 : 8'd50;
    bit [7:0] tpl_tc;
    bit [7:0] tc;
    bit [15:0] csum;

    for (int n = 0; n < ip_len; n++) ip.push_back(it.tunnel ? it.tpl[n] : it.packet[n]);

    // Pick the outer traffic class
    tpl_tc = it.outer_v6 ? {it.tpl[0][3:0], it.tpl[1][7:4]} : it.tpl[1];
    tc = {it.dscp_set ? tpl_tc[7:2] : it.tos[7:2], it.tos[1:0]};

    if (!out_v6) begin
      put16(ip, 2, total[15:0]);
      ip[9] = proto;
      if (it.tunnel) begin
        ip[1] = tc;
        put16(ip, 4, id_model);
        id_model++;
        ip[6] = ip[6] & 8'h40;
        ip[7] = 8'h00;
      end
      put16(ip, 10, 16'h0000);
      csum = ~ones_sum(ip);
      put16(ip, 10, csum);
    end else begin
      put16(ip, 4, 16'(total - 40));
      ip[6] = proto;
      if (it.tunnel) begin
        ip[0] = {ip[0][7:4], tc[7:4]};
        ip[1] = {tc[3:0], ip[1][3:0]};
      end
    end

    for (int n = 0; n < 4; n++) esp.push_back(it.spi[31-8*n-:8]);
    for (int n = 0; n < 4; n++) esp.push_back(it.seq[31-8*n-:8]);
    if (it.cbc) begin
      foreach (it.iv[n]) esp.push_back(it.iv[n]);
    end else begin
      for (int n = 0; n < 8; n++) esp.push_back(it.seq[63-8*n-:8]);
    end
    foreach (it.text[n]) esp.push_back(it.text[n]);
    foreach (it.tag[n]) esp.push_back(it.tag[n]);

    if (it.udp) begin
      for (int n = 40; n < 44; n++) udp_hdr.push_back(it.tpl[n]);
      udp_hdr.push_back(8'(udp_len >> 8));
      udp_hdr.push_back(8'(udp_len));
      udp_hdr.push_back(8'h00);
      udp_hdr.push_back(8'h00);
      if (out_v6) begin
        for (int n = 8; n < 40; n++) pseudo.push_back(ip[n]);
        pseudo.push_back(8'h00);
        pseudo.push_back(8'h00);
        pseudo.push_back(8'(udp_len >> 8));
        pseudo.push_back(8'(udp_len));
        pseudo.push_back(8'h00);
        pseudo.push_back(8'h00);
        pseudo.push_back(8'h00);
        pseudo.push_back(8'd17);
        foreach (udp_hdr[n]) pseudo.push_back(udp_hdr[n]);
        foreach (esp[n]) pseudo.push_back(esp[n]);
        csum = ~ones_sum(pseudo);
        if (csum == 16'h0000) csum = 16'hFFFF;
        put16(udp_hdr, 6, csum);
      end
    end

    out = ip;
    foreach (udp_hdr[n]) out.push_back(udp_hdr[n]);
    foreach (esp[n]) out.push_back(esp[n]);
    return out;
  endfunction

  // Make a random inner packet with a well-formed header
  function automatic back_item make_item_of(int kind, bit tunnel, bit outer_v6, bit inner_v6,
                                            bit udp, bit dscp_set, int len, bit cbc);
    back_item it = new();
    int payload;
    int pad;
    int block;
    it.kind = kind;
    it.cbc = cbc && (kind == KIND_PROCESS);
    block = it.cbc ? 16 : 4;
    it.tunnel = tunnel;
    it.outer_v6 = tunnel ? outer_v6 : inner_v6;
    it.inner_v6 = inner_v6;
    it.udp = udp;
    it.dscp_set = dscp_set;
    it.esn = $urandom_range(0, 1);
    it.hlen = inner_v6 ? 40 : 20;
    it.len = len;
    it.sa = 12'($urandom);
    it.line = 8'($urandom);
    it.ord = next_ord++;
    it.spi = $urandom;
    it.seq = {$urandom, $urandom};
    if (!it.esn) it.seq[63:32] = 0;
    it.rsn = (kind == KIND_EXCEPTION) ?
        8'($urandom_range(3, 5)) : (kind == KIND_DROP) ? 8'($urandom_range(1, 11)) : 8'h00;

    for (int n = 0; n < len; n++) it.packet.push_back(8'($urandom));
    if (inner_v6) begin
      it.tos = 8'($urandom);
      it.packet[0] = {4'h6, it.tos[7:4]};
      it.packet[1] = {it.tos[3:0], it.packet[1][3:0]};
      put16(it.packet, 4, 16'(len - 40));
      it.packet[6] = 8'($urandom_range(0, 1) ? 6 : 17);
    end else begin
      it.tos = it.packet[1];
      it.packet[0] = 8'h45;
      put16(it.packet, 2, 16'(len));
      it.packet[6] = $urandom_range(0, 1) ? 8'h40 : 8'h00;
      it.packet[7] = 8'h00;
    end

    payload = tunnel ? len : len - it.hlen;
    pad = (block - ((payload + 2) % block)) % block;
    it.text_len = payload + pad + 2;
    for (int n = 0; n < it.text_len; n++) it.text.push_back(8'($urandom));
    foreach (it.tag[n]) it.tag[n] = 8'($urandom);
    foreach (it.iv[n]) it.iv[n] = 8'($urandom);

    // Fill the template, with junk in the fields the block writes
    foreach (it.tpl[n]) it.tpl[n] = 8'h00;
    if (it.outer_v6) begin
      for (int n = 0; n < 40; n++) it.tpl[n] = 8'($urandom);
      it.tpl[0] = {4'h6, it.tpl[0][3:0]};
    end else begin
      for (int n = 0; n < 20; n++) it.tpl[n] = 8'($urandom);
      it.tpl[0] = 8'h45;
      it.tpl[6] = $urandom_range(0, 1) ? 8'h40 : 8'h00;
      it.tpl[7] = 8'h00;
    end
    for (int n = 40; n < 44; n++) it.tpl[n] = 8'($urandom);
    return it;
  endfunction

  function automatic back_item make_item(int kind, bit tunnel, bit outer_v6, bit inner_v6, bit udp,
                                         bit dscp_set, int len);
    return make_item_of(kind, tunnel, outer_v6, inner_v6, udp, dscp_set, len, 1'b0);
  endfunction

  function automatic back_item make_cbc_item(int kind, bit tunnel, bit outer_v6, bit inner_v6,
                                             bit udp, bit dscp_set, int len);
    return make_item_of(kind, tunnel, outer_v6, inner_v6, udp, dscp_set, len, 1'b1);
  endfunction

  // Queue the item and its expected dispositions
  // Packets of one stream leave in job order, and the outer header is built as a packet leaves
  function automatic bit [31:0] user_of(back_item it);
    return {2'b00, (it.kind == KIND_PROCESS) ? 2'd1 : 2'd3, it.sa, it.ord};
  endfunction

  function automatic void add_item(back_item it);
    items.push_back(it);
    if (it.cbc) begin
      want_pool.push_back(it);
    end else if (it.kind != KIND_DROP) begin
      want_pkt.push_back(it);
    end
    if (it.kind != KIND_PROCESS) begin
      want_rec.push_back(
          {(it.kind == KIND_DROP) ? 4'd1 : 4'd2, it.rsn, it.sa, it.ord, 14'(it.len), 10'd0});
    end
  endfunction

  function automatic back_item random_item_of(int cbc_pct);
    int pick = $urandom_range(0, 99);
    int kind = (pick < 80) ? KIND_PROCESS : (pick < 90) ? KIND_EXCEPTION : KIND_DROP;
    bit inner_v6 = $urandom_range(0, 1);
    int size_pick = $urandom_range(0, 99);
    int min_len = inner_v6 ? 40 : 20;
    int len;
    if (size_pick < 50) len = $urandom_range(min_len, 128);
    else if (size_pick < 85) len = $urandom_range(129, 1600);
    else if (size_pick < 95) len = $urandom_range(1601, 4000);
    else len = $urandom_range(8000, 9216);
    return make_item_of(
        kind,
        $urandom_range(
            0, 1
        ),
        $urandom_range(
            0, 1
        ),
        inner_v6,
        $urandom_range(
            0, 1
        ),
        $urandom_range(
            0, 1
        ),
        len,
        $urandom_range(
            0, 99
        ) < cbc_pct
    );
  endfunction

  function automatic back_item random_item();
    return random_item_of(0);
  endfunction

  // Drivers sample ready shortly after the falling edge, once every driver has moved, so a
  // transfer happens at the next rising edge. The stream readies depend on the other stream's valid.
  task automatic idle_gap(int pct);
    while ($urandom_range(0, 99) < pct && !abort) @(negedge clk);
  endtask

  task automatic job_driver();
    foreach (items[i]) begin
      back_item it = items[i];
      idle_gap(job_gap_pct);
      if (abort) break;
      sac_bj_valid = 1'b1;
      job_kind = 2'(it.kind);
      job_rsn = it.rsn;
      job_len = 14'(it.len);
      job_text_len = (it.kind == KIND_PROCESS) ? 14'(it.text_len) : 14'd0;
      job_v6 = it.inner_v6;
      job_hlen = 7'(it.hlen);
      job_tos = it.tos;
      job_sa = it.sa;
      job_ord = it.ord;
      job_tunnel = it.tunnel;
      job_outer_v6 = it.outer_v6;
      job_udp = it.udp;
      job_esn = it.esn;
      job_dscp_set = it.dscp_set;
      job_spi = it.spi;
      job_seq = it.seq;
      job_cbc = it.cbc;
      job_line = it.line;
      foreach (it.tpl[n]) job_tpl[8*n+:8] = it.tpl[n];
      #0.1;
      while (!frm_bj_ready && !abort) begin
        @(negedge clk);
        #0.1;
      end
      @(negedge clk);
      sac_bj_valid = 1'b0;
      jobs_sent++;
    end
    sac_bj_valid = 1'b0;
  endtask

  task automatic send_beat(bytes_t data, int from, int count, bit last, bit clear, int kind);
    idle_gap(beat_gap_pct);
    if (abort) return;
    gcm_be_tvalid = 1'b1;
    for (int n = 0; n < 32; n++) begin
      gcm_be_tdata[8*n+:8] = (from + n < data.size()) ? data[from+n] : 8'($urandom);
      gcm_be_tkeep[n] = (n < count);
    end
    gcm_be_tlast = last;
    gcm_be_clear = clear;
    gcm_be_kind  = 2'(kind);
    #0.1;
    while (!frm_be_tready && !abort) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    gcm_be_tvalid = 1'b0;
  endtask

  task automatic stream_driver();
    foreach (items[i]) begin
      back_item it = items[i];
      if (it.cbc) continue;
      while (jobs_sent <= i && !stream_early && !abort) @(negedge clk);
      if (abort) break;
      if (it.kind == KIND_DROP) begin
        bytes_t none;
        send_beat(none, 0, 0, 1'b1, 1'b0, KIND_DROP);
      end else if (it.kind == KIND_EXCEPTION) begin
        for (int at = 0; at < it.len; at += 32) begin
          send_beat(it.packet, at, (it.len - at > 32) ? 32 : it.len - at, at + 32 >= it.len, 1'b0,
                    KIND_EXCEPTION);
        end
      end else begin
        if (!it.tunnel) begin
          send_beat(it.packet, 0, it.inner_v6 ? 32 : 20, 1'b0, 1'b1, KIND_PROCESS);
          if (it.inner_v6) send_beat(it.packet, 32, 8, 1'b0, 1'b1, KIND_PROCESS);
        end
        for (int at = 0; at < it.text_len; at += 32) begin
          send_beat(it.text, at, (it.text_len - at > 32) ? 32 : it.text_len - at,
                    at + 32 >= it.text_len, 1'b0, KIND_PROCESS);
        end
        tag_queue.push_back(i);
      end
      items_sent++;
    end
  endtask

  // Stand in for the pool: a completion with IV and ICV, then the packet beats
  task automatic send_pool_beat(bytes_t data, int from, int count, bit last, bit clear);
    idle_gap(pool_gap_pct);
    if (abort) return;
    cbh_be_tvalid = 1'b1;
    for (int n = 0; n < 32; n++) begin
      cbh_be_tdata[8*n+:8] = (from + n < data.size()) ? data[from+n] : 8'($urandom);
      cbh_be_tkeep[n] = (n < count);
    end
    cbh_be_tlast = last;
    cbh_be_clear = clear;
    cbh_be_kind  = 2'(KIND_PROCESS);
    #0.1;
    while (!frm_pool_tready && !abort) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    cbh_be_tvalid = 1'b0;
  endtask

  // Show the back editor the front stream of a pool item, header beats and text beats
  task automatic tap_beat(bytes_t data, int from, int count, bit last, bit clear);
    idle_gap(pool_gap_pct);
    if (abort) return;
    frm_fe_tap_valid = 1'b1;
    for (int n = 0; n < 32; n++) begin
      frm_fe_tdata[8*n+:8] = (from + n < data.size()) ? data[from+n] : 8'($urandom);
      frm_fe_tkeep[n] = (n < count);
    end
    frm_fe_tlast = last;
    frm_fe_clear = clear;
    @(negedge clk);
    frm_fe_tap_valid = 1'b0;
  endtask

  task automatic tap_driver();
    foreach (items[i]) begin
      back_item it = items[i];
      if (!it.cbc) continue;

      // Keep the front stream behind dispatch, as the front editor is
      while (jobs_sent <= i && !abort) @(negedge clk);
      if (abort) break;
      if (!it.tunnel) begin
        tap_beat(it.packet, 0, it.inner_v6 ? 32 : 20, 1'b0, 1'b1);
        if (it.inner_v6) tap_beat(it.packet, 32, 8, 1'b0, 1'b1);
      end
      for (int at = 0; at < it.text_len; at += 32) begin
        tap_beat(it.text, at, (it.text_len - at > 32) ? 32 : it.text_len - at,
                 at + 32 >= it.text_len, 1'b0);
      end
      taps_sent++;
    end
  endtask

  task automatic pool_driver();
    foreach (items[i]) begin
      back_item it = items[i];
      if (!it.cbc) continue;
      while (((jobs_sent <= i && !stream_early) || taps_sent <= pool_sent) && !abort) @(negedge clk);
      idle_gap(pool_gap_pct);
      if (abort) break;
      cbh_pkt_valid = 1'b1;
      foreach (it.iv[n]) cbh_pkt_iv[127-8*n-:8] = it.iv[n];
      foreach (it.tag[n]) cbh_pkt_icv[127-8*n-:8] = it.tag[n];
      #0.1;
      while (!frm_pkt_ready && !abort) begin
        @(negedge clk);
        #0.1;
      end
      @(negedge clk);
      cbh_pkt_valid = 1'b0;
      cbh_pkt_iv = {4{$urandom}};
      for (int at = 0; at < it.text_len; at += 32) begin
        send_pool_beat(it.text, at, (it.text_len - at > 32) ? 32 : it.text_len - at,
                       at + 32 >= it.text_len, 1'b0);
      end
      pool_sent++;
      items_sent++;
    end
  endtask

  task automatic tag_driver();
    while (!abort) begin
      if (tag_queue.size() == 0) begin
        @(negedge clk);
      end else begin
        back_item it = items[tag_queue.pop_front()];
        repeat ($urandom_range(0, tag_delay_max)) @(negedge clk);
        gcm_tag_valid = 1'b1;
        foreach (it.tag[n]) gcm_tag[127-8*n-:8] = it.tag[n];
        while (!frm_tag_ready && !abort) @(negedge clk);
        @(negedge clk);
        gcm_tag_valid = 1'b0;
      end
    end
  endtask

  // Check packets and records as they leave
  bytes_t got;
  bytes_t want_bytes;
  bit [31:0] want_tuser;
  bit [63:0] want_word;
  int first_bad;
  back_item want_it;
  bit from_pool;

  always @(negedge clk) begin
    if (rst_n && frm_rel_valid) begin
      rels_seen++;
      if (want_rel.size() == 0) begin
        check(0, $sformatf("release of line %0d without a pool packet", frm_rel_line));
      end else begin
        check(frm_rel_line == want_rel[0] && cycle == want_rel_cycle[0] + 1, $sformatf(
              "release of line %0d in cycle %0d, want line %0d in cycle %0d", frm_rel_line,
              cycle, want_rel[0], want_rel_cycle[0] + 1));
        void'(want_rel.pop_front());
        void'(want_rel_cycle.pop_front());
      end
    end
    m_axis_pkt_tready = ($urandom_range(0, 99) < ready_pct);
    evt_rec_ready = ($urandom_range(0, 99) < rec_ready_pct);
    if (rst_n && m_axis_pkt_tvalid && m_axis_pkt_tready) begin
      for (int n = 0; n < 32; n++) begin
        if (m_axis_pkt_tkeep[n]) got.push_back(m_axis_pkt_tdata[8*n+:8]);
      end
      if (m_axis_pkt_tlast) begin
        pkts_seen++;
        tlast_cycle.push_back(cycle);
        from_pool = want_pool.size() != 0 && m_axis_pkt_tuser == user_of(want_pool[0]);
        if (want_pkt.size() == 0 && !from_pool) begin
          check(0, $sformatf("unexpected packet with tuser %h", m_axis_pkt_tuser));
        end else begin
          want_it = from_pool ? want_pool.pop_front() : want_pkt.pop_front();
          want_bytes = (want_it.kind == KIND_PROCESS) ? build_expected(want_it) : want_it.packet;
          want_tuser = user_of(want_it);
          if (from_pool) begin
            pool_pkts_seen++;
            want_rel.push_back(want_it.line);
            want_rel_cycle.push_back(cycle);
          end
          if (pkts_seen > 1 && from_pool != last_from_pool) switches++;
          last_from_pool = from_pool;
          first_bad = -1;
          foreach (want_bytes[n]) begin
            if (first_bad < 0 && n < got.size() && got[n] != want_bytes[n]) first_bad = n;
          end
          check(got.size() == want_bytes.size() && first_bad < 0 && m_axis_pkt_tuser == want_tuser,
                $sformatf(
                "packet ord %0d cbc %0d: %0d bytes want %0d, first bad byte %0d, tuser %h want %h",
                want_tuser[15:0],
                want_it.cbc,
                got.size(),
                want_bytes.size(),
                first_bad,
                m_axis_pkt_tuser,
                want_tuser
                ));
        end
        got.delete();
      end
    end
    if (rst_n && frm_rec_valid && evt_rec_ready) begin
      recs_seen++;
      if (want_rec.size() == 0) begin
        check(0, $sformatf("unexpected record %h", frm_rec_data));
      end else begin
        want_word = want_rec.pop_front();
        check(frm_rec_data == want_word, $sformatf("record %h want %h", frm_rec_data, want_word));
      end
    end
  end

  // Count input stalls and peak occupancy
  always @(negedge clk) begin
    if (rst_n) begin
      if (sac_bj_valid && !frm_bj_ready) job_stalls++;
      if (gcm_be_tvalid && !frm_be_tready) beat_stalls++;
      if (gcm_be_tvalid && dut.u_merge.boundary &&
          dut.u_merge.gcm_wr_ptr == dut.u_merge.gcm_item_ptr)
        no_job_stalls++;
      if (gcm_tag_valid && !frm_tag_ready) tag_stalls++;
      if (int'(dut.u_merge.gcm_jobs) > max_jobs) max_jobs = int'(dut.u_merge.gcm_jobs);
      if (int'(dut.u_merge.pool_jobs) > max_pool_jobs) max_pool_jobs = int'(dut.u_merge.pool_jobs);
      if (int'(dut.hold_used) > max_hold) max_hold = int'(dut.hold_used);
    end
  end

  // Reset the block and clear the scoreboard
  task automatic reset_block();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    check(!frm_bj_ready && !frm_be_tready && !frm_tag_ready && !frm_pkt_ready && !frm_pool_tready &&
          !m_axis_pkt_tvalid && !frm_rec_valid, "ports quiet during reset");
    items.delete();
    want_pkt.delete();
    want_pool.delete();
    want_rec.delete();
    tag_queue.delete();
    got.delete();
    tlast_cycle.delete();
    jobs_sent = 0;
    items_sent = 0;
    job_stalls = 0;
    beat_stalls = 0;
    tag_stalls = 0;
    max_jobs = 0;
    max_hold = 0;
    open_after = 0;
    stream_early = 0;
    no_job_stalls = 0;
    max_pool_jobs = 0;
    taps_sent = 0;
    pool_sent = 0;
    pool_pkts_seen = 0;
    rels_seen = 0;
    want_rel.delete();
    want_rel_cycle.delete();
    switches = 0;
    last_from_pool = 0;
    pkts_seen = 0;
    recs_seen = 0;
    id_model = 0;
    next_ord = 0;
    abort = 0;
    rst_n = 1'b1;
  endtask

  // Run the queued items and wait for every disposition
  task automatic run_items(string name, int limit);
    int start = int'(cycle);
    fork
      job_driver();
      stream_driver();
      tap_driver();
      pool_driver();
      tag_driver();
    join_none
    while ((want_pkt.size() != 0 || want_pool.size() != 0 || want_rec.size() != 0 ||
            items_sent < items.size()) && int'(cycle) - start < limit) begin
      @(negedge clk);
      if (open_after > 0 && int'(cycle) - start == open_after) begin
        $display("back: sink opens after %0d cycles, %0d GCM jobs, %0d pool jobs and %0d beats held",
                 open_after, int'(dut.u_merge.gcm_jobs), int'(dut.u_merge.pool_jobs),
                 int'(dut.hold_used));
        ready_pct = 100;
        rec_ready_pct = 100;
      end
    end
    abort = 1;
    repeat (2) @(negedge clk);
    check(want_pkt.size() == 0 && want_pool.size() == 0 && want_rec.size() == 0, $sformatf(
          "%s: %0d packets, %0d pool packets and %0d records missing", name, want_pkt.size(),
          want_pool.size(), want_rec.size()));
    check(want_rel.size() == 0 && rels_seen == pool_pkts_seen, $sformatf(
          "%s: %0d line releases for %0d pool packets", name, rels_seen, pool_pkts_seen));
    $display("back: %s done, %0d items, %0d packets (%0d from the pool), %0d records, %0d cycles",
             name, items.size(), pkts_seen, pool_pkts_seen, recs_seen, int'(cycle) - start);
    if (pool_pkts_seen != 0) $display("back: %s released %0d lines", name, rels_seen);
    abort = 0;
  endtask

  task automatic set_pace(int job_gap, int beat_gap, int tag_delay, int ready, int rec_ready);
    job_gap_pct = job_gap;
    beat_gap_pct = beat_gap;
    pool_gap_pct = beat_gap;
    tag_delay_max = tag_delay;
    ready_pct = ready;
    rec_ready_pct = rec_ready;
  endtask

  // Sweep every mode, header version and ICV position
  task automatic test_directed();
    int lens[$] = '{64, 68, 72, 76, 80, 84, 88, 92, 1500, 9216};
    $display("back: directed sweep of modes, versions and lengths");
    reset_block();
    set_pace(10, 10, 6, 80, 80);
    for (int tunnel = 0; tunnel < 2; tunnel++) begin
      for (int outer_v6 = 0; outer_v6 < 2; outer_v6++) begin
        for (int inner_v6 = 0; inner_v6 < 2; inner_v6++) begin
          for (int udp = 0; udp < 2; udp++) begin
            for (int dscp = 0; dscp < 2; dscp++) begin
              if (!tunnel && (outer_v6 != 0 || dscp != 0)) continue;
              foreach (lens[n]) begin
                add_item(make_item(KIND_PROCESS, tunnel, outer_v6, inner_v6, udp, dscp, lens[n]));
              end
              add_item(make_item(KIND_EXCEPTION, tunnel, outer_v6, inner_v6, udp, dscp, 77));
              add_item(make_item(KIND_DROP, tunnel, outer_v6, inner_v6, udp, dscp, 77));
            end
          end
        end
      end
    end
    run_items("directed", 400000);
  endtask

  // Interleave CBC items with GCM items over every mode and both ICV positions
  task automatic test_cbc_directed();
    int lens[$] = '{64, 65, 70, 76, 78, 79, 80, 94, 96, 110, 1500, 9216};
    $display("back: CBC items among GCM items, every mode and length");
    reset_block();
    set_pace(10, 10, 6, 80, 80);
    for (int tunnel = 0; tunnel < 2; tunnel++) begin
      for (int outer_v6 = 0; outer_v6 < 2; outer_v6++) begin
        for (int inner_v6 = 0; inner_v6 < 2; inner_v6++) begin
          for (int udp = 0; udp < 2; udp++) begin
            if (!tunnel && outer_v6 != 0) continue;
            foreach (lens[n]) begin
              add_item(make_cbc_item(KIND_PROCESS, tunnel, outer_v6, inner_v6, udp, n[0], lens[n]));
              add_item(make_item(KIND_PROCESS, tunnel, outer_v6, inner_v6, udp, n[0], lens[n]));
            end
            add_item(make_cbc_item(KIND_EXCEPTION, tunnel, outer_v6, inner_v6, udp, 1'b0, 77));
            add_item(make_cbc_item(KIND_DROP, tunnel, outer_v6, inner_v6, udp, 1'b0, 77));
          end
        end
      end
    end
    run_items("cbc directed", 600000);
  endtask

  // Keep both streams busy and check that they take turns
  task automatic test_cbc_turns();
    int pool_items = 0;
    $display("back: both streams saturated");
    reset_block();
    set_pace(0, 0, 0, 100, 100);
    for (int n = 0; n < 200; n++) begin
      bit cbc = n[3];
      add_item(make_item_of(KIND_PROCESS, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, 200, cbc));
      pool_items += int'(cbc);
    end
    run_items("turns", 100000);
    $display("back: %0d changes of stream over %0d packets, %0d from the pool", switches, pkts_seen,
             pool_items);
    check(switches >= pool_items, $sformatf(
          "streams changed %0d times for %0d pool packets", switches, pool_items));
  endtask

  // Fill the pool job queue behind a closed sink
  task automatic test_cbc_deep();
    $display("back: pool job queue filled behind a closed sink");
    reset_block();
    set_pace(0, 0, 2, 0, 0);
    for (int n = 0; n < 120; n++) begin
      int len = (n[2] ? 40 : 20) + (n * 53) % 400;
      add_item(make_item_of(KIND_PROCESS, n[0], n[1], n[2], n[3], n[4], len, n % 3 != 0));
    end
    open_after = 3000;
    run_items("cbc deep", 200000);
    $display("back: peak %0d pool jobs and %0d GCM jobs", max_pool_jobs, max_jobs);
    check(max_pool_jobs == 32, $sformatf("pool job queue reached %0d of 32 entries", max_pool_jobs));
  endtask

  // Send the shortest and longest packets, exceptions and drops back to back
  task automatic test_extremes();
    $display("back: shortest and longest packets");
    reset_block();
    set_pace(0, 0, 2, 100, 100);
    for (int n = 0; n < 4; n++) begin
      add_item(make_item(KIND_PROCESS, n[0], n[1], 1'b0, n[1], 1'b0, 20));
      add_item(make_item(KIND_PROCESS, 1'b0, 1'b0, 1'b1, n[0], 1'b0, 40));
      add_item(make_item(KIND_PROCESS, n[0], 1'b1, 1'b1, n[1], 1'b1, 41));
      add_item(make_item(KIND_EXCEPTION, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 20 + n));
      add_item(make_item(KIND_DROP, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 9216));
      add_item(make_item(KIND_DROP, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 100));
    end
    for (int n = 0; n < 4; n++) begin
      add_item(make_item(KIND_PROCESS, n[0], n[1], n[1], n[0], 1'b0, 9216));
      add_item(make_item(KIND_EXCEPTION, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 9216));
    end
    run_items("extremes", 200000);
  endtask

  // Run a random mix with gaps, late tags and output backpressure
  task automatic test_random(string name, int count, int ready, int rec_ready, bit early);
    $display("back: %s, %0d random items", name, count);
    reset_block();
    set_pace(early ? 90 : 30, early ? 0 : 20, 40, ready, rec_ready);
    stream_early = early;
    for (int n = 0; n < count; n++) add_item(random_item());
    run_items(name, 2000000);
    if (early) begin
      check(no_job_stalls > 0, "stream held while its job is missing");
      $display("back: stream waited %0d cycles for jobs", no_job_stalls);
    end
  endtask

  task automatic test_random_mix(string name, int count, int ready, int rec_ready, bit early);
    $display("back: %s, %0d random items, 40 percent CBC", name, count);
    reset_block();
    set_pace(early ? 90 : 30, early ? 0 : 20, 40, ready, rec_ready);
    stream_early = early;
    for (int n = 0; n < count; n++) add_item(random_item_of(40));
    run_items(name, 2000000);
  endtask

  // Fill the job queue and the hold buffer behind a closed sink
  task automatic test_deep();
    $display("back: job queue and hold buffer filled behind a closed sink");
    reset_block();
    set_pace(0, 0, 2, 0, 0);
    for (int n = 0; n < 600; n++) begin
      int kind = (n % 10 == 9) ? KIND_DROP : KIND_PROCESS;
      int len = (n[2] ? 40 : 20) + (n * 37) % 300;
      add_item(make_item(kind, n[0], n[1], n[2], n[3], n[4], len));
    end
    for (int n = 0; n < 20; n++)
      add_item(make_item(KIND_PROCESS, 1'b1, 1'b1, 1'b0, 1'b1, 1'b0, 3000));
    open_after = 6000;
    run_items("deep", 200000);
    $display("back: peak %0d jobs and %0d held beats, stalls: %0d job, %0d beat, %0d tag",
             max_jobs, max_hold, job_stalls, beat_stalls, tag_stalls);
    check(max_jobs == 256, $sformatf("job queue reached %0d of 256 slots", max_jobs));
    check(max_hold == 1024, $sformatf("hold buffer reached %0d of 1024 beats", max_hold));
    check(job_stalls > 0 && beat_stalls > 0, "job and stream inputs stalled while full");
  endtask

  // Reset in mid-traffic, then send a job in the first cycle after reset
  task automatic test_reset();
    int start;
    $display("back: reset in mid-traffic");
    reset_block();
    set_pace(5, 5, 4, 60, 60);
    for (int n = 0; n < 200; n++) add_item(random_item_of(30));
    start = int'(cycle);
    fork
      job_driver();
      stream_driver();
      tap_driver();
      pool_driver();
      tag_driver();
    join_none
    while (int'(cycle) - start < 3000) @(negedge clk);
    check(pkts_seen > 0 && want_pkt.size() != 0 && want_pool.size() != 0,
          "traffic in flight when reset asserts");
    abort = 1;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    sac_bj_valid  = 1'b0;
    gcm_be_tvalid = 1'b0;
    gcm_tag_valid = 1'b0;
    cbh_pkt_valid = 1'b0;
    cbh_be_tvalid = 1'b0;
    frm_fe_tap_valid = 1'b0;
    $display("back: reset asserted after %0d packets", pkts_seen);
    reset_block();
    set_pace(0, 0, 2, 100, 100);
    for (int n = 0; n < 40; n++) begin
      add_item(make_item_of(KIND_PROCESS, 1'b1, 1'b0, n[0], n[1], 1'b0, 64 + n, n[2]));
    end
    add_item(make_item(KIND_DROP, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 64));
    run_items("after reset", 50000);
  endtask

  // Measure back-to-back IPv6 tunnel packets without backpressure
  task automatic test_rate(int len, int count, int beats);
    int  first;
    real per_packet;
    $display("back: rate of %0d-byte IPv6 tunnel packets", len);
    reset_block();
    set_pace(0, 0, 0, 100, 100);
    for (int n = 0; n < count; n++) begin
      add_item(make_item(KIND_PROCESS, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, len));
    end
    run_items($sformatf("rate %0d", len), 200000);
    first = count / 4;
    per_packet = real'(tlast_cycle[count-1] - tlast_cycle[first-1]) / real'(count - first);
    $display("back: %0d-byte packets leave every %0.2f cycles, %0d beats each", len, per_packet,
             beats);
    check(per_packet <= real'(beats) + 0.01, $sformatf(
          "%0d-byte rate %0.2f cycles per packet, target %0d", len, per_packet, beats));
  endtask

  // Report the rate of short transport packets, for which no target is set
  task automatic report_short_rate();
    int  first;
    real per_packet;
    $display("back: rate of 20-byte IPv4 transport packets");
    reset_block();
    set_pace(0, 0, 0, 100, 100);
    for (int n = 0; n < 128; n++)
      add_item(make_item(KIND_PROCESS, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 20));
    run_items("rate 20", 200000);
    first = 32;
    per_packet = real'(tlast_cycle[127] - tlast_cycle[first-1]) / real'(128 - first);
    $display("back: 20-byte transport packets leave every %0.2f cycles, 2 beats each", per_packet);
  endtask

  initial begin
    #0.2 rst_n = 1'b0;
    set_pace(0, 0, 0, 100, 100);
    repeat (3) @(negedge clk);
    test_directed();
    test_extremes();
    test_random("random", 800, 70, 70, 1'b0);
    test_random("slow sink", 200, 15, 10, 1'b0);
    test_random("stream ahead of jobs", 300, 90, 90, 1'b1);
    test_cbc_directed();
    test_cbc_turns();
    test_cbc_deep();
    test_random_mix("random with CBC", 800, 70, 70, 1'b0);
    test_random_mix("CBC ahead of jobs", 300, 90, 90, 1'b1);
    test_deep();
    test_reset();
    test_rate(64, 128, 5);
    test_rate(240, 128, 10);
    test_rate(1500, 64, 50);
    report_short_rate();
    $display("back: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
