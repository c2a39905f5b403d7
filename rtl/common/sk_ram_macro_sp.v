// One-port RAM on ASAP7 macros

module sk_ram_macro_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Arrays up to the flow's memory limit stay in flops
  localparam FLOP_MAX_BITS = 4096;

  // Tile shape by depth
  localparam TILE_D = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : 256;
  localparam TILE_A = (TILE_D == 64) ? 6 : (TILE_D == 128) ? 7 : 8;
  localparam TILE_W = (TILE_D == 128) ? 64 : 256;
  localparam BANKS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam FULL_COLS = WIDTH / TILE_W;
  localparam REST_BITS = WIDTH - FULL_COLS * TILE_W;

  // Narrowest 256-deep macro that holds the leftover bits
  localparam REST_W = (REST_BITS == 0) ? 0 :
      (TILE_D != 256) ? TILE_W :
      (REST_BITS <= 32) ? 32 :
      (REST_BITS <= 64) ? 64 :
      (REST_BITS <= 128) ? 128 : 256;
  localparam PAD_W = FULL_COLS * TILE_W + REST_W;

  genvar bank;
  genvar col;

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] read_word;

      // Write, or read into the output register
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            read_word <= mem[addr];
          end
        end
      end

      assign rdata = read_word;

    end else begin : g_macro
      wire [TILE_A-1:0] tile_addr;
      wire [BANK_W-1:0] bank_sel;
      wire [PAD_W-1:0] pad_wdata;
      wire [BANKS*PAD_W-1:0] bank_rdata;
      reg [BANK_W-1:0] read_bank;

      // Split the address into bank and row
      if (ADDR_W >= TILE_A) begin : g_addr_cut
        assign tile_addr = addr[TILE_A-1:0];
      end else begin : g_addr_ext
        assign tile_addr = {{(TILE_A - ADDR_W) {1'b0}}, addr};
      end

      if (BANKS > 1) begin : g_bank_sel
        assign bank_sel = addr[TILE_A+:BANK_W];
      end else begin : g_one_bank
        assign bank_sel = {BANK_W{1'b0}};
      end

      // Pad write data to whole tiles
      assign pad_wdata[WIDTH-1:0] = wdata;
      if (PAD_W > WIDTH) begin : g_pad
        assign pad_wdata[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      // Remember which bank a read went to
      always @(posedge clk) begin
        if (en && !we) begin
          read_bank <= bank_sel;
        end
      end

      // Place the tiles
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_ce;

        assign bank_ce = en && (bank_sel == bank);

        for (col = 0; col < FULL_COLS; col = col + 1) begin : g_col
          sk_ram_macro_sp_cell #(
              .TILE_D(TILE_D),
              .TILE_W(TILE_W),
              .TILE_A(TILE_A)
          ) u_cell (
              .clk  (clk),
              .ce   (bank_ce),
              .we   (we),
              .addr (tile_addr),
              .wdata(pad_wdata[col*TILE_W+:TILE_W]),
              .rdata(bank_rdata[bank*PAD_W+col*TILE_W+:TILE_W])
          );
        end

        if (REST_W > 0) begin : g_rest
          sk_ram_macro_sp_cell #(
              .TILE_D(TILE_D),
              .TILE_W(REST_W),
              .TILE_A(TILE_A)
          ) u_cell (
              .clk  (clk),
              .ce   (bank_ce),
              .we   (we),
              .addr (tile_addr),
              .wdata(pad_wdata[FULL_COLS*TILE_W+:REST_W]),
              .rdata(bank_rdata[bank*PAD_W+FULL_COLS*TILE_W+:REST_W])
          );
        end
      end

      assign rdata = bank_rdata[read_bank*PAD_W+:WIDTH];
    end
  endgenerate

endmodule
