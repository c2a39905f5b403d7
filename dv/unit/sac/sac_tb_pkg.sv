// SA cache testbench classes

package sac_tb_pkg;

  // Values from the interface specification
  localparam logic [63:0] CTX_BASE = 64'h0000_0012_3400_0000;
  localparam int KIND_PROCESS = 0;
  localparam int KIND_EXCEPTION = 1;
  localparam int KIND_DROP = 2;
  localparam int RSN_CTX_INVALID = 8'h07;
  localparam int RSN_NOT_INSTALLED = 8'h08;
  localparam int RSN_SA_FAULTED = 8'h09;
  localparam int RSN_SEQ_OVERFLOW = 8'h0A;
  localparam int RSN_HARD_LIFETIME = 8'h0B;
  localparam int RSN_MALFORMED = 8'h01;
  localparam int FLG_VALID = 0;
  localparam int FLG_INGRESS = 1;
  localparam int FLG_CBC = 2;
  localparam int FLG_KEY256 = 3;
  localparam int FLG_TUNNEL = 4;
  localparam int FLG_OUTER_V6 = 5;
  localparam int FLG_UDP = 6;
  localparam int FLG_ESN = 7;
  localparam int FLG_DSCP_SET = 8;
  localparam int CMD_INSTALL = 1;
  localparam int CMD_UNINSTALL = 2;
  localparam int CMD_INVALIDATE = 3;
  localparam int CMD_FLUSH = 4;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] REG_EVT_POP = 16'h0048;
  localparam logic [15:0] REG_EVT_COUNT = 16'h004C;
  localparam logic [15:0] REG_EVT_LOST = 16'h0050;
  localparam int EVT_DEPTH = 64;

  int errors;
  int checks;

  // Report a failed check
  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("sac: ERROR at %0t: %s", $time, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // SHA-256 compression of one block of the key xor a pad byte, word a in bits 255:224
  function automatic bit [255:0] sha256_pad_state(bit [7:0] key[32], bit [7:0] pad);
    bit [31:0] k[64] = '{
        32'h428a2f98, 32'h71374491, 32'hb5c0fbcf, 32'he9b5dba5, 32'h3956c25b, 32'h59f111f1,
        32'h923f82a4, 32'hab1c5ed5, 32'hd807aa98, 32'h12835b01, 32'h243185be, 32'h550c7dc3,
        32'h72be5d74, 32'h80deb1fe, 32'h9bdc06a7, 32'hc19bf174, 32'he49b69c1, 32'hefbe4786,
        32'h0fc19dc6, 32'h240ca1cc, 32'h2de92c6f, 32'h4a7484aa, 32'h5cb0a9dc, 32'h76f988da,
        32'h983e5152, 32'ha831c66d, 32'hb00327c8, 32'hbf597fc7, 32'hc6e00bf3, 32'hd5a79147,
        32'h06ca6351, 32'h14292967, 32'h27b70a85, 32'h2e1b2138, 32'h4d2c6dfc, 32'h53380d13,
        32'h650a7354, 32'h766a0abb, 32'h81c2c92e, 32'h92722c85, 32'ha2bfe8a1, 32'ha81a664b,
        32'hc24b8b70, 32'hc76c51a3, 32'hd192e819, 32'hd6990624, 32'hf40e3585, 32'h106aa070,
        32'h19a4c116, 32'h1e376c08, 32'h2748774c, 32'h34b0bcb5, 32'h391c0cb3, 32'h4ed8aa4a,
        32'h5b9cca4f, 32'h682e6ff3, 32'h748f82ee, 32'h78a5636f, 32'h84c87814, 32'h8cc70208,
        32'h90befffa, 32'ha4506ceb, 32'hbef9a3f7, 32'hc67178f2
    };
    bit [31:0] init[8] = '{
        32'h6a09e667, 32'hbb67ae85, 32'h3c6ef372, 32'ha54ff53a,
        32'h510e527f, 32'h9b05688c, 32'h1f83d9ab, 32'h5be0cd19
    };
    bit [31:0] w[64];
    bit [31:0] v[8];
    bit [31:0] t1;
    bit [31:0] t2;
    bit [7:0] block[64];
    bit [255:0] state;
    for (int i = 0; i < 64; i++) block[i] = (i < 32) ? (key[i] ^ pad) : pad;
    for (int t = 0; t < 16; t++) w[t] = {block[4*t], block[4*t+1], block[4*t+2], block[4*t+3]};
    for (int t = 16; t < 64; t++) begin
      w[t] = w[t-16] + w[t-7] +
          ({w[t-15][6:0], w[t-15][31:7]} ^ {w[t-15][17:0], w[t-15][31:18]} ^ (w[t-15] >> 3)) +
          ({w[t-2][16:0], w[t-2][31:17]} ^ {w[t-2][18:0], w[t-2][31:19]} ^ (w[t-2] >> 10));
    end
    v = init;
    for (int t = 0; t < 64; t++) begin
      t1 = v[7] + ({v[4][5:0], v[4][31:6]} ^ {v[4][10:0], v[4][31:11]} ^
          {v[4][24:0], v[4][31:25]}) + ((v[4] & v[5]) ^ (~v[4] & v[6])) + k[t] + w[t];
      t2 = ({v[0][1:0], v[0][31:2]} ^ {v[0][12:0], v[0][31:13]} ^ {v[0][21:0], v[0][31:22]}) +
          ((v[0] & v[1]) ^ (v[0] & v[2]) ^ (v[1] & v[2]));
      for (int i = 7; i > 0; i--) v[i] = v[i-1];
      v[4] = v[4] + t1;
      v[0] = t1 + t2;
    end
    for (int i = 0; i < 8; i++) state[255-32*i-:32] = init[i] + v[i];
    return state;
  endfunction

  // One SA context as the host writes it
  class SaCtx;
    bit [31:0] flags;
    bit [31:0] spi;
    bit [7:0] salt[4];
    bit [63:0] limits[4];
    bit [7:0] key[32];
    bit [7:0] hmac_key[32];
    bit [7:0] tpl[64];
    bit [63:0] seq;
    bit [63:0] lease;
    bit [63:0] bytes;
    bit [63:0] pkts;
    bit [31:0] state;

    function new(int sa);
      flags = (1 << FLG_VALID) | (($urandom % 2) << FLG_KEY256) | (($urandom % 2) << FLG_TUNNEL) |
          (($urandom % 2) << FLG_OUTER_V6) | (($urandom % 2) << FLG_UDP) |
          (($urandom % 2) << FLG_ESN) | (($urandom % 2) << FLG_DSCP_SET);
      spi = $urandom;
      foreach (salt[i]) salt[i] = 8'($urandom);
      foreach (limits[i]) limits[i] = 0;
      foreach (key[i]) key[i] = 8'($urandom);
      foreach (hmac_key[i]) hmac_key[i] = 8'($urandom);
      foreach (tpl[i]) tpl[i] = (i < 44) ? 8'($urandom) : 8'h00;
      seq = 64'($urandom % 1000);
      lease = 0;
      bytes = 0;
      pkts = 0;
      state = 0;
      if (sa < 0) flags = 0;
    endfunction

    // Serialize into sixteen 32-byte beats
    function void to_beats(ref bit [255:0] beats[16]);
      bit [7:0] b[512];
      foreach (b[i]) b[i] = 0;
      for (int i = 0; i < 4; i++) b[i] = flags[8*i+:8];
      for (int i = 0; i < 4; i++) b[4+i] = spi[8*i+:8];
      for (int i = 0; i < 4; i++) b[8+i] = salt[i];
      for (int l = 0; l < 4; l++) for (int i = 0; i < 8; i++) b[16+8*l+i] = limits[l][8*i+:8];
      for (int i = 0; i < 32; i++) b[64+i] = key[i];
      for (int i = 0; i < 32; i++) b[96+i] = hmac_key[i];
      for (int i = 0; i < 64; i++) b[128+i] = tpl[i];
      for (int i = 0; i < 8; i++) b[192+i] = seq[8*i+:8];
      for (int i = 0; i < 8; i++) b[200+i] = lease[8*i+:8];
      for (int i = 0; i < 8; i++) b[208+i] = bytes[8*i+:8];
      for (int i = 0; i < 8; i++) b[216+i] = pkts[8*i+:8];
      for (int i = 0; i < 4; i++) b[224+i] = state[8*i+:8];
      for (int k = 0; k < 16; k++) for (int i = 0; i < 32; i++) beats[k][8*i+:8] = b[32*k+i];
    endfunction
  endclass

  // Host memory holding every context, with the state that B responses made visible
  class HostMem;
    bit [255:0] beat[int];
    int lease_step;

    function int index(bit [63:0] addr);
      return int'((addr - CTX_BASE) >> 5);
    endfunction

    function void put_ctx(int sa, SaCtx ctx);
      bit [255:0] beats[16];
      ctx.to_beats(beats);
      for (int k = 0; k < 16; k++) beat[sa*16+k] = beats[k];
    endfunction

    function bit [255:0] get(int idx);
      if (beat.exists(idx)) return beat[idx];
      return '0;
    endfunction

    function bit [63:0] mut_word(int sa, int offset);
      bit [255:0] b;
      b = get(sa * 16 + 6 + offset / 32);
      return b[8*(offset%32)+:64];
    endfunction

    function bit [63:0] seq(int sa);
      return mut_word(sa, 0);
    endfunction
    function bit [63:0] lease(int sa);
      return mut_word(sa, 8);
    endfunction
    function bit [63:0] bytes(int sa);
      return mut_word(sa, 16);
    endfunction
    function bit [63:0] pkts(int sa);
      return mut_word(sa, 24);
    endfunction
    function bit [31:0] state(int sa);
      return mut_word(sa, 32);
    endfunction
  endclass

  // Expected outcome of one descriptor
  class Pkt;
    bit [7:0] handle;
    bit [13:0] len;
    bit [11:0] sa;
    bit [15:0] ord;
    bit v6;
    bit [6:0] hlen;
    bit [7:0] proto;
    bit [7:0] tos;
    bit [1:0] kind;
    bit [7:0] rsn;
    bit [1:0] exp_kind;
    bit [7:0] exp_rsn;
    bit loose;
  endclass

  // Reference of the cache-visible behaviour
  class SacModel;
    HostMem host;
    SaCtx ctx[int];
    bit installed[int];
    bit faulted[int];
    bit hard_done[int];
    bit fail_read[int];
    bit [63:0] true_seq[int];
    bit [63:0] true_bytes[int];
    bit [63:0] true_pkts[int];
    bit seq_known[int];
    bit [63:0] pred_seq[int];
    bit [63:0] pred_pkts[int];
    bit [63:0] pred_bytes[int];
    bit seen[int][bit [63:0]];
    bit [2431:0] rk_seen[int];
    Pkt outstanding[int];
    Pkt order_q[int][$];
    int jobs;
    int cbc_jobs;
    int processed;
    int dropped;
    int soft_events;
    int hard_events;
    int fault_events;
    int ecc_corrected;
    bit ingress;

    function new(HostMem host);
      this.host = host;
    endfunction

    // Host writes a context and installs it
    function void set_ctx(int sa, SaCtx c);
      ctx[sa] = c;
      host.put_ctx(sa, c);
      rk_seen.delete(sa);
      seen.delete(sa);
      resync(sa);
    endfunction

    // Restart the prediction from host memory
    function void resync(int sa);
      bit [63:0] start;
      start = host.state(sa)[0] ? host.lease(sa) : host.seq(sa);
      true_seq[sa] = start;
      true_bytes[sa] = host.bytes(sa);
      true_pkts[sa] = host.pkts(sa);
      pred_seq[sa] = start;
      pred_pkts[sa] = host.pkts(sa);
      pred_bytes[sa] = host.bytes(sa);
      hard_done[sa] = host.state(sa)[2];
      seq_known[sa] = 1;
    endfunction

    // Predict a descriptor's job at the time it is sent
    function void predict(Pkt p);
      int sa = p.sa;
      SaCtx c;
      p.exp_kind = p.kind;
      p.exp_rsn = p.rsn;
      if (p.kind != KIND_PROCESS) return;
      p.exp_kind = KIND_DROP;
      if (!installed.exists(sa) || !installed[sa]) begin
        p.exp_rsn = (faulted.exists(sa) && faulted[sa]) ? RSN_SA_FAULTED : RSN_NOT_INSTALLED;
        return;
      end
      c = ctx[sa];
      if (fail_read.exists(sa) && fail_read[sa]) begin
        p.exp_rsn = RSN_SA_FAULTED;
        installed[sa] = 0;
        faulted[sa] = 1;
        fail_read[sa] = 0;
        return;
      end
      if (!c.flags[FLG_VALID] || c.flags[FLG_INGRESS]) begin
        p.exp_rsn = RSN_CTX_INVALID;
        return;
      end
      if ((c.limits[1] != 0 && pred_bytes[sa] >= c.limits[1]) ||
          (c.limits[3] != 0 && pred_pkts[sa] >= c.limits[3])) begin
        p.exp_rsn = RSN_HARD_LIFETIME;
        return;
      end
      if (c.flags[FLG_ESN] ? (pred_seq[sa] == '1) : (pred_seq[sa] >= 64'hFFFF_FFFF)) begin
        p.exp_rsn = RSN_SEQ_OVERFLOW;
        return;
      end
      p.exp_kind = KIND_PROCESS;
      p.exp_rsn = 0;
      pred_seq[sa]++;
      pred_pkts[sa]++;
      pred_bytes[sa] += p.len;
    endfunction

    function void sent(Pkt p);
      outstanding[p.handle] = p;
      if (p.kind == KIND_PROCESS) order_q[p.sa].push_back(p);
    endfunction

    // Check one accepted job against its descriptor and the SA state
    function void job(virtual sac_if vif);
      Pkt p;
      int sa;
      SaCtx c;
      bit [13:0] plain;
      bit [3:0] pad;
      bit [1919:0] rk_used;
      jobs++;
      if (!outstanding.exists(vif.job_handle)) begin
        fail($sformatf("job for handle %0d that is not outstanding", vif.job_handle));
        return;
      end
      p = outstanding[vif.job_handle];
      outstanding.delete(vif.job_handle);
      sa = p.sa;
      check(vif.job_len == p.len && vif.job_sa == p.sa && vif.job_ord == p.ord &&
                vif.job_v6 == p.v6 && vif.job_hlen == p.hlen && vif.job_tos == p.tos,
            $sformatf("descriptor fields of handle %0d", p.handle));

      // Per-SA order
      if (p.kind == KIND_PROCESS) begin
        if (order_q[sa].size() == 0 || order_q[sa][0] != p) begin
          fail($sformatf("SA %0d: ordinal %0d out of order", sa, p.ord));
          foreach (order_q[sa][i]) if (order_q[sa][i] == p) order_q[sa].delete(i);
        end else begin
          void'(order_q[sa].pop_front());
        end
      end

      // Kind and reason
      if (!p.loose) begin
        check(vif.job_kind == p.exp_kind && vif.job_rsn == p.exp_rsn,
              $sformatf("SA %0d ord %0d: kind %0d reason %02h, expected %0d %02h", sa, p.ord,
                        vif.job_kind, vif.job_rsn, p.exp_kind, p.exp_rsn));
      end
      check(vif.job_cbc == (vif.job_kind == KIND_PROCESS && ctx.exists(sa) &&
                            ctx[sa].flags[FLG_CBC]),
            $sformatf("SA %0d ord %0d: job_cbc %0b on kind %0d", sa, p.ord, vif.job_cbc,
                      vif.job_kind));
      if (vif.job_kind != KIND_PROCESS) begin
        dropped++;
        return;
      end
      processed++;
      c = ctx[sa];

      // Numbering: unique always, contiguous while the SA has not lost state
      check(!seen[sa].exists(vif.job_seq), $sformatf(
            "SA %0d: number %0d sent twice", sa, vif.job_seq));
      seen[sa][vif.job_seq] = 1;
      if (seq_known[sa]) begin
        check(vif.job_seq == true_seq[sa] + 1, $sformatf(
              "SA %0d: number %0d, expected %0d", sa, vif.job_seq, true_seq[sa] + 1));
      end else begin
        check(vif.job_seq > true_seq[sa], $sformatf("SA %0d: number %0d went back", sa,
                                                     vif.job_seq));
      end
      true_seq[sa] = vif.job_seq;
      true_bytes[sa] += p.len;
      true_pkts[sa]++;

      // The lease in host memory covers the number
      check(host.state(sa)[0] && host.lease(sa) >= vif.job_seq, $sformatf(
            "SA %0d: number %0d not covered by lease %0d", sa, vif.job_seq, host.lease(sa)));

      // Context fields
      check(vif.job_spi == c.spi && vif.job_salt == {c.salt[0], c.salt[1], c.salt[2], c.salt[3]},
            $sformatf("SA %0d: SPI or salt", sa));
      check(vif.job_tunnel == c.flags[FLG_TUNNEL] && vif.job_outer_v6 == c.flags[FLG_OUTER_V6] &&
                vif.job_udp == c.flags[FLG_UDP] && vif.job_esn == c.flags[FLG_ESN] &&
                vif.job_dscp_set == c.flags[FLG_DSCP_SET] &&
                vif.job_key256 == c.flags[FLG_KEY256], $sformatf("SA %0d: flags", sa));
      for (int i = 0; i < 64; i++) begin
        if (vif.job_tpl[8*i+:8] != c.tpl[i]) begin
          fail($sformatf("SA %0d: template byte %0d", sa, i));
          break;
        end
      end
      for (int i = 0; i < 16; i++) begin
        if (vif.job_rk[127-8*i-:8] != c.key[i] ||
            (c.flags[FLG_KEY256] && vif.job_rk[255-8*i-:8] != c.key[16+i])) begin
          fail($sformatf("SA %0d: round key 0 or 1 byte %0d", sa, i));
          break;
        end
      end
      // AES-128 uses round keys 0 to 10 only
      rk_used = vif.job_rk;
      if (!c.flags[FLG_KEY256]) rk_used[1919:1408] = '0;
      if (!rk_seen.exists(sa)) begin
        rk_seen[sa] = {rk_used, vif.job_hk};
      end else begin
        check(rk_seen[sa] == {rk_used, vif.job_hk}, $sformatf(
              "SA %0d: round keys or hash keys changed", sa));
      end

      // Pad states of a CBC SA, or H and H squared below zero
      if (c.flags[FLG_CBC]) begin
        cbc_jobs++;
        check(vif.job_hk[255:0] == sha256_pad_state(c.hmac_key, 8'h36) &&
              vif.job_hk[511:256] == sha256_pad_state(c.hmac_key, 8'h5c), $sformatf(
              "SA %0d: ipad and opad states", sa));
      end else begin
        check(vif.job_hk[511:256] == '0, $sformatf("SA %0d: hash key above H squared", sa));
      end

      // Lengths and trailer, padded to 16 bytes for CBC and 4 for GCM
      plain = c.flags[FLG_TUNNEL] ? p.len : p.len - p.hlen;
      pad = c.flags[FLG_CBC] ? 4'(14 - plain[3:0]) : {2'd0, 2'(2 - plain[1:0])};
      check(vif.job_text_len == plain + pad + 2 && vif.job_pad_len == pad, $sformatf(
            "SA %0d: text length %0d pad %0d", sa, vif.job_text_len, vif.job_pad_len));
      check(vif.job_next_hdr == (c.flags[FLG_TUNNEL] ? (p.v6 ? 41 : 4) : p.proto), $sformatf(
            "SA %0d: next header", sa));
    endfunction

    // Check a state write as host memory applies it
    function void state_write(int sa, bit [511:0] mut);
      bit [63:0] seq_w = mut[63:0];
      bit [63:0] lease_w = mut[127:64];
      bit [63:0] bytes_w = mut[191:128];
      bit [63:0] pkts_w = mut[255:192];
      bit [31:0] state_w = mut[287:256];
      bit [63:0] start;
      if (ingress) return;
      if (!ctx.exists(sa)) begin
        fail($sformatf("state write to SA %0d that was never set up", sa));
        return;
      end
      if (state_w[0]) begin
        // Lease, first or renewed, never behind what memory holds; a lease
        // saturated at the top of the 64-bit space and a flush rewrite it unchanged
        start = host.state(sa)[0] ? host.lease(sa) : host.seq(sa);
        check(lease_w > host.lease(sa) || (seq_w == start && lease_w == start + host.lease_step) ||
              (lease_w == host.lease(sa) && host.state(sa)[0] && seq_w <= lease_w),
              $sformatf("SA %0d: lease %0d after %0d", sa, lease_w, host.lease(sa)));
        if (host.state(sa)[0] && seq_w == host.lease(sa) && lease_w == seq_w + host.lease_step &&
            seq_w > true_seq[sa]) begin
          // A fill that started at the lease skips numbers
          true_seq[sa] = seq_w;
          true_pkts[sa] = pkts_w;
          true_bytes[sa] = bytes_w;
        end
      end else if (seq_known[sa]) begin
        check(seq_w == true_seq[sa] && pkts_w == true_pkts[sa] && bytes_w == true_bytes[sa],
              $sformatf(
              "SA %0d: write-back SEQ %0d PKTS %0d BYTES %0d, expected %0d %0d %0d", sa, seq_w,
              pkts_w, bytes_w, true_seq[sa], true_pkts[sa], true_bytes[sa]));
      end
    endfunction
  endclass

  // AXI4 slave over host memory, with latency, reordering and error injection
  class AxiMem;
    virtual sac_if vif;
    HostMem host;
    SacModel model;
    int lat_min;
    int lat_max;
    int b_max;
    bit b_hold;
    int cycle;
    bit read_error[int];
    bit write_error[int];
    bit [1:0] write_error_resp;
    int pending_writes[int];
    int aw_count[int];
    int b_error_count[int];
    int reads;
    int writes;

    // Write addresses by SA, and those raised after a failing B of the SA
    int aw_kind_q[$];
    bit aw_open;
    bit aw_err;
    int aw_new[int];
    bit gate[int];
    int late[int];
    int late_cycle[int];
    int late_kind[int];
    int b_err_cycle[int];
    int flush_aw_cycle[int];
    int aw_kind;
    int lease_ok[int];

    // Fail the first write of one kind of one SA, optionally holding AWREADY after it
    int kind_error_sa;
    int kind_error_kind;
    int kind_error_stop;
    bit hold_aw_on_err;
    bit aw_hold;
    int aw_release_at;

    typedef struct {
      int id;
      int sa;
      int idx;
      int beats;
      int sent;
      int due;
      bit err;
    } rd_t;
    typedef struct {
      bit [63:0] addr;
      int len;
      int kind;
      bit err;
    } aw_t;
    typedef struct {
      int sa;
      int idx;
      bit [255:0] data[$];
      int kind;
      int due;
      bit err;
    } wr_t;

    rd_t rq[$];
    aw_t awq[$];
    bit [255:0] wbeats[$];
    wr_t bq[$];
    bit r_busy;
    bit b_busy;

    function new(virtual sac_if vif, HostMem host, SacModel model);
      this.vif = vif;
      this.host = host;
      this.model = model;
      lat_min = 20;
      lat_max = 600;
      b_max = 300;
      write_error_resp = 2'b10;
      kind_error_sa = -1;
      kind_error_stop = -1;
    endfunction

    function int sa_of(bit [63:0] addr);
      return int'((addr - CTX_BASE) >> 9);
    endfunction

    function void reset_bus();
      vif.m_axi_awready <= 0;
      vif.m_axi_wready <= 0;
      vif.m_axi_arready <= 0;
      vif.m_axi_rvalid <= 0;
      vif.m_axi_bvalid <= 0;
      vif.m_axi_rid <= 0;
      vif.m_axi_rdata <= 0;
      vif.m_axi_rresp <= 0;
      vif.m_axi_rlast <= 0;
      vif.m_axi_bid <= 0;
      vif.m_axi_bresp <= 0;
    endfunction

    // The isolation bridge drops every response owed from before a reset
    function void drop_all();
      foreach (bq[i]) begin
        if (!bq[i].err) begin
          for (int k = 0; k < bq[i].data.size(); k++) host.beat[bq[i].idx+k] = bq[i].data[k];
        end
      end
      rq.delete();
      awq.delete();
      wbeats.delete();
      bq.delete();
      pending_writes.delete();
      aw_kind_q.delete();
      aw_open = 0;
      aw_hold = 0;
      r_busy = 0;
      b_busy = 0;
    endfunction

    task run();
      reset_bus();
      forever begin
        @(posedge vif.clk);
        cycle++;
        if (!vif.rst_n) begin
          drop_all();
          reset_bus();
          continue;
        end
        step_ar();
        step_r();
        step_aw();
        step_w();
        step_b();
      end
    endtask

    function void step_ar();
      rd_t r;
      if (vif.m_axi_arvalid && vif.m_axi_arready) begin
        r.id = vif.m_axi_arid;
        r.sa = sa_of(vif.m_axi_araddr);
        r.idx = host.index(vif.m_axi_araddr);
        r.beats = vif.m_axi_arlen + 1;
        r.sent = 0;
        r.due = cycle + lat_min + $urandom % (lat_max - lat_min + 1);
        r.err = read_error.exists(r.sa) && read_error[r.sa];
        if (r.err) read_error[r.sa] = 0;
        reads++;
        check(vif.m_axi_araddr[8:0] == 0 && vif.m_axi_arsize == 5 && vif.m_axi_arburst == 1,
              "read address, size or burst");
        check(!pending_writes.exists(r.sa) || pending_writes[r.sa] == 0, $sformatf(
              "SA %0d: fill issued before the B of an earlier write", r.sa));
        rq.push_back(r);
      end
      vif.m_axi_arready <= ($urandom % 4) != 0;
    endfunction

    function void step_r();
      int pick[$];
      int k;
      bit seen_id[16];
      if (r_busy && vif.m_axi_rready) begin
        r_busy = 0;
      end
      if (r_busy) return;
      vif.m_axi_rvalid <= 0;

      // Oldest request of each ID that is due; any of them may go next
      foreach (seen_id[i]) seen_id[i] = 0;
      foreach (rq[i]) begin
        if (!seen_id[rq[i].id]) begin
          seen_id[rq[i].id] = 1;
          if (rq[i].due <= cycle) pick.push_back(i);
        end
      end
      if (pick.size() == 0 || ($urandom % 5) == 0) return;
      k = pick[$urandom%pick.size()];
      vif.m_axi_rvalid <= 1;
      vif.m_axi_rid <= 4'(rq[k].id);
      vif.m_axi_rdata <= host.get(rq[k].idx + rq[k].sent);
      vif.m_axi_rresp <= (rq[k].err && rq[k].sent == 1) ? 2'b10 : 2'b00;
      vif.m_axi_rlast <= (rq[k].sent == rq[k].beats - 1);
      rq[k].sent++;
      if (rq[k].sent == rq[k].beats) rq.delete(k);
      r_busy = 1;
    endfunction

    function void step_aw();
      aw_t a;
      int sa;
      int kind;

      // Classify a newly raised write address by the kind of its slot
      if (vif.m_axi_awvalid && !aw_open) begin
        sa = sa_of(vif.m_axi_awaddr);
        kind = (aw_kind_q.size() > 0) ? aw_kind_q.pop_front() : -1;
        aw_new[sa]++;
        aw_kind = kind;
        aw_err = 0;
        if (kind == 2) flush_aw_cycle[sa] = cycle;
        if (sa == kind_error_sa && kind == kind_error_kind) begin
          aw_err = 1;
          kind_error_sa = -1;
        end else if (sa == kind_error_sa && kind == kind_error_stop) begin
          kind_error_sa = -1;
        end
        if (gate.exists(sa) && gate[sa]) begin
          if (late[sa] == 0) begin
            late_cycle[sa] = cycle - b_err_cycle[sa];
            late_kind[sa] = kind;
          end
          late[sa]++;
          $display("sac: write of SA %0d, kind %0d, raised %0d cycles after its failing B", sa,
                   kind, cycle - b_err_cycle[sa]);
        end
      end
      aw_open = vif.m_axi_awvalid && !vif.m_axi_awready;

      if (vif.m_axi_awvalid && vif.m_axi_awready) begin
        a.addr = vif.m_axi_awaddr;
        a.len = vif.m_axi_awlen + 1;
        a.err = aw_err;
        a.kind = aw_kind;
        if (aw_err && hold_aw_on_err) begin
          aw_hold = 1;
          aw_release_at = 0;
        end
        aw_err = 0;
        // Ingress evictions and flushes also write the window, in six beats
        check(vif.m_axi_awid == 0 && vif.m_axi_awaddr[8:0] == 9'h0C0 &&
                  (vif.m_axi_awlen == 1 || (model.ingress && vif.m_axi_awlen == 5)),
              "write ID, offset or length");
        awq.push_back(a);
        pending_writes[sa_of(a.addr)]++;
        aw_count[sa_of(a.addr)]++;
      end
      if (aw_hold && aw_release_at != 0 && cycle >= aw_release_at) aw_hold = 0;
      vif.m_axi_awready <= !aw_hold && (($urandom % 3) != 0);
    endfunction

    function void step_w();
      wr_t w;
      if (vif.m_axi_wvalid && vif.m_axi_wready) begin
        wbeats.push_back(vif.m_axi_wdata);
        check(vif.m_axi_wstrb == '1, "write strobes");
      end
      vif.m_axi_wready <= ($urandom % 3) != 0;

      // Close a burst once its address and all its beats are here
      if (awq.size() > 0 && wbeats.size() >= awq[0].len) begin
        w.sa = sa_of(awq[0].addr);
        w.idx = host.index(awq[0].addr);
        for (int i = 0; i < awq[0].len; i++) w.data.push_back(wbeats.pop_front());
        w.due = cycle + 2 + $urandom % b_max;
        if (bq.size() > 0 && bq[$].due > w.due) w.due = bq[$].due;
        w.err = write_error.exists(w.sa) && write_error[w.sa];
        if (w.err) write_error[w.sa] = 0;
        w.err |= awq[0].err;
        w.kind = awq[0].kind;
        void'(awq.pop_front());
        bq.push_back(w);
      end
    endfunction

    function void step_b();
      wr_t w;
      bit [511:0] mut;
      if (b_busy && vif.m_axi_bready) begin
        b_busy = 0;
        w = bq.pop_front();
        pending_writes[w.sa]--;
        writes++;
        if (w.err) begin
          b_error_count[w.sa]++;
          gate[w.sa] = 1;
          b_err_cycle[w.sa] = cycle;
          if (aw_hold) aw_release_at = cycle + 8;
        end else if (w.kind == 0) begin
          lease_ok[w.sa]++;
        end
        if (!w.err) begin
          mut = {w.data[1], w.data[0]};
          model.state_write(w.sa, mut);
          for (int i = 0; i < w.data.size(); i++) host.beat[w.idx+i] = w.data[i];
        end
      end
      if (b_busy) return;
      vif.m_axi_bvalid <= 0;
      if (bq.size() > 0 && bq[0].due <= cycle && !b_hold) begin
        vif.m_axi_bvalid <= 1;
        vif.m_axi_bid <= 0;
        vif.m_axi_bresp <= bq[0].err ? write_error_resp : 2'b00;
        b_busy = 1;
      end
    endfunction
  endclass

endpackage
