// Testbench helpers

typedef byte unsigned sk_bytes_t[$];
typedef byte unsigned sk_ctx_img_t[512];

class sk_log;
  static int errors;
  static int shown;
  static int limit   = 40;

  static function void error(string msg);
    errors++;
    if (shown < limit) begin
      shown++;
      $display("[%0t] ERROR %s", $time, msg);
    end else if (shown == limit) begin
      shown++;
      $display("[%0t] ERROR further errors are counted but not printed", $time);
    end
  endfunction

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction
endclass

function automatic bit sk_chance(int pct);
  return $urandom_range(99, 0) < pct;
endfunction

function automatic int sk_between(int lo, int hi);
  return int'($urandom_range(hi, lo));
endfunction

// One's complement sum over bytes, folded to 16 bits
function automatic bit [15:0] sk_csum(ref sk_bytes_t b, input int first, input int count,
                                      input int unsigned start);
  int unsigned sum;
  sum = start;
  for (int i = 0; i < count; i += 2) begin
    sum += {b[first+i], (i + 1 < count) ? b[first+i+1] : 8'h00};
    if (sum[31]) sum = (sum & 32'hffff) + (sum >> 16);
  end
  while ((sum >> 16) != 0) sum = (sum & 32'hffff) + (sum >> 16);
  return sum[15:0];
endfunction

function automatic string sk_hex_bytes(ref sk_bytes_t b, input int first, input int count);
  string s;
  s = "";
  for (int i = first; i < first + count && i < b.size(); i++) s = {s, $sformatf("%02x", b[i])};
  return s;
endfunction
