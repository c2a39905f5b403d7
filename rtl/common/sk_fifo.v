// Flop FIFO

module sk_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter CNT_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output reg  [CNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH[CNT_W-1:0];

  reg  [WIDTH-1:0] mem    [0:DEPTH-1];
  reg  [PTR_W-1:0] wr_ptr;
  reg  [PTR_W-1:0] rd_ptr;

  wire             push;
  wire             pop;

  assign in_ready  = (count != FULL_COUNT);
  assign out_valid = (count != {CNT_W{1'b0}});
  assign out_data  = mem[rd_ptr];

  assign push      = in_valid & in_ready;
  assign pop       = out_valid & out_ready;

  // Store the pushed word
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= in_data;
    end
  end

  // Advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= (DEPTH > 1) ? wr_ptr + 1'b1 : {PTR_W{1'b0}};
      end
      if (pop) begin
        rd_ptr <= (DEPTH > 1) ? rd_ptr + 1'b1 : {PTR_W{1'b0}};
      end
      if (push & ~pop) begin
        count <= count + 1'b1;
      end else if (pop & ~push) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
