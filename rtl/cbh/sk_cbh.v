// CBC with HMAC pool

module sk_cbh #(
    parameter DIRECTION = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         sac_kj_valid,
    output wire         cbh_kj_ready,
    input  wire [255:0] job_rk_pair,
    input  wire         job_key256,
    input  wire [511:0] job_hk,
    input  wire [ 31:0] job_spi,
    input  wire [ 63:0] job_seq,
    input  wire         job_esn,
    input  wire [127:0] job_iv,
    input  wire [ 13:0] job_text_len,
    input  wire         frm_fe_tvalid,
    output wire         cbh_fe_tready,
    input  wire [255:0] frm_fe_tdata,
    input  wire [ 31:0] frm_fe_tkeep,
    input  wire         frm_fe_tlast,
    input  wire         frm_fe_clear,
    input  wire [  1:0] frm_fe_kind,
    output wire         cbh_be_tvalid,
    input  wire         frm_be_tready,
    output wire [255:0] cbh_be_tdata,
    output wire [ 31:0] cbh_be_tkeep,
    output wire         cbh_be_tlast,
    output wire         cbh_be_clear,
    output wire [  1:0] cbh_be_kind,
    input  wire         frm_icv_valid,
    output wire         cbh_icv_ready,
    input  wire [127:0] frm_icv,
    input  wire [127:0] frm_icv_iv,
    output wire         cbh_pkt_valid,
    input  wire         frm_pkt_ready,
    output wire [127:0] cbh_pkt_iv,
    output wire [127:0] cbh_pkt_icv,
    output wire         cbh_pkt_icv_ok
);

  `include "sk_defs.vh"
  `include "sk_cbh_defs.vh"

  localparam ENGINES = SK_CBH_ENGINES;
  localparam ENG_W = SK_CBH_ENG_W;
  localparam ADDR_W = SK_CBH_RING_ADDR_W;
  localparam BLOCK_W = SK_CBH_BLOCK_W;

  reg                             active_q;
  wire [             BLOCK_W-1:0] job_iv_stream;
  wire [             BLOCK_W-1:0] job_icv_stream;
  wire [     ENGINES*BLOCK_W-1:0] done_iv;
  wire [     ENGINES*BLOCK_W-1:0] done_icv;

  // Distributor
  wire                            dist_wr_valid;
  wire                            ring_dist_ready;
  wire                            ring_dist_busy;
  wire [              ADDR_W-1:0] dist_wr_addr;
  wire [           SK_DATA_W-1:0] dist_wr_data;
  wire [             ENGINES-1:0] dist_job_valid;
  wire [    SK_CBH_RK_PAIR_W-1:0] dist_job_rk_pair;
  wire                            dist_job_key256;
  wire [        SK_CBH_PAD_W-1:0] dist_job_ipad;
  wire [        SK_CBH_PAD_W-1:0] dist_job_opad;
  wire [                    31:0] dist_job_spi;
  wire [                    63:0] dist_job_seq;
  wire                            dist_job_esn;
  wire [             BLOCK_W-1:0] dist_job_iv;
  wire [             BLOCK_W-1:0] dist_job_icv;
  wire [     SK_CBH_BLOCKS_W-1:0] dist_job_blocks;
  wire [        SK_CBH_TAG_W-1:0] dist_job_tag;
  wire                            dist_job_fire;
  wire [               ENG_W-1:0] dist_job_engine;
  wire [              ADDR_W-1:0] dist_job_start;
  wire [      SK_CBH_BEATS_W-1:0] dist_job_beats;
  wire [        SK_CBH_DSC_W-1:0] dist_desc;

  // Engines
  wire [             ENGINES-1:0] eng_job_ready;
  wire [             ENGINES-1:0] eng_in_ready;
  wire [             ENGINES-1:0] eng_out_valid;
  wire [   ENGINES*SK_DATA_W-1:0] eng_out_data;
  wire [             ENGINES-1:0] eng_done_valid;
  wire [ENGINES*SK_CBH_TAG_W-1:0] eng_done_tag;
  wire [     ENGINES*BLOCK_W-1:0] eng_done_iv;
  wire [     ENGINES*BLOCK_W-1:0] eng_done_icv;
  wire [             ENGINES-1:0] eng_done_icv_ok;

  // Ring
  wire [             ENGINES-1:0] ring_in_valid;
  wire [   ENGINES*SK_DATA_W-1:0] ring_in_data;
  wire [             ENGINES-1:0] ring_out_ready;
  wire [             ENGINES-1:0] ring_wb_busy;
  wire                            ring_coll_valid;
  wire                            ring_coll_ready;
  wire [           SK_DATA_W-1:0] ring_coll_data;
  wire [       SK_CBH_SIDE_W-1:0] ring_coll_side;

  // Collector
  wire [             ENGINES-1:0] coll_done_ready;
  wire                            coll_done_fire;
  wire [               ENG_W-1:0] coll_done_engine;
  wire                            coll_rd_valid;
  wire [              ADDR_W-1:0] coll_rd_addr;
  wire [       SK_CBH_SIDE_W-1:0] coll_rd_side;
  wire                            coll_release;
  wire                            coll_desc_ready;

  // Swap blocks between the port order of sk_gcm, byte 0 in the top bits, and
  // the stream order of the engines, byte 0 in the low bits
  function [BLOCK_W-1:0] swap_bytes;
    input [BLOCK_W-1:0] block;
    integer index;
    begin
      for (index = 0; index < BLOCK_W / 8; index = index + 1) begin
        swap_bytes[8*index+:8] = block[BLOCK_W-8-8*index+:8];
      end
    end
  endfunction

  // Open the ports one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  sk_cbh_dist #(
      .DIRECTION(DIRECTION),
      .DESC_W   (SK_CBH_DSC_W)
  ) u_dist (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          (active_q),
      .sac_kj_valid    (sac_kj_valid),
      .cbh_kj_ready    (cbh_kj_ready),
      .job_rk_pair     (job_rk_pair),
      .job_key256      (job_key256),
      .job_hk          (job_hk),
      .job_spi         (job_spi),
      .job_seq         (job_seq),
      .job_esn         (job_esn),
      .job_iv          (job_iv),
      .job_text_len    (job_text_len),
      .frm_icv_valid   (frm_icv_valid),
      .cbh_icv_ready   (cbh_icv_ready),
      .frm_icv         (frm_icv),
      .frm_icv_iv      (frm_icv_iv),
      .frm_fe_tvalid   (frm_fe_tvalid),
      .cbh_fe_tready   (cbh_fe_tready),
      .frm_fe_tdata    (frm_fe_tdata),
      .frm_fe_tkeep    (frm_fe_tkeep),
      .frm_fe_tlast    (frm_fe_tlast),
      .frm_fe_clear    (frm_fe_clear),
      .frm_fe_kind     (frm_fe_kind),
      .dist_wr_valid   (dist_wr_valid),
      .ring_dist_ready (ring_dist_ready),
      .ring_dist_busy  (ring_dist_busy),
      .dist_wr_addr    (dist_wr_addr),
      .dist_wr_data    (dist_wr_data),
      .coll_release    (coll_release),
      .coll_desc_ready (coll_desc_ready),
      .coll_done_fire  (coll_done_fire),
      .coll_done_engine(coll_done_engine),
      .dist_job_valid  (dist_job_valid),
      .eng_job_ready   (eng_job_ready),
      .dist_job_rk_pair(dist_job_rk_pair),
      .dist_job_key256 (dist_job_key256),
      .dist_job_ipad   (dist_job_ipad),
      .dist_job_opad   (dist_job_opad),
      .dist_job_spi    (dist_job_spi),
      .dist_job_seq    (dist_job_seq),
      .dist_job_esn    (dist_job_esn),
      .dist_job_iv     (dist_job_iv),
      .dist_job_icv    (dist_job_icv),
      .dist_job_blocks (dist_job_blocks),
      .dist_job_tag    (dist_job_tag),
      .dist_job_fire   (dist_job_fire),
      .dist_job_engine (dist_job_engine),
      .dist_job_start  (dist_job_start),
      .dist_job_beats  (dist_job_beats),
      .dist_desc       (dist_desc)
  );

  sk_cbh_ring #(
      .SIDE_W(SK_CBH_SIDE_W)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .dist_wr_valid  (dist_wr_valid),
      .ring_dist_ready(ring_dist_ready),
      .ring_dist_busy (ring_dist_busy),
      .dist_wr_addr   (dist_wr_addr),
      .dist_wr_data   (dist_wr_data),
      .dist_job_fire  (dist_job_fire),
      .dist_job_engine(dist_job_engine),
      .dist_job_start (dist_job_start),
      .dist_job_beats (dist_job_beats),
      .ring_in_valid  (ring_in_valid),
      .eng_in_ready   (eng_in_ready),
      .ring_in_data   (ring_in_data),
      .eng_out_valid  (eng_out_valid),
      .ring_out_ready (ring_out_ready),
      .eng_out_data   (eng_out_data),
      .ring_wb_busy   (ring_wb_busy),
      .coll_rd_valid  (coll_rd_valid),
      .ring_coll_ready(ring_coll_ready),
      .coll_rd_addr   (coll_rd_addr),
      .coll_rd_side   (coll_rd_side),
      .ring_coll_valid(ring_coll_valid),
      .ring_coll_data (ring_coll_data),
      .ring_coll_side (ring_coll_side)
  );

  // Eight engines on the broadcast job bus
  assign job_iv_stream  = swap_bytes(dist_job_iv);
  assign job_icv_stream = swap_bytes(dist_job_icv);

  genvar gen_engine;
  generate
    for (gen_engine = 0; gen_engine < ENGINES; gen_engine = gen_engine + 1) begin : g_engine
      sk_cbh_eng #(
          .DIRECTION(DIRECTION)
      ) u_eng (
          .clk            (clk),
          .rst_n          (rst_n),
          .job_valid      (dist_job_valid[gen_engine]),
          .eng_job_ready  (eng_job_ready[gen_engine]),
          .job_rk_pair    (dist_job_rk_pair),
          .job_key256     (dist_job_key256),
          .job_ipad       (dist_job_ipad),
          .job_opad       (dist_job_opad),
          .job_spi        (dist_job_spi),
          .job_seq        (dist_job_seq),
          .job_esn        (dist_job_esn),
          .job_iv         (job_iv_stream),
          .job_icv        (job_icv_stream),
          .job_blocks     (dist_job_blocks),
          .job_tag        (dist_job_tag),
          .in_valid       (ring_in_valid[gen_engine]),
          .eng_in_ready   (eng_in_ready[gen_engine]),
          .in_data        (ring_in_data[SK_DATA_W*gen_engine+:SK_DATA_W]),
          .eng_out_valid  (eng_out_valid[gen_engine]),
          .out_ready      (ring_out_ready[gen_engine]),
          .eng_out_data   (eng_out_data[SK_DATA_W*gen_engine+:SK_DATA_W]),
          .eng_done_valid (eng_done_valid[gen_engine]),
          .done_ready     (coll_done_ready[gen_engine]),
          .eng_done_tag   (eng_done_tag[SK_CBH_TAG_W*gen_engine+:SK_CBH_TAG_W]),
          .eng_done_iv    (done_iv[BLOCK_W*gen_engine+:BLOCK_W]),
          .eng_done_icv   (done_icv[BLOCK_W*gen_engine+:BLOCK_W]),
          .eng_done_icv_ok(eng_done_icv_ok[gen_engine])
      );

      assign eng_done_iv[BLOCK_W*gen_engine+:BLOCK_W] = swap_bytes(
          done_iv[BLOCK_W*gen_engine+:BLOCK_W]
      );
      assign eng_done_icv[BLOCK_W*gen_engine+:BLOCK_W] = swap_bytes(
          done_icv[BLOCK_W*gen_engine+:BLOCK_W]
      );
    end
  endgenerate

  sk_cbh_coll #(
      .DESC_W(SK_CBH_DSC_W),
      .SIDE_W(SK_CBH_SIDE_W)
  ) u_coll (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          (active_q),
      .dist_job_fire   (dist_job_fire),
      .dist_desc       (dist_desc),
      .coll_desc_ready (coll_desc_ready),
      .eng_done_valid  (eng_done_valid),
      .eng_done_tag    (eng_done_tag),
      .coll_done_ready (coll_done_ready),
      .eng_done_iv     (eng_done_iv),
      .eng_done_icv    (eng_done_icv),
      .eng_done_icv_ok (eng_done_icv_ok),
      .ring_wb_busy    (ring_wb_busy),
      .coll_done_fire  (coll_done_fire),
      .coll_done_engine(coll_done_engine),
      .coll_rd_valid   (coll_rd_valid),
      .ring_coll_ready (ring_coll_ready),
      .coll_rd_addr    (coll_rd_addr),
      .coll_rd_side    (coll_rd_side),
      .ring_coll_valid (ring_coll_valid),
      .ring_coll_data  (ring_coll_data),
      .ring_coll_side  (ring_coll_side),
      .coll_release    (coll_release),
      .cbh_pkt_valid   (cbh_pkt_valid),
      .frm_pkt_ready   (frm_pkt_ready),
      .cbh_pkt_iv      (cbh_pkt_iv),
      .cbh_pkt_icv     (cbh_pkt_icv),
      .cbh_pkt_icv_ok  (cbh_pkt_icv_ok),
      .cbh_be_tvalid   (cbh_be_tvalid),
      .frm_be_tready   (frm_be_tready),
      .cbh_be_tdata    (cbh_be_tdata),
      .cbh_be_tkeep    (cbh_be_tkeep),
      .cbh_be_tlast    (cbh_be_tlast),
      .cbh_be_clear    (cbh_be_clear),
      .cbh_be_kind     (cbh_be_kind)
  );

endmodule
