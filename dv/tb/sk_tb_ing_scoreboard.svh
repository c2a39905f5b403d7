// Ingress scoreboard and invariant checks

class sk_ing_expect;
  int ordinal;
  int lai;
  int sa;
  int status;
  bit [63:0] rec;
  longint unsigned seq;
  int info[10];
  byte unsigned out[$];
  sk_ing_packet pkt;
  bit pkt_due;
  bit rec_due;
  bit bad;
  bit deferred;
  int racing;
  bit counted;
  longint unsigned out_first;
  longint unsigned out_last;
endclass

// Image that a flush of the SA would write after the packet of ordinal
class sk_flush_snap;
  int ordinal;
  int status;
  sk_ctx_img_t image;
endclass

// Expected records of one SA in input order, each with its ordering group
class sk_order_list;
  int q[$];
  int group[$];
endclass

class sk_scoreboard;
  sk_ing_sa ctx[int];
  sk_ctx_img_t img[int];
  sk_ing_expect pending[int];
  sk_ing_expect done_q[$];
  bit keep_done;
  sk_order_list pkt_order[int];
  sk_order_list rec_order[int];
  sk_order_list bypass_order;
  bit accepted[bit [91:0]];
  int epoch[int];
  int inflight[int];
  bit [63:0] exp_events[$];
  int passed;
  int processed;
  int bypassed;
  int exceptions;
  int drops;
  int races;
  int crossed;
  int reasons[int];
  longint unsigned now;
  sk_flush_snap flush_snaps[int][$];

  byte unsigned pkt_in[10240];
  byte unsigned pkt_out[10240];
  int info[10];
  longint unsigned evt[4];

  function new();
    bypass_order = new();
  endfunction

  function int outstanding();
    return pending.size();
  endfunction

  // A new key starts a fresh number space for the SA
  function void new_key(int sa);
    if (epoch.exists(sa)) epoch[sa]++;
    else epoch[sa] = 1;
  endfunction

  function void set_context(sk_ing_sa c);
    sk_ctx_img_t image;
    c.to_ing_image(image);
    ctx[c.sa] = c;
    img[c.sa] = image;
  endfunction

  function void predict(sk_packet base);
    sk_ing_expect e = new();
    sk_ing_packet p;
    if (!$cast(p, base)) begin
      sk_log::error("scoreboard: input packet is not an ingress packet");
      return;
    end
    e.ordinal = p.ordinal;
    e.lai = p.lai;
    e.pkt = p;
    if (pending.exists(p.ordinal))
      sk_log::error($sformatf("scoreboard: ordinal %0d reused while still outstanding", p.ordinal));
    pending[p.ordinal] = e;

    // Count the commits of the SA that the window check at dispatch may not see yet
    if (p.sa_index >= 0 && inflight.exists(p.sa_index)) e.racing = inflight[p.sa_index];
    if (p.defer_sa >= 0) begin
      e.deferred = 1;
      e.pkt_due  = 1;
      e.rec_due  = 1;
      return;
    end

    // A tkeep violation is malformed whatever the bytes, and the model sees bytes only
    if (p.keep.size() > 0) begin
      e.sa = -1;
      e.status = 0;
      e.rec = skm_record(SK_REC_DROP, SK_RSN_MALFORMED, 0, p.ordinal, p.received());
      e.rec_due = 1;
      return;
    end
    run_model(e, p.lookup);
  endfunction

  function void run_model(sk_ing_expect e, int lookup);
    int status;
    int out_len;
    int nevt;
    int len;
    bit [63:0] rec;
    longint unsigned seq;
    sk_ing_packet p = e.pkt;
    len = p.len();
    for (int i = 0; i < len && i < 10240; i++) pkt_in[i] = p.data[i];
    status = skm_ing_packet(e.lai, e.ordinal, pkt_in, len, lookup, e.racing, pkt_out, out_len, rec,
                            seq, info, nevt, evt);
    e.deferred = 0;
    e.status = status;
    e.rec = rec;
    e.seq = seq;
    e.info = info;
    e.sa = info[0];
    e.out.delete();
    for (int i = 0; i < out_len; i++) e.out.push_back(pkt_out[i]);
    e.pkt_due = (status == 1 || status == 2 || status == 3);
    e.rec_due = (rec != 0);
    if (status < 0 || (status != 0 && status != 3 && rec != 0) || ((status == 0 || status == 3) && rec == 0))
      sk_log::error($sformatf(
                    "model: inconsistent prediction for ordinal %0d (status %0d rec 0x%016h)",
                    e.ordinal,
                    status,
                    rec
                    ));
    if (p.expect_text != "") check_case(e);

    // Count commits still without their disposition
    if (info[2] == 1 && e.sa >= 0) begin
      if (inflight.exists(e.sa)) inflight[e.sa]++;
      else inflight[e.sa] = 1;
      e.counted = 1;
    end

    // Per-SA order of packets and of records after the lookup
    if (status == 1) begin
      if (!pkt_order.exists(e.sa)) pkt_order[e.sa] = new();
      pkt_order[e.sa].q.push_back(e.ordinal);
    end
    if (status == 2) bypass_order.q.push_back(e.ordinal);
    if (rec != 0 && e.sa >= 0) begin
      if (!rec_order.exists(e.sa)) rec_order[e.sa] = new();
      rec_order[e.sa].q.push_back(e.ordinal);
      rec_order[e.sa].group.push_back(record_group(info, -1));
    end
    for (int i = 0; i < nevt && i < 4; i++) exp_events.push_back(evt[i]);
    if (e.sa >= 0 && flush_snaps.exists(e.sa)) take_flush_snap(e.sa, e.ordinal);
  endfunction

  // Follow the flush image of an SA packet by packet, starting from its state now
  function void watch_flush(int sa);
    flush_snaps[sa] = {};
    take_flush_snap(sa, -1);
  endfunction

  function void take_flush_snap(int sa, int ordinal);
    sk_flush_snap snap = new();
    snap.ordinal = ordinal;
    snap.status = skm_ing_flush_image(sa, snap.image);
    flush_snaps[sa].push_back(snap);
  endfunction

  // A committed case states its outcome, which the model must agree with
  function void check_case(sk_ing_expect e);
    string want;
    bit ok;
    want = e.pkt.expect_text;
    if (want == "deliver") ok = (e.status == 1 && e.out == e.pkt.expect_out);
    else if (want == "bypass") ok = (e.status == 2);
    else ok = (e.status == 0 && $sformatf("drop:0x%02h", e.rec[59:52]) == want);
    if (!ok)
      sk_log::error($sformatf(
                    "case: ordinal %0d expects %s, model predicts status %0d record 0x%016h",
                    e.ordinal,
                    want,
                    e.status,
                    e.rec
                    ));
  endfunction

  // Predict a deferred packet once its first output shows the lookup result
  function void resolve(sk_ing_expect e, bit missed);
    run_model(e, missed ? -2 : e.pkt.defer_sa);
  endfunction

  // Records of a GCM SA keep input order (group 0). A CBC SA keeps it among
  // the drops made before the pool (group 1) and among those made after it
  // (group 2), and group 3 is a drop that the timing can put in either.
  // Group 0 and 1 records share the in-order path.
  function int record_group(int info[10], int reason);
    int group;
    bit [31:0] pool_in;
    bit [31:0] pool_out;
    if (info[7] == 0) return 0;
    pool_in = info[8];
    pool_out = info[9];
    if (reason >= 0 && reason < 32) group = (pool_in[reason] ? 1 : 0) | (pool_out[reason] ? 2 : 0);
    else group = (pool_in != 0 ? 1 : 0) | (pool_out != 0 ? 2 : 0);
    return group == 0 ? 3 : group;
  endfunction

  function bit same_path(int first, int second);
    if (first == 3 || second == 3) return 0;
    return (first == 2) == (second == 2);
  endfunction

  function void check_record_order(sk_order_list list, int sa, int ordinal, int group);
    int at;
    if (list == null) return;
    at = -1;
    foreach (list.q[i]) begin
      if (list.q[i] == ordinal) begin
        at = i;
        break;
      end
    end
    if (at < 0) return;
    if (at > 0) crossed++;
    for (int i = 0; i < at; i++) begin
      if (same_path(list.group[i], group)) begin
        sk_log::error($sformatf(
                      "order: SA %0d record of ordinal %0d left before ordinal %0d (groups %0d, %0d)",
                      sa, ordinal, list.q[i], group, list.group[i]));
        break;
      end
    end
    list.q.delete(at);
    list.group.delete(at);
  endfunction

  function void check_order(sk_order_list list, int sa, int ordinal, string what);
    if (list == null || list.q.size() == 0) return;
    if (list.q[0] != ordinal)
      sk_log::error($sformatf(
                    "order: SA %0d %s of ordinal %0d left before ordinal %0d", sa, what, ordinal,
                    list.q[0]));
    foreach (list.q[i]) begin
      if (list.q[i] == ordinal) begin
        list.q.delete(i);
        break;
      end
    end
  endfunction

  function void mismatch(sk_ing_expect e, string msg);
    e.bad = 1;
    sk_log::error($sformatf(
                  "ordinal %0d LAI %0d SA %0d (%s, %0d bytes, number %0d): %s",
                  e.ordinal,
                  e.lai,
                  e.sa,
                  e.pkt.kind,
                  e.pkt.len(),
                  e.pkt.number,
                  msg
                  ));
  endfunction

  function void complete(sk_ing_expect e);
    if (e.pkt_due || e.rec_due) return;
    if (!e.bad) passed++;
    if (e.status == 1) processed++;
    else if (e.status == 2) bypassed++;
    else if (e.status == 3) exceptions++;
    else drops++;
    if (e.rec != 0) begin
      if (reasons.exists(int'(e.rec[59:52]))) reasons[int'(e.rec[59:52])]++;
      else reasons[int'(e.rec[59:52])] = 1;
    end
    if (e.counted && inflight.exists(e.sa)) inflight[e.sa]--;
    if (keep_done) done_q.push_back(e);
    pending.delete(e.ordinal);
  endfunction

  function void check_packet(ref sk_bytes_t bytes, input bit [31:0] user,
                             input longint unsigned first, input longint unsigned last);
    sk_ing_expect e;
    int ordinal;
    int sa;
    int status;
    ordinal = int'(user[15:0]);
    sa = int'(user[27:16]);
    status = int'(user[29:28]);
    if (user[31:30] != 0) sk_log::error($sformatf("sink: tuser 0x%08h has bits 31:30 set", user));
    if (!pending.exists(ordinal)) begin
      sk_log::error($sformatf(
                    "sink: packet for ordinal %0d SA %0d status %0d was not expected", ordinal, sa,
                    status));
      return;
    end
    e = pending[ordinal];
    if (e.deferred) resolve(e, 0);
    if (!e.pkt_due) begin
      mismatch(e, $sformatf(
               "unexpected packet with status %0d SA %0d (expected record 0x%016h)", status, sa,
               e.rec));
      e.rec_due = 0;
      complete(e);
      return;
    end
    e.pkt_due   = 0;
    e.out_first = first;
    e.out_last  = last;
    if (status != e.status || sa != (e.status == 1 ? e.sa : 0))
      mismatch(e, $sformatf(
               "tuser SA %0d status %0d, expected SA %0d status %0d (record 0x%016h)",
               sa,
               status,
               e.status == 1 ? e.sa : 0,
               e.status,
               e.rec
               ));
    compare_bytes(e, bytes);
    if (status == 1) begin
      check_order(pkt_order.exists(sa) ? pkt_order[sa] : null, sa, ordinal, "packet");
      check_delivery(e, sa);
    end
    if (status == 2) check_order(bypass_order, 0, ordinal, "bypass packet");
    complete(e);
  endfunction

  function void compare_bytes(sk_ing_expect e, ref sk_bytes_t bytes);
    int first_bad;
    first_bad = -1;
    if (bytes.size() != e.out.size()) begin
      mismatch(e, $sformatf("length %0d, expected %0d", bytes.size(), e.out.size()));
      return;
    end
    for (int i = 0; i < bytes.size(); i++) begin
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

  // A delivery needs a valid ICV, and a number is accepted at most once
  function void check_delivery(sk_ing_expect e, int sa);
    sk_ing_packet p = e.pkt;
    int len;
    if (!img.exists(sa)) begin
      mismatch(e, $sformatf("delivered for SA %0d, which has no context", sa));
      return;
    end
    len = p.len();
    for (int i = 0; i < len && i < 10240; i++) pkt_in[i] = p.data[i];
    if (skm_ing_icv_ok(img[sa], pkt_in, len, e.seq) != 1)
      sk_log::error($sformatf(
                    "invariant: ordinal %0d delivered for SA %0d without a valid ICV", e.ordinal, sa));
    take_number(e, sa, "delivered");
  endfunction

  function void take_number(sk_ing_expect e, int sa, string what);
    bit [91:0] key;
    key = {16'(epoch.exists(sa) ? epoch[sa] : 0), 12'(sa), e.seq};
    if (accepted.exists(key))
      sk_log::error($sformatf(
                    "invariant: SA %0d accepted number %0d twice (ordinal %0d %s)",
                    sa,
                    e.seq,
                    e.ordinal,
                    what
                    ));
    accepted[key] = 1;
  endfunction

  function void check_record(bit [63:0] word, longint unsigned cycle);
    sk_ing_expect e;
    int ordinal;
    bit [63:0] other;
    ordinal = int'(word[39:24]);
    if (word[9:0] != 0) sk_log::error($sformatf("record 0x%016h has bits 9:0 set", word));
    if (!pending.exists(ordinal)) begin
      sk_log::error($sformatf("record 0x%016h for ordinal %0d was not expected", word, ordinal));
      return;
    end
    e = pending[ordinal];
    if (e.deferred) resolve(e, word[59:52] == SK_RSN_NO_SA);
    if (!e.rec_due) begin
      mismatch(e, $sformatf(
               "unexpected record 0x%016h, expected a packet with status %0d", word, e.status));
      e.pkt_due = 0;
      complete(e);
      return;
    end
    e.rec_due = 0;
    if (e.out_last < cycle) e.out_last = cycle;
    other = word;
    other[59:52] = e.rec[59:52];
    if (word != e.rec) begin
      if (other == e.rec && word[59:52] < 32 && e.info[1][word[59:52]]) begin
        races++;
        sk_log::info($sformatf(
                     "race: ordinal %0d SA %0d dropped with reason 0x%02h, sequential order gives 0x%02h",
                     ordinal,
                     e.sa,
                     word[59:52],
                     e.rec[59:52]
                     ));
      end else begin
        mismatch(e, $sformatf("record 0x%016h, expected 0x%016h (other reasons mask 0x%0h)", word,
                              e.rec, e.info[1]));
      end
    end
    if (word[59:52] == SK_RSN_DUMMY && e.sa >= 0) take_number(e, e.sa, "dummy");
    if (e.sa >= 0)
      check_record_order(rec_order.exists(e.sa) ? rec_order[e.sa] : null, e.sa, ordinal,
                         record_group(e.info, int'(word[59:52])));
    complete(e);
  endfunction

  // Event words match on type, SA, and the fields each type defines
  function bit event_match(bit [63:0] seen, bit [63:0] want);
    bit [63:0] mask;
    case (want[63:56])
      SK_EVT_SOFT_EXPIRY, SK_EVT_HARD_EXPIRY: mask = 64'hff0f_ff00_00ff_ffff;
      SK_EVT_SA_FAULT: mask = 64'hff0f_ff00_0000_0000;
      default: mask = (want[3:0] == SK_CMD_LKP_DELETE) ? 64'hff00_00ff_ffff_ffff :
          64'hff0f_ffff_ffff_ffff;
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
    pkt_order.delete();
    rec_order.delete();
    bypass_order.q.delete();
    inflight.delete();
    exp_events.delete();
  endfunction

  function void report_leftovers();
    int shown;
    shown = 0;
    foreach (pending[ordinal]) begin
      if (shown < 10)
        sk_log::error($sformatf(
                      "leftover: ordinal %0d LAI %0d SA %0d (%s) never got its %s",
                      ordinal,
                      pending[ordinal].lai,
                      pending[ordinal].sa,
                      pending[ordinal].pkt.kind,
                      pending[ordinal].pkt_due ? "packet" : "record"
                      ));
      else sk_log::errors++;
      shown++;
    end
  endfunction
endclass
