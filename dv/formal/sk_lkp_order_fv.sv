// SA table order and command proof harness

module sk_lkp_order_fv (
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
    input logic        pick
);

  `include "sk_defs.vh"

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

  // Remember the running command
  wire         cmd_take = evt_cmd_valid & lkp_cmd_ready;
  logic        cmd_busy;
  logic [ 3:0] cmd_op;
  logic [ 7:0] cmd_tag;
  logic [11:0] cmd_sa;
  logic [ 3:0] cmd_age;

  always @(posedge clk) begin
    if (!rst_n) cmd_age <= '0;
    else cmd_age <= (cmd_busy && !lkp_cmd_done) ? cmd_age + 1'b1 : 4'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy <= 1'b0;
    end else if (cmd_take) begin
      cmd_busy <= 1'b1;
      cmd_op   <= evt_cmd_op;
      cmd_tag  <= evt_cmd_tag;
      cmd_sa   <= evt_cmd_sa;
    end else if (lkp_cmd_done) begin
      cmd_busy <= 1'b0;
    end
  end

  // Follow one descriptor through the block
  wire        dsc_take = frm_dsc_valid & lkp_dsc_ready;
  wire        dsc_out = lkp_dsc_valid & sac_dsc_ready;
  logic [3:0] held;
  logic       follow_in;
  logic       follow_out;
  logic [3:0] follow_ahead;
  logic [7:0] follow_handle;

  wire        follow_take = dsc_take & pick & ~follow_in & ~follow_out;
  wire        follow_pop = dsc_out & follow_in & (follow_ahead == '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      held       <= '0;
      follow_in  <= 1'b0;
      follow_out <= 1'b0;
    end else begin
      held <= held + 4'(dsc_take) - 4'(dsc_out);
      if (follow_take) begin
        follow_in     <= 1'b1;
        follow_ahead  <= held - 4'(dsc_out);
        follow_handle <= frm_dsc_handle;
      end else if (follow_pop) begin
        follow_in  <= 1'b0;
        follow_out <= 1'b1;
      end else if (follow_in && dsc_out) begin
        follow_ahead <= follow_ahead - 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      // Finish every command within eight cycles of its take
      assert (cmd_age < 4'd8);

      // Report each command once, with its own fields
      if (lkp_cmd_done) begin
        assert (cmd_busy);
        assert (lkp_cmd_done_op == cmd_op);
        assert (lkp_cmd_done_tag == cmd_tag);
        assert (lkp_cmd_done_sa == cmd_sa);
      end

      // Keep every descriptor, in order
      assert (held <= 4'd6);
      if (follow_in) assert (follow_ahead < held);
      if (follow_pop) assert (lkp_dsc_handle == follow_handle);
    end
  end

endmodule
