// Register-file FIFO checker

module sk_gcm_rfifo_sva #(
    parameter int WIDTH = 256,
    parameter int DEPTH = 32,
    parameter int CNT_W = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] ram_count,
    input logic             read_q,
    input logic [      1:0] head_count,
    input logic [CNT_W-1:0] count
);

  // Occupancy
  a_ram_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ram_count) <= DEPTH);

  a_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(head_count) + int'(read_q) <= 2);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + CNT_W'($past(
      in_valid && in_ready
  )) - CNT_W'($past(
      out_valid && out_ready
  )));

  // Reads only from written words
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> $past(ram_count) != '0);

  // Head held under backpressure
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind sk_gcm_rfifo sk_gcm_rfifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_sk_gcm_rfifo_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .ram_count (ram_count),
    .read_q    (read_q),
    .head_count(head_count),
    .count     (count)
);
