// SA cache park and replay

module sk_sac_park #(
    parameter DSC_W = 84
) (
    input wire clk,
    input wire rst_n,

    // Descriptor parked by the lookup
    input wire        lk_park,
    input wire [ 7:0] lk_line,
    input wire        lk_hit_park,
    input wire [ 7:0] lk_hit_line,
    input wire [ 7:0] lk_handle,
    input wire [DSC_W-1:0] lk_desc,
    input wire [ 8:0] lk_pcnt,

    // Lines ready to replay
    input wire       rq_push_a,
    input wire [7:0] rq_line_a,
    input wire       rq_push_b,
    input wire [7:0] rq_line_b,
    input wire       rq_push_c,
    input wire [7:0] rq_line_c,

    // Line being replayed
    output reg  [7:0] rp_line,
    input  wire [8:0] rp_pcnt,
    input  wire       rp_drop,
    input  wire       rp_drop_flt,
    input  wire       rp_stop,
    output reg        rp_finish,
    output wire       rp_abandon,

    // Replayed descriptor toward dispatch
    output wire        rp_valid,
    input  wire        dsp_rp_take,
    output wire        rp_cache,
    output wire [DSC_W-1:0] rp_out_desc
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  // Replay walker phases
  localparam [1:0] RP_IDLE = 2'd0;
  localparam [1:0] RP_START = 2'd1;
  localparam [1:0] RP_WAIT = 2'd2;
  localparam [1:0] RP_HOLD = 2'd3;

  integer                   i;

  reg     [SK_HANDLE_W-1:0] ln_head           [0:SK_LINES-1];
  reg     [SK_HANDLE_W-1:0] ln_tail           [0:SK_LINES-1];
  reg     [   SK_LINES-1:0] ln_linked;
  reg     [SK_HANDLE_W-1:0] link              [0:SK_PAGES-1];

  reg                       pk_valid;
  reg     [  SK_LINE_W-1:0] pk_line;
  reg     [SK_HANDLE_W-1:0] pk_handle;

  reg     [            1:0] rp_phase;
  reg     [      DSC_W-1:0] rp_desc;
  reg                       rp_byp;
  reg     [      DSC_W-1:0] rp_byp_data;
  reg     [  SK_LINE_W-1:0] rq_mem            [0:SK_LINES-1];
  reg     [  SK_LINE_W-1:0] rq_wp;
  reg     [  SK_LINE_W-1:0] rq_rp;
  reg     [    SK_LINE_W:0] rq_count;

  wire                      rq_pop;
  wire                      rp_process;
  wire    [  SK_LINE_W-1:0] rq_slot_b;
  wire    [  SK_LINE_W-1:0] rq_slot_c;
  wire                      rp_append;
  wire                      rp_pending;
  wire                      rp_linked_none;
  wire                      rp_linked_one;
  wire                      rp_last;
  wire    [SK_HANDLE_W-1:0] rp_next;
  reg                       rp_read;
  reg     [SK_HANDLE_W-1:0] rp_addr;
  wire    [      DSC_W-1:0] dram_rd_data;
  wire                      pk_first;
  wire                      unused_pcnt;

  // The lists keep their own empty flags, so the lookup line's parked count is not used
  assign unused_pcnt = &{1'b0, lk_pcnt};

  // Parked descriptors, indexed by handle
  sk_ram_1r1w #(
      .DEPTH (SK_PAGES),
      .WIDTH (DSC_W),
      .ADDR_W(SK_HANDLE_W)
  ) u_dsc_ram (
      .clk    (clk),
      .wr_en  (lk_park),
      .wr_addr(lk_handle),
      .wr_data(lk_desc),
      .rd_en  (rp_read),
      .rd_addr(rp_addr),
      .rd_data(dram_rd_data)
  );

  // Replay walker: one descriptor every other cycle. A descriptor parked in this cycle
  // (rp_append) is not yet in rp_pcnt, and one parked in the cycle before (rp_pending) is
  // counted but joins the list only at the end of this cycle. The walker takes either by
  // its handle when no linked descriptor stands before it. Only a hit can park on the
  // line under replay, because a victim is idle, so the append skips the victim path.
  assign rp_append = lk_hit_park && (lk_hit_line == rp_line);
  assign rp_pending = pk_valid && (pk_line == rp_line);
  assign rp_linked_none = (rp_pcnt == {SAC_CNT_W{1'b0}}) ||
      (rp_pending && rp_pcnt == {{(SAC_CNT_W - 1) {1'b0}}, 1'b1});
  assign rp_linked_one = rp_pending ? (rp_pcnt == {{(SAC_CNT_W - 2) {1'b0}}, 2'd2}) :
      (rp_pcnt == {{(SAC_CNT_W - 1) {1'b0}}, 1'b1});
  assign rp_last = (rp_pcnt == {{(SAC_CNT_W - 1) {1'b0}}, 1'b1}) && !rp_append;
  assign rp_next = !rp_linked_one ? link[ln_head[rp_line]] : rp_pending ? pk_handle : lk_handle;
  assign rp_valid = (rp_phase == RP_HOLD) && !rp_stop;
  assign rp_process = (rp_desc[SAC_DSC_KIND_LSB+:2] == SK_KIND_PROCESS);
  assign rp_cache = !rp_drop && rp_process;
  reg [DSC_W-1:0] rp_drop_desc;

  always @(*) begin
    rp_drop_desc = rp_desc;
    rp_drop_desc[SAC_DSC_KIND_LSB+:2] = SK_KIND_DROP;
    rp_drop_desc[SAC_DSC_RSN_LSB+:8] = rp_drop_flt ? SK_RSN_SA_FAULTED : SK_RSN_CTX_INVALID;
  end

  assign rp_out_desc = (rp_drop && rp_process) ? rp_drop_desc : rp_desc;

  always @(*) begin
    rp_read   = 1'b0;
    rp_addr   = ln_head[rp_line];
    rp_finish = 1'b0;
    if (rp_stop && (rp_phase == RP_START || rp_phase == RP_HOLD)) begin
      rp_finish = 1'b1;
    end else if (rp_phase == RP_START) begin
      if (rp_linked_none && rp_pending) begin
        rp_addr = pk_handle;
        rp_read = 1'b1;
      end else if (rp_linked_none) begin
        rp_addr   = lk_handle;
        rp_read   = rp_append;
        rp_finish = !rp_append;
      end else begin
        rp_read = 1'b1;
      end
    end else if (rp_phase == RP_HOLD && dsp_rp_take) begin
      rp_addr   = rp_next;
      rp_read   = !rp_last;
      rp_finish = rp_last;
    end
  end

  // Leave the rest of the list parked when an install stops the line
  assign rp_abandon = rp_finish && rp_stop;

  assign rq_pop = (rp_phase == RP_IDLE) && (rq_count != {(SK_LINE_W + 1) {1'b0}});
  assign rq_slot_b = rq_wp + {{(SK_LINE_W - 1) {1'b0}}, rq_push_a};
  assign rq_slot_c = rq_slot_b + {{(SK_LINE_W - 1) {1'b0}}, rq_push_b};

  // Replay queue storage with three push ports. It sits outside the reset block, so that
  // the reset net does not gate its write enables.
  always @(posedge clk) begin
    if (rq_push_a) begin
      rq_mem[rq_wp] <= rq_line_a;
    end
    if (rq_push_b) begin
      rq_mem[rq_slot_b] <= rq_line_b;
    end
    if (rq_push_c) begin
      rq_mem[rq_slot_c] <= rq_line_c;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_phase <= RP_IDLE;
      rp_line <= {SK_LINE_W{1'b0}};
      rp_desc <= {DSC_W{1'b0}};
      rp_byp <= 1'b0;
      rp_byp_data <= {DSC_W{1'b0}};
      rq_wp <= {SK_LINE_W{1'b0}};
      rq_rp <= {SK_LINE_W{1'b0}};
      rq_count <= {(SK_LINE_W + 1) {1'b0}};
    end else begin
      rq_wp <= rq_slot_c + {{(SK_LINE_W - 1) {1'b0}}, rq_push_c};
      if (rq_pop) begin
        rp_line <= rq_mem[rq_rp];
        rq_rp   <= rq_rp + 1'b1;
      end
      rq_count <= rq_count + {{SK_LINE_W{1'b0}}, rq_push_a} + {{SK_LINE_W{1'b0}}, rq_push_b} +
          {{SK_LINE_W{1'b0}}, rq_push_c} - {{SK_LINE_W{1'b0}}, rq_pop};

      // Take a descriptor parked in the cycle of its own read from the lookup
      rp_byp <= rp_read && lk_park && (lk_handle == rp_addr);
      rp_byp_data <= lk_desc;
      case (rp_phase)
        RP_IDLE: begin
          if (rq_pop) begin
            rp_phase <= RP_START;
          end
        end
        RP_START: begin
          if (rp_finish) begin
            rp_phase <= RP_IDLE;
          end else if (rp_read) begin
            rp_phase <= RP_WAIT;
          end
        end
        RP_WAIT: begin
          rp_desc  <= rp_byp ? rp_byp_data : dram_rd_data;
          rp_phase <= RP_HOLD;
        end
        default: begin
          if (dsp_rp_take || rp_abandon) begin
            rp_phase <= rp_finish ? RP_IDLE : RP_WAIT;
          end
        end
      endcase
    end
  end

  // Park lists. A parked descriptor is linked one cycle after the lookup, to keep the
  // lookup decision out of the link write decode. Lookups park at most every other
  // cycle, so one link at a time is pending.
  assign pk_first = !ln_linked[pk_line] || (dsp_rp_take && rp_pending && rp_linked_one);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pk_valid  <= 1'b0;
      pk_line   <= {SK_LINE_W{1'b0}};
      pk_handle <= {SK_HANDLE_W{1'b0}};
      ln_linked <= {SK_LINES{1'b0}};
      for (i = 0; i < SK_LINES; i = i + 1) begin
        ln_head[i] <= {SK_HANDLE_W{1'b0}};
        ln_tail[i] <= {SK_HANDLE_W{1'b0}};
      end
      for (i = 0; i < SK_PAGES; i = i + 1) begin
        link[i] <= {SK_HANDLE_W{1'b0}};
      end
    end else begin
      // Register the park
      pk_valid <= lk_park;
      if (lk_park) begin
        pk_line   <= lk_line;
        pk_handle <= lk_handle;
      end

      // Advance the head past a replayed descriptor
      if (dsp_rp_take) begin
        ln_head[rp_line] <= link[ln_head[rp_line]];
        if (rp_linked_one) begin
          ln_linked[rp_line] <= 1'b0;
        end
      end

      // Chain the registered park behind the tail, or start the list with it
      if (pk_valid) begin
        ln_tail[pk_line]   <= pk_handle;
        ln_linked[pk_line] <= 1'b1;
        if (pk_first) begin
          ln_head[pk_line] <= pk_handle;
        end else begin
          link[ln_tail[pk_line]] <= pk_handle;
        end
      end
    end
  end

endmodule
