// SA cache command checker

module sk_sac_cmd_sva #(
    parameter int FENCE_W = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        3:0] cmd_phase,
    input logic               cmd_fence_used,
    input logic               cmd_fenced,
    input logic [FENCE_W-1:0] job_gcm_cnt,
    input logic [FENCE_W-1:0] job_pool_cnt,
    input logic [FENCE_W-1:0] disp_gcm_cnt,
    input logic [FENCE_W-1:0] disp_pool_cnt,
    input logic               fence_idle,
    input logic [       11:0] cmd_sa,
    input logic [     4095:0] installed,
    input logic               cmd_installed
);

  localparam logic [3:0] CMD_IDLE = 4'd0;
  localparam logic [3:0] CMD_PROBE = 4'd1;
  localparam logic [3:0] CMD_DONE = 4'd8;

  // Check that every disposition belongs to a job taken earlier
  wire [FENCE_W-1:0] gcm_open = job_gcm_cnt - disp_gcm_cnt;
  wire [FENCE_W-1:0] pool_open = job_pool_cnt - disp_pool_cnt;

  a_gcm_disp_behind :
  assert property (@(posedge clk) disable iff (!rst_n) !gcm_open[FENCE_W-1]);

  a_pool_disp_behind :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_open[FENCE_W-1]);

  // Check that a fenced command completes only after its fence. An unknown op goes
  // straight from idle to done, and a probe miss with every job disposed of skips the fence.
  a_done_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_phase == CMD_DONE) && cmd_fence_used && ($past(cmd_phase) != CMD_IDLE) &&
      !(($past(cmd_phase) == CMD_PROBE) && $past(fence_idle)) |-> cmd_fenced);

  // Check the flop copy of the command's installed bit, which is stale only in the cycle
  // after a command is accepted
  a_cmd_installed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(($past(cmd_phase) == CMD_IDLE) && (cmd_phase != CMD_IDLE)) |->
      cmd_installed == installed[cmd_sa]);

endmodule

bind sk_sac_cmd sk_sac_cmd_sva #(
    .FENCE_W(FENCE_W)
) u_sk_sac_cmd_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .cmd_phase          (cmd_phase),
    .cmd_fence_used     (cmd_fence_used),
    .cmd_fenced         (cmd_fenced),
    .job_gcm_cnt        (job_gcm_cnt),
    .job_pool_cnt       (job_pool_cnt),
    .disp_gcm_cnt       (disp_gcm_cnt),
    .disp_pool_cnt      (disp_pool_cnt),
    .fence_idle         (fence_idle),
    .cmd_sa             (cmd_sa),
    .installed          (installed),
    .cmd_installed      (cmd_installed)
);
