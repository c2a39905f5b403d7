// Banked RAM read-after-write proof harness

module sk_bank_ram_fv (
    input logic       clk,
    input logic       rst_n,
    input logic       wr_valid,
    input logic [2:0] wr_addr,
    input logic       wr_data,
    input logic       rd_valid,
    input logic [2:0] rd_addr,
    input logic [2:0] watch
);

  localparam int ADDR_W = 3;
  localparam int WIDTH = 1;

  wire               wr_ready;
  wire  [ WIDTH-1:0] rd_data;

  logic              started;
  logic [ADDR_W-1:0] watch_q;
  logic              known;
  logic [ WIDTH-1:0] value;
  logic              check_s1;
  logic [ WIDTH-1:0] expect_s1;
  logic              check_s2;
  logic [ WIDTH-1:0] expect_s2;
  logic              held_valid;
  logic [ADDR_W-1:0] held_addr;
  logic [ WIDTH-1:0] held_data;

  sk_bank_ram #(
      .DEPTH (8),
      .WIDTH (WIDTH),
      .BANKS (4),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_addr (rd_addr),
      .rd_data (rd_data)
  );

  // Start in reset, stay out of it and watch one address
  initial started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    watch_q <= watch;
  end

  always @(*) begin
    assume (rst_n == started);
    if (started) begin
      assume (watch == watch_q);
    end
  end

  // Hold an offered write until it is taken
  always @(posedge clk) begin
    held_valid <= wr_valid & ~wr_ready & rst_n;
    held_addr  <= wr_addr;
    held_data  <= wr_data;
  end

  always @(*) begin
    if (started && held_valid) begin
      assume (wr_valid && (wr_addr == held_addr) && (wr_data == held_data));
    end
  end

  // Follow the last write to the watched address
  always @(posedge clk) begin
    if (!rst_n) begin
      known <= 1'b0;
      check_s1 <= 1'b0;
      check_s2 <= 1'b0;
    end else begin
      check_s1  <= rd_valid && (rd_addr == watch) && known;
      expect_s1 <= value;
      check_s2  <= check_s1;
      expect_s2 <= expect_s1;
      if (wr_valid && wr_ready && (wr_addr == watch)) begin
        known <= 1'b1;
        value <= wr_data;
      end
    end
  end

  // Check read data two cycles after the request
  always @(*) begin
    if (rst_n && check_s2) begin
      assert (rd_data == expect_s2);
    end
  end

endmodule
