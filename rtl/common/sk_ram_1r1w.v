// One-read one-write RAM wrapper

module sk_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
`ifdef SK_SYNTH_MACROS
    output wire [ WIDTH-1:0] rd_data
`else
    output reg  [ WIDTH-1:0] rd_data
`endif
);

`ifdef SK_SYNTH_MACROS

  // Map onto PDK register files in synthesis
  sk_ram_macro_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_macro (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

`else

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Write the word
  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // Read, returning old data on a same-address collision
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

`endif

endmodule
