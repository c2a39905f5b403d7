// One-port RAM wrapper

module sk_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
`ifdef SK_SYNTH_MACROS
    output wire [ WIDTH-1:0] rdata
`else
    output reg  [ WIDTH-1:0] rdata
`endif
);

`ifdef SK_SYNTH_MACROS

  // Map onto PDK macros in synthesis
  sk_ram_macro_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_macro (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

`else

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Write, or read into the output register
  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

`endif

endmodule
