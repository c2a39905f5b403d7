// Register-file macro model

module sk_gls_regfile #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out
);

  // Every word starts unknown, as Icarus leaves an array
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // Write the masked bits. An unknown enable or address spoils what the
  // write could have reached.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= {WIDTH{1'bx}};
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) mem[word] = {WIDTH{1'bx}};
    end
  end

  // Read into the output register. An idle cycle, and a read of the word
  // written in the same cycle, leave the output undefined.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx &&
        !(wen_in !== 1'b0 && (^waddr_in === 1'bx || waddr_in == raddr_in))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
