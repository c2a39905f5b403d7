// SA cache probe

// Include this file inside the testbench module, after the DUT instance. The ingress
// testbench defines SK_TB_INGRESS first. SK_TB_DUT names the DUT instance and defaults
// to tb_egress.dut or tb_ingress.dut.
// sk_probe_line(sa) gives the line that holds SA sa, or -1 when it is not cached.
// sk_probe_dirty, sk_probe_filling, sk_probe_replaying and sk_probe_refetching read a
// line's state. sk_probe_flip(line, ram, word, bit) inverts one bit of a 72-bit word
// of a context RAM row, where ram is one of the SK_PROBE_* codes below. Flip two bits
// of one word for an uncorrectable error. sk_probe_resume_cycles(sa) and
// sk_probe_fill_cycles(sa) return the last refetch resume time and the last ordinary
// fill latency of the SA in cycles, or -1 before the first one. sk_probe_fault_burst()
// returns the longest run of SA-fault events that sk_evt received on consecutive cycles
// since the last call.

`ifndef SK_TB_DUT
`ifdef SK_TB_INGRESS
`define SK_TB_DUT tb_ingress.dut
`else
`define SK_TB_DUT tb_egress.dut
`endif
`endif

localparam int SK_PROBE_KEY = 0;
localparam int SK_PROBE_HASH_KEY = 1;
localparam int SK_PROBE_PARAM = 2;
localparam int SK_PROBE_TEMPLATE = 3;
localparam int SK_PROBE_SEQ_STATE = 4;
localparam int SK_PROBE_WINDOW = 5;

localparam int SK_PROBE_ECC_W = 72;

// Find the line of an SA
function automatic int sk_probe_line(input int sa);
  for (int way = 0; way < 4; way++) begin
    int line = (sa % 64) * 4 + way;
    if (`SK_TB_DUT.u_sac.u_ctl.ln_valid[line] &&
        `SK_TB_DUT.u_sac.u_ctl.ln_tag[line] == 6'(sa / 64)) begin
      return line;
    end
  end
  return -1;
endfunction

// Line state
function automatic bit sk_probe_dirty(input int line);
  return `SK_TB_DUT.u_sac.u_ctl.ln_dirty[line];
endfunction

function automatic bit sk_probe_filling(input int line);
  return `SK_TB_DUT.u_sac.u_ctl.ln_state[line] == 2'd1 ||
      `SK_TB_DUT.u_sac.u_ctl.ln_state[line] == 2'd2;
endfunction

function automatic bit sk_probe_replaying(input int line);
  return `SK_TB_DUT.u_sac.u_ctl.ln_state[line] == 2'd3;
endfunction

function automatic bit sk_probe_refetching(input int line);
  return `SK_TB_DUT.u_sac.u_ctl.ln_rf[line];
endfunction

// Invert one bit of a stored word
function automatic void sk_probe_flip(input int line, input int ram, input int word,
                                      input int bit_index);
  int pos = word * SK_PROBE_ECC_W + bit_index;
  if (line < 0 || line > 255 || bit_index < 0 || bit_index >= SK_PROBE_ECC_W || word < 0) begin
    $fatal(1, "sk_probe_flip: line %0d word %0d bit %0d out of range", line, word, bit_index);
  end
  case (ram)
    SK_PROBE_KEY: begin
      if (word >= 30) $fatal(1, "sk_probe_flip: key word %0d out of range", word);
      `SK_TB_DUT.u_sac.u_ctl.u_dispatch.u_key_ram.mem[line][pos] ^= 1'b1;
    end
    SK_PROBE_HASH_KEY: begin
      if (word >= 8) $fatal(1, "sk_probe_flip: hash-key word %0d out of range", word);
      `SK_TB_DUT.u_sac.u_ctl.u_dispatch.u_hk_ram.mem[line][pos] ^= 1'b1;
    end
    SK_PROBE_PARAM: begin
      if (word >= 6) $fatal(1, "sk_probe_flip: parameter word %0d out of range", word);
      `SK_TB_DUT.u_sac.u_ctl.u_dispatch.u_prm_ram.mem[line][pos] ^= 1'b1;
    end
    SK_PROBE_TEMPLATE: begin
      if (word >= 8) $fatal(1, "sk_probe_flip: template word %0d out of range", word);
      `SK_TB_DUT.u_sac.u_ctl.u_dispatch.u_tpl_ram.mem[line][pos] ^= 1'b1;
    end
`ifdef SK_TB_INGRESS
    SK_PROBE_SEQ_STATE: begin
      if (pos >= $bits(`SK_TB_DUT.u_sac.g_seq_ing.u_seq.u_state_ram.mem[0])) begin
        $fatal(1, "sk_probe_flip: state word %0d out of range", word);
      end
      `SK_TB_DUT.u_sac.g_seq_ing.u_seq.u_state_ram.mem[line][pos] ^= 1'b1;
    end
    SK_PROBE_WINDOW: begin
      if (pos >= $bits(`SK_TB_DUT.u_sac.g_seq_ing.u_seq.u_win_ram.mem[0])) begin
        $fatal(1, "sk_probe_flip: window word %0d out of range", word);
      end
      `SK_TB_DUT.u_sac.g_seq_ing.u_seq.u_win_ram.mem[line][pos] ^= 1'b1;
    end
`else
    SK_PROBE_SEQ_STATE: begin
      if (pos >= $bits(`SK_TB_DUT.u_sac.g_seq_eg.u_seq.u_state_ram.mem[0])) begin
        $fatal(1, "sk_probe_flip: state word %0d out of range", word);
      end
      `SK_TB_DUT.u_sac.g_seq_eg.u_seq.u_state_ram.mem[line][pos] ^= 1'b1;
    end
`endif
    default: $fatal(1, "sk_probe_flip: no RAM %0d in this build", ram);
  endcase
endfunction

// Resume and fill times
longint sk_probe_cycle = 0;
longint sk_probe_rf_at[int];
longint sk_probe_fill_at[int];
int sk_probe_resume[int];
int sk_probe_fill[int];
int sk_probe_refetches = 0;
int sk_probe_fault_run = 0;
int sk_probe_fault_run_max = 0;

always @(posedge `SK_TB_DUT.clk) begin
  int sa;
  sk_probe_cycle <= sk_probe_cycle + 1;

  // Start a refetch measurement, which its own read does not restart
  if (`SK_TB_DUT.u_sac.mon_rf_start) begin
    sa = int'(`SK_TB_DUT.u_sac.mon_rf_sa);
    sk_probe_rf_at[sa] = sk_probe_cycle;
    sk_probe_refetches++;
  end
  if (`SK_TB_DUT.u_sac.mon_fill_issue) begin
    sa = int'(`SK_TB_DUT.u_sac.mon_fill_sa);
    if (!sk_probe_rf_at.exists(sa)) sk_probe_fill_at[sa] = sk_probe_cycle;
  end

  // Time runs of back-to-back SA-fault events
  if (`SK_TB_DUT.sac_evt_valid) begin
    sk_probe_fault_run++;
    if (sk_probe_fault_run > sk_probe_fault_run_max) sk_probe_fault_run_max = sk_probe_fault_run;
  end else begin
    sk_probe_fault_run = 0;
  end

  // Stop at the first verdict of the SA
  if (`SK_TB_DUT.u_sac.mon_dsp_valid) begin
    sa = int'(`SK_TB_DUT.u_sac.mon_dsp_sa);
    if (sk_probe_rf_at.exists(sa) && `SK_TB_DUT.u_sac.mon_dsp_replay) begin
      sk_probe_resume[sa] = int'(sk_probe_cycle - sk_probe_rf_at[sa]);
      sk_probe_rf_at.delete(sa);
    end else if (sk_probe_fill_at.exists(sa)) begin
      sk_probe_fill[sa] = int'(sk_probe_cycle - sk_probe_fill_at[sa]);
      sk_probe_fill_at.delete(sa);
    end
  end
end

function automatic int sk_probe_resume_cycles(input int sa);
  return sk_probe_resume.exists(sa) ? sk_probe_resume[sa] : -1;
endfunction

function automatic int sk_probe_fill_cycles(input int sa);
  return sk_probe_fill.exists(sa) ? sk_probe_fill[sa] : -1;
endfunction

function automatic int sk_probe_fault_burst();
  int longest = sk_probe_fault_run_max;
  sk_probe_fault_run_max = 0;
  return longest;
endfunction
