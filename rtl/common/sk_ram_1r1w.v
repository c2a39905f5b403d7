// One-read one-write RAM wrapper

module sk_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = 8,
    // Used by the macro mapping of synthesis only
    /* verilator lint_off UNUSEDPARAM */
    parameter FLOPS  = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
`ifdef SK_SYNTH_MACROS
    output wire [ WIDTH-1:0] rd_data
`else
    output reg  [ WIDTH-1:0] rd_data
`endif
);

`ifdef SK_SYNTH_MACROS

  // Map onto PDK register files in synthesis
  sk_ram_macro_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W),
      .FLOPS (FLOPS)
  ) u_macro (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

`else

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  wire [WIDTH-1:0] undefined_word;

`ifdef SYNTHESIS
  assign undefined_word = {WIDTH{1'bx}};
`else
  // Drive random words where read data is undefined under Verilator, which
  // has no X, and with +sk_ram_random. They come from a generator of the
  // model's own because $random with a seed argument reseeds the testbench's
  // generator in Verilator.
  reg                 random_mode;
  integer             seed;
  reg     [     31:0] state;
  reg     [WIDTH-1:0] noise;

  initial begin
    random_mode = $test$plusargs("sk_ram_random");
`ifdef VERILATOR
    random_mode = 1'b1;
`endif
    if (!$value$plusargs("sk_ram_seed=%d", seed)) begin
      seed = 1;
    end

    // Seed the xorshift state, which must never be zero
    state = seed * 32'd2654435761 + WIDTH * 7919 + DEPTH;
    state[0] = 1'b1;
  end

  // Draw a new random word every cycle from a 32-bit xorshift sequence
  generate
    if (WIDTH >= 32) begin : g_wide_noise
      function [WIDTH+31:0] random_fill;
        input [31:0] state_in;
        reg [31:0] next;
        reg [WIDTH-1:0] fill;
        integer word;
        begin
          next = state_in;
          for (word = 0; word < WIDTH / 32; word = word + 1) begin
            next = next ^ (next << 13);
            next = next ^ (next >> 17);
            next = next ^ (next << 5);
            fill[32*word+:32] = next;
          end
          next = next ^ (next << 13);
          next = next ^ (next >> 17);
          next = next ^ (next << 5);
          fill[WIDTH-1-:32] = next;
          random_fill = {next, fill};
        end
      endfunction

      always @(posedge clk) begin
        {state, noise} <= random_fill(state);
      end
    end else begin : g_narrow_noise
      function [31:0] random_step;
        input [31:0] state_in;
        reg [31:0] next;
        begin
          next = state_in ^ (state_in << 13);
          next = next ^ (next >> 17);
          random_step = next ^ (next << 5);
        end
      endfunction

      always @(posedge clk) begin
        state <= random_step(state);
        noise <= state[WIDTH-1:0];
      end
    end
  endgenerate

  assign undefined_word = random_mode ? noise : {WIDTH{1'bx}};
`endif

  // Write the word
  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // Read, leaving the output undefined after an idle cycle. A read of the
  // word written in the same cycle is undefined too, because the register
  // file promises neither the old nor the new word.
  always @(posedge clk) begin
    if (rd_en && !(wr_en && (wr_addr == rd_addr))) begin
      rd_data <= mem[rd_addr];
    end else begin
      rd_data <= undefined_word;
    end
  end

`endif

endmodule
