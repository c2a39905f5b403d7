// One-port macro model

module sk_gls_sram #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  // Every word starts unknown, as Icarus leaves an array
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // Spoil the addressed word, or every word when the address is unknown
  task spoil;
    begin
      if (^addr_in === 1'bx) begin
        for (word = 0; word < DEPTH; word = word + 1) mem[word] = {WIDTH{1'bx}};
      end else begin
        mem[addr_in] = {WIDTH{1'bx}};
      end
    end
  endtask

  // Write, or read into the output register. The output is undefined after
  // a write or an idle cycle, as the RTL model of the wrapper has it.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= (^addr_in === 1'bx) ? {WIDTH{1'bx}} : mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end

    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
        mem[addr_in] <= wd_in;
      end else begin
        spoil;
      end
    end
  end

endmodule
