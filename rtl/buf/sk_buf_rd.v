// Packet store read engine

module sk_buf_rd #(
    parameter PAGE_W = 8,
    parameter ADDR_W = 11
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              enable,
    input  wire              frm_rd_valid,
    output wire              buf_rd_ready,
    input  wire [       7:0] frm_rd_handle,
    input  wire [      13:0] frm_rd_len,
    input  wire              frm_rd_discard,
    output wire              buf_rd_tvalid,
    input  wire              frm_rd_tready,
    output wire [     255:0] buf_rd_tdata,
    output wire [      31:0] buf_rd_tkeep,
    output wire              buf_rd_tlast,
    output wire [PAGE_W-1:0] look_page,
    input  wire [PAGE_W-1:0] look_next,
    input  wire              look_end,
    output wire              ram_rd_valid,
    output wire [ADDR_W-1:0] ram_rd_addr,
    input  wire [     255:0] ram_rd_data,
    output wire              free_push,
    output wire [PAGE_W-1:0] free_page
);

  `include "sk_defs.vh"

  localparam BEAT_W = 3;
  localparam COUNT_W = 10;
  localparam OUT_W = SK_DATA_W + SK_KEEP_W + 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_CNT_W = 3;
  localparam [OUT_CNT_W-1:0] CREDITS = OUT_DEPTH;
  localparam LAST_BEAT_NUM = SK_PAGE_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_NUM[BEAT_W-1:0];
  localparam [SK_KEEP_W-1:0] KEEP_ALL = {SK_KEEP_W{1'b1}};

  // Pending request
  reg                  req_valid;
  reg  [   PAGE_W-1:0] req_handle;
  reg  [  COUNT_W-1:0] req_beats;
  reg  [SK_KEEP_W-1:0] req_keep;
  reg                  req_discard;

  wire                 req_take;
  wire [  COUNT_W-1:0] len_beats;

  // Engine
  reg                  engine_active;
  reg  [   PAGE_W-1:0] engine_page;
  reg  [   BEAT_W-1:0] engine_beat;
  reg  [  COUNT_W-1:0] engine_left;
  reg  [SK_KEEP_W-1:0] engine_keep;
  reg                  engine_discard;

  wire                 free_phase;
  wire                 credit_ok;
  wire                 issue;
  wire                 chain_end;
  wire                 last_by_len;
  wire                 page_done;
  wire                 engine_done;
  wire                 engine_load;

  // Read pipeline and output queue
  reg  [OUT_CNT_W-1:0] outstanding;
  reg                  meta_valid_s1;
  reg                  meta_last_s1;
  reg  [SK_KEEP_W-1:0] meta_keep_s1;
  reg                  meta_valid_s2;
  reg                  meta_last_s2;
  reg  [SK_KEEP_W-1:0] meta_keep_s2;

  wire                 out_push;
  wire                 out_pop;
  wire [    OUT_W-1:0] out_data;

  // The credit count keeps the output queue from filling, so its ready and
  // count are left open.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUT_CNT_W-1:0] out_count;
  wire                 out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept a request into the pending slot
  assign buf_rd_ready = enable & ~req_valid;
  assign len_beats = {1'b0, frm_rd_len[SK_LEN_W-1:5]} + {9'd0, |frm_rd_len[4:0]};
  assign engine_load = req_valid & (~engine_active | engine_done);
  assign req_take = frm_rd_valid & buf_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (req_take) begin
      req_valid <= 1'b1;
    end else if (engine_load) begin
      req_valid <= 1'b0;
    end
  end

  // Work out beats and last keep at the request
  always @(posedge clk) begin
    if (req_take) begin
      req_handle  <= frm_rd_handle[PAGE_W-1:0];
      req_beats   <= len_beats;
      req_keep    <= (frm_rd_len[4:0] == 5'd0) ? KEEP_ALL : ~(KEEP_ALL << frm_rd_len[4:0]);
      req_discard <= frm_rd_discard;
    end
  end

  // Step through the page chain
  assign free_phase = engine_discard | (engine_left == {COUNT_W{1'b0}});
  assign credit_ok = (outstanding != CREDITS);
  assign issue = engine_active & ~free_phase & credit_ok;
  assign chain_end = look_end & (engine_beat == look_next[BEAT_W-1:0]);
  assign last_by_len = (engine_left == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  assign page_done = (engine_beat == LAST_BEAT) | chain_end;
  assign engine_done = (issue & chain_end) | (engine_active & free_phase & look_end);

  assign look_page = engine_page;
  assign ram_rd_valid = issue;
  assign ram_rd_addr = {engine_page, engine_beat + engine_page[BEAT_W-1:0]};
  assign free_push = (issue & page_done) | (engine_active & free_phase);
  assign free_page = engine_page;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_active <= 1'b0;
      engine_page <= {PAGE_W{1'b0}};
      engine_beat <= {BEAT_W{1'b0}};
      engine_left <= {COUNT_W{1'b0}};
      engine_keep <= KEEP_ALL;
      engine_discard <= 1'b0;
    end else if (engine_load) begin
      engine_active <= 1'b1;
      engine_page <= req_handle;
      engine_beat <= {BEAT_W{1'b0}};
      engine_left <= req_beats;
      engine_keep <= req_keep;
      engine_discard <= req_discard;
    end else if (engine_done) begin
      engine_active <= 1'b0;
    end else if (issue) begin
      engine_left <= engine_left - 1'b1;
      if (page_done) begin
        engine_page <= look_next;
        engine_beat <= {BEAT_W{1'b0}};
      end else begin
        engine_beat <= engine_beat + 1'b1;
      end
    end else if (engine_active & free_phase) begin
      engine_page <= look_next;
    end
  end

  // Carry keep and last beside the RAM read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_s1 <= 1'b0;
      meta_valid_s2 <= 1'b0;
    end else begin
      meta_valid_s1 <= issue;
      meta_valid_s2 <= meta_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      meta_last_s1 <= last_by_len | chain_end;
      meta_keep_s1 <= last_by_len ? engine_keep : KEEP_ALL;
    end
    if (meta_valid_s1) begin
      meta_last_s2 <= meta_last_s1;
      meta_keep_s2 <= meta_keep_s1;
    end
  end

  // Count beats between issue and output
  assign out_push = meta_valid_s2;
  assign out_pop  = buf_rd_tvalid & frm_rd_tready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= {OUT_CNT_W{1'b0}};
    end else if (issue & ~out_pop) begin
      outstanding <= outstanding + 1'b1;
    end else if (out_pop & ~issue) begin
      outstanding <= outstanding - 1'b1;
    end
  end

  sk_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  ({meta_last_s2, meta_keep_s2, ram_rd_data}),
      .out_valid(buf_rd_tvalid),
      .out_ready(frm_rd_tready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign {buf_rd_tlast, buf_rd_tkeep, buf_rd_tdata} = out_data;

endmodule
