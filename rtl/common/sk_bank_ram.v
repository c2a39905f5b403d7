// Banked RAM with write queue

module sk_bank_ram #(
    parameter DEPTH  = 2048,
    parameter WIDTH  = 256,
    parameter BANKS  = 8,
    parameter ADDR_W = 11
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              wr_valid,
    output wire              wr_ready,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_valid,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  localparam BANK_W = $clog2(BANKS);
  localparam BANK_DEPTH = DEPTH / BANKS;
  localparam ROW_W = ADDR_W - BANK_W;
  localparam QUEUE_DEPTH = 4;

  // Write queue, slot 0 oldest, kept packed toward slot 0
  reg     [QUEUE_DEPTH-1:0] queue_valid;
  reg     [     ADDR_W-1:0] queue_addr                        [0:QUEUE_DEPTH-1];
  reg     [      WIDTH-1:0] queue_data                        [0:QUEUE_DEPTH-1];

  reg     [QUEUE_DEPTH-1:0] queue_issue;
  reg     [QUEUE_DEPTH-1:0] queue_valid_next;
  reg     [     ADDR_W-1:0] queue_addr_next                   [0:QUEUE_DEPTH-1];
  reg     [      WIDTH-1:0] queue_data_next                   [0:QUEUE_DEPTH-1];

  wire                      wr_fire;
  reg                       wr_blocked;
  wire                      wr_direct;
  wire                      wr_enqueue;

  // Bank ports
  reg     [      BANKS-1:0] bank_en;
  reg     [      BANKS-1:0] bank_we;
  reg     [      ROW_W-1:0] bank_addr                         [      0:BANKS-1];
  reg     [      WIDTH-1:0] bank_wdata                        [      0:BANKS-1];
  wire    [      WIDTH-1:0] bank_rdata                        [      0:BANKS-1];

  // Read pipeline
  reg                       forward_hit;
  reg     [      WIDTH-1:0] forward_data;
  reg                       rd_valid_s1;
  reg     [     BANK_W-1:0] rd_bank_s1;
  reg                       forward_hit_s1;
  reg     [      WIDTH-1:0] forward_data_s1;

  integer                   slot;
  integer                   older;
  integer                   bank;
  integer                   fill;

  // Split addresses into bank and row
  wire    [     BANK_W-1:0] rd_bank = rd_addr[BANK_W-1:0];
  wire    [      ROW_W-1:0] rd_row = rd_addr[ADDR_W-1:BANK_W];
  wire    [     BANK_W-1:0] wr_bank = wr_addr[BANK_W-1:0];
  wire    [      ROW_W-1:0] wr_row = wr_addr[ADDR_W-1:BANK_W];
  reg     [     BANK_W-1:0] queue_bank                        [0:QUEUE_DEPTH-1];
  reg     [      ROW_W-1:0] queue_row                         [0:QUEUE_DEPTH-1];

  always @(*) begin
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      queue_bank[slot] = queue_addr[slot][BANK_W-1:0];
      queue_row[slot]  = queue_addr[slot][ADDR_W-1:BANK_W];
    end
  end

  assign wr_ready = ~queue_valid[QUEUE_DEPTH-1];
  assign wr_fire  = wr_valid & wr_ready;

  // Pick queued writes whose bank is free
  always @(*) begin
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      queue_issue[slot] = queue_valid[slot];
      if (rd_valid && (queue_bank[slot] == rd_bank)) begin
        queue_issue[slot] = 1'b0;
      end
      for (older = 0; older < slot; older = older + 1) begin
        if (queue_valid[older] && (queue_bank[older] == queue_bank[slot])) begin
          queue_issue[slot] = 1'b0;
        end
      end
    end
  end

  // Send the new write straight to its bank when nothing older waits there
  always @(*) begin
    wr_blocked = rd_valid && (wr_bank == rd_bank);
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      if (queue_valid[slot] && (queue_bank[slot] == wr_bank)) begin
        wr_blocked = 1'b1;
      end
    end
  end

  assign wr_direct  = wr_fire & ~wr_blocked;
  assign wr_enqueue = wr_fire & wr_blocked;

  // Drive the bank ports
  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_en[bank]    = 1'b0;
      bank_we[bank]    = 1'b0;
      bank_addr[bank]  = rd_row;
      bank_wdata[bank] = wr_data;
      if (rd_valid && (rd_bank == bank[BANK_W-1:0])) begin
        bank_en[bank] = 1'b1;
      end
      if (wr_direct && (wr_bank == bank[BANK_W-1:0])) begin
        bank_en[bank]   = 1'b1;
        bank_we[bank]   = 1'b1;
        bank_addr[bank] = wr_row;
      end
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        if (queue_issue[slot] && (queue_bank[slot] == bank[BANK_W-1:0])) begin
          bank_en[bank]    = 1'b1;
          bank_we[bank]    = 1'b1;
          bank_addr[bank]  = queue_row[slot];
          bank_wdata[bank] = queue_data[slot];
        end
      end
    end
  end

  // Compact the queue and append a blocked write
  always @(*) begin
    fill = 0;
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      queue_valid_next[slot] = 1'b0;
      queue_addr_next[slot]  = queue_addr[slot];
      queue_data_next[slot]  = queue_data[slot];
    end
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      if (queue_valid[slot] && !queue_issue[slot]) begin
        queue_valid_next[fill] = 1'b1;
        queue_addr_next[fill] = queue_addr[slot];
        queue_data_next[fill] = queue_data[slot];
        fill = fill + 1;
      end
    end
    if (wr_enqueue && (fill < QUEUE_DEPTH)) begin
      queue_valid_next[fill] = 1'b1;
      queue_addr_next[fill]  = wr_addr;
      queue_data_next[fill]  = wr_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= {QUEUE_DEPTH{1'b0}};
    end else begin
      queue_valid <= queue_valid_next;
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      queue_addr[slot] <= queue_addr_next[slot];
      queue_data[slot] <= queue_data_next[slot];
    end
  end

  // Forward the youngest queued write to the read address
  always @(*) begin
    forward_hit  = 1'b0;
    forward_data = queue_data[0];
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      if (queue_valid[slot] && (queue_addr[slot] == rd_addr)) begin
        forward_hit  = 1'b1;
        forward_data = queue_data[slot];
      end
    end
  end

  // Instantiate one-port banks
  genvar bank_gen;
  generate
    for (bank_gen = 0; bank_gen < BANKS; bank_gen = bank_gen + 1) begin : g_bank
      sk_ram_sp #(
          .DEPTH (BANK_DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en[bank_gen]),
          .we   (bank_we[bank_gen]),
          .addr (bank_addr[bank_gen]),
          .wdata(bank_wdata[bank_gen]),
          .rdata(bank_rdata[bank_gen])
      );
    end
  endgenerate

  // Register the read stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
    end else begin
      rd_valid_s1 <= rd_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      rd_bank_s1 <= rd_bank;
      forward_hit_s1 <= forward_hit;
      forward_data_s1 <= forward_data;
    end
  end

  // Select bank or forwarded data. The register loads every cycle, so read
  // data is defined only two cycles after a read, as on the banks.
  always @(posedge clk) begin
    rd_data <= (rd_valid_s1 && forward_hit_s1) ? forward_data_s1 : bank_rdata[rd_bank_s1];
  end

endmodule
