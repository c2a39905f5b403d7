// Inner packets and their generator

class sk_packet;
  byte unsigned data[$];
  int sa;
  int ordinal;
  string kind;
  longint unsigned in_cycle;
  longint unsigned accept_cycle;

  // tkeep per beat, replacing the contiguous bytes of data when not empty
  bit [31:0] keep[$];

  function int len();
    return data.size();
  endfunction

  function int beats();
    return (data.size() + 31) / 32;
  endfunction

  // Bytes received as a record counts them: 32 per beat before the last
  function int received();
    if (keep.size() == 0) return data.size();
    return 32 * (beats() - 1) + $countones(keep[beats()-1]);
  endfunction
endclass

class sk_pkt_gen;
  bit [15:0] ident;
  bit l4_clean;

  // Protocols that are not IPv6 extension headers
  byte unsigned protos[$] = '{8'd6, 8'd17, 8'd1, 8'd47, 8'd132, 8'd58, 8'd4, 8'd41, 8'd2};
  byte unsigned ext_headers[$] = '{
      8'd0,
      8'd43,
      8'd44,
      8'd51,
      8'd60,
      8'd135,
      8'd139,
      8'd140,
      8'd253,
      8'd254
  };
  byte unsigned bad_versions[$] = '{8'd0, 8'd1, 8'd2, 8'd3, 8'd5, 8'd7, 8'd8, 8'd15};

  // Outputs checked by a packet parser get only well-formed TCP or UDP inside
  function byte unsigned random_proto();
    if (l4_clean) return sk_chance(50) ? 8'd6 : 8'd17;
    return protos[$urandom_range(protos.size()-1, 0)];
  endfunction

  // Draw a length, mostly small, with a tail up to the maximum
  function int random_len(int min_len, int max_len);
    int pick;
    int len;
    pick = $urandom_range(99, 0);
    if (pick < 35) len = sk_between(min_len, 128);
    else if (pick < 65) len = sk_between(129, 1400);
    else if (pick < 90) len = sk_between(1400, 1500);
    else len = sk_between(1501, 9216);
    if (len < min_len) len = min_len;
    if (len > max_len) len = max_len;
    return len;
  endfunction

  function sk_packet blank(int len, string kind);
    sk_packet p = new();
    p.kind = kind;
    for (int i = 0; i < len; i++) p.data.push_back(8'($urandom));
    return p;
  endfunction

  function void ipv4_csum(sk_packet p, int hlen);
    bit [15:0] c;
    p.data[10] = 0;
    p.data[11] = 0;
    c = ~sk_csum(p.data, 0, hlen, 0);
    p.data[10] = c[15:8];
    p.data[11] = c[7:0];
  endfunction

  // Give UDP and TCP payloads a plausible header
  function void add_l4(sk_packet p, int off, byte unsigned proto);
    int rest;
    rest = p.data.size() - off;
    if (proto == 17 && rest >= 8) begin
      p.data[off+4] = 8'(rest >> 8);
      p.data[off+5] = 8'(rest);
      p.data[off+6] = 0;
      p.data[off+7] = 0;
    end else if (proto == 6 && rest >= 20) begin
      p.data[off+12] = 8'h50;
    end
  endfunction

  function sk_packet ipv4(int len, byte unsigned proto, byte unsigned tos, byte unsigned ttl);
    sk_packet p = blank(len, "ipv4");
    p.data[0] = 8'h45;
    p.data[1] = tos;
    p.data[2] = 8'(len >> 8);
    p.data[3] = 8'(len);
    p.data[4] = ident[15:8];
    p.data[5] = ident[7:0];
    ident++;
    p.data[6] = sk_chance(50) ? 8'h40 : 8'h00;
    p.data[7] = 8'h00;
    p.data[8] = ttl;
    p.data[9] = proto;
    add_l4(p, 20, proto);
    ipv4_csum(p, 20);
    return p;
  endfunction

  function sk_packet ipv6(int len, byte unsigned next_hdr, byte unsigned tclass, int flow,
                          byte unsigned hop_limit);
    sk_packet p = blank(len, "ipv6");
    p.data[0] = 8'h60 | (tclass >> 4);
    p.data[1] = 8'((tclass << 4) | ((flow >> 16) & 15));
    p.data[2] = 8'(flow >> 8);
    p.data[3] = 8'(flow);
    p.data[4] = 8'((len - 40) >> 8);
    p.data[5] = 8'(len - 40);
    p.data[6] = next_hdr;
    p.data[7] = hop_limit;
    add_l4(p, 40, next_hdr);
    return p;
  endfunction

  // Valid packet of either version
  function sk_packet valid(bit v6, int len);
    if (l4_clean && len < (v6 ? 60 : 40)) len = v6 ? 60 : 40;
    if (v6) begin
      if (len < 40) len = 40;
      return ipv6(len, random_proto(), 8'($urandom), $urandom_range(20'hfffff, 0), 8'($urandom));
    end
    if (len < 20) len = 20;
    return ipv4(len, random_proto(), 8'($urandom), 8'($urandom_range(255, 1)));
  endfunction

  function sk_packet random_valid(int max_len = 9216);
    bit v6;
    v6 = sk_chance(50);
    return valid(v6, random_len(v6 ? 40 : 20, max_len));
  endfunction

  // Exceptions
  function sk_packet fragment(int len);
    sk_packet p = ipv4(len < 28 ? 28 : len, random_proto(), 8'($urandom), 64);
    bit [12:0] offset;
    case ($urandom_range(
        2, 0
    ))
      0: begin
        p.data[6] = 8'h20;
        p.data[7] = 0;
      end
      1: begin
        offset = 13'($urandom_range(8191, 1));
        p.data[6] = {3'b000, offset[12:8]};
        p.data[7] = offset[7:0];
      end
      default: begin
        offset = 13'($urandom_range(8191, 1));
        p.data[6] = {3'b001, offset[12:8]};
        p.data[7] = offset[7:0];
      end
    endcase
    ipv4_csum(p, 20);
    p.kind = "fragment";
    return p;
  endfunction

  function sk_packet options(int len);
    int ihl;
    sk_packet p;
    ihl = sk_between(6, 15);
    if (len < ihl * 4) len = ihl * 4;
    p = ipv4(len, random_proto(), 8'($urandom), 64);
    p.data[0] = 8'(8'h40 | ihl);
    for (int i = 20; i < ihl * 4; i++) p.data[i] = 8'h01;
    p.data[ihl*4-1] = 8'h00;
    ipv4_csum(p, ihl * 4);
    p.kind = "options";
    return p;
  endfunction

  function sk_packet ext_header(int len);
    sk_packet p = ipv6(len < 48 ? 48 : len, 8'd17, 8'($urandom), 0, 64);
    p.data[6] = ext_headers[$urandom_range(ext_headers.size()-1, 0)];
    p.data[40] = 8'd17;
    p.data[41] = 8'd0;
    p.kind = "ext_header";
    return p;
  endfunction

  // Malformed packets, every one of them reason 0x01
  function sk_packet malformed();
    sk_packet p;
    int len;
    case ($urandom_range(
        6, 0
    ))
      0: begin
        p = ipv4(sk_between(20, 600), 8'd17, 0, 64);
        p.data[0] = {4'(bad_versions[$urandom_range(bad_versions.size()-1, 0)]), 4'h5};
        p.kind = "bad_version";
      end
      1: begin
        p = ipv4(sk_between(20, 600), 8'd17, 0, 64);
        p.data[0] = 8'(8'h40 | $urandom_range(4, 0));
        p.kind = "short_ihl";
      end
      2: begin
        len = sk_between(20, 1500);
        p = ipv4(len, 8'd6, 0, 64);
        len = len +
            (sk_chance(50) ? sk_between(1, 40) : -sk_between(1, len - 20 > 0 ? len - 20 : 1));
        if (len == p.data.size()) len++;
        p.data[2] = 8'(len >> 8);
        p.data[3] = 8'(len);
        ipv4_csum(p, 20);
        p.kind = "v4_length";
      end
      3: begin
        len = sk_between(40, 1500);
        p   = ipv6(len, 8'd17, 0, 0, 64);
        len = len - 40 + (sk_chance(50) ? sk_between(1, 40) : -sk_between(1, 8));
        if (len < 0) len = 1000;
        p.data[4] = 8'(len >> 8);
        p.data[5] = 8'(len);
        p.kind = "v6_length";
      end
      4: begin
        len = sk_between(1, 19);
        p = blank(len, "short_v4");
        p.data[0] = 8'h45;
        if (len >= 4) begin
          p.data[2] = 0;
          p.data[3] = 8'(len);
        end
      end
      5: begin
        len = sk_between(1, 39);
        p = blank(len, "short_v6");
        p.data[0] = 8'h60;
        if (len >= 6) begin
          p.data[4] = 0;
          p.data[5] = 0;
        end
      end
      default: begin
        p = ipv6(sk_between(40, 600), 8'd17, 0, 0, 64);
        p.data[0] = 8'h70 | (p.data[0] & 8'h0f);
        p.kind = "bad_version";
      end
    endcase
    return p;
  endfunction

  function sk_packet oversize();
    sk_packet p = valid(sk_chance(50), sk_between(9217, 10240));
    p.kind = "oversize";
    return p;
  endfunction

  // Break the tkeep rule on one beat of a packet that is otherwise valid
  function void break_keep(sk_packet p, int kind);
    int last;
    int beat;
    int count;
    bit [31:0] mask;
    last = p.beats() - 1;
    p.keep.delete();
    for (int b = 0; b <= last; b++) begin
      count = (b < last) ? 32 : p.len() - 32 * last;
      p.keep.push_back((count == 32) ? 32'hffff_ffff : ((32'd1 << count) - 1));
    end
    if (kind == 1 && last == 0) kind = 0;
    case (kind)
      0: begin
        // Hole in the last beat, or its bytes not starting at byte 0
        count = p.len() - 32 * last;
        mask  = p.keep[last];
        if (count >= 3 && sk_chance(70)) mask[sk_between(1, count-2)] = 1'b0;
        else mask = mask << sk_between(1, count < 32 ? 32 - count : 1);
        if (mask == 0) mask = 32'h0000_0002;
        p.keep[last] = mask;
        p.kind = "tkeep_gap";
      end
      1: begin
        // A beat before the last not full, possibly empty
        beat = sk_between(0, last - 1);
        count = sk_between(0, 31);
        p.keep[beat] = (32'd1 << count) - 1;
        if (sk_chance(30)) p.keep[beat][sk_between(count, 31)] = 1'b1;
        if (p.keep[beat] == 32'hffff_ffff) p.keep[beat] = 32'h7fff_ffff;
        p.kind = "tkeep_short";
      end
      default: begin
        p.keep[last] = 0;
        p.kind = "tkeep_zero";
      end
    endcase
  endfunction

  function sk_packet tkeep_violation(int kind, int len);
    sk_packet p = valid(sk_chance(50), len);
    break_keep(p, kind);
    return p;
  endfunction

  // One packet of any exception or drop class found by the parser
  function sk_packet parser_case();
    case ($urandom_range(
        4, 0
    ))
      0: return fragment(random_len(28, 3000));
      1: return options(random_len(24, 3000));
      2: return ext_header(random_len(48, 3000));
      3: return malformed();
      default: return oversize();
    endcase
  endfunction
endclass
