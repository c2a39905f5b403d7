// SA table contents proof harness

module sk_lkp_table_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        frm_dsc_valid,
    input logic [ 7:0] frm_dsc_handle,
    input logic [13:0] frm_dsc_len,
    input logic [11:0] frm_dsc_sa,
    input logic [15:0] frm_dsc_ord,
    input logic        frm_dsc_v6,
    input logic [ 6:0] frm_dsc_hlen,
    input logic [ 7:0] frm_dsc_proto,
    input logic [ 7:0] frm_dsc_tos,
    input logic [ 1:0] frm_dsc_kind,
    input logic [ 7:0] frm_dsc_rsn,
    input logic [31:0] frm_dsc_spi,
    input logic [ 7:0] frm_dsc_lai,
    input logic [31:0] frm_dsc_seq_lo,
    input logic [63:0] frm_dsc_iv,
    input logic        frm_dsc_udp,
    input logic [13:0] frm_dsc_text_len,
    input logic        sac_dsc_ready,
    input logic        evt_cmd_valid,
    input logic [ 3:0] evt_cmd_op,
    input logic [11:0] evt_cmd_sa,
    input logic [ 7:0] evt_cmd_tag,
    input logic [31:0] evt_cmd_arg,
    input logic [ 7:0] evt_cmd_lai,
    input logic [39:0] watch,
    input logic [ 9:0] probe_set,
    input logic [ 1:0] probe_first,
    input logic [ 1:0] probe_second
);

  `include "sk_defs.vh"

  localparam int KEY_W = SK_LKP_KEY_W;
  localparam int WAY_W = SK_LKP_KEY_W + SK_SA_W;
  localparam int WAYS = SK_LKP_WAYS;
  localparam int SET_W = SK_LKP_SET_W;
  localparam int DSC_W = SK_SA_W + 2 + SK_RSN_W + SK_HANDLE_W + 2 * SK_LEN_W + SK_ORD_W + 1 + 7 + 8 + 8
                         + 32 + 64 + 1;

  localparam logic [1:0] CMD_IDLE = 2'd0;
  localparam logic [1:0] CMD_READ = 2'd1;
  localparam logic [1:0] CMD_CHECK = 2'd2;
  localparam logic [1:0] CMD_APPLY = 2'd3;

  wire        lkp_dsc_ready;
  wire        lkp_dsc_valid;
  wire [ 7:0] lkp_dsc_handle;
  wire [13:0] lkp_dsc_len;
  wire [11:0] lkp_dsc_sa;
  wire [15:0] lkp_dsc_ord;
  wire        lkp_dsc_v6;
  wire [ 6:0] lkp_dsc_hlen;
  wire [ 7:0] lkp_dsc_proto;
  wire [ 7:0] lkp_dsc_tos;
  wire [ 1:0] lkp_dsc_kind;
  wire [ 7:0] lkp_dsc_rsn;
  wire [31:0] lkp_dsc_seq_lo;
  wire [63:0] lkp_dsc_iv;
  wire        lkp_dsc_udp;
  wire [13:0] lkp_dsc_text_len;
  wire        lkp_cmd_ready;
  wire        lkp_cmd_done;
  wire [ 7:0] lkp_cmd_done_tag;
  wire [ 7:0] lkp_cmd_done_status;
  wire [ 3:0] lkp_cmd_done_op;
  wire [11:0] lkp_cmd_done_sa;

  sk_lkp u_lkp (
      .clk                (clk),
      .rst_n              (rst_n),
      .frm_dsc_valid      (frm_dsc_valid),
      .lkp_dsc_ready      (lkp_dsc_ready),
      .frm_dsc_handle     (frm_dsc_handle),
      .frm_dsc_len        (frm_dsc_len),
      .frm_dsc_sa         (frm_dsc_sa),
      .frm_dsc_ord        (frm_dsc_ord),
      .frm_dsc_v6         (frm_dsc_v6),
      .frm_dsc_hlen       (frm_dsc_hlen),
      .frm_dsc_proto      (frm_dsc_proto),
      .frm_dsc_tos        (frm_dsc_tos),
      .frm_dsc_kind       (frm_dsc_kind),
      .frm_dsc_rsn        (frm_dsc_rsn),
      .frm_dsc_spi        (frm_dsc_spi),
      .frm_dsc_lai        (frm_dsc_lai),
      .frm_dsc_seq_lo     (frm_dsc_seq_lo),
      .frm_dsc_iv         (frm_dsc_iv),
      .frm_dsc_udp        (frm_dsc_udp),
      .frm_dsc_text_len   (frm_dsc_text_len),
      .lkp_dsc_valid      (lkp_dsc_valid),
      .sac_dsc_ready      (sac_dsc_ready),
      .lkp_dsc_handle     (lkp_dsc_handle),
      .lkp_dsc_len        (lkp_dsc_len),
      .lkp_dsc_sa         (lkp_dsc_sa),
      .lkp_dsc_ord        (lkp_dsc_ord),
      .lkp_dsc_v6         (lkp_dsc_v6),
      .lkp_dsc_hlen       (lkp_dsc_hlen),
      .lkp_dsc_proto      (lkp_dsc_proto),
      .lkp_dsc_tos        (lkp_dsc_tos),
      .lkp_dsc_kind       (lkp_dsc_kind),
      .lkp_dsc_rsn        (lkp_dsc_rsn),
      .lkp_dsc_seq_lo     (lkp_dsc_seq_lo),
      .lkp_dsc_iv         (lkp_dsc_iv),
      .lkp_dsc_udp        (lkp_dsc_udp),
      .lkp_dsc_text_len   (lkp_dsc_text_len),
      .evt_cmd_valid      (evt_cmd_valid),
      .lkp_cmd_ready      (lkp_cmd_ready),
      .evt_cmd_op         (evt_cmd_op),
      .evt_cmd_sa         (evt_cmd_sa),
      .evt_cmd_tag        (evt_cmd_tag),
      .evt_cmd_arg        (evt_cmd_arg),
      .evt_cmd_lai        (evt_cmd_lai),
      .lkp_cmd_done       (lkp_cmd_done),
      .lkp_cmd_done_tag   (lkp_cmd_done_tag),
      .lkp_cmd_done_status(lkp_cmd_done_status),
      .lkp_cmd_done_op    (lkp_cmd_done_op),
      .lkp_cmd_done_sa    (lkp_cmd_done_sa)
  );

  // Start in reset and stay out of it
  logic started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Hold one watched key, one set and two ways of that set
  logic [53:0] picks_q;
  wire  [53:0] picks = {watch, probe_set, probe_first, probe_second};

  always @(posedge clk) picks_q <= picks;

  always @(*) begin
    if (started) assume (picks == picks_q);
    assume (probe_first != probe_second);
  end

  function automatic logic [SET_W-1:0] set_of(input logic [KEY_W-1:0] key);
    logic [9:0] fold;
    fold = key[17:8] ^ key[27:18] ^ key[37:28] ^ {key[39:38], key[7:0]};
    return fold[SET_W-1:0];
  endfunction

  wire [SET_W-1:0] watch_set = set_of(watch);

  // Read the table as it stands in this cycle
  function automatic logic [WAY_W*WAYS-1:0] row(input logic [SET_W-1:0] set);
    return u_lkp.u_table.mem[set];
  endfunction

  function automatic logic [WAYS-1:0] row_valid(input logic [SET_W-1:0] set);
    return u_lkp.valid_bits[set*WAYS+:WAYS];
  endfunction

  function automatic logic [KEY_W-1:0] key_at(input logic [WAY_W*WAYS-1:0] words, input int way);
    return words[way*WAY_W+:KEY_W];
  endfunction

  function automatic logic [SK_SA_W-1:0] sa_at(input logic [WAY_W*WAYS-1:0] words, input int way);
    return words[way*WAY_W+KEY_W+:SK_SA_W];
  endfunction

  // Keep the watched key's entry as the command results say. The effective
  // value includes a result reported in this cycle, because the table
  // changes one cycle ahead of the report.
  wire  cmd_take = evt_cmd_valid & lkp_cmd_ready;
  logic cmd_busy;

  always @(posedge clk) begin
    if (!rst_n) cmd_busy <= 1'b0;
    else if (cmd_take) cmd_busy <= 1'b1;
    else if (lkp_cmd_done) cmd_busy <= 1'b0;
  end

  wire done_watch = lkp_cmd_done & (u_lkp.cmd_key == watch) & (lkp_cmd_done_status == SK_CST_OK);
  wire done_insert = done_watch & (lkp_cmd_done_op == SK_CMD_LKP_INSERT);
  wire done_delete = done_watch & (lkp_cmd_done_op == SK_CMD_LKP_DELETE);
  logic present;
  logic [SK_SA_W-1:0] present_sa;
  wire present_now = done_insert | (present & ~done_delete);
  wire [SK_SA_W-1:0] present_sa_now = done_insert ? lkp_cmd_done_sa : present_sa;

  always @(posedge clk) begin
    if (!rst_n) begin
      present <= 1'b0;
    end else begin
      present    <= present_now;
      present_sa <= present_sa_now;
    end
  end

  // Find the watched key in its set
  wire [WAY_W*WAYS-1:0] watch_row = row(watch_set);
  wire [WAYS-1:0] watch_valid = row_valid(watch_set);
  logic [WAYS-1:0] watch_way;
  logic watch_held;
  logic [SK_SA_W-1:0] watch_sa;

  always @(*) begin
    watch_held = 1'b0;
    watch_sa   = '0;
    for (int way = 0; way < WAYS; way++) begin
      watch_way[way] = watch_valid[way] & (key_at(watch_row, way) == watch);
      if (watch_way[way]) begin
        watch_held = 1'b1;
        watch_sa   = sa_at(watch_row, way);
      end
    end
  end

  // Predict the lookup of the watched key from the read cycle
  wire                look_read = u_lkp.valid_s1 & u_lkp.look_s1;
  logic               look_watch;
  logic               look_hit;
  logic [SK_SA_W-1:0] look_sa;

  always @(posedge clk) begin
    look_watch <= look_read & (u_lkp.key_s1 == watch);
    look_hit   <= present_now;
    look_sa    <= present_sa_now;
  end

  // Split the lookup result off the descriptor word
  wire [SK_SA_W-1:0] look_result_sa = u_lkp.dsc_out_s2[DSC_W-1-:SK_SA_W];
  wire [1:0] look_kind = u_lkp.dsc_out_s2[DSC_W-SK_SA_W-1-:2];
  wire [SK_RSN_W-1:0] look_rsn = u_lkp.dsc_out_s2[DSC_W-SK_SA_W-3-:SK_RSN_W];

  // Command state of the block
  wire [1:0] cmd_state = u_lkp.cmd_state;
  wire [KEY_W-1:0] cmd_key = u_lkp.cmd_key;
  wire [SET_W-1:0] cmd_set = u_lkp.cmd_set;
  wire cmd_insert = (u_lkp.cmd_op == SK_CMD_LKP_INSERT);
  wire cmd_known = cmd_insert | (u_lkp.cmd_op == SK_CMD_LKP_DELETE);
  wire [WAY_W*WAYS-1:0] cmd_table_row = row(cmd_set);
  wire [WAYS-1:0] cmd_table_valid = row_valid(cmd_set);
  logic [WAYS-1:0] cmd_match;

  always @(*) begin
    for (int way = 0; way < WAYS; way++) begin
      cmd_match[way] = cmd_table_valid[way] & (key_at(cmd_table_row, way) == cmd_key);
    end
  end

  wire [WAY_W*WAYS-1:0] probe_row = row(probe_set);
  wire [WAYS-1:0] probe_valid = row_valid(probe_set);

  always @(*) begin
    if (rst_n) begin
      // Hold no key twice in one set
      if (probe_valid[probe_first] && probe_valid[probe_second])
        assert (key_at(probe_row, probe_first) != key_at(probe_row, probe_second));

      // Hold the watched key exactly when the last result says so
      assert ($countones(watch_way) <= 1);
      assert (watch_held == present_now);
      if (watch_held) assert (watch_sa == present_sa_now);

      // Report insert and delete of the watched key as the table stood
      if (lkp_cmd_done && u_lkp.cmd_key == watch) begin
        if (lkp_cmd_done_op == SK_CMD_LKP_INSERT) begin
          if (lkp_cmd_done_status == SK_CST_OK) assert (!present);
          if (lkp_cmd_done_status == SK_CST_EXISTS) assert (present);
          if (lkp_cmd_done_status == SK_CST_SET_FULL) assert (!present);
        end
        if (lkp_cmd_done_op == SK_CMD_LKP_DELETE) begin
          if (lkp_cmd_done_status == SK_CST_OK) assert (present);
          if (lkp_cmd_done_status == SK_CST_NOT_FOUND) assert (!present);
        end
      end

      // Answer a lookup of the watched key with the entry last written
      if (u_lkp.valid_s2 && look_watch) begin
        assert (look_kind == (look_hit ? SK_KIND_PROCESS : SK_KIND_DROP));
        if (look_hit)
          assert (look_result_sa == look_sa);
          else assert (look_rsn == SK_RSN_NO_SA);
      end
    end
  end

  // Strengthen the induction with the block's pipeline state
  always @(*) begin
    if (rst_n) begin
      assert (cmd_busy == ((cmd_state != CMD_IDLE) || lkp_cmd_done));
      if (cmd_state != CMD_IDLE || lkp_cmd_done) assert (cmd_set == set_of(cmd_key));
      if (cmd_state == CMD_READ || cmd_state == CMD_CHECK) assert (cmd_known);
      assert (!(u_lkp.cmd_read_s2 && u_lkp.valid_s2 && u_lkp.look_s2));
      assert (u_lkp.cmd_read_s2 == (cmd_state == CMD_CHECK));
      if (u_lkp.valid_s1) assert (u_lkp.set_s1 == set_of(u_lkp.key_s1));
      if (u_lkp.valid_s2) assert (look_watch == (u_lkp.look_s2 && u_lkp.key_s2 == watch));

      // Carry the row read for the command into the check
      if (cmd_state == CMD_CHECK) begin
        assert (u_lkp.row_rdata == cmd_table_row);
        assert (u_lkp.read_valid == cmd_table_valid);
      end

      // Carry the check result into the apply step
      if (cmd_state == CMD_APPLY && cmd_known) begin
        assert (u_lkp.cmd_row == cmd_table_row);
        assert (u_lkp.cmd_hit == (cmd_match != '0));
        assert (u_lkp.cmd_free == (cmd_table_valid != '1));
        if (!cmd_insert && u_lkp.cmd_hit) assert (cmd_match[u_lkp.cmd_way]);
        if (cmd_insert && !u_lkp.cmd_hit && u_lkp.cmd_free)
          assert (!cmd_table_valid[u_lkp.cmd_way]);
      end
      if (cmd_state == CMD_APPLY && !cmd_known) assert (!u_lkp.cmd_hit && !u_lkp.cmd_free);
    end
  end

endmodule
