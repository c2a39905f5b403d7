// Input packet parser

module sk_frm_parse #(
    parameter DIRECTION = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         buf_tap_valid,
    input  wire [255:0] buf_tap_data,
    input  wire [ 31:0] buf_tap_keep,
    input  wire         buf_tap_last,
    input  wire [ 15:0] buf_tap_user,
    input  wire         buf_tap_first,
    input  wire [  7:0] buf_tap_handle,
    input  wire         buf_tap_oversize,
    output reg          frm_in_hold,
    output wire         frm_dsc_valid,
    input  wire         sac_dsc_ready,
    output wire [  7:0] frm_dsc_handle,
    output wire [ 13:0] frm_dsc_len,
    output wire [ 11:0] frm_dsc_sa,
    output wire [ 15:0] frm_dsc_ord,
    output wire         frm_dsc_v6,
    output wire [  6:0] frm_dsc_hlen,
    output wire [  7:0] frm_dsc_proto,
    output wire [  7:0] frm_dsc_tos,
    output wire [  1:0] frm_dsc_kind,
    output wire [  7:0] frm_dsc_rsn,
    output wire [ 31:0] frm_dsc_spi,
    output wire [  7:0] frm_dsc_lai,
    output wire [ 31:0] frm_dsc_seq_lo,
    output wire [ 63:0] frm_dsc_iv,
    output wire         frm_dsc_udp,
    output wire [ 13:0] frm_dsc_text_len,
    input  wire [ 15:0] evt_udp_port
);

  `include "sk_defs.vh"

  // Keep header bytes 0 to 9 of the first beat, which hold every field the IP checks use
  localparam HDR_W = 80;
  localparam BEATS_W = 9;
  localparam [BEATS_W-1:0] BEATS_MAX = {BEATS_W{1'b1}};
  localparam CNT6_W = 6;
  localparam RLEN_W = 15;
  localparam HLEN_W = 7;
  localparam [HLEN_W-1:0] HLEN_V4 = 7'd20;
  localparam [HLEN_W-1:0] HLEN_V6 = 7'd40;
  localparam [RLEN_W-1:0] MIN_LEN_V4 = 15'd20;
  localparam [RLEN_W-1:0] MIN_LEN_V6 = 15'd40;
  localparam [RLEN_W-1:0] MAX_LEN = 15'd9216;
  localparam [3:0] IP_V4 = 4'd4;
  localparam [3:0] IP_V6 = 4'd6;
  localparam [3:0] IHL_MIN = 4'd5;

  // Descriptor FIFO geometry and the packet starts that may still be in
  // flight between sk_buf accepting a first beat and that beat reaching the
  // tap. The hold rises early enough to cover a tap latency of up to
  // TAP_SLACK - 1 cycles.
  localparam DSC_DEPTH = 16;
  localparam DSC_CNT_W = 5;
  localparam TAP_SLACK = 4;
  localparam OUT_W = 6;
  localparam [OUT_W-1:0] HOLD_LEVEL = DSC_DEPTH - TAP_SLACK;

  // Size the descriptor word
  localparam DSC_W = SK_HANDLE_W + SK_LEN_W + SK_SA_W + SK_ORD_W + 1 + HLEN_W + 8 + 8 + 2 + SK_RSN_W;

  // Ingress ESP fields ride in a second descriptor FIFO
  localparam SPI_W = 32;
  localparam SEQ_W = 32;
  localparam IV_W = 64;
  localparam ING_W = SPI_W + SK_LAI_W + SEQ_W + IV_W + 1 + SK_LEN_W;

  // A window over packet bytes 20 to 63 holds the ESP header and IV of
  // every layout, the IPv6 UDP case ending at byte 63
  localparam WIN_BASE = 20;
  localparam LOW_W = 8 * (SK_BEAT_BYTES - WIN_BASE);
  localparam WIN_W = SK_DATA_W + LOW_W;
  localparam ESP_W = SPI_W + SEQ_W + IV_W;
  localparam UDP_W = 32;
  localparam ESP_BIT_V4 = 8 * (20 - WIN_BASE);
  localparam ESP_BIT_V4_UDP = 8 * (20 + SK_UDP_HDR_BYTES - WIN_BASE);
  localparam ESP_BIT_V6 = 8 * (40 - WIN_BASE);
  localparam ESP_BIT_V6_UDP = 8 * (40 + SK_UDP_HDR_BYTES - WIN_BASE);
  localparam UDP_BIT_V4 = 8 * (20 + 2 - WIN_BASE);
  localparam UDP_BIT_V6 = 8 * (40 + 2 - WIN_BASE);

  // Bytes around the ciphertext, the shortest ESP packets and the end of
  // the UDP non-ESP marker
  localparam ESP_FIXED = SK_ESP_HDR_BYTES + SK_IV_BYTES + SK_ICV_BYTES;
  localparam MIN_TEXT = 4;
  localparam [RLEN_W-1:0] HEAD_V4 = 20 + ESP_FIXED;
  localparam [RLEN_W-1:0] HEAD_V4_UDP = 20 + SK_UDP_HDR_BYTES + ESP_FIXED;
  localparam [RLEN_W-1:0] HEAD_V6 = 40 + ESP_FIXED;
  localparam [RLEN_W-1:0] HEAD_V6_UDP = 40 + SK_UDP_HDR_BYTES + ESP_FIXED;
  localparam [RLEN_W-1:0] MARKER_END_V4 = 20 + SK_UDP_HDR_BYTES + 4;
  localparam [RLEN_W-1:0] MARKER_END_V6 = 40 + SK_UDP_HDR_BYTES + 4;

  // Count kept bytes with an adder tree
  function [CNT6_W-1:0] popcount32;
    input [31:0] bits;
    reg [31:0] level1;
    reg [23:0] level2;
    reg [15:0] level3;
    reg [9:0] level4;
    integer i;
    begin
      for (i = 0; i < 16; i = i + 1) begin
        level1[2*i+:2] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
      end
      for (i = 0; i < 8; i = i + 1) begin
        level2[3*i+:3] = {1'b0, level1[4*i+:2]} + {1'b0, level1[4*i+2+:2]};
      end
      for (i = 0; i < 4; i = i + 1) begin
        level3[4*i+:4] = {1'b0, level2[6*i+:3]} + {1'b0, level2[6*i+3+:3]};
      end
      for (i = 0; i < 2; i = i + 1) begin
        level4[5*i+:5] = {1'b0, level3[8*i+:4]} + {1'b0, level3[8*i+4+:4]};
      end
      popcount32 = {1'b0, level4[4:0]} + {1'b0, level4[9:5]};
    end
  endfunction

  // Read four wire bytes as a big-endian integer
  function [31:0] wire_be32;
    input [31:0] bytes;
    begin
      wire_be32 = {bytes[7:0], bytes[15:8], bytes[23:16], bytes[31:24]};
    end
  endfunction

  function is_v6_ext;
    input [7:0] nh;
    begin
      case (nh)
        8'd0, 8'd43, 8'd44, 8'd51, 8'd60, 8'd135, 8'd139, 8'd140, 8'd253, 8'd254: is_v6_ext = 1'b1;
        default: is_v6_ext = 1'b0;
      endcase
    end
  endfunction

  // Register the tap
  reg                   tap_valid_s0;
  reg                   tap_first_s0;
  reg                   tap_last_s0;
  reg                   tap_oversize_s0;
  reg [      HDR_W-1:0] tap_hdr_s0;
  reg [           31:0] tap_keep_s0;
  reg [    SK_SA_W-1:0] tap_sa_s0;
  reg [SK_HANDLE_W-1:0] tap_handle_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_s0 <= 1'b0;
    end else begin
      tap_valid_s0 <= buf_tap_valid;
    end
  end

  always @(posedge clk) begin
    if (buf_tap_valid) begin
      tap_first_s0    <= buf_tap_first;
      tap_last_s0     <= buf_tap_last;
      tap_oversize_s0 <= buf_tap_oversize;
      tap_hdr_s0      <= buf_tap_data[HDR_W-1:0];
      tap_keep_s0     <= buf_tap_keep;
      tap_sa_s0       <= buf_tap_user[SK_SA_W-1:0];
      tap_handle_s0   <= buf_tap_handle;
    end
  end

  // Carry packet state across beats
  reg [HDR_W-1:0] acc_hdr;
  reg [SK_SA_W-1:0] acc_sa;
  reg [SK_HANDLE_W-1:0] acc_handle;
  reg [BEATS_W-1:0] acc_beats;
  reg acc_bad;

  wire [HDR_W-1:0] pkt_hdr_s0 = tap_first_s0 ? tap_hdr_s0 : acc_hdr;
  wire [SK_SA_W-1:0] pkt_sa_s0 = tap_first_s0 ? tap_sa_s0 : acc_sa;
  wire [SK_HANDLE_W-1:0] pkt_handle_s0 = tap_first_s0 ? tap_handle_s0 : acc_handle;
  wire [BEATS_W-1:0] pkt_beats_s0 = tap_first_s0 ? {BEATS_W{1'b0}} : acc_beats;
  wire pkt_bad_s0 = tap_first_s0 ? 1'b0 : acc_bad;

  // Check tkeep of this beat
  wire keep_full_s0 = &tap_keep_s0;
  wire keep_contig_s0 = tap_keep_s0[0] & ~|(tap_keep_s0[31:1] & ~tap_keep_s0[30:0]);
  wire beat_bad_s0 = tap_last_s0 ? ~keep_contig_s0 : ~keep_full_s0;

  always @(posedge clk) begin
    if (tap_valid_s0 && !tap_last_s0) begin
      acc_hdr    <= pkt_hdr_s0;
      acc_sa     <= pkt_sa_s0;
      acc_handle <= pkt_handle_s0;
      acc_beats  <= (pkt_beats_s0 == BEATS_MAX) ? BEATS_MAX : pkt_beats_s0 + 1'b1;
      acc_bad    <= pkt_bad_s0 | beat_bad_s0;
    end
  end

  // Close the packet at its last beat
  reg                   end_valid_s1;
  reg [      HDR_W-1:0] hdr_s1;
  reg [    SK_SA_W-1:0] sa_s1;
  reg [SK_HANDLE_W-1:0] handle_s1;
  reg [    BEATS_W-1:0] beats_s1;
  reg [     CNT6_W-1:0] tail_bytes_s1;
  reg                   bad_s1;
  reg                   oversize_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_s1 <= 1'b0;
    end else begin
      end_valid_s1 <= tap_valid_s0 & tap_last_s0;
    end
  end

  always @(posedge clk) begin
    if (tap_valid_s0 && tap_last_s0) begin
      hdr_s1        <= pkt_hdr_s0;
      sa_s1         <= pkt_sa_s0;
      handle_s1     <= pkt_handle_s0;
      beats_s1      <= pkt_beats_s0;
      tail_bytes_s1 <= popcount32(tap_keep_s0);
      bad_s1        <= pkt_bad_s0 | beat_bad_s0;
      oversize_s1   <= tap_oversize_s0;
    end
  end

  // Work out the received length and header fields
  reg                   end_valid_s2;
  reg [     RLEN_W-1:0] rlen_s2;
  reg [    SK_SA_W-1:0] sa_s2;
  reg [SK_HANDLE_W-1:0] handle_s2;
  reg                   bad_s2;
  reg                   oversize_s2;
  reg [            3:0] version_s2;
  reg [            3:0] ihl_s2;
  reg [           15:0] v4_total_s2;
  reg [           16:0] v6_total_s2;
  reg                   v4_frag_s2;
  reg                   v6_ext_s2;
  reg [            7:0] v4_proto_s2;
  reg [            7:0] v6_next_s2;
  reg [            7:0] v4_tos_s2;
  reg [            7:0] v6_class_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_s2 <= 1'b0;
    end else begin
      end_valid_s2 <= end_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (end_valid_s1) begin
      rlen_s2     <= {1'b0, beats_s1, 5'd0} + {{(RLEN_W - CNT6_W) {1'b0}}, tail_bytes_s1};
      sa_s2       <= sa_s1;
      handle_s2   <= handle_s1;
      bad_s2      <= bad_s1;
      oversize_s2 <= oversize_s1;
      version_s2  <= hdr_s1[7:4];
      ihl_s2      <= hdr_s1[3:0];
      v4_total_s2 <= {hdr_s1[23:16], hdr_s1[31:24]};
      v6_total_s2 <= {1'b0, hdr_s1[39:32], hdr_s1[47:40]} + 17'd40;
      v4_frag_s2  <= hdr_s1[53] | (|{hdr_s1[52:48], hdr_s1[63:56]});
      v6_ext_s2   <= is_v6_ext(hdr_s1[55:48]);
      v4_proto_s2 <= hdr_s1[79:72];
      v6_next_s2  <= hdr_s1[55:48];
      v4_tos_s2   <= hdr_s1[15:8];
      v6_class_s2 <= {hdr_s1[3:0], hdr_s1[15:12]};
    end
  end

  // Classify in precedence order
  wire is_v4_s2 = (version_s2 == IP_V4);
  wire is_v6_s2 = (version_s2 == IP_V6);
  wire too_long_s2 = oversize_s2 | (rlen_s2 > MAX_LEN);
  wire v4_bad_s2 = (ihl_s2 < IHL_MIN) | (rlen_s2 < MIN_LEN_V4) | (v4_total_s2 != {1'b0, rlen_s2});
  wire v6_bad_s2 = (rlen_s2 < MIN_LEN_V6) | (v6_total_s2 != {2'b00, rlen_s2});
  wire malformed_s2 = bad_s2 | (is_v4_s2 ? v4_bad_s2 : (is_v6_s2 ? v6_bad_s2 : 1'b1));
  wire fragment_s2 = is_v4_s2 & v4_frag_s2;
  wire options_s2 = is_v4_s2 & (ihl_s2 > IHL_MIN);
  wire extension_s2 = is_v6_s2 & v6_ext_s2;

  reg [1:0] kind_s2;
  reg [SK_RSN_W-1:0] rsn_s2;
  wire [1:0] pass_kind_s2;
  wire [SK_RSN_W-1:0] pass_rsn_s2;
  wire [SK_SA_W-1:0] dsc_sa_s2;

  always @(*) begin
    if (too_long_s2) begin
      kind_s2 = SK_KIND_DROP;
      rsn_s2  = SK_RSN_OVERSIZE;
    end else if (malformed_s2) begin
      kind_s2 = SK_KIND_DROP;
      rsn_s2  = SK_RSN_MALFORMED;
    end else if (fragment_s2) begin
      kind_s2 = SK_KIND_EXCEPTION;
      rsn_s2  = SK_RSN_FRAGMENT;
    end else if (options_s2) begin
      kind_s2 = SK_KIND_EXCEPTION;
      rsn_s2  = SK_RSN_IPV4_OPTIONS;
    end else if (extension_s2) begin
      kind_s2 = SK_KIND_EXCEPTION;
      rsn_s2  = SK_RSN_IPV6_EXT;
    end else begin
      kind_s2 = pass_kind_s2;
      rsn_s2  = pass_rsn_s2;
    end
  end

  // Assign the ordinal at the push
  reg [SK_ORD_W-1:0] ord_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_next <= {SK_ORD_W{1'b0}};
    end else if (end_valid_s2) begin
      ord_next <= ord_next + 1'b1;
    end
  end

  // Build the descriptor word
  wire [ SK_LEN_W-1:0] dsc_len_s2 = too_long_s2 ? MAX_LEN[SK_LEN_W-1:0] : rlen_s2[SK_LEN_W-1:0];
  wire [    DSC_W-1:0] dsc_in_data;
  wire [    DSC_W-1:0] dsc_out_data;
  wire                 dsc_in_ready;
  wire [DSC_CNT_W-1:0] dsc_count;

  assign dsc_in_data = {
    handle_s2,
    dsc_len_s2,
    dsc_sa_s2,
    ord_next,
    is_v6_s2,
    is_v6_s2 ? HLEN_V6 : HLEN_V4,
    is_v6_s2 ? v6_next_s2 : v4_proto_s2,
    is_v6_s2 ? v6_class_s2 : v4_tos_s2,
    kind_s2,
    rsn_s2
  };

  sk_fifo #(
      .WIDTH(DSC_W),
      .DEPTH(DSC_DEPTH),
      .CNT_W(DSC_CNT_W)
  ) u_dsc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_valid_s2),
      .in_ready (dsc_in_ready),
      .in_data  (dsc_in_data),
      .out_valid(frm_dsc_valid),
      .out_ready(sac_dsc_ready),
      .out_data (dsc_out_data),
      .count    (dsc_count)
  );

  assign {
    frm_dsc_handle,
    frm_dsc_len,
    frm_dsc_sa,
    frm_dsc_ord,
    frm_dsc_v6,
    frm_dsc_hlen,
    frm_dsc_proto,
    frm_dsc_tos,
    frm_dsc_kind,
    frm_dsc_rsn
  } = dsc_out_data;

  generate
    if (DIRECTION == 1) begin : g_ingress

      // Register the rest of the tap beat
      reg  [SK_DATA_W-HDR_W-1:0] tap_rest_s0;
      wire [      SK_DATA_W-1:0] beat_s0 = {tap_rest_s0, tap_hdr_s0};

      always @(posedge clk) begin
        if (buf_tap_valid) begin
          tap_rest_s0 <= buf_tap_data[SK_DATA_W-1:HDR_W];
        end
      end

      // Place the ESP header from the outer header
      wire lay_v6_s0 = (pkt_hdr_s0[7:4] == IP_V6);
      wire [7:0] lay_proto_s0 = lay_v6_s0 ? pkt_hdr_s0[55:48] : pkt_hdr_s0[79:72];
      wire lay_udp_s0 = (lay_proto_s0 == SK_PROTO_UDP);

      // Slide the window over the first two beats
      reg [LOW_W-1:0] acc_low;
      wire [LOW_W-1:0] low_s0 = tap_first_s0 ? beat_s0[SK_DATA_W-1-:LOW_W] : acc_low;
      wire [WIN_W-1:0] window_s0 = {beat_s0, low_s0};
      reg [ESP_W-1:0] esp_now_s0;
      wire [UDP_W-1:0] udp_now_s0 = lay_v6_s0 ? window_s0[UDP_BIT_V6+:UDP_W]
                                              : window_s0[UDP_BIT_V4+:UDP_W];

      always @(*) begin
        case ({
          lay_v6_s0, lay_udp_s0
        })
          2'b00:   esp_now_s0 = window_s0[ESP_BIT_V4+:ESP_W];
          2'b01:   esp_now_s0 = window_s0[ESP_BIT_V4_UDP+:ESP_W];
          2'b10:   esp_now_s0 = window_s0[ESP_BIT_V6+:ESP_W];
          default: esp_now_s0 = window_s0[ESP_BIT_V6_UDP+:ESP_W];
        endcase
      end

      // Keep the fields once the second beat has passed
      reg  [ESP_W-1:0] acc_esp;
      reg  [UDP_W-1:0] acc_udp;
      wire             early_s0 = (pkt_beats_s0 < 2);
      wire [ESP_W-1:0] pkt_esp_s0 = early_s0 ? esp_now_s0 : acc_esp;
      wire [UDP_W-1:0] pkt_udp_s0 = early_s0 ? udp_now_s0 : acc_udp;

      always @(posedge clk) begin
        if (tap_valid_s0 && !tap_last_s0) begin
          acc_low <= low_s0;
          acc_esp <= pkt_esp_s0;
          acc_udp <= pkt_udp_s0;
        end
      end

      reg [ESP_W-1:0] esp_s1;
      reg [UDP_W-1:0] udp_s1;

      always @(posedge clk) begin
        if (tap_valid_s0 && tap_last_s0) begin
          esp_s1 <= pkt_esp_s0;
          udp_s1 <= pkt_udp_s0;
        end
      end

      // Decode the ESP and UDP fields
      wire             v6_s1 = (hdr_s1[7:4] == IP_V6);
      wire [     15:0] udp_len_s1 = {udp_s1[23:16], udp_s1[31:24]};
      reg  [SPI_W-1:0] spi_s2;
      reg  [SEQ_W-1:0] seq_s2;
      reg  [ IV_W-1:0] iv_s2;
      reg              marker_s2;
      reg              port_hit_s2;
      reg  [     16:0] udp_total_s2;

      always @(posedge clk) begin
        if (end_valid_s1) begin
          spi_s2       <= wire_be32(esp_s1[31:0]);
          seq_s2       <= wire_be32(esp_s1[63:32]);
          iv_s2        <= {wire_be32(esp_s1[95:64]), wire_be32(esp_s1[127:96])};
          marker_s2    <= |esp_s1[31:0];
          port_hit_s2  <= ({udp_s1[7:0], udp_s1[15:8]} == evt_udp_port);
          udp_total_s2 <= {1'b0, udp_len_s1} + (v6_s1 ? {10'd0, HLEN_V6} : {10'd0, HLEN_V4});
        end
      end

      // Classify ESP, UDP-encapsulated ESP and bypass
      wire [7:0] proto_s2 = is_v6_s2 ? v6_next_s2 : v4_proto_s2;
      wire marker_room_s2 = (rlen_s2 >= (is_v6_s2 ? MARKER_END_V6 : MARKER_END_V4));
      wire udp_esp_s2 = (proto_s2 == SK_PROTO_UDP) & port_hit_s2 & marker_room_s2 & marker_s2;
      wire esp_s2 = (proto_s2 == SK_PROTO_ESP) | udp_esp_s2;
      reg [RLEN_W-1:0] head_s2;
      reg [RLEN_W-1:0] min_len_s2;

      always @(*) begin
        case ({
          is_v6_s2, udp_esp_s2
        })
          2'b00: begin
            head_s2    = HEAD_V4;
            min_len_s2 = HEAD_V4 + MIN_TEXT;
          end
          2'b01: begin
            head_s2    = HEAD_V4_UDP;
            min_len_s2 = HEAD_V4_UDP + MIN_TEXT;
          end
          2'b10: begin
            head_s2    = HEAD_V6;
            min_len_s2 = HEAD_V6 + MIN_TEXT;
          end
          default: begin
            head_s2    = HEAD_V6_UDP;
            min_len_s2 = HEAD_V6_UDP + MIN_TEXT;
          end
        endcase
      end

      // Check the ciphertext and UDP lengths
      wire [RLEN_W-1:0] text_len_s2 = rlen_s2 - head_s2;
      wire text_bad_s2 = (rlen_s2 < min_len_s2) | (|text_len_s2[1:0]);
      wire udp_len_bad_s2 = udp_esp_s2 & (udp_total_s2 != {2'b00, rlen_s2});
      wire esp_bad_s2 = text_bad_s2 | udp_len_bad_s2;

      assign pass_kind_s2 = !esp_s2 ? SK_KIND_BYPASS : (esp_bad_s2 ? SK_KIND_DROP : SK_KIND_PROCESS);
      assign pass_rsn_s2 = (esp_s2 && esp_bad_s2) ? SK_RSN_MALFORMED : SK_RSN_NONE;
      assign dsc_sa_s2 = {SK_SA_W{1'b0}};

      // Queue the ESP fields beside the descriptor, zero unless processed
      wire                 esp_keep_s2 = (kind_s2 == SK_KIND_PROCESS);
      wire [    ING_W-1:0] ing_in_data;
      wire [    ING_W-1:0] ing_out_data;
      wire                 ing_in_ready;
      wire                 ing_out_valid;
      wire [DSC_CNT_W-1:0] ing_count;

      assign ing_in_data = {
        spi_s2 & {SPI_W{esp_keep_s2}},
        sa_s2[SK_LAI_W-1:0],
        seq_s2 & {SEQ_W{esp_keep_s2}},
        iv_s2 & {IV_W{esp_keep_s2}},
        udp_esp_s2 & esp_keep_s2,
        text_len_s2[SK_LEN_W-1:0] & {SK_LEN_W{esp_keep_s2}}
      };

      sk_fifo #(
          .WIDTH(ING_W),
          .DEPTH(DSC_DEPTH),
          .CNT_W(DSC_CNT_W)
      ) u_ing_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (end_valid_s2),
          .in_ready (ing_in_ready),
          .in_data  (ing_in_data),
          .out_valid(ing_out_valid),
          .out_ready(sac_dsc_ready),
          .out_data (ing_out_data),
          .count    (ing_count)
      );

      assign {
        frm_dsc_spi,
        frm_dsc_lai,
        frm_dsc_seq_lo,
        frm_dsc_iv,
        frm_dsc_udp,
        frm_dsc_text_len
      } = ing_out_data;

      // The second FIFO moves in step with the first
      wire unused_ingress = &{
        1'b0, ing_in_ready, ing_out_valid, ing_count, text_len_s2[RLEN_W-1], sa_s2[SK_SA_W-1:SK_LAI_W]
      };

    end else begin : g_egress

      // Tie off the ingress fields
      assign pass_kind_s2     = SK_KIND_PROCESS;
      assign pass_rsn_s2      = SK_RSN_NONE;
      assign dsc_sa_s2        = sa_s2;
      assign frm_dsc_spi      = {SPI_W{1'b0}};
      assign frm_dsc_lai      = {SK_LAI_W{1'b0}};
      assign frm_dsc_seq_lo   = {SEQ_W{1'b0}};
      assign frm_dsc_iv       = {IV_W{1'b0}};
      assign frm_dsc_udp      = 1'b0;
      assign frm_dsc_text_len = {SK_LEN_W{1'b0}};

      wire unused_egress = &{1'b0, evt_udp_port};

    end
  endgenerate

  // Count packets from first tap to descriptor pop
  reg [OUT_W-1:0] outstanding;
  wire pkt_start = buf_tap_valid & buf_tap_first;
  wire dsc_pop = frm_dsc_valid & sac_dsc_ready;
  wire [       OUT_W-1:0] outstanding_next = outstanding + {{(OUT_W - 1) {1'b0}}, pkt_start}
                                            - {{(OUT_W - 1) {1'b0}}, dsc_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= {OUT_W{1'b0}};
      frm_in_hold <= 1'b0;
    end else begin
      outstanding <= outstanding_next;
      frm_in_hold <= (outstanding_next >= HOLD_LEVEL);
    end
  end

  // Sink bits that a build leaves unread
  wire unused_ok = &{1'b0, buf_tap_data[255:HDR_W], buf_tap_user[15:SK_SA_W], hdr_s1[71:64], dsc_in_ready, dsc_count};

endmodule
