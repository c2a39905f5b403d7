// One-read one-write RAM on ASAP7 register files

module sk_ram_macro_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = 8,
    parameter FLOPS  = 0
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // Arrays up to the flow's memory limit stay in flops, and so does any array whose
  // instance asks for flops
  localparam FLOP_MAX_BITS = 4096;

  // Tile shape by depth
  localparam TILE_D = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam TILE_A = (TILE_D == 32) ? 5 : (TILE_D == 64) ? 6 : 7;
  localparam TILE_W = (TILE_D == 32) ? 46 : 64;
  localparam BANKS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam PAD_W = COLS * TILE_W;

  genvar bank;
  genvar col;

  generate
    if (FLOPS || (DEPTH * WIDTH <= FLOP_MAX_BITS)) begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] read_word;

      // Write the word
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // Read, returning old data on a same-address collision
      always @(posedge clk) begin
        if (rd_en) begin
          read_word <= mem[rd_addr];
        end
      end

      assign rd_data = read_word;

    end else begin : g_macro
      wire [TILE_A-1:0] tile_wr_addr;
      wire [TILE_A-1:0] tile_rd_addr;
      wire [BANK_W-1:0] wr_bank;
      wire [BANK_W-1:0] rd_bank;
      wire [PAD_W-1:0] pad_wr_data;
      wire [BANKS*PAD_W-1:0] bank_rd_data;
      reg [BANK_W-1:0] read_bank;

      // Split the addresses into bank and row
      if (ADDR_W >= TILE_A) begin : g_addr_cut
        assign tile_wr_addr = wr_addr[TILE_A-1:0];
        assign tile_rd_addr = rd_addr[TILE_A-1:0];
      end else begin : g_addr_ext
        assign tile_wr_addr = {{(TILE_A - ADDR_W) {1'b0}}, wr_addr};
        assign tile_rd_addr = {{(TILE_A - ADDR_W) {1'b0}}, rd_addr};
      end

      if (BANKS > 1) begin : g_bank_sel
        assign wr_bank = wr_addr[TILE_A+:BANK_W];
        assign rd_bank = rd_addr[TILE_A+:BANK_W];
      end else begin : g_one_bank
        assign wr_bank = {BANK_W{1'b0}};
        assign rd_bank = {BANK_W{1'b0}};
      end

      // Pad write data to whole tiles
      assign pad_wr_data[WIDTH-1:0] = wr_data;
      if (PAD_W > WIDTH) begin : g_pad
        assign pad_wr_data[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      // Remember which bank a read went to
      always @(posedge clk) begin
        if (rd_en) begin
          read_bank <= rd_bank;
        end
      end

      // Place the tiles
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_wr_en;
        wire bank_rd_en;

        assign bank_wr_en = wr_en && (wr_bank == bank);
        assign bank_rd_en = rd_en && (rd_bank == bank);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          sk_ram_macro_1r1w_cell #(
              .TILE_D(TILE_D),
              .TILE_W(TILE_W),
              .TILE_A(TILE_A)
          ) u_cell (
              .clk    (clk),
              .wr_en  (bank_wr_en),
              .wr_addr(tile_wr_addr),
              .wr_data(pad_wr_data[col*TILE_W+:TILE_W]),
              .rd_en  (bank_rd_en),
              .rd_addr(tile_rd_addr),
              .rd_data(bank_rd_data[bank*PAD_W+col*TILE_W+:TILE_W])
          );
        end
      end

      assign rd_data = bank_rd_data[read_bank*PAD_W+:WIDTH];
    end
  endgenerate

endmodule
