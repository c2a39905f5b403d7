// SA table checker

module sk_lkp_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         frm_dsc_valid,
    input logic         lkp_dsc_ready,
    input logic         lkp_dsc_valid,
    input logic         sac_dsc_ready,
    input logic [194:0] out_data,
    input logic         evt_cmd_valid,
    input logic         lkp_cmd_ready,
    input logic         lkp_cmd_done,
    input logic         valid_s2,
    input logic         look_s2,
    input logic         out_in_ready,
    input logic         lkp_read,
    input logic         cmd_read,
    input logic         cmd_write,
    input logic         port_read,
    input logic         cmd_read_s2,
    input logic [  3:0] way_match
);

  wire dsc_take = frm_dsc_valid & lkp_dsc_ready;
  wire cmd_take = evt_cmd_valid & lkp_cmd_ready;

  // Track the command in flight
  localparam CMD_BOUND = 16;
  logic       cmd_busy;
  logic [4:0] cmd_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy <= 1'b0;
      cmd_age  <= '0;
    end else begin
      if (cmd_take) begin
        cmd_busy <= 1'b1;
        cmd_age  <= '0;
      end else if (lkp_cmd_done) begin
        cmd_busy <= 1'b0;
      end else if (cmd_busy) begin
        cmd_age <= cmd_age + 1'b1;
      end
    end
  end

  // Keep every ready and valid low in reset. The check starts one edge into
  // the reset, because a simulation that begins with rst_n low has had no
  // reset edge yet.
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n && in_reset |-> !lkp_dsc_ready && !lkp_cmd_ready && !lkp_dsc_valid && !lkp_cmd_done);

  // Take at most one descriptor every two cycles
  a_take_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_take |=> !lkp_dsc_ready);

  // Hold the output while stalled
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    lkp_dsc_valid && !sac_dsc_ready |=> lkp_dsc_valid && $stable(
      out_data
  ));

  // Never push into a full output FIFO
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 |-> out_in_ready);

  // Share the RAM port without collisions
  a_port_lookup_first :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_read |-> !cmd_read && !cmd_write);
  a_port_one_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd_read && cmd_write));

  // Use read data only in the cycle after its read
  a_lookup_data :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s2 && look_s2 |-> $past(
      port_read
  ) && !cmd_read_s2);
  a_command_data :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_read_s2 |-> $past(port_read));

  // Keep keys unique within a set
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s2 && look_s2) || cmd_read_s2 |-> $onehot0(
      way_match
  ));

  // Complete each command once and within the bound
  a_cmd_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> !cmd_busy);
  a_cmd_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_cmd_done |-> cmd_busy);
  a_cmd_progress :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_age < CMD_BOUND);

endmodule

bind sk_lkp sk_lkp_sva u_sk_lkp_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .frm_dsc_valid(frm_dsc_valid),
    .lkp_dsc_ready(lkp_dsc_ready),
    .lkp_dsc_valid(lkp_dsc_valid),
    .sac_dsc_ready(sac_dsc_ready),
    .out_data     (out_data),
    .evt_cmd_valid(evt_cmd_valid),
    .lkp_cmd_ready(lkp_cmd_ready),
    .lkp_cmd_done (lkp_cmd_done),
    .valid_s2     (valid_s2),
    .look_s2      (look_s2),
    .out_in_ready (out_in_ready),
    .lkp_read     (lkp_read),
    .cmd_read     (cmd_read),
    .cmd_write    (cmd_write),
    .port_read    (port_read),
    .cmd_read_s2  (cmd_read_s2),
    .way_match    (way_match)
);
