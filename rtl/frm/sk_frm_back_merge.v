// Egress back editor stream merge

module sk_frm_back_merge #(
    parameter JOB_W   = 528,
    parameter CLEAR_W = 320
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               sac_bj_valid,
    output wire               frm_bj_ready,
    input  wire               job_pool,
    input  wire [  JOB_W-1:0] job_word,
    input  wire [        7:0] job_line,
    input  wire               pool_done,
    output wire               frm_rel_valid,
    output wire [        7:0] frm_rel_line,
    input  wire               frm_fe_tap_valid,
    input  wire [      255:0] frm_fe_tdata,
    input  wire [       31:0] frm_fe_tkeep,
    input  wire               frm_fe_tlast,
    input  wire               frm_fe_clear,
    input  wire               gcm_be_tvalid,
    output wire               frm_be_tready,
    input  wire [      255:0] gcm_be_tdata,
    input  wire [       31:0] gcm_be_tkeep,
    input  wire               gcm_be_tlast,
    input  wire               gcm_be_clear,
    input  wire [        1:0] gcm_be_kind,
    input  wire               cbh_pkt_valid,
    output wire               frm_pkt_ready,
    input  wire [      127:0] cbh_pkt_iv,
    input  wire [      127:0] cbh_pkt_icv,
    input  wire               cbh_be_tvalid,
    output wire               frm_pool_tready,
    input  wire [      255:0] cbh_be_tdata,
    input  wire [       31:0] cbh_be_tkeep,
    input  wire               cbh_be_tlast,
    input  wire               cbh_be_clear,
    input  wire [        1:0] cbh_be_kind,
    input  wire               hold_ok,
    input  wire               tag_room,
    output wire               in_fire,
    output wire [      255:0] in_data,
    output wire [       31:0] in_keep,
    output wire               in_last,
    output wire               in_clear,
    output wire [        1:0] in_kind,
    output wire               in_pool,
    output wire [        7:0] item_slot,
    input  wire               plan_go,
    output wire [        7:0] plan_slot,
    output reg                plan_pool_p1,
    output wire [  JOB_W-1:0] job_rd_p1,
    output wire [      127:0] pool_iv_p1,
    output wire [      127:0] pool_icv_p1,
    output wire [CLEAR_W-1:0] pool_hdr_p1
);

  localparam SLOT_W = 8;
  localparam SLOTS = 256;
  localparam POOL_W = 5;
  localparam POOL_SLOTS = 32;
  localparam REL_SLOTS = 64;

  reg              running;

  // Count jobs per stream and items per slot
  reg  [ SLOT_W:0] gcm_wr_ptr;
  reg  [ SLOT_W:0] gcm_item_ptr;
  reg  [ SLOT_W:0] gcm_plan_ptr;
  reg  [ POOL_W:0] pool_wr_ptr;
  reg  [ POOL_W:0] pool_item_ptr;
  reg  [ POOL_W:0] pool_plan_ptr;
  reg  [ SLOT_W:0] item_ptr;
  reg  [ SLOT_W:0] plan_ptr;
  reg  [SLOTS-1:0] slot_pool;

  wire [ SLOT_W:0] gcm_jobs = gcm_wr_ptr - gcm_plan_ptr;
  wire [ POOL_W:0] pool_jobs = pool_wr_ptr - pool_plan_ptr;
  wire [ SLOT_W:0] slot_count = item_ptr - plan_ptr;
  wire             slot_room = (slot_count != SLOTS[SLOT_W:0]);

  assign item_slot = item_ptr[SLOT_W-1:0];
  assign plan_slot = plan_ptr[SLOT_W-1:0];

  // Accept a job into the queue of its stream
  wire rel_in_ready;
  wire gcm_room = (gcm_jobs != SLOTS[SLOT_W:0]);
  wire pool_room = (pool_jobs != POOL_SLOTS[POOL_W:0]) && rel_in_ready;
  wire job_push = sac_bj_valid && frm_bj_ready;
  wire gcm_push = job_push && !job_pool;
  wire pool_push = job_push && job_pool;

  assign frm_bj_ready = running && (job_pool ? pool_room : gcm_room);

  // Pick the next item at a boundary, alternating when both streams wait
  reg  gcm_mid;
  reg  pool_mid;
  reg  prefer_pool;

  wire boundary = !gcm_mid && !pool_mid;
  wire gcm_can = boundary && (gcm_wr_ptr != gcm_item_ptr) && tag_room && slot_room;
  wire pool_can = boundary && (pool_wr_ptr != pool_item_ptr) && slot_room;
  wire gcm_want = gcm_can && gcm_be_tvalid && hold_ok;
  wire pool_want = pool_can && cbh_pkt_valid;

  assign frm_pkt_ready = running && pool_can && (prefer_pool || !gcm_want);
  assign frm_be_tready = running && hold_ok && (gcm_mid || (gcm_can && !(prefer_pool && pool_want)));
  assign frm_pool_tready = running && hold_ok && pool_mid;

  wire pool_take = cbh_pkt_valid && frm_pkt_ready;
  wire gcm_fire = gcm_be_tvalid && frm_be_tready;
  wire pool_fire = cbh_be_tvalid && frm_pool_tready;

  // Present one merged beat
  assign in_fire  = gcm_fire || pool_fire;
  assign in_data  = pool_mid ? cbh_be_tdata : gcm_be_tdata;
  assign in_keep  = pool_mid ? cbh_be_tkeep : gcm_be_tkeep;
  assign in_last  = pool_mid ? cbh_be_tlast : gcm_be_tlast;
  assign in_clear = pool_mid ? cbh_be_clear : gcm_be_clear;
  assign in_kind  = pool_mid ? cbh_be_kind : gcm_be_kind;
  assign in_pool  = pool_mid;

  // Advance the stream state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running       <= 1'b0;
      gcm_mid       <= 1'b0;
      pool_mid      <= 1'b0;
      prefer_pool   <= 1'b0;
      gcm_wr_ptr    <= {(SLOT_W + 1) {1'b0}};
      gcm_item_ptr  <= {(SLOT_W + 1) {1'b0}};
      pool_wr_ptr   <= {(POOL_W + 1) {1'b0}};
      pool_item_ptr <= {(POOL_W + 1) {1'b0}};
      item_ptr      <= {(SLOT_W + 1) {1'b0}};
    end else begin
      running <= 1'b1;
      if (gcm_push) begin
        gcm_wr_ptr <= gcm_wr_ptr + 1'b1;
      end
      if (pool_push) begin
        pool_wr_ptr <= pool_wr_ptr + 1'b1;
      end
      if (gcm_fire) begin
        gcm_mid <= !gcm_be_tlast;
        if (boundary) begin
          prefer_pool <= 1'b1;
        end
        if (gcm_be_tlast) begin
          gcm_item_ptr <= gcm_item_ptr + 1'b1;
        end
      end
      if (pool_take) begin
        pool_mid      <= 1'b1;
        prefer_pool   <= 1'b0;
        pool_item_ptr <= pool_item_ptr + 1'b1;
      end
      if (pool_fire && cbh_be_tlast) begin
        pool_mid <= 1'b0;
      end
      if (in_fire && in_last) begin
        item_ptr <= item_ptr + 1'b1;
      end
    end
  end

  // Mark the stream of each finished item
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pool <= {SLOTS{1'b0}};
    end else if (in_fire && in_last) begin
      slot_pool[item_slot] <= pool_mid;
    end
  end

  // Read jobs back in slot order
  wire plan_pool = slot_pool[plan_slot];
  wire gcm_rd = plan_go && !plan_pool;
  wire pool_rd = plan_go && plan_pool;
  wire [JOB_W-1:0] gcm_job_p1;
  wire [JOB_W-1:0] pool_job_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gcm_plan_ptr  <= {(SLOT_W + 1) {1'b0}};
      pool_plan_ptr <= {(POOL_W + 1) {1'b0}};
      plan_ptr      <= {(SLOT_W + 1) {1'b0}};
      plan_pool_p1  <= 1'b0;
    end else begin
      if (plan_go) begin
        plan_ptr     <= plan_ptr + 1'b1;
        plan_pool_p1 <= plan_pool;
      end
      if (gcm_rd) begin
        gcm_plan_ptr <= gcm_plan_ptr + 1'b1;
      end
      if (pool_rd) begin
        pool_plan_ptr <= pool_plan_ptr + 1'b1;
      end
    end
  end

  sk_ram_1r1w #(
      .DEPTH (SLOTS),
      .WIDTH (JOB_W),
      .ADDR_W(SLOT_W)
  ) u_gcm_jobs (
      .clk    (clk),
      .wr_en  (gcm_push),
      .wr_addr(gcm_wr_ptr[SLOT_W-1:0]),
      .wr_data(job_word),
      .rd_en  (gcm_rd),
      .rd_addr(gcm_plan_ptr[SLOT_W-1:0]),
      .rd_data(gcm_job_p1)
  );

  sk_ram_1r1w #(
      .DEPTH (POOL_SLOTS),
      .WIDTH (JOB_W),
      .ADDR_W(POOL_W)
  ) u_pool_jobs (
      .clk    (clk),
      .wr_en  (pool_push),
      .wr_addr(pool_wr_ptr[POOL_W-1:0]),
      .wr_data(job_word),
      .rd_en  (pool_rd),
      .rd_addr(pool_plan_ptr[POOL_W-1:0]),
      .rd_data(pool_job_p1)
  );

  // Keep the IV and ICV of each pool packet until its header is built
  sk_ram_1r1w #(
      .DEPTH (POOL_SLOTS),
      .WIDTH (256),
      .ADDR_W(POOL_W)
  ) u_pool_done (
      .clk    (clk),
      .wr_en  (pool_take),
      .wr_addr(pool_item_ptr[POOL_W-1:0]),
      .wr_data({cbh_pkt_iv, cbh_pkt_icv}),
      .rd_en  (pool_rd),
      .rd_addr(pool_plan_ptr[POOL_W-1:0]),
      .rd_data({pool_iv_p1, pool_icv_p1})
  );

  // Take the transport header of pool items off the front stream. The pool carries text only, so
  // the header of each item is stored in pool order at its first text beat, tunnel items included.
  reg     [        255:0] tap_keep_mask;
  reg     [        255:0] tap_low;
  reg     [CLEAR_W-257:0] tap_high;
  reg                     tap_second;
  reg                     tap_text;
  reg     [     POOL_W:0] tap_ptr;
  wire    [        255:0] tap_data = frm_fe_tdata & tap_keep_mask;
  wire                    tap_clear = frm_fe_tap_valid && frm_fe_clear;
  wire                    tap_store = frm_fe_tap_valid && !frm_fe_clear && !tap_text;
  integer                 k;

  always @(*) begin
    for (k = 0; k < 32; k = k + 1) begin
      tap_keep_mask[8*k+:8] = {8{frm_fe_tkeep[k]}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_second <= 1'b0;
      tap_text   <= 1'b0;
      tap_ptr    <= {(POOL_W + 1) {1'b0}};
    end else if (frm_fe_tap_valid) begin
      if (frm_fe_clear) begin
        tap_second <= 1'b1;
      end else begin
        tap_text <= !frm_fe_tlast;
        if (frm_fe_tlast) begin
          tap_second <= 1'b0;
        end
      end
      if (tap_store) begin
        tap_ptr <= tap_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tap_clear && !tap_second) begin
      tap_low  <= tap_data;
      tap_high <= {(CLEAR_W - 256) {1'b0}};
    end
    if (tap_clear && tap_second) begin
      tap_high <= tap_data[CLEAR_W-257:0];
    end
  end

  sk_ram_1r1w #(
      .DEPTH (POOL_SLOTS),
      .WIDTH (CLEAR_W),
      .ADDR_W(POOL_W)
  ) u_pool_hdr (
      .clk    (clk),
      .wr_en  (tap_store),
      .wr_addr(tap_ptr[POOL_W-1:0]),
      .wr_data({tap_high, tap_low}),
      .rd_en  (pool_rd),
      .rd_addr(pool_plan_ptr[POOL_W-1:0]),
      .rd_data(pool_hdr_p1)
  );

  assign job_rd_p1 = plan_pool_p1 ? pool_job_p1 : gcm_job_p1;

  // Release the line of each pool job once its packet has left. A line stays queued from dispatch
  // until a cycle after its last beat is taken, so up to 42 lines can wait (32 queued jobs, 8 header
  // credits, the output beat and the release flop). The queue is sized past that and still gates
  // the pool queue.
  wire       rel_out_valid;
  wire [6:0] rel_count;

  sk_fifo #(
      .WIDTH(8),
      .DEPTH(REL_SLOTS),
      .CNT_W(7)
  ) u_rel_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pool_push),
      .in_ready (rel_in_ready),
      .in_data  (job_line),
      .out_valid(rel_out_valid),
      .out_ready(pool_done),
      .out_data (frm_rel_line),
      .count    (rel_count)
  );

  assign frm_rel_valid = pool_done;

  wire unused_rel = &{1'b0, rel_out_valid, rel_count};

endmodule
