// Register-file macro cell

module sk_ram_macro_1r1w_cell #(
    parameter TILE_D = 128,
    parameter TILE_W = 64,
    parameter TILE_A = 7
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [TILE_A-1:0] wr_addr,
    input  wire [TILE_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [TILE_A-1:0] rd_addr,
    output wire [TILE_W-1:0] rd_data
);

  wire [TILE_W-1:0] write_mask;

  assign write_mask = {TILE_W{1'b1}};

  // Pick the macro for this shape
  generate
    if (TILE_D == 128 && TILE_W == 64) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else if (TILE_D == 64 && TILE_W == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else if (TILE_D == 32 && TILE_W == 46) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (write_mask),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else begin : g_no_macro
      // Stop elaboration on a shape the PDK does not offer
      sk_ram_macro_shape_missing u_missing ();
    end
  endgenerate

endmodule
