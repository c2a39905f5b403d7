// CBC pool distributor

module sk_cbh_dist #(
    parameter DIRECTION = 0,
    parameter DESC_W    = 95
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              active,
    input  wire              sac_kj_valid,
    output wire              cbh_kj_ready,
    input  wire [     255:0] job_rk_pair,
    input  wire              job_key256,
    input  wire [     511:0] job_hk,
    input  wire [      31:0] job_spi,
    input  wire [      63:0] job_seq,
    input  wire              job_esn,
    input  wire [     127:0] job_iv,
    input  wire [      13:0] job_text_len,
    input  wire              frm_icv_valid,
    output wire              cbh_icv_ready,
    input  wire [     127:0] frm_icv,
    input  wire [     127:0] frm_icv_iv,
    input  wire              frm_fe_tvalid,
    output wire              cbh_fe_tready,
    input  wire [     255:0] frm_fe_tdata,
    input  wire [      31:0] frm_fe_tkeep,
    input  wire              frm_fe_tlast,
    input  wire              frm_fe_clear,
    input  wire [       1:0] frm_fe_kind,
    output wire              dist_wr_valid,
    input  wire              ring_dist_ready,
    input  wire              ring_dist_busy,
    output wire [      10:0] dist_wr_addr,
    output wire [     255:0] dist_wr_data,
    input  wire              coll_release,
    input  wire              coll_desc_ready,
    input  wire              coll_done_fire,
    input  wire [       2:0] coll_done_engine,
    output reg  [       7:0] dist_job_valid,
    input  wire [       7:0] eng_job_ready,
    output wire [     255:0] dist_job_rk_pair,
    output wire              dist_job_key256,
    output wire [     255:0] dist_job_ipad,
    output wire [     255:0] dist_job_opad,
    output wire [      31:0] dist_job_spi,
    output wire [      63:0] dist_job_seq,
    output wire              dist_job_esn,
    output wire [     127:0] dist_job_iv,
    output wire [     127:0] dist_job_icv,
    output wire [       9:0] dist_job_blocks,
    output wire [       7:0] dist_job_tag,
    output wire              dist_job_fire,
    output wire [       2:0] dist_job_engine,
    output wire [      10:0] dist_job_start,
    output wire [       8:0] dist_job_beats,
    output wire [DESC_W-1:0] dist_desc
);

  `include "sk_defs.vh"
  `include "sk_cbh_defs.vh"

  localparam ENG_W = SK_CBH_ENG_W;
  localparam ADDR_W = SK_CBH_RING_ADDR_W;
  localparam CNT_W = SK_CBH_RING_CNT_W;
  localparam BEATS_W = SK_CBH_BEATS_W;
  localparam [CNT_W-1:0] RING_FREE = SK_CBH_RING_BEATS[CNT_W-1:0];
  localparam [SK_CBH_ENG_JOB_CNT_W-1:0] JOB_LIMIT = SK_CBH_ENG_JOBS[SK_CBH_ENG_JOB_CNT_W-1:0];

  // Key job register
  reg                                kj_valid_q;
  reg     [    SK_CBH_RK_PAIR_W-1:0] kj_rk_pair_q;
  reg                                kj_key256_q;
  reg     [                   511:0] kj_hk_q;
  reg     [                    31:0] kj_spi_q;
  reg     [                    63:0] kj_seq_q;
  reg                                kj_esn_q;
  reg     [                   127:0] kj_iv_q;
  reg     [     SK_CBH_BLOCKS_W-1:0] kj_blocks_q;
  reg     [             BEATS_W-1:0] kj_beats_q;

  // Received ICV (ingress)
  reg                                icv_valid_q;
  reg     [                   127:0] icv_q;
  reg     [                   127:0] icv_iv_q;

  // Packet being written
  reg                                in_pkt_q;
  reg                                written_q;
  reg     [              ADDR_W-1:0] wr_ptr_q;
  reg     [              ADDR_W-1:0] pkt_start_q;
  reg                                pkt_clear_q;
  reg     [           SK_KEEP_W-1:0] clear_keep_q;
  reg     [           SK_KEEP_W-1:0] last_keep_q;
  reg     [                     1:0] kind_q;
  reg     [               CNT_W-1:0] free_q;

  // Engine choice and job counts
  reg                                sel_valid_q;
  reg     [               ENG_W-1:0] sel_q;
  reg     [               ENG_W-1:0] rr_q;
  reg     [        SK_CBH_TAG_W-1:0] tag_q;
  reg     [SK_CBH_ENG_JOB_CNT_W-1:0] jobs_q       [0:SK_CBH_ENGINES-1];
  reg     [      SK_CBH_ENGINES-1:0] eligible;
  reg                                pick_found;
  reg     [               ENG_W-1:0] pick_engine;
  reg     [               ENG_W-1:0] pick_try;

  wire                               kj_fire;
  wire                               room_text;
  wire                               room_clear;
  wire                               first_ok;
  wire                               take_beat;
  wire                               fe_fire;
  wire                               first_fire;
  wire    [               CNT_W-1:0] need_beats;
  wire    [               CNT_W-1:0] free_take;
  wire                               job_due;
  wire                               job_fire;
  wire    [             BEATS_W-1:0] text_beats;

  integer                            engine;
  integer                            offset;

  // Load the key job
  assign cbh_kj_ready = active & ~kj_valid_q;
  assign kj_fire = sac_kj_valid & cbh_kj_ready;
  assign text_beats = job_text_len[13:5] + {{(BEATS_W - 1) {1'b0}}, job_text_len[4]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kj_valid_q <= 1'b0;
    end else if (kj_fire) begin
      kj_valid_q <= 1'b1;
    end else if (job_fire) begin
      kj_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (kj_fire) begin
      kj_rk_pair_q <= job_rk_pair;
      kj_key256_q  <= job_key256;
      kj_hk_q      <= job_hk;
      kj_spi_q     <= job_spi;
      kj_seq_q     <= job_seq;
      kj_esn_q     <= job_esn;
      kj_iv_q      <= job_iv;
      kj_blocks_q  <= job_text_len[13:4];
      kj_beats_q   <= text_beats;
    end
  end

  // Hold one received ICV
  generate
    if (DIRECTION != 0) begin : gen_icv
      wire icv_fire = frm_icv_valid & cbh_icv_ready;

      assign cbh_icv_ready = active & ~icv_valid_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          icv_valid_q <= 1'b0;
        end else if (icv_fire) begin
          icv_valid_q <= 1'b1;
        end else if (job_fire) begin
          icv_valid_q <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (icv_fire) begin
          icv_q    <= frm_icv;
          icv_iv_q <= frm_icv_iv;
        end
      end

      wire unused_iv = &{1'b0, kj_iv_q};
    end else begin : gen_no_icv
      assign cbh_icv_ready = 1'b0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          icv_valid_q <= 1'b0;
        end else begin
          icv_valid_q <= 1'b0;
        end
      end

      always @(posedge clk) begin
        icv_q    <= {SK_CBH_BLOCK_W{1'b0}};
        icv_iv_q <= {SK_CBH_BLOCK_W{1'b0}};
      end

      wire unused_icv = &{1'b0, frm_icv_valid, frm_icv, frm_icv_iv, icv_iv_q};
    end
  endgenerate

  // Admit a packet when the ring holds all of it
  assign room_text = ({{(CNT_W - BEATS_W) {1'b0}}, kj_beats_q} <= free_q);
  assign room_clear = ({{(CNT_W - BEATS_W) {1'b0}}, kj_beats_q} < free_q);
  assign first_ok = kj_valid_q & ~written_q & (frm_fe_clear ? room_clear : room_text);
  assign take_beat = active & ring_dist_ready & (in_pkt_q | first_ok);
  assign cbh_fe_tready = take_beat;
  assign fe_fire = frm_fe_tvalid & take_beat;
  assign first_fire = fe_fire & ~in_pkt_q;

  // Write every beat at the ring pointer
  assign dist_wr_valid = frm_fe_tvalid & take_beat;
  assign dist_wr_addr = wr_ptr_q;
  assign dist_wr_data = frm_fe_tdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pkt_q  <= 1'b0;
      written_q <= 1'b0;
      wr_ptr_q  <= {ADDR_W{1'b0}};
    end else begin
      if (fe_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
        in_pkt_q <= ~frm_fe_tlast;
      end
      if (fe_fire & frm_fe_tlast) begin
        written_q <= 1'b1;
      end else if (job_fire) begin
        written_q <= 1'b0;
      end
    end
  end

  // Record the packet layout
  always @(posedge clk) begin
    if (first_fire) begin
      pkt_start_q  <= wr_ptr_q;
      pkt_clear_q  <= frm_fe_clear;
      clear_keep_q <= frm_fe_tkeep;
      kind_q       <= frm_fe_kind;
    end
    if (fe_fire & frm_fe_tlast) begin
      last_keep_q <= frm_fe_tkeep;
    end
  end

  // Reserve ring space at admission and return it as the collector reads
  assign need_beats = {{(CNT_W - BEATS_W) {1'b0}}, kj_beats_q} + {{(CNT_W - 1) {1'b0}}, frm_fe_clear};
  assign free_take = first_fire ? need_beats : {CNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= RING_FREE;
    end else begin
      free_q <= free_q + {{(CNT_W - 1) {1'b0}}, coll_release} - free_take;
    end
  end

  // Pick the next engine with a free slot, round-robin
  always @(*) begin
    for (engine = 0; engine < SK_CBH_ENGINES; engine = engine + 1) begin
      eligible[engine] = eng_job_ready[engine] & (jobs_q[engine] < JOB_LIMIT);
    end
    pick_found  = 1'b0;
    pick_engine = rr_q;
    for (offset = SK_CBH_ENGINES - 1; offset >= 0; offset = offset - 1) begin
      pick_try = rr_q + offset[ENG_W-1:0];
      if (eligible[pick_try]) begin
        pick_found  = 1'b1;
        pick_engine = pick_try;
      end
    end
  end

  // Hand a job over only once its last beat has left the write stage, so that
  // an engine never reads ahead of the distributor
  assign job_due  = written_q & ~ring_dist_busy & ~sel_valid_q & ((DIRECTION == 0) | icv_valid_q);
  assign job_fire = sel_valid_q & eng_job_ready[sel_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_q       <= {ENG_W{1'b0}};
      rr_q        <= {ENG_W{1'b0}};
      tag_q       <= {SK_CBH_TAG_W{1'b0}};
    end else begin
      if (job_due & pick_found & coll_desc_ready) begin
        sel_valid_q <= 1'b1;
        sel_q       <= pick_engine;
      end else if (job_fire) begin
        sel_valid_q <= 1'b0;
        rr_q        <= sel_q + 1'b1;
        tag_q       <= tag_q + 1'b1;
      end
    end
  end

  // Offer the job to the chosen engine only
  always @(*) begin
    for (engine = 0; engine < SK_CBH_ENGINES; engine = engine + 1) begin
      dist_job_valid[engine] = sel_valid_q & (sel_q == engine[ENG_W-1:0]);
    end
  end

  // Count jobs held by each engine until it completes them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (engine = 0; engine < SK_CBH_ENGINES; engine = engine + 1) begin
        jobs_q[engine] <= {SK_CBH_ENG_JOB_CNT_W{1'b0}};
      end
    end else begin
      for (engine = 0; engine < SK_CBH_ENGINES; engine = engine + 1) begin
        if ((job_fire && sel_q == engine[ENG_W-1:0]) &&
            !(coll_done_fire && coll_done_engine == engine[ENG_W-1:0])) begin
          jobs_q[engine] <= jobs_q[engine] + 1'b1;
        end else if (!(job_fire && sel_q == engine[ENG_W-1:0]) &&
                     (coll_done_fire && coll_done_engine == engine[ENG_W-1:0])) begin
          jobs_q[engine] <= jobs_q[engine] - 1'b1;
        end
      end
    end
  end

  // Broadcast the job register to every engine
  assign dist_job_rk_pair = kj_rk_pair_q;
  assign dist_job_key256 = kj_key256_q;
  assign dist_job_ipad = kj_hk_q[255:0];
  assign dist_job_opad = kj_hk_q[511:256];
  assign dist_job_spi = kj_spi_q;
  assign dist_job_seq = kj_seq_q;
  assign dist_job_esn = kj_esn_q;
  // Ingress takes the received IV that arrived with the ICV
  assign dist_job_iv = (DIRECTION != 0) ? icv_iv_q : kj_iv_q;
  assign dist_job_icv = icv_q;
  assign dist_job_blocks = kj_blocks_q;
  assign dist_job_tag = tag_q;

  // Describe the handed-over job to the ring and the collector
  assign dist_job_fire = job_fire;
  assign dist_job_engine = sel_q;
  assign dist_job_start = pkt_start_q + {{(ADDR_W - 1) {1'b0}}, pkt_clear_q};
  assign dist_job_beats = kj_beats_q;

  assign dist_desc[SK_CBH_DSC_START_LSB+:ADDR_W] = pkt_start_q;
  assign dist_desc[SK_CBH_DSC_BEATS_LSB+:BEATS_W] = kj_beats_q + {{(BEATS_W - 1) {1'b0}}, pkt_clear_q};
  assign dist_desc[SK_CBH_DSC_CLEAR_BIT] = pkt_clear_q;
  assign dist_desc[SK_CBH_DSC_CKEEP_LSB+:SK_KEEP_W] = clear_keep_q;
  assign dist_desc[SK_CBH_DSC_LKEEP_LSB+:SK_KEEP_W] = last_keep_q;
  assign dist_desc[SK_CBH_DSC_KIND_LSB+:2] = kind_q;
  assign dist_desc[SK_CBH_DSC_TAG_LSB+:SK_CBH_TAG_W] = tag_q;

  wire unused_len = &{1'b0, job_text_len[3:0]};

endmodule
