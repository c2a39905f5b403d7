// One-port macro cell

module sk_ram_macro_sp_cell #(
    parameter TILE_D = 256,
    parameter TILE_W = 256,
    parameter TILE_A = 8
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [TILE_A-1:0] addr,
    input  wire [TILE_W-1:0] wdata,
    output wire [TILE_W-1:0] rdata
);

  // Pick the macro for this shape
  generate
    if (TILE_D == 256 && TILE_W == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (TILE_D == 256 && TILE_W == 128) begin : g_256x128
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (TILE_D == 256 && TILE_W == 64) begin : g_256x64
      fakeram_256x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (TILE_D == 256 && TILE_W == 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (TILE_D == 128 && TILE_W == 64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (TILE_D == 64 && TILE_W == 256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_no_macro
      // Stop elaboration on a shape the PDK does not offer
      sk_ram_macro_shape_missing u_missing ();
    end
  endgenerate

endmodule
