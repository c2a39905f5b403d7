// SA cache pseudo-LRU

module sk_sac_plru (
    input wire clk,
    input wire rst_n,

    // Way used by a lookup
    input wire       touch_valid,
    input wire [5:0] touch_set,
    input wire [1:0] touch_way,

    // Way the tree points at
    input  wire [5:0] pick_set,
    output wire [1:0] pick_way
);

  `include "sk_defs.vh"

  localparam SETS = 1 << SK_SET_W;

  integer       i;

  // Bit 0 points at the older half of the set, bits 1 and 2 at the older way of each half
  reg     [2:0] tree[0:SETS-1];

  // Follow the tree to the least recently used way
  function [1:0] plru_oldest;
    input [2:0] bits;
    begin
      plru_oldest = {bits[0], bits[0] ? bits[2] : bits[1]};
    end
  endfunction

  // Point the tree away from the way just used
  function [2:0] plru_touch;
    input [2:0] bits;
    input [1:0] way;
    begin
      plru_touch = bits;
      plru_touch[0] = ~way[1];
      if (way[1]) begin
        plru_touch[2] = ~way[0];
      end else begin
        plru_touch[1] = ~way[0];
      end
    end
  endfunction

  assign pick_way = plru_oldest(tree[pick_set]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SETS; i = i + 1) begin
        tree[i] <= 3'd0;
      end
    end else if (touch_valid) begin
      tree[touch_set] <= plru_touch(tree[touch_set], touch_way);
    end
  end

endmodule
