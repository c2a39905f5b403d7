// SA cache command cover points

module sk_sac_cmd_cov (
    input logic clk,
    input logic rst_n,

    input logic        evt_cmd_valid,
    input logic        sac_cmd_ready,
    input logic [ 3:0] evt_cmd_op,
    input logic        sac_cmd_done,
    input logic [11:0] cmd_sa,
    input logic        cmd_line_valid,
    input logic        cmd_tag_ok,
    input logic        cmd_line_unused,
    input logic [ 8:0] cmd_line_pcnt,
    input logic        mem_wd_valid,
    input logic        mem_wd_err
);

  // Track the running command
  logic       running;
  logic [3:0] op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      op      <= 4'd0;
    end else if (evt_cmd_valid && sac_cmd_ready) begin
      running <= 1'b1;
      op      <= evt_cmd_op;
    end else if (sac_cmd_done) begin
      running <= 1'b0;
    end
  end

  logic cached;
  logic busy;
  logic parked;

  assign cached = running & cmd_line_valid & cmd_tag_ok;
  assign busy   = cached & ~cmd_line_unused;
  assign parked = cached & (cmd_line_pcnt != 9'd0);

  // Catch commands that meet packets of their own SA
  c_inval_drain :
  cover property (@(posedge clk) disable iff (!rst_n) busy && op == 4'd3);
  c_inval_parked :
  cover property (@(posedge clk) disable iff (!rst_n) parked && op == 4'd3);
  c_uninstall_drain :
  cover property (@(posedge clk) disable iff (!rst_n) busy && op == 4'd2);
  c_install_parked :
  cover property (@(posedge clk) disable iff (!rst_n) parked && op == 4'd1);
  c_flush_busy :
  cover property (@(posedge clk) disable iff (!rst_n) busy && op == 4'd4);
  c_cmd_wb_error :
  cover property (@(posedge clk) disable iff (!rst_n) running && mem_wd_valid && mem_wd_err);

endmodule

bind sk_sac_cmd sk_sac_cmd_cov u_sk_sac_cmd_cov (.*);
