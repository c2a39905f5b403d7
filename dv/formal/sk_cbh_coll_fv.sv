// CBC collector order proof harness

module sk_cbh_coll_fv (
    input logic          clk,
    input logic          rst_n,
    input logic          active,
    input logic          dist_job_fire,
    input logic [  94:0] dist_desc,
    input logic [   7:0] eng_done_valid,
    input logic [  63:0] eng_done_tag,
    input logic [1023:0] eng_done_iv,
    input logic [1023:0] eng_done_icv,
    input logic [   7:0] eng_done_icv_ok,
    input logic [   7:0] ring_wb_busy,
    input logic          ring_coll_ready,
    input logic [ 255:0] ring_coll_data,
    input logic          frm_pkt_ready,
    input logic          frm_be_tready
);

  `include "sk_defs.vh"
  `include "sk_cbh_defs.vh"

  localparam int DESC_W = SK_CBH_DSC_W;
  localparam int SIDE_W = SK_CBH_SIDE_W;
  localparam int TAG_W = SK_CBH_TAG_W;
  localparam int SLOTS = SK_CBH_DESC_DEPTH;
  localparam int SLOT_W = SK_CBH_DESC_CNT_W - 1;
  localparam int LATENCY = 3;
  localparam int LAST_BIT = SK_KEEP_W;
  localparam int OUT_PTR_W = SK_CBH_OUT_CNT_W - 1;

  wire              coll_desc_ready;
  wire [       7:0] coll_done_ready;
  wire              coll_done_fire;
  wire [       2:0] coll_done_engine;
  wire              coll_rd_valid;
  wire [      10:0] coll_rd_addr;
  wire [SIDE_W-1:0] coll_rd_side;
  wire              ring_coll_valid;
  wire [SIDE_W-1:0] ring_coll_side;
  wire              coll_release;
  wire              cbh_pkt_valid;
  wire [     127:0] cbh_pkt_iv;
  wire [     127:0] cbh_pkt_icv;
  wire              cbh_pkt_icv_ok;
  wire              cbh_be_tvalid;
  wire [     255:0] cbh_be_tdata;
  wire [      31:0] cbh_be_tkeep;
  wire              cbh_be_tlast;
  wire              cbh_be_clear;
  wire [       1:0] cbh_be_kind;

  sk_cbh_coll #(
      .DESC_W(DESC_W),
      .SIDE_W(SIDE_W)
  ) u_coll (
      .clk             (clk),
      .rst_n           (rst_n),
      .active          (active),
      .dist_job_fire   (dist_job_fire),
      .dist_desc       (dist_desc),
      .coll_desc_ready (coll_desc_ready),
      .eng_done_valid  (eng_done_valid),
      .coll_done_ready (coll_done_ready),
      .eng_done_tag    (eng_done_tag),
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

  // Start in reset and stay out of it
  logic started;

  initial started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Count packets at each point, modulo the tag width
  wire  [         TAG_W-1:0] dist_tag = dist_desc[SK_CBH_DSC_TAG_LSB+:TAG_W];
  wire  [SK_CBH_BEATS_W-1:0] dist_beats = dist_desc[SK_CBH_DSC_BEATS_LSB+:SK_CBH_BEATS_W];
  wire                       pkt_fire = cbh_pkt_valid & frm_pkt_ready;
  wire                       beat_fire = cbh_be_tvalid & frm_be_tready;
  logic [         TAG_W-1:0] dist_count;
  logic [         TAG_W-1:0] release_count;
  logic [         TAG_W-1:0] ended_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      dist_count    <= '0;
      release_count <= '0;
      ended_count   <= '0;
    end else begin
      dist_count    <= dist_count + TAG_W'(dist_job_fire);
      release_count <= release_count + TAG_W'(pkt_fire);
      ended_count   <= ended_count + TAG_W'(beat_fire & cbh_be_tlast);
    end
  end

  wire [TAG_W-1:0] held = dist_count - release_count;
  wire [SK_CBH_RING_ADDR_W-1:0] dist_start = dist_desc[SK_CBH_DSC_START_LSB+:SK_CBH_RING_ADDR_W];

  // Keep the beat count of every packet not yet ended. Each packet sits at
  // four ring beats of its own, so a beat's address names its packet and
  // its place in the packet.
  localparam int KEPT = 16;

  logic [KEPT-1:0][2:0] beats_of;

  always @(posedge clk) begin
    if (dist_job_fire) beats_of[dist_count[3:0]] <= dist_beats[2:0];
  end

  function automatic logic [9:0] next_beat(input logic [9:0] beat);
    if (3'(beat[1:0]) + 3'd1 == beats_of[beat[5:2]]) return {8'(beat[9:2] + 1'b1), 2'b00};
    return {beat[9:2], 2'(beat[1:0] + 1'b1)};
  endfunction

  function automatic logic last_beat(input logic [9:0] beat);
    return 3'(beat[1:0]) + 3'd1 == beats_of[beat[5:2]];
  endfunction

  // Hand the collector jobs in ring order, each with a tag from the
  // distributor's counter and 1 to 4 beats at its own place in the ring
  always @(*) begin
    if (rst_n && dist_job_fire) begin
      assume (coll_desc_ready);
      assume (dist_tag == dist_count);
      assume (dist_beats != '0 && dist_beats <= 9'd4);
      assume (dist_start == {1'b0, dist_count, 2'b00});
    end
  end

  // Let an engine report only a packet that is held and not yet reported.
  // Each engine returns results that carry its tag, so the order and the
  // data of every completion show at the output.
  function automatic logic [2*SK_CBH_BLOCK_W:0] result_of(input logic [TAG_W-1:0] tag);
    return {^tag, {16{~tag}}, {16{tag}}};
  endfunction

  logic [SLOTS:0] reported;
  wire [7:0][TAG_W-1:0] engine_tag = eng_done_tag;
  wire [7:0][2*SK_CBH_BLOCK_W:0] engine_result;

  for (genvar engine = 0; engine < 8; engine++) begin : g_engine
    assign engine_result[engine] = {
      eng_done_icv_ok[engine], eng_done_icv[engine*128+:128], eng_done_iv[engine*128+:128]
    };
  end

  always @(*) begin
    if (rst_n) begin
      for (int engine = 0; engine < 8; engine++) begin
        if (eng_done_valid[engine]) begin
          assume (TAG_W'(engine_tag[engine] - release_count) < held);
          assume (!reported[TAG_W'(engine_tag[engine]-release_count)]);
          assume (engine_result[engine] == result_of(engine_tag[engine]));
          for (int other = engine + 1; other < 8; other++) begin
            if (eng_done_valid[other]) assume (engine_tag[engine] != engine_tag[other]);
          end
        end
      end
    end
  end

  // Mark a packet reported from its completion until its release, by its
  // place behind the next packet to leave
  wire [TAG_W-1:0] done_tag = engine_tag[coll_done_engine];
  wire [SLOT_W-1:0] done_slot = done_tag[SLOT_W-1:0];
  wire [SLOTS:0] reported_now = reported | ((SLOTS + 1)'(coll_done_fire) << TAG_W'(done_tag - release_count));

  always @(posedge clk) begin
    if (!rst_n) reported <= '0;
    else reported <= pkt_fire ? reported_now >> 1 : reported_now;
  end

  // Return ring reads after the ring's fixed latency, with their sideband
  logic [LATENCY-1:0] ring_valid_q;
  logic [SIDE_W-1:0] ring_side_q[LATENCY];
  logic [SK_CBH_RING_ADDR_W-1:0] ring_addr_q[LATENCY];

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_valid_q <= '0;
    end else begin
      ring_valid_q <= {ring_valid_q[LATENCY-2:0], coll_rd_valid & ring_coll_ready};
    end
    ring_side_q[0] <= coll_rd_side;
    ring_addr_q[0] <= coll_rd_addr;
    for (int stage = 1; stage < LATENCY; stage++) ring_addr_q[stage] <= ring_addr_q[stage-1];
    for (int stage = 1; stage < LATENCY; stage++) ring_side_q[stage] <= ring_side_q[stage-1];
  end

  assign ring_coll_valid = ring_valid_q[LATENCY-1];
  assign ring_coll_side  = ring_side_q[LATENCY-1];

  // Return the address of each beat as its data
  always @(*) begin
    if (ring_coll_valid) assume (ring_coll_data[SK_CBH_RING_ADDR_W-1:0] == ring_addr_q[LATENCY-1]);
  end

  // Count the beats of the packet on the output
  logic [1:0] beats_out;

  always @(posedge clk) begin
    if (!rst_n) beats_out <= '0;
    else if (beat_fire) beats_out <= cbh_be_tlast ? 2'd0 : beats_out + 1'b1;
  end

  wire [9:0] beat_expect = {ended_count, beats_out};

  always @(*) begin
    if (rst_n) begin
      // Release completions in ring order, each once and with its own result
      if (cbh_pkt_valid) begin
        assert (held != '0);
        assert (reported[0]);
        assert ({cbh_pkt_icv_ok, cbh_pkt_icv, cbh_pkt_iv} == result_of(release_count));
      end

      // Keep every packet inside the collector
      assert (held <= TAG_W'(SLOTS + 1));
      if (coll_done_fire) assert (!u_coll.slot_ready_q[done_slot]);
      if (ring_coll_valid) assert (u_coll.out_in_ready);

      // Send beats only of released packets, and bound the packets in flight
      assert (TAG_W'(release_count - ended_count) <= TAG_W'(SLOTS + 1));
      if (beat_fire) assert (ended_count != release_count);

      // Send every beat of every packet once, in order, and end the packet
      // on its last beat
      assert (TAG_W'(dist_count - ended_count) < TAG_W'(KEPT));
      for (int kept = 0; kept < KEPT; kept++) begin
        if (TAG_W'(4'(kept - ended_count[3:0])) < TAG_W'(dist_count - ended_count))
          assert (beats_of[kept] != '0 && beats_of[kept] <= 3'd4);
      end
      if (beat_fire) begin
        assert (cbh_be_tdata[SK_CBH_RING_ADDR_W-1:0] == {1'b0, beat_expect});
        assert (cbh_be_tlast == last_beat(beat_expect));
      end
    end
  end

  // Strengthen the induction with the queue and slot state of the block
  wire                          loaded = u_coll.pkt_load_q | u_coll.pkt_valid_q;
  wire [ TAG_W-1:0]             taken = release_count + TAG_W'(loaded);
  wire [  SLOT_W:0]             queued = u_coll.u_desc_fifo.count;
  wire [SLOT_W-1:0]             head = u_coll.u_desc_fifo.rd_ptr;

  wire [ SLOTS-1:0][DESC_W-1:0] queued_desc;
  wire [ SLOTS-1:0][ TAG_W-1:0] queued_tag;
  wire [ SLOTS-1:0][SLOT_W-1:0] queued_slot;

  for (genvar offset = 0; offset < SLOTS; offset++) begin : g_queued
    assign queued_desc[offset] = u_coll.u_desc_fifo.mem[SLOT_W'(head+offset)];
    assign queued_tag[offset]  = TAG_W'(taken + offset);
    assign queued_slot[offset] = queued_tag[offset][SLOT_W-1:0];
  end

  always @(*) begin
    if (rst_n) begin
      assert (!(u_coll.pkt_load_q && u_coll.pkt_valid_q));
      assert (queued <= SLOTS);
      assert (TAG_W'(queued) == TAG_W'(dist_count - taken));
      assert (SLOT_W'(u_coll.u_desc_fifo.wr_ptr - head) == SLOT_W'(queued));
      assert (u_coll.open_q == 3'(release_count - ended_count));
      assert (u_coll.inflight_q == 2'($countones(ring_valid_q)));
      assert (u_coll.out_count + u_coll.inflight_q <= SK_CBH_OUT_DEPTH);
      assert (OUT_PTR_W'(u_coll.u_out_fifo.wr_ptr - u_coll.u_out_fifo.rd_ptr) == OUT_PTR_W'(u_coll.out_count));
      if (u_coll.pkt_load_q) assert (u_coll.u_done_ram.rd_data == result_of(release_count));
      if (loaded) assert (reported[0]);
      for (int position = 0; position <= SLOTS; position++) begin
        if (position >= held) assert (!reported[position]);
      end

      for (int offset = 0; offset < SLOTS; offset++) begin
        if (offset < queued) begin
          assert (queued_desc[offset][SK_CBH_DSC_TAG_LSB+:TAG_W] == queued_tag[offset]);
          assert (queued_desc[offset][SK_CBH_DSC_START_LSB+:SK_CBH_RING_ADDR_W] == {1'b0, queued_tag[offset], 2'b00});
          assert (queued_desc[offset][SK_CBH_DSC_BEATS_LSB+:SK_CBH_BEATS_W] == 9'(beats_of[queued_tag[offset][3:0]]));
          assert (u_coll.slot_ready_q[queued_slot[offset]] == reported[TAG_W'(offset) + TAG_W'(loaded)]);
          if (u_coll.slot_ready_q[queued_slot[offset]])
            assert (u_coll.u_done_ram.mem[queued_slot[offset]] == result_of(queued_tag[offset]));
        end else begin
          assert (!u_coll.slot_ready_q[queued_slot[offset]]);
        end
      end
    end
  end

  // Follow the beats in flight from the output back to the ring reads
  localparam int CHAIN = SK_CBH_OUT_DEPTH + LATENCY;

  wire [CHAIN:0][9:0] chain;
  wire [CHAIN-1:0] chain_used;
  wire [CHAIN-1:0][SK_CBH_RING_ADDR_W-1:0] chain_addr;
  wire [CHAIN-1:0] chain_last;

  assign chain[0] = beat_expect;

  for (genvar offset = 0; offset < SK_CBH_OUT_DEPTH; offset++) begin : g_out
    wire [OUT_PTR_W-1:0] index = OUT_PTR_W'(u_coll.u_out_fifo.rd_ptr + offset);
    assign chain_used[offset] = offset < u_coll.out_count;
    assign chain_addr[offset] = u_coll.u_out_fifo.mem[index][SK_CBH_RING_ADDR_W-1:0];
    assign chain_last[offset] = u_coll.u_out_fifo.mem[index][SK_DATA_W+LAST_BIT];
  end

  for (genvar stage = 0; stage < LATENCY; stage++) begin : g_ring
    assign chain_used[SK_CBH_OUT_DEPTH+stage] = ring_valid_q[LATENCY-1-stage];
    assign chain_addr[SK_CBH_OUT_DEPTH+stage] = ring_addr_q[LATENCY-1-stage];
    assign chain_last[SK_CBH_OUT_DEPTH+stage] = ring_side_q[LATENCY-1-stage][LAST_BIT];
  end

  for (genvar place = 0; place < CHAIN; place++) begin : g_chain
    assign chain[place+1] = chain_used[place] ? next_beat(chain[place]) : chain[place];
  end

  // Count the packets whose last read is still to come or in flight
  wire [3:0] last_reads = 4'(u_coll.rd_active_q) + 4'($countones(chain_used & chain_last));

  // Match each beat in flight, and the next read, to its place in its packet
  always @(*) begin
    if (rst_n) begin
      assert (4'(release_count - ended_count) + 4'(loaded) == last_reads);
      for (int place = 0; place < CHAIN; place++) begin
        if (chain_used[place]) begin
          assert (TAG_W'(chain[place][9:2] - ended_count) < TAG_W'(taken - ended_count));
          assert (3'(chain[place][1:0]) < beats_of[chain[place][5:2]]);
          assert (chain_addr[place] == {1'b0, chain[place]});
          assert (chain_last[place] == last_beat(chain[place]));
        end
      end
      if (u_coll.rd_active_q) begin
        assert (u_coll.rd_addr_q == {1'b0, chain[CHAIN]});
        assert (chain[CHAIN][9:2] == TAG_W'(taken - 1'b1));
        assert (3'(chain[CHAIN][1:0]) < beats_of[chain[CHAIN][5:2]]);
        assert (u_coll.rd_left_q == 9'(beats_of[chain[CHAIN][5:2]] - 3'(chain[CHAIN][1:0])));
      end else begin
        assert (chain[CHAIN] == {taken, 2'b00});
      end
    end
  end

endmodule
