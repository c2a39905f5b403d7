// Packet store free-page list

module sk_buf_free #(
    parameter PAGES  = 256,
    parameter PAGE_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              push,
    input  wire [PAGE_W-1:0] push_page,
    input  wire              pop,
    output wire              head_valid,
    output wire [PAGE_W-1:0] head_page,
    output reg  [  PAGE_W:0] count
);

  localparam [PAGE_W:0] ALL_PAGES = PAGES;

  reg     [PAGE_W-1:0] list   [0:PAGES-1];
  reg     [PAGE_W-1:0] rd_ptr;
  reg     [PAGE_W-1:0] wr_ptr;

  wire                 take;

  integer              entry;

  assign head_valid = (count != {(PAGE_W + 1) {1'b0}});
  assign head_page  = list[rd_ptr];
  assign take       = pop & head_valid;

  // Start full with every page in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < PAGES; entry = entry + 1) begin
        list[entry] <= entry[PAGE_W-1:0];
      end
      rd_ptr <= {PAGE_W{1'b0}};
      wr_ptr <= {PAGE_W{1'b0}};
      count  <= ALL_PAGES;
    end else begin
      if (push) begin
        list[wr_ptr] <= push_page;
        wr_ptr       <= wr_ptr + 1'b1;
      end
      if (take) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (push & ~take) begin
        count <= count + 1'b1;
      end else if (take & ~push) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
