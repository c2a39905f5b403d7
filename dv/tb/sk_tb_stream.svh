// Packet driver and stream sinks

typedef class sk_scoreboard;

class sk_pkt_driver;
  virtual sk_pkt_in_if vif;
  virtual sk_ctl_if ctl;
  sk_scoreboard sb;
  sk_packet q[$];
  sk_packet cur;
  int beat;
  bit showing;
  int gap_pct = 0;
  int unsigned accepted;
  longint unsigned first_accept;
  longint unsigned last_accept;
  bit hold;

  // Input stalls, as cycles with tvalid high and tready low
  longint unsigned stall_cycles;
  int stall_run;

  function new(virtual sk_pkt_in_if vif, virtual sk_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function bit busy();
    return cur != null || q.size() > 0;
  endfunction

  function void present();
    int base;
    int count;
    base  = beat * 32;
    count = cur.len() - base;
    if (count > 32) count = 32;
    vif.tdata = '0;
    for (int k = 0; k < count; k++) vif.tdata[8*k+:8] = cur.data[base+k];
    vif.tkeep = (count == 32) ? 32'hffff_ffff : ((32'd1 << count) - 1);
    if (beat < cur.keep.size()) vif.tkeep = cur.keep[beat];
    vif.tlast = (base + count == cur.len());
    vif.tuser = 12'(cur.sa);
    vif.tvalid = 1;
    showing = 1;
  endfunction

  function void drive(longint unsigned now);
    if (!ctl.rst_n) begin
      vif.tvalid = 0;
      showing = 0;
      return;
    end
    if (showing) return;
    if (cur == null && q.size() > 0 && !hold) begin
      cur  = q.pop_front();
      beat = 0;
    end
    if (cur != null && !sk_chance(gap_pct)) present();
    else vif.tvalid = 0;
  endfunction

  function void sample (longint unsigned now);
    if (!ctl.rst_n) begin
      cur = null;
      showing = 0;
      return;
    end
    if (vif.tvalid && !vif.tready) begin
      stall_cycles++;
      stall_run++;
    end else begin
      stall_run = 0;
    end
    if (!(vif.tvalid && vif.tready)) return;
    showing = 0;
    if (cur == null) begin
      sk_log::error("driver: beat accepted with nothing to send");
      return;
    end
    if (beat == 0) cur.in_cycle = now;
    last_accept = now;
    if (accepted == 0 && beat == 0) first_accept = now;
    beat++;
    if (vif.tlast) begin
      cur.accept_cycle = now;
      cur.ordinal = int'(accepted & 16'hffff);
      accepted++;
      sb.predict(cur);
      cur = null;
    end
  endfunction

  // Ordinals restart from 0 after a block reset
  function void reset();
    cur = null;
    showing = 0;
    accepted = 0;
  endfunction
endclass

class sk_pkt_sink;
  virtual sk_pkt_out_if vif;
  virtual sk_ctl_if ctl;
  sk_scoreboard sb;
  int ready_pct = 100;
  byte unsigned cur[$];
  bit [31:0] cur_user;
  longint unsigned cur_first;
  int beats;
  bit wait_prev;
  bit [320:0] prev;

  function new(virtual sk_pkt_out_if vif, virtual sk_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function bit mid_packet();
    return cur.size() > 0;
  endfunction

  function void drive(longint unsigned now);
    vif.tready = ctl.rst_n && sk_chance(ready_pct);
  endfunction

  function void sample (longint unsigned now);
    bit [31:0] keep;
    int count;
    if (!ctl.rst_n) begin
      reset();
      return;
    end
    if (wait_prev && (!vif.tvalid || prev != {vif.tdata, vif.tkeep, vif.tlast, vif.tuser}))
      sk_log::error("sink: m_axis_pkt changed before it was accepted");
    wait_prev = vif.tvalid && !vif.tready;
    prev = {vif.tdata, vif.tkeep, vif.tlast, vif.tuser};
    if (!(vif.tvalid && vif.tready)) return;

    // Check tkeep and tuser rules on every beat
    keep  = vif.tkeep;
    count = $countones(keep);
    if (!vif.tlast && keep != 32'hffff_ffff)
      sk_log::error($sformatf("sink: tkeep 0x%08h on a beat that is not last", keep));
    if (vif.tlast && (count == 0 || keep != ((count == 32) ? 32'hffff_ffff : ((32'd1 << count) - 1))))
      sk_log::error($sformatf("sink: last tkeep 0x%08h not contiguous from byte 0", keep));
    if (cur.size() == 0) begin
      cur_user  = vif.tuser;
      cur_first = now;
    end else if (vif.tuser != cur_user) begin
      sk_log::error($sformatf(
                    "sink: tuser changed inside a packet, 0x%08h then 0x%08h", cur_user, vif.tuser
                    ));
    end
    for (int k = 0; k < count; k++) cur.push_back(vif.tdata[8*k+:8]);
    beats++;
    if (vif.tlast) begin
      sb.check_packet(cur, cur_user, cur_first, now);
      cur.delete();
    end
  endfunction

  function void reset();
    if (cur.size() > 0)
      sk_log::info($sformatf(
                   "sink: dropped a partial output packet of %0d bytes at reset", cur.size()));
    cur.delete();
    wait_prev = 0;
  endfunction
endclass

class sk_rec_sink;
  virtual sk_rec_if vif;
  virtual sk_ctl_if ctl;
  sk_scoreboard sb;
  int ready_pct = 100;
  bit wait_prev;
  bit [64:0] prev;
  int records;

  function new(virtual sk_rec_if vif, virtual sk_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function void drive(longint unsigned now);
    vif.tready = ctl.rst_n && sk_chance(ready_pct);
  endfunction

  function void sample (longint unsigned now);
    if (!ctl.rst_n) begin
      wait_prev = 0;
      return;
    end
    if (wait_prev && (!vif.tvalid || prev != {vif.tdata, vif.tlast}))
      sk_log::error("sink: m_axis_rec changed before it was accepted");
    wait_prev = vif.tvalid && !vif.tready;
    prev = {vif.tdata, vif.tlast};
    if (!(vif.tvalid && vif.tready)) return;
    if (!vif.tlast) sk_log::error("sink: record without tlast");
    records++;
    sb.check_record(vif.tdata, now);
  endfunction
endclass
