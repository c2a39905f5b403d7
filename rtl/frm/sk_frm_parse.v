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
    output wire [  7:0] frm_dsc_rsn
);

  `include "sk_defs.vh"

  // Keep header bytes 0 to 9 of the first beat, which hold every field the checks use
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
      kind_s2 = SK_KIND_PROCESS;
      rsn_s2  = SK_RSN_NONE;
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
    sa_s2,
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

  // Sink the tap bits the egress checks ignore
  wire unused_ok = &{1'b0, buf_tap_data[255:HDR_W], buf_tap_user[15:SK_SA_W], hdr_s1[71:64], dsc_in_ready, dsc_count};

endmodule
