// CBC engine AES unit

module sk_cbh_eng_aes #(
    parameter DIRECTION = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  1:0] slot_accept,
    input  wire [  1:0] slot_valid,
    input  wire [511:0] slot_rk_pair,
    input  wire [  1:0] slot_key256,
    input  wire [ 19:0] slot_blocks,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 63:0] slot_spi,
    input  wire [127:0] slot_seq,
    input  wire [255:0] slot_iv,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  4:0] wr_ptr,
    output wire [  3:0] ring_rd_index,
    input  wire [127:0] ring_rd_data,
    output wire         ring_wr_valid,
    output wire [  3:0] ring_wr_index,
    output wire [127:0] ring_wr_data,
    output wire         fin,
    output wire         iv_valid,
    output wire         iv_slot,
    output wire [127:0] iv_data,
    output wire         res_valid,
    input  wire         res_ready,
    output wire [127:0] res_data,
    output wire         res_last
);

  `include "sk_cbh_eng_defs.vh"
  `include "sk_aes_func.vh"

  localparam BLOCK_W = SK_CBH_BLOCK_W;
  localparam PAIR_W = SK_CBH_RK_PAIR_W;
  localparam ROUND_W = SK_CBH_ROUND_W;
  localparam BLOCKS_W = SK_CBH_BLOCKS_W;
  localparam PTR_W = SK_CBH_RING_PTR_W;
  localparam INDEX_W = SK_CBH_RING_INDEX_W;

  // Job position, where index 0 is the IV entry
  reg                 job_slot;
  reg  [BLOCKS_W-1:0] job_index;
  reg  [         1:0] job_done;
  reg  [   PTR_W-1:0] ring_ptr;

  wire [BLOCKS_W-1:0] job_blocks = slot_blocks[BLOCKS_W*job_slot+:BLOCKS_W];
  wire                job_key256 = slot_key256[job_slot];
  wire [  PAIR_W-1:0] job_pair = slot_rk_pair[PAIR_W*job_slot+:PAIR_W];
  wire                job_here = slot_valid[job_slot] & ~job_done[job_slot];
  wire                entry_here = wr_ptr != ring_ptr;
  wire                job_end = job_index == job_blocks;

  // Block in flight
  reg                 block_busy;
  reg  [ ROUND_W-1:0] block_round;
  reg                 block_slot;
  reg                 block_key256;
  reg                 block_last;
  reg                 block_iv;
  reg  [ INDEX_W-1:0] block_entry;
  reg  [ BLOCK_W-1:0] state_q;
  reg  [  PAIR_W-1:0] pair_q;

  wire [ ROUND_W-1:0] block_rounds = block_key256 ? SK_CBH_ROUNDS_256 : SK_CBH_ROUNDS_128;
  wire                block_done = block_busy & (block_round == block_rounds);
  wire                deliver = block_done & (block_iv | res_ready);
  wire                engine_free = ~block_busy | deliver;
  wire                step = block_busy & ~block_done;
  wire                final_round = block_round + 1'b1 == block_rounds;

  // Start a block, or take the ingress IV as the first chaining value
  wire                iv_step;
  wire                load;
  wire                advance = load | iv_step;

  if (DIRECTION == 0) begin : gen_start_egress
    assign iv_step = 1'b0;
    assign load = engine_free & job_here & entry_here;
  end else begin : gen_start_ingress
    assign iv_step = job_here & entry_here & (job_index == {BLOCKS_W{1'b0}});
    assign load = engine_free & job_here & entry_here & (job_index != {BLOCKS_W{1'b0}});
  end

  // Step the job position
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_slot  <= 1'b0;
      job_index <= {BLOCKS_W{1'b0}};
      job_done  <= 2'b00;
      ring_ptr  <= {PTR_W{1'b0}};
    end else begin
      job_done <= job_done & ~slot_accept;
      if (advance) begin
        ring_ptr <= ring_ptr + 1'b1;
        if (job_end) begin
          job_done[job_slot] <= 1'b1;
          job_slot <= ~job_slot;
          job_index <= {BLOCKS_W{1'b0}};
        end else begin
          job_index <= job_index + 1'b1;
        end
      end
    end
  end

  // Count the rounds of the block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_busy  <= 1'b0;
      block_round <= {ROUND_W{1'b0}};
    end else if (load) begin
      block_busy  <= 1'b1;
      block_round <= {ROUND_W{1'b0}};
    end else if (step) begin
      block_round <= block_round + 1'b1;
    end else if (deliver) begin
      block_busy <= 1'b0;
    end
  end

  // Latch the block fields
  always @(posedge clk) begin
    if (load) begin
      block_slot   <= job_slot;
      block_key256 <= job_key256;
      block_last   <= job_end;
      block_iv     <= DIRECTION == 0 && job_index == {BLOCKS_W{1'b0}};
      block_entry  <= ring_ptr[INDEX_W-1:0];
    end
  end

  // Expand the round keys beside the rounds. The step taken in the last
  // round yields a key that is never used.
  wire [BLOCK_W-1:0] next_key;

  sk_cbh_eng_key #(
      .DIRECTION(DIRECTION)
  ) u_key (
      .key_pair(pair_q),
      .key256  (block_key256),
      .round   (block_round),
      .next_key(next_key)
  );

  // Round datapath
  wire [BLOCK_W-1:0] round_out;
  wire [BLOCK_W-1:0] load_value;
  wire [BLOCK_W-1:0] first_key;

  // Add the first key, then run one round a cycle
  always @(posedge clk) begin
    if (load) begin
      state_q <= load_value ^ first_key;
    end else if (step) begin
      state_q <= round_out;
    end
  end

  if (DIRECTION == 0) begin : gen_egress
    wire [31:0] job_spi = slot_spi[32*job_slot+:32];
    wire [63:0] job_seq = slot_seq[64*job_slot+:64];

    // The IV block holds the sequence number and SPI (NIST SP 800-38A
    // Appendix C). Text blocks chain on the result left in state_q.
    assign load_value = job_index == {BLOCKS_W{1'b0}} ? {job_seq, job_spi, 32'h00000000} :
        ring_rd_data ^ state_q;

    assign first_key = job_pair[BLOCK_W-1:0];

    // Shift the next round key in from the top
    always @(posedge clk) begin
      if (load) begin
        pair_q <= job_pair;
      end else if (step) begin
        pair_q <= {next_key, pair_q[PAIR_W-1:BLOCK_W]};
      end
    end

    sk_aes_round u_round (
        .state_in   (state_q),
        .key        (pair_q[PAIR_W-1:BLOCK_W]),
        .final_round(final_round),
        .state_out  (round_out)
    );

    assign ring_wr_valid = deliver;
    assign fin = deliver;
    assign res_data = sk_bswap128(state_q);
  end else begin : gen_ingress
    reg  [BLOCK_W-1:0] cipher_q;
    reg  [BLOCK_W-1:0] prev_q;
    reg  [BLOCK_W-1:0] key_q;
    wire [ROUND_W-1:0] next_round = block_round + 4'd2;
    wire [BLOCK_W-1:0] chain_mask = next_round == block_rounds ? prev_q : {BLOCK_W{1'b0}};

    assign load_value = ring_rd_data;
    assign first_key  = job_pair[PAIR_W-1:BLOCK_W];

    // Keep the ciphertext of the block before
    always @(posedge clk) begin
      if (iv_step) begin
        cipher_q <= sk_bswap128(slot_iv[BLOCK_W*job_slot+:BLOCK_W]);
      end else if (load) begin
        cipher_q <= ring_rd_data;
        prev_q   <= cipher_q;
      end
    end

    // Shift the next round key in from the bottom
    // The final round key carries the chaining XOR, so the plaintext leaves
    // the round register with no extra gate level.
    always @(posedge clk) begin
      if (load) begin
        pair_q <= job_pair;
        key_q  <= job_pair[BLOCK_W-1:0];
      end else if (step) begin
        pair_q <= {pair_q[BLOCK_W-1:0], next_key};
        key_q  <= next_key ^ chain_mask;
      end
    end

    sk_aes_inv_round u_round (
        .state_in   (state_q),
        .key        (key_q),
        .final_round(final_round),
        .state_out  (round_out)
    );

    assign ring_wr_valid = 1'b0;
    assign fin = advance;
    assign res_data = sk_bswap128(state_q);
  end

  assign ring_rd_index = ring_ptr[INDEX_W-1:0];
  assign ring_wr_index = block_entry;
  assign ring_wr_data = state_q;
  assign iv_valid = deliver & block_iv;
  assign iv_slot = block_slot;
  assign iv_data = sk_bswap128(state_q);
  assign res_valid = block_done & ~block_iv;
  assign res_last = block_last;

endmodule
