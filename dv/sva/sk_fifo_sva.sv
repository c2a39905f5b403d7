// FIFO checker

module sk_fifo_sva #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] count
);

  // Check occupancy
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + CNT_W'($past(
      in_valid && in_ready
  )) - CNT_W'($past(
      out_valid && out_ready
  )));

  a_ready_flag :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != CNT_W'(DEPTH)));

  a_valid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  // Check handshake stability
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind sk_fifo sk_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_sk_fifo_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
