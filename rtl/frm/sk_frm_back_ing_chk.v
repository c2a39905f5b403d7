// Ingress back editor trailer checks

module sk_frm_back_ing_chk (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         beat_valid,
    input  wire [255:0] beat_data,
    input  wire         beat_clear,
    input  wire         beat_first,
    input  wire         beat_last,
    input  wire [  1:0] item_kind,
    input  wire [ 13:0] item_text_len,
    input  wire         item_tunnel,
    input  wire         item_v6,
    input  wire         item_udp,
    input  wire [  1:0] item_ecn,
    input  wire [ 15:0] item_nat_adj,
    input  wire [  8:0] item_beats,
    output reg          res_valid,
    output reg  [  1:0] res_kind,
    output reg  [  7:0] res_rsn,
    output reg          res_dummy,
    output reg  [  8:0] res_hold_beats,
    output reg  [  8:0] res_read_beats,
    output reg  [  8:0] res_out_last,
    output reg  [  4:0] res_last_bytes,
    output reg  [  1:0] res_mode,
    output reg          res_tos_en,
    output reg  [  7:0] res_tos,
    output reg  [  2:0] res_word_sel,
    output reg  [ 15:0] res_word,
    output reg  [ 15:0] res_hdr_len,
    output reg  [  7:0] res_hdr_nh,
    output reg  [ 15:0] res_hdr_csum
);

  `include "sk_defs.vh"
  `include "sk_frm_back_ing_defs.vh"

  localparam RUN_W = SK_BI_RUN_W;
  localparam BEATS_W = SK_BI_BEATS_W;

  // Lay out the first-beat bytes kept per item: bytes 0 to 7, 10 and 11, 16 and 17
  localparam FIRST_W = 96;
  localparam FB_CSUM_LSB = 64;
  localparam FB_TCP_LSB = 80;

  integer n;

  // Find the highest set bit
  function automatic [4:0] top_index;
    input [31:0] bits;
    integer b;
    begin
      top_index = 5'd0;
      for (b = 0; b < 32; b = b + 1) begin
        if (bits[b]) begin
          top_index = b[4:0];
        end
      end
    end
  endfunction

  // Read a big-endian word from two bytes
  function automatic [15:0] be16;
    input [15:0] lanes;
    begin
      be16 = {lanes[7:0], lanes[15:8]};
    end
  endfunction

  // Register the beat
  reg               valid_s1;
  reg               last_s1;
  reg [      255:0] data_s1;
  reg               clear_s1;
  reg               first_s1;
  reg               text_s1;
  reg [        1:0] kind_s1;
  reg [       13:0] text_len_s1;
  reg               tunnel_s1;
  reg               v6_s1;
  reg               udp_s1;
  reg [        1:0] ecn_s1;
  reg [       15:0] nat_s1;
  reg [BEATS_W-1:0] beats_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= beat_valid;
    end
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      last_s1     <= beat_last;
      data_s1     <= beat_data;
      clear_s1    <= beat_clear;
      first_s1    <= beat_first;
      text_s1     <= (item_kind == SK_KIND_PROCESS) && !beat_clear;
      kind_s1     <= item_kind;
      text_len_s1 <= item_text_len;
      tunnel_s1   <= item_tunnel;
      v6_s1       <= item_v6;
      udp_s1      <= item_udp;
      ecn_s1      <= item_ecn;
      nat_s1      <= item_nat_adj;
      beats_s1    <= item_beats;
    end
  end

  // Mark bytes one above their predecessor
  reg [ 7:0] prev_byte;
  reg [31:0] rise_s1;

  always @(*) begin
    rise_s1[0] = !first_s1 && (data_s1[7:0] == prev_byte + 8'd1);
    for (n = 1; n < 32; n = n + 1) begin
      rise_s1[n] = (data_s1[8*n+:8] == data_s1[8*(n-1)+:8] + 8'd1);
    end
  end

  always @(posedge clk) begin
    if (valid_s1 && text_s1) begin
      prev_byte <= data_s1[255:248];
    end
  end

  // Locate the pad length and next header bytes in the last beat
  wire [        2:0] group_s1 = text_len_s1[4:2] - 3'd1;
  wire [        4:0] end_lane_s1 = {group_s1, 2'b01};
  wire [        7:0] last_pad_s1 = data_s1[{group_s1, 5'b01000}+:8];
  wire [        7:0] pad_s1 = data_s1[{group_s1, 5'b10000}+:8];
  wire [        7:0] nh_s1 = data_s1[{group_s1, 5'b11000}+:8];

  // Keep the first text beat's header bytes for the item
  reg  [FIRST_W-1:0] first_hold;
  wire [FIRST_W-1:0] first_now_s1 = {data_s1[8*16+:16], data_s1[8*10+:16], data_s1[0+:64]};
  wire [FIRST_W-1:0] first_pick_s1 = first_s1 ? first_now_s1 : first_hold;

  always @(posedge clk) begin
    if (valid_s1 && first_s1) begin
      first_hold <= first_now_s1;
    end
  end

  // Sum the IPv4 transport header without length, protocol and checksum
  reg         hsum_valid_s2;
  reg         hsum_valid_s3;
  reg  [16:0] hsum_s2       [0:3];
  reg  [17:0] hsum_s3       [0:1];
  reg  [18:0] hdr_sum;
  wire [15:0] hdr_word_s1   [0:7];

  assign hdr_word_s1[0] = be16(data_s1[0+:16]);
  assign hdr_word_s1[1] = be16(data_s1[32+:16]);
  assign hdr_word_s1[2] = be16(data_s1[48+:16]);
  assign hdr_word_s1[3] = {data_s1[64+:8], 8'h00};
  assign hdr_word_s1[4] = be16(data_s1[96+:16]);
  assign hdr_word_s1[5] = be16(data_s1[112+:16]);
  assign hdr_word_s1[6] = be16(data_s1[128+:16]);
  assign hdr_word_s1[7] = be16(data_s1[144+:16]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hsum_valid_s2 <= 1'b0;
      hsum_valid_s3 <= 1'b0;
    end else begin
      hsum_valid_s2 <= valid_s1 && clear_s1 && !v6_s1;
      hsum_valid_s3 <= hsum_valid_s2;
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < 4; n = n + 1) begin
      hsum_s2[n] <= {1'b0, hdr_word_s1[2*n]} + {1'b0, hdr_word_s1[2*n+1]};
    end
    for (n = 0; n < 2; n = n + 1) begin
      hsum_s3[n] <= {1'b0, hsum_s2[2*n]} + {1'b0, hsum_s2[2*n+1]};
    end
    if (hsum_valid_s3) begin
      hdr_sum <= {1'b0, hsum_s3[0]} + {1'b0, hsum_s3[1]};
    end
  end

  // Stage 2: register the rise flags and the item fields
  reg               valid_s2;
  reg               end_s2;
  reg               text_s2;
  reg [       31:0] rise_s2;
  reg [        4:0] end_lane_s2;
  reg               pad_top_s2;
  reg [        7:0] pad_s2;
  reg [        7:0] nh_s2;
  reg [        1:0] kind_s2;
  reg [       13:0] text_len_s2;
  reg               tunnel_s2;
  reg               v6_s2;
  reg               udp_s2;
  reg [        1:0] ecn_s2;
  reg [       15:0] nat_s2;
  reg [BEATS_W-1:0] beats_s2;
  reg [FIRST_W-1:0] first_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      end_s2   <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      end_s2   <= valid_s1 && last_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      text_s2     <= text_s1;
      rise_s2     <= rise_s1;
      end_lane_s2 <= end_lane_s1;
      pad_top_s2  <= (last_pad_s1 == pad_s1);
      pad_s2      <= pad_s1;
      nh_s2       <= nh_s1;
      kind_s2     <= kind_s1;
      text_len_s2 <= text_len_s1;
      tunnel_s2   <= tunnel_s1;
      v6_s2       <= v6_s1;
      udp_s2      <= udp_s1;
      ecn_s2      <= ecn_s1;
      nat_s2      <= nat_s1;
      beats_s2    <= beats_s1;
      first_s2    <= first_pick_s1;
    end
  end

  // Find the last break in the rising run, over the beat and up to the pad length's predecessor
  wire [31:0] break_s2 = ~rise_s2;
  wire [31:0] end_break_s2 = break_s2 & ({32{1'b1}} >> (5'd31 - end_lane_s2));

  // Split out the inner header bytes
  wire [ 7:0] byte0_s2 = first_s2[0+:8];
  wire [ 7:0] byte1_s2 = first_s2[8+:8];
  wire [15:0] csum_s2 = be16(first_s2[FB_CSUM_LSB+:16]);
  wire [15:0] udp_csum_s2 = be16(first_s2[48+:16]);
  wire [15:0] tcp_csum_s2 = be16(first_s2[FB_TCP_LSB+:16]);

  // Combine outer and inner ECN as in RFC 6040 normal mode
  wire        inner_v6_s2 = (nh_s2 == SK_NH_IPV6);
  wire [ 1:0] ecn_in_s2 = inner_v6_s2 ? byte1_s2[5:4] : byte1_s2[1:0];
  reg  [ 1:0] ecn_new_s2;

  always @(*) begin
    if (ecn_s2 == SK_ECN_CE) begin
      ecn_new_s2 = SK_ECN_CE;
    end else if ((ecn_s2 == SK_ECN_ECT1) && (ecn_in_s2 == SK_ECN_ECT0)) begin
      ecn_new_s2 = SK_ECN_ECT1;
    end else begin
      ecn_new_s2 = ecn_in_s2;
    end
  end

  wire [ 7:0] tos_new_s2 = inner_v6_s2 ? {byte1_s2[7:6], ecn_new_s2, byte1_s2[3:0]} :
      {byte1_s2[7:2], ecn_new_s2};

  // Start the RFC 1624 update and the RFC 3948 adjustments
  wire [17:0] upd_s2 = {2'b00, ~csum_s2} + {2'b00, ~{byte0_s2, byte1_s2}} +
      {2'b00, byte0_s2, tos_new_s2};
  wire [16:0] nat_udp_s2 = {1'b0, udp_csum_s2} + {1'b0, nat_s2};
  wire [16:0] nat_tcp_s2 = {1'b0, tcp_csum_s2} + {1'b0, nat_s2};
  wire [13:0] payload_s2 = text_len_s2 - {6'd0, pad_s2} - 14'd2;
  wire [15:0] total_v4_s2 = {2'b00, text_len_s2} - {8'd0, pad_s2} + 16'd18;

  // Stage 3: register the run breaks and the first sums
  reg valid_s3;
  reg end_s3;
  reg text_s3;
  reg all_rise_s3;
  reg [4:0] top_break_s3;
  reg end_rise_s3;
  reg [4:0] end_break_idx_s3;
  reg [4:0] end_lane_s3;
  reg pad_top_s3;
  reg [7:0] pad_s3;
  reg [7:0] nh_s3;
  reg [1:0] kind_s3;
  reg tunnel_s3;
  reg v6_s3;
  reg udp_s3;
  reg [1:0] ecn_s3;
  reg [BEATS_W-1:0] beats_s3;
  reg [13:0] payload_s3;
  reg [15:0] total_v4_s3;
  reg [3:0] version_s3;
  reg [15:0] len_v4_s3;
  reg [15:0] len_v6_s3;
  reg udp_csum_zero_s3;
  reg [1:0] ecn_in_s3;
  reg [7:0] tos_new_s3;
  reg ecn_changed_s3;
  reg [16:0] nat_udp_s3;
  reg [16:0] nat_tcp_s3;
  reg [17:0] upd_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      end_s3   <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      end_s3   <= end_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      text_s3          <= text_s2;
      all_rise_s3      <= (break_s2 == 32'd0);
      top_break_s3     <= top_index(break_s2);
      end_rise_s3      <= (end_break_s2 == 32'd0);
      end_break_idx_s3 <= top_index(end_break_s2);
      end_lane_s3      <= end_lane_s2;
      pad_top_s3       <= pad_top_s2;
      pad_s3           <= pad_s2;
      nh_s3            <= nh_s2;
      kind_s3          <= kind_s2;
      tunnel_s3        <= tunnel_s2;
      v6_s3            <= v6_s2;
      udp_s3           <= udp_s2;
      ecn_s3           <= ecn_s2;
      beats_s3         <= beats_s2;
      payload_s3       <= payload_s2;
      total_v4_s3      <= total_v4_s2;
      version_s3       <= byte0_s2[7:4];
      len_v4_s3        <= be16(first_s2[16+:16]);
      len_v6_s3        <= be16(first_s2[32+:16]);
      udp_csum_zero_s3 <= (udp_csum_s2 == 16'd0);
      ecn_in_s3        <= ecn_in_s2;
      tos_new_s3       <= tos_new_s2;
      ecn_changed_s3   <= (ecn_new_s2 != ecn_in_s2);
      nat_udp_s3       <= nat_udp_s2;
      nat_tcp_s3       <= nat_tcp_s2;
      upd_s3           <= upd_s2;
    end
  end

  // Count rising bytes across beats. A first beat never rises at lane 0, so the count restarts
  // on its own at every item.
  reg [RUN_W-1:0] run_count;
  wire [RUN_W:0] run_step_s3 = {1'b0, run_count} + 9'd32;
  wire [RUN_W:0] run_reach_s3 = {1'b0, run_count} + {4'd0, end_lane_s3} + 9'd1;
  wire [RUN_W-1:0] run_full_s3 = run_step_s3[RUN_W] ? {RUN_W{1'b1}} : run_step_s3[RUN_W-1:0];
  wire [RUN_W-1:0] run_span_s3 = run_reach_s3[RUN_W] ? {RUN_W{1'b1}} : run_reach_s3[RUN_W-1:0];
  wire [RUN_W-1:0] run_next_s3 = all_rise_s3 ? run_full_s3 : {3'b000, 5'd31 - top_break_s3};
  wire [RUN_W-1:0] run_end_s3 = end_rise_s3 ? run_span_s3 :
      {3'b000, end_lane_s3 - end_break_idx_s3};

  always @(posedge clk) begin
    if (valid_s3 && text_s3) begin
      run_count <= run_next_s3;
    end
  end

  // Derive lengths from the payload
  reg [14:0] hdr_bytes_s3;

  always @(*) begin
    if (tunnel_s3) begin
      hdr_bytes_s3 = 15'd0;
    end else if (v6_s3) begin
      hdr_bytes_s3 = SK_BI_V6_HDR_BYTES[14:0];
    end else begin
      hdr_bytes_s3 = SK_BI_V4_HDR_BYTES[14:0];
    end
  end

  wire [19:0] csum_sum_s3 = {1'b0, hdr_sum} + {4'd0, total_v4_s3} + {12'd0, nh_s3};
  wire [15:0] payload_less40_s3 = {2'b00, payload_s3} - SK_BI_V6_HDR_BYTES[15:0];
  wire [14:0] out_len_s3 = {1'b0, payload_s3} + hdr_bytes_s3;
  wire [14:0] read_round_s3 = {1'b0, payload_s3} + 15'd31;

  // Fold the end-around carries
  wire [15:0] nat_udp_fold_s3 = nat_udp_s3[15:0] + {15'd0, nat_udp_s3[16]};
  wire [15:0] nat_tcp_fold_s3 = nat_tcp_s3[15:0] + {15'd0, nat_tcp_s3[16]};
  wire [16:0] upd_fold_s3 = {1'b0, upd_s3[15:0]} + {15'd0, upd_s3[17:16]};

  // Check the next header for the mode
  wire nh_v4_s3 = (nh_s3 == SK_NH_IPV4);
  wire nh_v6_s3 = (nh_s3 == SK_NH_IPV6);
  wire dummy_s3 = (nh_s3 == SK_NH_DUMMY);
  wire nh_bad_s3 = tunnel_s3 ? !(nh_v4_s3 || nh_v6_s3 || dummy_s3) : (nh_v4_s3 || nh_v6_s3);

  // Stage 4: register lengths, run and sums
  reg end_s4;
  reg [1:0] kind_s4;
  reg tunnel_s4;
  reg v6_s4;
  reg udp_s4;
  reg [1:0] ecn_s4;
  reg [BEATS_W-1:0] beats_s4;
  reg pad_top_s4;
  reg [7:0] pad_s4;
  reg [7:0] nh_s4;
  reg [RUN_W-1:0] run_end_s4;
  reg [13:0] payload_s4;
  reg [3:0] version_s4;
  reg [15:0] len_v4_s4;
  reg [15:0] len_v6_s4;
  reg [15:0] payload_less40_s4;
  reg min8_s4;
  reg min18_s4;
  reg min20_s4;
  reg min40_s4;
  reg udp_csum_zero_s4;
  reg [1:0] ecn_in_s4;
  reg [7:0] tos_new_s4;
  reg ecn_changed_s4;
  reg [15:0] nat_udp_s4;
  reg [15:0] nat_tcp_s4;
  reg [16:0] upd_s4;
  reg [15:0] total_v4_s4;
  reg [14:0] out_len_s4;
  reg [BEATS_W-1:0] read_beats_s4;
  reg dummy_s4;
  reg nh_bad_s4;
  reg [19:0] csum_sum_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s4 <= 1'b0;
    end else begin
      end_s4 <= end_s3;
    end
  end

  always @(posedge clk) begin
    if (end_s3) begin
      kind_s4           <= kind_s3;
      tunnel_s4         <= tunnel_s3;
      v6_s4             <= v6_s3;
      udp_s4            <= udp_s3;
      ecn_s4            <= ecn_s3;
      beats_s4          <= beats_s3;
      pad_top_s4        <= pad_top_s3;
      pad_s4            <= pad_s3;
      nh_s4             <= nh_s3;
      run_end_s4        <= run_end_s3;
      payload_s4        <= payload_s3;
      version_s4        <= version_s3;
      len_v4_s4         <= len_v4_s3;
      len_v6_s4         <= len_v6_s3;
      payload_less40_s4 <= payload_less40_s3;
      min8_s4           <= (payload_s3 >= 14'd8);
      min18_s4          <= (payload_s3 >= 14'd18);
      min20_s4          <= (payload_s3 >= 14'd20);
      min40_s4          <= (payload_s3 >= 14'd40);
      udp_csum_zero_s4  <= udp_csum_zero_s3;
      ecn_in_s4         <= ecn_in_s3;
      tos_new_s4        <= tos_new_s3;
      ecn_changed_s4    <= ecn_changed_s3;
      nat_udp_s4        <= nat_udp_fold_s3;
      nat_tcp_s4        <= nat_tcp_fold_s3;
      upd_s4            <= upd_fold_s3;
      total_v4_s4       <= total_v4_s3;
      out_len_s4        <= out_len_s3;
      read_beats_s4     <= read_round_s3[5+:BEATS_W];
      dummy_s4          <= dummy_s3;
      nh_bad_s4         <= nh_bad_s3;
      csum_sum_s4       <= csum_sum_s3;
    end
  end

  // Check the pad, the inner length and ECN. Pad bytes are good when the last one equals the pad
  // length and the pad length minus one bytes before it each rise by one.
  wire process_s4 = (kind_s4 == SK_KIND_PROCESS);
  wire pad_ok_s4 = (pad_s4 == 8'd0) ||
      (pad_top_s4 && ({1'b0, pad_s4} <= {1'b0, run_end_s4} + 9'd1));
  wire inner_ok_s4 = (nh_s4 == SK_NH_IPV6) ?
      ((version_s4 == 4'd6) && min40_s4 && (len_v6_s4 == payload_less40_s4)) :
      ((version_s4 == 4'd4) && min20_s4 && (len_v4_s4 == {2'b00, payload_s4}));
  wire ecn_fail_s4 = (ecn_s4 == SK_ECN_CE) && (ecn_in_s4 == SK_ECN_NOT_ECT);
  reg [7:0] rsn_s4;

  always @(*) begin
    if (!process_s4) begin
      rsn_s4 = SK_RSN_NONE;
    end else if (!pad_ok_s4) begin
      rsn_s4 = SK_RSN_PAD;
    end else if (nh_bad_s4) begin
      rsn_s4 = SK_RSN_NEXT_HDR;
    end else if (dummy_s4) begin
      rsn_s4 = SK_RSN_NONE;
    end else if (tunnel_s4 && !inner_ok_s4) begin
      rsn_s4 = SK_RSN_INNER_LEN;
    end else if (tunnel_s4 && ecn_fail_s4) begin
      rsn_s4 = SK_RSN_ECN;
    end else begin
      rsn_s4 = SK_RSN_NONE;
    end
  end

  // Choose the output framing and the first-beat patch
  wire [14:0] out_len_less1_s4 = out_len_s4 - 15'd1;
  wire tcp_adj_s4 = !tunnel_s4 && udp_s4 && (nh_s4 == SK_PROTO_TCP) && min18_s4;
  wire udp_adj_s4 = !tunnel_s4 && udp_s4 && (nh_s4 == SK_PROTO_UDP) && min8_s4 && !udp_csum_zero_s4;
  wire [15:0] upd_final_s4 = ~(upd_s4[15:0] +{15'd0, upd_s4[16]});
  reg [1:0] mode_s4;
  reg [2:0] word_sel_s4;
  reg [15:0] word_s4;

  always @(*) begin
    mode_s4     = SK_BI_MODE_PASS;
    word_sel_s4 = 3'b000;
    word_s4     = nat_tcp_s4;
    if (process_s4 && !tunnel_s4) begin
      mode_s4 = v6_s4 ? SK_BI_MODE_V6 : SK_BI_MODE_V4;
    end
    if (process_s4 && tunnel_s4 && (nh_s4 == SK_NH_IPV4) && ecn_changed_s4) begin
      word_sel_s4[SK_BI_WORD_AT_10] = 1'b1;
      word_s4 = upd_final_s4;
    end else if (process_s4 && tcp_adj_s4) begin
      word_sel_s4[SK_BI_WORD_AT_16] = 1'b1;
      word_s4 = nat_tcp_s4;
    end else if (process_s4 && udp_adj_s4) begin
      word_sel_s4[SK_BI_WORD_AT_6] = 1'b1;
      word_s4 = nat_udp_s4;
    end
  end

  // Stage 5: register the verdict and fold the header checksum
  reg               end_s5;
  reg [        1:0] kind_s5;
  reg [        7:0] rsn_s5;
  reg               dummy_s5;
  reg [BEATS_W-1:0] beats_s5;
  reg [BEATS_W-1:0] read_beats_s5;
  reg [BEATS_W-1:0] out_last_s5;
  reg [        4:0] last_bytes_s5;
  reg [        1:0] mode_s5;
  reg               tos_en_s5;
  reg [        7:0] tos_s5;
  reg [        2:0] word_sel_s5;
  reg [       15:0] word_s5;
  reg [       15:0] hdr_len_s5;
  reg [        7:0] nh_s5;
  reg [       16:0] csum_fold_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s5 <= 1'b0;
    end else begin
      end_s5 <= end_s4;
    end
  end

  always @(posedge clk) begin
    if (end_s4) begin
      kind_s5       <= kind_s4;
      rsn_s5        <= rsn_s4;
      dummy_s5      <= process_s4 && dummy_s4;
      beats_s5      <= beats_s4;
      read_beats_s5 <= process_s4 ? read_beats_s4 : beats_s4;
      out_last_s5   <= process_s4 ? out_len_less1_s4[5+:BEATS_W] : beats_s4 - 9'd1;
      last_bytes_s5 <= out_len_s4[4:0];
      mode_s5       <= mode_s4;
      tos_en_s5     <= process_s4 && tunnel_s4;
      tos_s5        <= tos_new_s4;
      word_sel_s5   <= word_sel_s4;
      word_s5       <= word_s4;
      hdr_len_s5    <= v6_s4 ? {2'b00, payload_s4} : total_v4_s4;
      nh_s5         <= nh_s4;
      csum_fold_s5  <= {1'b0, csum_sum_s4[15:0]} + {13'd0, csum_sum_s4[19:16]};
    end
  end

  // Stage 6: finish the checksum and present the result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= end_s5;
    end
  end

  always @(posedge clk) begin
    if (end_s5) begin
      res_kind       <= kind_s5;
      res_rsn        <= rsn_s5;
      res_dummy      <= dummy_s5;
      res_hold_beats <= beats_s5;
      res_read_beats <= read_beats_s5;
      res_out_last   <= out_last_s5;
      res_last_bytes <= last_bytes_s5;
      res_mode       <= mode_s5;
      res_tos_en     <= tos_en_s5;
      res_tos        <= tos_s5;
      res_word_sel   <= word_sel_s5;
      res_word       <= word_s5;
      res_hdr_len    <= hdr_len_s5;
      res_hdr_nh     <= nh_s5;
      res_hdr_csum   <= ~(csum_fold_s5[15:0] +{15'd0, csum_fold_s5[16]});
    end
  end

  // Sink the rounding bits of the beat counts
  wire unused_ok = &{
    1'b0, read_round_s3[14], read_round_s3[4:0], out_len_less1_s4[14], out_len_less1_s4[4:0]
  };

endmodule
