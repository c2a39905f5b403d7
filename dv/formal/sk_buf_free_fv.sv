// Free-page list ownership proof harness

module sk_buf_free_fv #(
    parameter int PAGES  = 16,
    parameter int PAGE_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic [PAGE_W-1:0] push_page,
    input logic              pop
);

  wire              head_valid;
  wire [PAGE_W-1:0] head_page;
  wire [  PAGE_W:0] count;

  sk_buf_free #(
      .PAGES (PAGES),
      .PAGE_W(PAGE_W)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_page (push_page),
      .pop       (pop),
      .head_valid(head_valid),
      .head_page (head_page),
      .count     (count)
  );

  wire  take = pop & head_valid;

  // Start in reset and stay out of it
  logic started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Track the pages handed out and their number
  logic [PAGES-1:0] owned;
  logic [ PAGE_W:0] handed;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned  <= '0;
      handed <= '0;
    end else begin
      if (push) owned[push_page] <= 1'b0;
      if (take) owned[head_page] <= 1'b1;
      handed <= handed + (PAGE_W + 1)'(take) - (PAGE_W + 1)'(push);
    end
  end

  // Free only pages that are handed out
  always @(*) begin
    if (rst_n && push) assume (owned[push_page]);
  end

  always @(*) begin
    if (rst_n) begin
      // Hand out no page twice before it is freed
      if (take) assert (!owned[head_page]);

      // Keep the count equal to the pages not handed out
      assert (32'(count) + 32'(handed) == PAGES);
      assert (32'(handed) == $countones(owned));
      assert (head_valid == (count != '0));
    end
  end

  // Hold every free page once in the live part of the list, and no page
  // that is handed out
  function automatic logic live(input int entry);
    logic [PAGE_W-1:0] offset;
    offset = PAGE_W'(entry) - u_free.rd_ptr;
    return {1'b0, offset} < count;
  endfunction

  always @(*) begin
    if (rst_n) begin
      assert (u_free.wr_ptr == PAGE_W'(u_free.rd_ptr + count));
      for (int entry = 0; entry < PAGES; entry++) begin
        if (live(entry)) assert (!owned[u_free.list[entry]]);
        for (int other = entry + 1; other < PAGES; other++) begin
          if (live(entry) && live(other)) assert (u_free.list[entry] != u_free.list[other]);
        end
      end
    end
  end

endmodule
