// Register-file FIFO with flop head

module sk_gcm_rfifo #(
    parameter WIDTH  = 256,
    parameter DEPTH  = 32,
    parameter ADDR_W = 5,
    parameter CNT_W  = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [CNT_W-1:0] count
);

  localparam [CNT_W-1:0] FULL_COUNT = DEPTH[CNT_W-1:0];

  reg  [ADDR_W-1:0] wr_ptr;
  reg  [ADDR_W-1:0] rd_ptr;
  reg  [ CNT_W-1:0] ram_count;
  reg               read_q;
  reg  [       1:0] head_count;
  reg  [ WIDTH-1:0] head0;
  reg  [ WIDTH-1:0] head1;
  wire [ WIDTH-1:0] rd_data;
  wire              push;
  wire              pop;
  wire              read;
  wire [       1:0] head_after;

  assign in_ready = (ram_count != FULL_COUNT);
  assign push = in_valid & in_ready;
  assign out_valid = (head_count != 2'd0);
  assign out_data = head0;
  assign pop = out_valid & out_ready;

  // Keep at most two words in the head, counting the read in flight
  assign head_after = head_count + {1'b0, read_q} - {1'b0, pop};
  assign read = (ram_count != {CNT_W{1'b0}}) & (head_after <= 2'd1);

  assign count = ram_count + {{(CNT_W - 1) {1'b0}}, read_q} + {{(CNT_W - 2) {1'b0}}, head_count};

  sk_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(in_data),
      .rd_en  (read),
      .rd_addr(rd_ptr),
      .rd_data(rd_data)
  );

  // Pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= {ADDR_W{1'b0}};
      rd_ptr     <= {ADDR_W{1'b0}};
      ram_count  <= {CNT_W{1'b0}};
      read_q     <= 1'b0;
      head_count <= 2'd0;
    end else begin
      read_q     <= read;
      head_count <= head_after;
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (push & ~read) begin
        ram_count <= ram_count + 1'b1;
      end else if (read & ~push) begin
        ram_count <= ram_count - 1'b1;
      end
    end
  end

  // Head words
  always @(posedge clk) begin
    if (pop) begin
      if (read_q && head_count == 2'd1) begin
        head0 <= rd_data;
      end else begin
        head0 <= head1;
      end
      if (read_q && head_count == 2'd2) begin
        head1 <= rd_data;
      end
    end else if (read_q) begin
      if (head_count == 2'd0) begin
        head0 <= rd_data;
      end else begin
        head1 <= rd_data;
      end
    end
  end

endmodule
