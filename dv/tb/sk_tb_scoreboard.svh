// Scoreboard and invariant checks

// CBC calls for the checks that do not trust the model
import "DPI-C" function int skm_cbc_icv(
  input  byte unsigned    hmac_key[32],
  input  int unsigned     spi,
  input  longint unsigned seq,
  input  int              esn,
  input  byte unsigned    iv[16],
  input  byte unsigned    cipher[10240],
  input  int              cipher_len,
  output byte unsigned    icv[16]
);
import "DPI-C" function int skm_cbc_decap(
  input  byte unsigned    key[32],
  input  int              key_len,
  input  byte unsigned    hmac_key[32],
  input  int unsigned     spi,
  input  longint unsigned seq,
  input  int              esn,
  input  byte unsigned    iv[16],
  input  byte unsigned    cipher[10240],
  input  int              cipher_len,
  input  byte unsigned    icv[16],
  output byte unsigned    text[10240],
  output int              icv_ok
);

class sk_expect;
  int ordinal;
  int sa;
  int status;
  bit [63:0] rec;
  longint unsigned seq;
  byte unsigned out[$];
  sk_packet pkt;
  sk_sa_ctx ctx;
  bit cbc;
  sk_ctx_img_t ctx_img;
  bit pkt_due;
  bit rec_due;
  bit bad;
  longint unsigned out_first;
  longint unsigned out_last;
endclass

class sk_order_list;
  int q[$];
endclass

// A packet of an SA under command, predicted once its output shows which
// side of the command its lookup fell on
class sk_deferred;
  sk_packet pkt;
  bit seen;
  bit as_packet;
  byte unsigned bytes[$];
  bit [31:0] user;
  bit [63:0] word;
  longint unsigned first;
  longint unsigned last;
  longint unsigned order;
endclass

// One install or uninstall on an SA under command, with the cycles at which
// its write was posted and its completion event was read
class sk_window_cmd;
  bit install;
  longint unsigned issued;
  longint unsigned done;
endclass

// Install state of one SA across a series of commands
class sk_cmd_window;
  int sa;
  sk_deferred q[$];
  sk_window_cmd cmds[$];
  int applied;
  bit model_installed = 1;
  longint unsigned last_pkt_order;
  longint unsigned last_rec_order;
  int processed;
  int dropped;
  bit fault_on_drop;

  function sk_window_cmd add(bit install, longint unsigned issued);
    sk_window_cmd c = new();
    c.install = install;
    c.issued  = issued;
    cmds.push_back(c);
    return c;
  endfunction
endclass

class sk_scoreboard;
  sk_sa_ctx ctx[int];
  sk_expect pending[int];
  sk_expect done_q[$];
  bit keep_done;
  sk_order_list pkt_order[int];
  sk_order_list rec_order[int];
  bit seen_seq[bit [91:0]];
  int epoch[int];
  longint unsigned last_seq[int];
  longint unsigned first_seq[int];
  bit [63:0] exp_events[$];
  bit [15:0] ipv4_id;
  bit check_contiguous = 1;
  int passed;
  int processed;
  int exceptions;
  int drops;
  int reasons[int];
  int dump_fd;
  longint unsigned now;

  byte unsigned pkt_in[10240];
  byte unsigned pkt_out[10240];
  byte unsigned cbc_in[10240];
  byte unsigned cbc_out[10240];
  longint unsigned evt[4];

  // Processed CBC packets still in flight, and outputs of other SAs that overtook one
  int cbc_pending;
  int cbc_passed_by_gcm;
  int cbc_passed_by_cbc;

  sk_cmd_window windows[int];
  sk_deferred deferred[int];
  sk_fault_watch watch;
  longint unsigned observations;

  function int outstanding();
    return pending.size() + deferred.size();
  endfunction

  // A new key starts a fresh sequence space for the SA
  function void new_key(int sa);
    if (epoch.exists(sa)) epoch[sa]++;
    else epoch[sa] = 1;
    if (last_seq.exists(sa)) last_seq.delete(sa);
    if (first_seq.exists(sa)) first_seq.delete(sa);
  endfunction

  function void forget_order(int sa);
    if (last_seq.exists(sa)) last_seq.delete(sa);
  endfunction

  function void predict(sk_packet p);
    sk_deferred d;
    if (deferred.exists(p.ordinal))
      sk_log::error($sformatf("scoreboard: ordinal %0d reused while still outstanding", p.ordinal));
    if (windows.exists(p.sa) && p.keep.size() == 0) begin
      d = new();
      d.pkt = p;
      windows[p.sa].q.push_back(d);
      deferred[p.ordinal] = d;
      return;
    end
    predict_now(p);
  endfunction

  function void predict_now(sk_packet p);
    sk_expect e = new();
    int status;
    int out_len;
    int nevt;
    int len;
    bit [63:0] rec;
    longint unsigned seq;
    len  = p.len();
    nevt = 0;

    // A tkeep violation is malformed whatever the bytes say
    if (p.keep.size() > 0) begin
      status = 0;
      out_len = 0;
      seq = 0;
      rec = skm_record(1, 8'h01, p.sa, p.ordinal, p.received());
    end else begin
      for (int i = 0; i < len && i < 10240; i++) pkt_in[i] = p.data[i];
      status = skm_egress(p.sa, p.ordinal, pkt_in, len, pkt_out, out_len, rec, seq, nevt, evt);
    end
    e.ordinal = p.ordinal;
    e.sa = p.sa;
    e.status = status;
    e.rec = rec;
    e.seq = seq;
    e.pkt = p;
    if (ctx.exists(p.sa)) e.ctx = ctx[p.sa];
    e.cbc = (status == 1 && e.ctx != null && e.ctx.cbc());
    if (e.cbc) cbc_pending++;
    for (int i = 0; i < out_len; i++) e.out.push_back(pkt_out[i]);
    e.pkt_due = (status == 1 || status == 3);
    e.rec_due = (rec != 0);
    if (status < 0 || (status == 1 && rec != 0) || (status != 1 && rec == 0))
      sk_log::error($sformatf(
                    "model: inconsistent prediction for ordinal %0d (status %0d rec 0x%016h)",
                    p.ordinal,
                    status,
                    rec
                    ));
    if (dump_fd != 0 && status == 1 && ctx.exists(p.sa)) ctx[p.sa].to_image(e.ctx_img);
    if (pending.exists(p.ordinal))
      sk_log::error($sformatf("scoreboard: ordinal %0d reused while still outstanding", p.ordinal));
    pending[p.ordinal] = e;

    // Per-SA order applies to processed packets and to SA-check records
    if (status == 1) begin
      if (!pkt_order.exists(p.sa)) pkt_order[p.sa] = new();
      pkt_order[p.sa].q.push_back(p.ordinal);
    end
    if (rec != 0 && rec[59:52] >= 8'h06) begin
      if (!rec_order.exists(p.sa)) rec_order[p.sa] = new();
      rec_order[p.sa].q.push_back(p.ordinal);
    end
    for (int i = 0; i < nevt && i < 4; i++) exp_events.push_back(evt[i]);
  endfunction

  function void check_order(sk_order_list list, int sa, int ordinal, string what);
    if (list == null || list.q.size() == 0) return;
    if (list.q[0] != ordinal)
      sk_log::error(
          $sformatf(
          "order: SA %0d %s of ordinal %0d left before ordinal %0d", sa, what, ordinal, list.q[0]));
    foreach (list.q[i]) begin
      if (list.q[i] == ordinal) begin
        list.q.delete(i);
        break;
      end
    end
  endfunction

  function void mismatch(sk_expect e, string msg);
    e.bad = 1;
    sk_log::error(
        $sformatf(
        "ordinal %0d SA %0d (%s, %0d bytes): %s", e.ordinal, e.sa, e.pkt.kind, e.pkt.len(), msg));
  endfunction

  function void complete(sk_expect e);
    if (e.pkt_due || e.rec_due) return;
    if (e.cbc) cbc_pending--;
    if (!e.bad) passed++;
    if (e.status == 1) processed++;
    else if (e.status == 3) exceptions++;
    else drops++;
    if (e.rec != 0) begin
      if (reasons.exists(int'(e.rec[59:52]))) reasons[int'(e.rec[59:52])]++;
      else reasons[int'(e.rec[59:52])] = 1;
    end
    if (keep_done) done_q.push_back(e);
    pending.delete(e.ordinal);
  endfunction

  function void check_packet(ref sk_bytes_t bytes, input bit [31:0] user,
                             input longint unsigned first, input longint unsigned last);
    sk_expect e;
    int ordinal;
    int sa;
    int status;
    bit masked;
    ordinal = int'(user[15:0]);
    sa = int'(user[27:16]);
    status = int'(user[29:28]);
    if (user[31:30] != 0) sk_log::error($sformatf("sink: tuser 0x%08h has bits 31:30 set", user));
    if (deferred.exists(ordinal)) begin
      observe(deferred[ordinal], 1, bytes, user, 0, first, last);
      return;
    end
    if (!pending.exists(ordinal)) begin
      sk_log::error(
          $sformatf(
          "sink: packet for ordinal %0d SA %0d status %0d was not expected", ordinal, sa, status));
      return;
    end
    e = pending[ordinal];
    if (!e.pkt_due) begin
      mismatch(e, $sformatf(
               "unexpected packet with status %0d (expected drop record 0x%016h)", status, e.rec));
      e.rec_due = 0;
      complete(e);
      return;
    end
    e.pkt_due   = 0;
    e.out_first = first;
    e.out_last  = last;
    if (sa != e.sa || status != e.status)
      mismatch(e, $sformatf(
               "tuser SA %0d status %0d, expected SA %0d status %0d (record 0x%016h)",
               sa,
               status,
               e.sa,
               e.status,
               e.rec
               ));
    masked = (status == 1 && ctx.exists(sa) && ctx[sa].tunnel() && !ctx[sa].outer_v6());
    compare_bytes(e, bytes, masked);
    if (status == 1) begin
      check_order(pkt_order.exists(sa) ? pkt_order[sa] : null, sa, ordinal, "packet");
      if (cbc_pending > 0) note_cbc_pass(e);
      check_esp(e, bytes);
      if (dump_fd != 0) dump(e, bytes);
    end
    complete(e);
  endfunction

  // Count an output that left ahead of an earlier CBC packet of another SA
  function void note_cbc_pass(sk_expect e);
    foreach (pending[ordinal]) begin
      sk_expect other = pending[ordinal];
      if (other == e || !other.cbc || !other.pkt_due || other.sa == e.sa) continue;
      if (other.pkt.accept_cycle >= e.pkt.accept_cycle) continue;
      if (e.cbc) cbc_passed_by_cbc++;
      else cbc_passed_by_gcm++;
      return;
    end
  endfunction

  function void compare_bytes(sk_expect e, ref sk_bytes_t bytes, input bit masked);
    int first_bad;
    first_bad = -1;
    if (bytes.size() != e.out.size()) begin
      mismatch(e, $sformatf("length %0d, expected %0d", bytes.size(), e.out.size()));
      return;
    end
    for (int i = 0; i < bytes.size(); i++) begin
      if (masked && (i == 4 || i == 5 || i == 10 || i == 11)) continue;
      if (bytes[i] != e.out[i]) begin
        first_bad = i;
        break;
      end
    end
    if (first_bad >= 0)
      mismatch(e, $sformatf(
               "byte %0d differs: seen %s expected %s",
               first_bad,
               sk_hex_bytes(
                   bytes, first_bad, 16
               ),
               sk_hex_bytes(
                   e.out, first_bad, 16
               )
               ));
  endfunction

  // Checks of the ESP frame that do not depend on the model
  function void check_esp(sk_expect e, ref sk_bytes_t b);
    sk_sa_ctx c;
    int off;
    int size;
    bit v6;
    bit [31:0] spi;
    bit [31:0] seq_low;
    longint unsigned iv;
    bit [91:0] key;
    bit [15:0] sum;
    bit [31:0] udp_len;
    if (e.ctx == null) return;
    c = e.ctx;
    size = b.size();
    v6 = (b[0][7:4] == 6);
    off = v6 ? 40 : 20;
    if (size < off + (c.udp() ? 8 : 0) + 36) begin
      mismatch(e, "output too short for ESP");
      return;
    end

    // Outer IP header
    if (v6) begin
      if ({b[4], b[5]} != 16'(size - 40)) mismatch(e, "IPv6 payload length wrong");
      if (b[6] != (c.udp() ? 8'd17 : 8'd50)) mismatch(e, "IPv6 next header wrong");
    end else begin
      if ({b[2], b[3]} != 16'(size)) mismatch(e, "IPv4 total length wrong");
      if (b[9] != (c.udp() ? 8'd17 : 8'd50)) mismatch(e, "IPv4 protocol wrong");
      if (sk_csum(b, 0, 20, 0) != 16'hffff) mismatch(e, "IPv4 header checksum wrong");
      if (c.tunnel()) begin
        if ({b[4], b[5]} != ipv4_id)
          mismatch(e, $sformatf("IPv4 identification %0d, expected %0d", {b[4], b[5]}, ipv4_id));
        ipv4_id++;
        if ((b[6] & 8'h3f) != 0 || b[7] != 0)
          mismatch(e, "tunnel IPv4 header has a fragment offset");
      end
    end

    check_fields(e, b, c, v6);

    // UDP header
    if (c.udp()) begin
      if (b[off] != c.tpl[SK_TPL_UDP_SPORT] || b[off+1] != c.tpl[SK_TPL_UDP_SPORT+1] ||
          b[off+2] != c.tpl[SK_TPL_UDP_DPORT] || b[off+3] != c.tpl[SK_TPL_UDP_DPORT+1])
        mismatch(e, "UDP ports differ from the template");
      if ({b[off+4], b[off+5]} != 16'(size - off)) mismatch(e, "UDP length wrong");
      if (!v6 && {b[off+6], b[off+7]} != 0) mismatch(e, "UDP checksum over IPv4 not zero");
      if (v6) begin
        udp_len = size - off;
        sum = sk_csum(b, 8, 32, udp_len[31:16] + udp_len[15:0] + 17);
        sum = sk_csum(b, off, size - off, sum);
        if (sum != 16'hffff || {b[off+6], b[off+7]} == 0)
          mismatch(e, $sformatf(
                   "UDP checksum over IPv6 wrong (field 0x%02h%02h)", b[off+6], b[off+7]));
      end
      off += 8;
    end

    // ESP header and IV
    spi = {b[off], b[off+1], b[off+2], b[off+3]};
    seq_low = {b[off+4], b[off+5], b[off+6], b[off+7]};
    if (spi != c.spi) mismatch(e, $sformatf("SPI 0x%08h, expected 0x%08h", spi, c.spi));
    if (c.cbc()) begin
      iv = check_cbc(e, c, b, off);
    end else begin
      iv = 0;
      for (int i = 0; i < 8; i++) iv = (iv << 8) | b[off+8+i];
    end
    if (seq_low != iv[31:0]) mismatch(e, "ESP sequence differs from the IV");
    if (iv != e.seq) mismatch(e, $sformatf("sequence %0d, model used %0d", iv, e.seq));
    if (iv == 0) mismatch(e, "sequence number 0 sent");
    if (!c.esn() && iv[63:32] != 0) mismatch(e, "sequence above 32 bits without ESN");

    // No number twice for one SA, and no gap within one fetch history
    key = {16'(epoch.exists(e.sa) ? epoch[e.sa] : 0), 12'(e.sa), iv};
    if (seen_seq.exists(key))
      sk_log::error($sformatf("invariant: SA %0d sent sequence %0d twice", e.sa, iv));
    seen_seq[key] = 1;
    if (check_contiguous && last_seq.exists(e.sa) && iv != last_seq[e.sa] + 1)
      sk_log::error($sformatf("invariant: SA %0d sequence %0d follows %0d", e.sa, iv, last_seq[e.sa]
                    ));
    last_seq[e.sa] = iv;
    if (!first_seq.exists(e.sa)) first_seq[e.sa] = iv;
    if (watch != null) watch.processed(e.sa, iv, e.pkt.in_cycle);
  endfunction

  // Number that a CBC IV encrypts, or 0 when the block is not sequence, SPI and zeros
  function longint unsigned cbc_iv_number(sk_sa_ctx c, ref sk_bytes_t b, input int off);
    byte unsigned zero[16];
    byte unsigned unused[16];
    int ok;
    longint unsigned number;

    // Decrypt the IV as one CBC block chained to zero
    for (int i = 0; i < 16; i++) begin
      zero[i] = 0;
      unused[i] = 0;
      cbc_in[i] = b[off+8+i];
    end
    if (skm_cbc_decap(c.key, c.key_len(), c.hmac_key, c.spi, 0, 0, zero, cbc_in, 16, unused,
                      cbc_out, ok) != 0)
      return 0;
    number = 0;
    for (int i = 0; i < 8; i++) number = (number << 8) | cbc_out[i];
    if ({cbc_out[8], cbc_out[9], cbc_out[10], cbc_out[11]} != c.spi ||
        {cbc_out[12], cbc_out[13], cbc_out[14], cbc_out[15]} != 0)
      return 0;
    return number;
  endfunction

  // Check the CBC frame apart from the model and return the number in its IV
  function longint unsigned check_cbc(sk_expect e, sk_sa_ctx c, ref sk_bytes_t b, input int off);
    byte unsigned iv[16];
    byte unsigned icv[16];
    int cipher_len;
    longint unsigned number;
    cipher_len = b.size() - off - 8 - 16 - 16;
    if (cipher_len < 16 || cipher_len % 16 != 0) begin
      mismatch(e, $sformatf("CBC ciphertext of %0d bytes", cipher_len));
      return 0;
    end

    // The IV must be E(K, sequence || SPI || 0)
    number = cbc_iv_number(c, b, off);
    if (number == 0) mismatch(e, "CBC IV is not the encrypted sequence number and SPI");

    // The ICV must be HMAC-SHA-256-128 over ESP header, IV, ciphertext and the ESN high half
    for (int i = 0; i < 16; i++) iv[i] = b[off+8+i];
    for (int i = 0; i < cipher_len; i++) cbc_in[i] = b[off+24+i];
    void'(skm_cbc_icv(c.hmac_key, c.spi, number, int'(c.esn()), iv, cbc_in, cipher_len, icv));
    for (int i = 0; i < 16; i++) begin
      if (icv[i] != b[b.size()-16+i]) begin
        mismatch(e, $sformatf("CBC ICV byte %0d is 0x%02h, HMAC gives 0x%02h", i,
                              b[b.size()-16+i], icv[i]));
        break;
      end
    end
    return number;
  endfunction

  // Outer header fields that come from the inner packet or the template
  function void check_fields(sk_expect e, ref sk_bytes_t b, input sk_sa_ctx c, input bit v6);
    sk_bytes_t in;
    bit [7:0] inner_tos;
    bit [7:0] tos;
    bit in_v6;
    in = e.pkt.data;
    in_v6 = (in[0][7:4] == 6);
    inner_tos = in_v6 ? {in[0][3:0], in[1][7:4]} : in[1];
    if (!c.tunnel()) begin
      if (v6 != in_v6) mismatch(e, "transport output changed the IP version");
      else if (v6) begin
        if (b[0] != in[0] || b[1] != in[1] || b[2] != in[2] || b[3] != in[3] || b[7] != in[7])
          mismatch(e, "transport IPv6 traffic class, flow label or hop limit changed");
        for (int i = 8; i < 40; i++)
        if (b[i] != in[i]) begin
          mismatch(e, "transport IPv6 address changed");
          break;
        end
      end else begin
        if (b[1] != in[1] || b[4] != in[4] || b[5] != in[5] || b[6] != in[6] || b[7] != in[7] ||
            b[8] != in[8])
          mismatch(e, "transport IPv4 TOS, identification, flags or TTL changed");
        for (int i = 12; i < 20; i++)
        if (b[i] != in[i]) begin
          mismatch(e, "transport IPv4 address changed");
          break;
        end
      end
      return;
    end
    if (v6 != c.outer_v6()) mismatch(e, "tunnel outer IP version differs from OUTER_V6");
    tos = c.flag(SK_FLG_DSCP_SET) ?
        {(v6 ? {c.tpl[0][3:0], c.tpl[1][7:6]} : c.tpl[1][7:2]), inner_tos[1:0]} : inner_tos;
    if (v6) begin
      if ({b[0][3:0], b[1][7:4]} != tos)
        mismatch(e, $sformatf(
                 "outer traffic class 0x%02h, expected 0x%02h", {b[0][3:0], b[1][7:4]}, tos));
      if (b[0][7:4] != 6 || b[1][3:0] != c.tpl[1][3:0] || b[2] != c.tpl[2] || b[3] != c.tpl[3] ||
          b[7] != c.tpl[7])
        mismatch(e, "outer IPv6 flow label or hop limit differs from the template");
      for (int i = 8; i < 40; i++)
      if (b[i] != c.tpl[i]) begin
        mismatch(e, "outer IPv6 address differs from the template");
        break;
      end
    end else begin
      if (b[1] != tos) mismatch(e, $sformatf("outer TOS 0x%02h, expected 0x%02h", b[1], tos));
      if (b[0] != 8'h45 || b[6] != c.tpl[6] || b[7] != c.tpl[7] || b[8] != c.tpl[8])
        mismatch(e, "outer IPv4 version, flags or TTL differs from the template");
      for (int i = 12; i < 20; i++)
      if (b[i] != c.tpl[i]) begin
        mismatch(e, "outer IPv4 address differs from the template");
        break;
      end
    end
  endfunction

  function void check_record(bit [63:0] word, longint unsigned cycle);
    sk_expect e;
    int ordinal;
    ordinal = int'(word[39:24]);
    if (word[9:0] != 0) sk_log::error($sformatf("record 0x%016h has bits 9:0 set", word));
    if (deferred.exists(ordinal)) begin
      sk_bytes_t none;
      observe(deferred[ordinal], 0, none, 0, word, cycle, cycle);
      return;
    end
    if (!pending.exists(ordinal)) begin
      sk_log::error($sformatf("record 0x%016h for ordinal %0d was not expected", word, ordinal));
      return;
    end
    e = pending[ordinal];
    if (!e.rec_due) begin
      mismatch(e, $sformatf(
               "unexpected record 0x%016h, expected a packet with status %0d", word, e.status));
      e.pkt_due = 0;
      complete(e);
      return;
    end
    e.rec_due = 0;
    if (e.out_last < cycle) e.out_last = cycle;
    if (word != e.rec) mismatch(e, $sformatf("record 0x%016h, expected 0x%016h", word, e.rec));
    if (e.rec[59:52] >= 8'h06)
      check_order(rec_order.exists(e.sa) ? rec_order[e.sa] : null, e.sa, ordinal, "record");
    complete(e);
  endfunction

  // Put an SA under command, so its packets wait for their outputs
  function sk_cmd_window open_window(int sa);
    sk_cmd_window w = new();
    w.sa = sa;
    windows[sa] = w;
    return w;
  endfunction

  // Stop deferring once every packet of the SA has been resolved
  function void close_window(int sa);
    if (!windows.exists(sa)) return;
    if (windows[sa].q.size() > 0)
      sk_log::error($sformatf(
                    "window: SA %0d closed with %0d packets unresolved", sa, windows[sa].q.size()));
    apply_commands(windows[sa], windows[sa].cmds.size() - 1);
    windows.delete(sa);
  endfunction

  function void observe(sk_deferred d, bit as_packet, ref sk_bytes_t bytes, input bit [31:0] user,
                        input bit [63:0] word, input longint unsigned first,
                        input longint unsigned last);
    if (d.seen) begin
      sk_log::error($sformatf("ordinal %0d SA %0d: second output", d.pkt.ordinal, d.pkt.sa));
      return;
    end
    d.seen = 1;
    d.as_packet = as_packet;
    d.bytes = bytes;
    d.user = user;
    d.word = word;
    d.first = first;
    d.last = last;
    observations++;
    d.order = observations;
    resolve(windows[d.pkt.sa]);
  endfunction

  // Apply the window's commands to the model up to index upto. An install
  // always drops the model's cached copy, as the block drops its line.
  function void apply_commands(sk_cmd_window w, int upto);
    while (w.applied <= upto) begin
      if (w.cmds[w.applied].install) skm_install(w.sa);
      else if (w.model_installed) skm_uninstall(w.sa);
      w.model_installed = w.cmds[w.applied].install;
      w.applied++;
    end
  endfunction

  // Sequence number in the IV of an output packet, or 0 when it is too short
  function longint unsigned esp_number(sk_deferred d);
    int off;
    longint unsigned iv;
    off = (d.bytes.size() > 0 && d.bytes[0][7:4] == 6) ? 40 : 20;
    if (ctx.exists(d.pkt.sa) && ctx[d.pkt.sa].udp()) off += 8;
    if (d.bytes.size() < off + 16) return 0;
    if (ctx.exists(d.pkt.sa) && ctx[d.pkt.sa].cbc()) begin
      if (d.bytes.size() < off + 24) return 0;
      return cbc_iv_number(ctx[d.pkt.sa], d.bytes, off);
    end
    iv = 0;
    for (int i = 0; i < 8; i++) iv = (iv << 8) | d.bytes[off+8+i];
    return iv;
  endfunction

  // Predict the oldest packets of the window whose outputs are in, then check
  // them. A command known to be done when a packet was accepted applies to it.
  // Otherwise the output tells on which side of the next command the lookup
  // fell, and that command must have been written before the output was seen.
  function void resolve(sk_cmd_window w);
    sk_deferred d;
    int next;
    bit installed;
    bit telling;
    bit restarted;
    longint unsigned number;
    string outcome;
    while (w.q.size() > 0 && w.q[0].seen) begin
      d = w.q.pop_front();
      deferred.delete(d.pkt.ordinal);

      // Apply the commands that were done when the packet was accepted
      next = w.applied;
      while (next < w.cmds.size() && w.cmds[next].done != 0 &&
             w.cmds[next].done < d.pkt.accept_cycle) begin
        next++;
      end
      apply_commands(w, next - 1);

      // Apply the commands that a processed packet or a drop with 0x08 shows
      installed = d.as_packet;
      telling   = d.as_packet ? (d.user[29:28] == 2'd1) : (d.word[59:52] == 8'h08);
      if (telling && installed != w.model_installed) begin
        while (next < w.cmds.size() && w.cmds[next].install != installed) next++;
        if (next == w.cmds.size() || w.cmds[next].issued > d.last) begin
          outcome = installed ? "processed" : "dropped as not installed";
          sk_log::error($sformatf(
                        "window: SA %0d ordinal %0d %s with no command to explain it",
                        w.sa,
                        d.pkt.ordinal,
                        outcome
                        ));
        end else begin
          apply_commands(w, next);
        end
      end

      // An install of an installed SA shows only as a number that restarts from host memory
      restarted = 0;
      if (telling && installed && w.model_installed && w.applied < w.cmds.size()) begin
        number = esp_number(d);
        restarted = w.cmds[w.applied].install && w.cmds[w.applied].issued <= d.last &&
            number != skm_seq_next(w.sa);
      end
      if (restarted) apply_commands(w, w.applied);

      // Packets and records of the SA leave in input order
      if (d.as_packet) begin
        if (d.order < w.last_pkt_order)
          sk_log::error(
              $sformatf(
              "order: SA %0d packet of ordinal %0d left after a later one", w.sa, d.pkt.ordinal));
        w.last_pkt_order = d.order;
        w.processed++;
      end else begin
        if (d.order < w.last_rec_order)
          sk_log::error(
              $sformatf(
              "order: SA %0d record of ordinal %0d left after a later one", w.sa, d.pkt.ordinal));
        w.last_rec_order = d.order;
        w.dropped++;
      end

      // Fault the model at the first drop for a fault, which shows where the SA faulted
      if (w.fault_on_drop && !d.as_packet && d.word[59:52] == 8'h09) begin
        skm_fault(w.sa);
        w.fault_on_drop = 0;
      end

      predict_now(d.pkt);
      if (d.as_packet) check_packet(d.bytes, d.user, d.first, d.last);
      else check_record(d.word, d.last);
    end
  endfunction

  function void dump(sk_expect e, ref sk_bytes_t b);
    $fwrite(dump_fd, "%0d %0d ", e.ordinal, e.sa);
    for (int i = 0; i < 512; i++) $fwrite(dump_fd, "%02x", e.ctx_img[i]);
    $fwrite(dump_fd, " ");
    for (int i = 0; i < e.pkt.len(); i++) $fwrite(dump_fd, "%02x", e.pkt.data[i]);
    $fwrite(dump_fd, " ");
    for (int i = 0; i < b.size(); i++) $fwrite(dump_fd, "%02x", b[i]);
    $fwrite(dump_fd, "\n");
  endfunction

  // Event words match on type, SA, and the fields each type defines
  function bit event_match(bit [63:0] seen, bit [63:0] want);
    bit [63:0] mask;
    case (want[63:56])
      SK_EVT_SOFT_EXPIRY, SK_EVT_HARD_EXPIRY: mask = 64'hff0f_ff00_00ff_ffff;
      SK_EVT_SA_FAULT: mask = 64'hff0f_ff00_0000_0000;
      default: mask = 64'hff0f_ffff_ffff_ffff;
    endcase
    return (seen & mask) == (want & mask);
  endfunction

  function bit take_event(bit [63:0] seen);
    foreach (exp_events[i]) begin
      if (event_match(seen, exp_events[i])) begin
        exp_events.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  // Everything in flight is lost without a record
  function void reset();
    if (pending.size() > 0)
      sk_log::info($sformatf("scoreboard: %0d packets lost in the reset", pending.size()));
    pending.delete();
    deferred.delete();
    cbc_pending = 0;
    foreach (windows[sa]) windows[sa].q.delete();
    pkt_order.delete();
    rec_order.delete();
    last_seq.delete();
    first_seq.delete();
    exp_events.delete();
    ipv4_id = 0;
  endfunction

  function void report_leftovers();
    int shown;
    shown = 0;
    foreach (deferred[ordinal]) begin
      if (shown < 10)
        sk_log::error($sformatf(
                      "leftover: ordinal %0d SA %0d under command never got an output",
                      ordinal,
                      deferred[ordinal].pkt.sa
                      ));
      else sk_log::errors++;
      shown++;
    end
    foreach (pending[ordinal]) begin
      if (shown < 10)
        sk_log::error($sformatf(
                      "leftover: ordinal %0d SA %0d (%s) never got its %s",
                      ordinal,
                      pending[ordinal].sa,
                      pending[ordinal].pkt.kind,
                      pending[ordinal].pkt_due ? "packet" : "record"
                      ));
      else sk_log::errors++;
      shown++;
    end
  endfunction
endclass
