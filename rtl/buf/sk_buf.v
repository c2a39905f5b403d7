// Packet store

module sk_buf #(
    parameter PAGES = 256
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_axis_pkt_tvalid,
    output wire         s_axis_pkt_tready,
    input  wire [255:0] s_axis_pkt_tdata,
    input  wire [ 31:0] s_axis_pkt_tkeep,
    input  wire         s_axis_pkt_tlast,
    input  wire [ 15:0] s_axis_pkt_tuser,
    input  wire         frm_in_hold,
    output reg          buf_tap_valid,
    output reg  [255:0] buf_tap_data,
    output reg  [ 31:0] buf_tap_keep,
    output reg          buf_tap_last,
    output reg  [ 15:0] buf_tap_user,
    output reg          buf_tap_first,
    output reg  [  7:0] buf_tap_handle,
    output reg          buf_tap_oversize,
    input  wire         frm_rd_valid,
    output wire         buf_rd_ready,
    input  wire [  7:0] frm_rd_handle,
    input  wire [ 13:0] frm_rd_len,
    input  wire         frm_rd_discard,
    output wire         buf_rd_tvalid,
    input  wire         frm_rd_tready,
    output wire [255:0] buf_rd_tdata,
    output wire [ 31:0] buf_rd_tkeep,
    output wire         buf_rd_tlast,
    output wire [  8:0] buf_free_pages
);

  `include "sk_defs.vh"

  localparam PAGE_W = $clog2(PAGES);
  localparam BEAT_W = 3;
  localparam ADDR_W = PAGE_W + BEAT_W;
  localparam STORE_W = 9;
  localparam MAX_BEATS_NUM = SK_MAX_PKT / SK_BEAT_BYTES;
  localparam [STORE_W-1:0] MAX_BEATS = MAX_BEATS_NUM[STORE_W-1:0];
  localparam LAST_BEAT_NUM = SK_PAGE_BEATS - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_NUM[BEAT_W-1:0];

  // Input packet state
  reg                     in_enable;
  reg                     in_mid;
  reg     [   BEAT_W-1:0] in_beat;
  reg     [  STORE_W-1:0] in_stored;
  reg     [   PAGE_W-1:0] in_page;
  reg     [   PAGE_W-1:0] in_handle;

  wire                    in_storing;
  wire                    in_need_page;
  wire                    in_take;
  wire                    in_new_page;
  wire    [   PAGE_W-1:0] in_beat_page;

  // Spare page taken ahead from the free list
  reg                     spare_valid;
  reg     [   PAGE_W-1:0] spare_page;

  wire                    free_pop;
  wire                    free_head_valid;
  wire    [   PAGE_W-1:0] free_head;
  wire    [     PAGE_W:0] free_count;
  wire                    free_push;
  wire    [   PAGE_W-1:0] free_push_page;

  // Page links. An end page holds its last beat index in link_next.
  reg     [   PAGE_W-1:0] link_next       [0:PAGES-1];
  reg     [    PAGES-1:0] link_end;
  wire    [   PAGE_W-1:0] look_page;

  // Write port
  wire                    wr_valid;
  wire    [   ADDR_W-1:0] wr_addr;
  wire                    wr_ready;

  // Read side
  wire                    ram_rd_valid;
  wire    [   ADDR_W-1:0] ram_rd_addr;
  wire    [SK_DATA_W-1:0] ram_rd_data;

  integer                 page;

  // Accept a beat
  assign in_storing = (in_stored != MAX_BEATS);
  assign in_need_page = in_storing & (in_beat == {BEAT_W{1'b0}});
  assign s_axis_pkt_tready = in_enable & ~(~in_mid & frm_in_hold) &
      ~(in_need_page & ~spare_valid) & ~(in_storing & ~wr_ready);
  assign in_take = s_axis_pkt_tvalid & s_axis_pkt_tready;
  assign in_new_page = in_take & in_need_page;
  assign in_beat_page = in_need_page ? spare_page : in_page;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_enable <= 1'b0;
      in_mid <= 1'b0;
      in_beat <= {BEAT_W{1'b0}};
      in_stored <= {STORE_W{1'b0}};
      in_page <= {PAGE_W{1'b0}};
      in_handle <= {PAGE_W{1'b0}};
    end else begin
      in_enable <= 1'b1;
      if (in_take) begin
        if (s_axis_pkt_tlast) begin
          in_mid <= 1'b0;
          in_beat <= {BEAT_W{1'b0}};
          in_stored <= {STORE_W{1'b0}};
        end else begin
          in_mid <= 1'b1;
          if (in_storing) begin
            in_beat   <= in_beat + 1'b1;
            in_stored <= in_stored + 1'b1;
          end
        end
        if (in_new_page) begin
          in_page <= spare_page;
        end
        if (~in_mid) begin
          in_handle <= spare_page;
        end
      end
    end
  end

  // Refill the spare page from the free list
  assign free_pop = free_head_valid & (~spare_valid | in_new_page);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid <= 1'b0;
      spare_page  <= {PAGE_W{1'b0}};
    end else if (free_pop) begin
      spare_valid <= 1'b1;
      spare_page  <= free_head;
    end else if (in_new_page) begin
      spare_valid <= 1'b0;
    end
  end

  sk_buf_free #(
      .PAGES (PAGES),
      .PAGE_W(PAGE_W)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (free_push),
      .push_page (free_push_page),
      .pop       (free_pop),
      .head_valid(free_head_valid),
      .head_page (free_head),
      .count     (free_count)
  );

  assign buf_free_pages = free_count + {{PAGE_W{1'b0}}, spare_valid};

  // Link the previous page on a crossing and mark the end page at tlast
  always @(posedge clk) begin
    for (page = 0; page < PAGES; page = page + 1) begin
      if (in_new_page && in_mid && (in_page == page[PAGE_W-1:0])) begin
        link_next[page] <= spare_page;
        link_end[page]  <= 1'b0;
      end
      if (in_take && s_axis_pkt_tlast && (in_beat_page == page[PAGE_W-1:0])) begin
        link_next[page] <= {{(PAGE_W - BEAT_W) {1'b0}}, in_storing ? in_beat : LAST_BEAT};
        link_end[page]  <= 1'b1;
      end
    end
  end

  // Write stored beats straight into the banked RAM, so that a read
  // request that follows the tap of tlast always finds the last beat.
  assign wr_valid = in_take & in_storing;
  assign wr_addr  = {in_beat_page, in_beat + in_beat_page[BEAT_W-1:0]};

  sk_bank_ram #(
      .DEPTH (PAGES * SK_PAGE_BEATS),
      .WIDTH (SK_DATA_W),
      .BANKS (SK_PAGE_BEATS),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_addr (wr_addr),
      .wr_data (s_axis_pkt_tdata),
      .rd_valid(ram_rd_valid),
      .rd_addr (ram_rd_addr),
      .rd_data (ram_rd_data)
  );

  // Tap every accepted beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_tap_valid <= 1'b0;
    end else begin
      buf_tap_valid <= in_take;
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      buf_tap_data     <= s_axis_pkt_tdata;
      buf_tap_keep     <= s_axis_pkt_tkeep;
      buf_tap_last     <= s_axis_pkt_tlast;
      buf_tap_user     <= s_axis_pkt_tuser;
      buf_tap_first    <= ~in_mid;
      buf_tap_handle   <= in_mid ? in_handle : spare_page;
      buf_tap_oversize <= s_axis_pkt_tlast & ~in_storing;
    end
  end

  sk_buf_rd #(
      .PAGE_W(PAGE_W),
      .ADDR_W(ADDR_W)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (in_enable),
      .frm_rd_valid  (frm_rd_valid),
      .buf_rd_ready  (buf_rd_ready),
      .frm_rd_handle (frm_rd_handle),
      .frm_rd_len    (frm_rd_len),
      .frm_rd_discard(frm_rd_discard),
      .buf_rd_tvalid (buf_rd_tvalid),
      .frm_rd_tready (frm_rd_tready),
      .buf_rd_tdata  (buf_rd_tdata),
      .buf_rd_tkeep  (buf_rd_tkeep),
      .buf_rd_tlast  (buf_rd_tlast),
      .look_page     (look_page),
      .look_next     (link_next[look_page]),
      .look_end      (link_end[look_page]),
      .ram_rd_valid  (ram_rd_valid),
      .ram_rd_addr   (ram_rd_addr),
      .ram_rd_data   (ram_rd_data),
      .free_push     (free_push),
      .free_page     (free_push_page)
  );

endmodule
