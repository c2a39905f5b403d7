// Ingress back editor output realigner

module sk_frm_back_ing_emit (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         emit_valid,
    output wire         emit_pop,
    input  wire [319:0] emit_hdr,
    input  wire [ 31:0] emit_user,
    input  wire [  1:0] emit_mode,
    input  wire [  8:0] emit_read_beats,
    input  wire [  8:0] emit_out_last,
    input  wire [  4:0] emit_last_bytes,
    input  wire         emit_tos_en,
    input  wire [  7:0] emit_tos,
    input  wire [  2:0] emit_word_sel,
    input  wire [ 15:0] emit_word,
    input  wire         body_valid,
    output wire         body_pop,
    input  wire [255:0] body_data,
    output reg          m_axis_pkt_tvalid,
    input  wire         m_axis_pkt_tready,
    output reg  [255:0] m_axis_pkt_tdata,
    output reg  [ 31:0] m_axis_pkt_tkeep,
    output reg          m_axis_pkt_tlast,
    output reg  [ 31:0] m_axis_pkt_tuser
);

  `include "sk_frm_back_ing_defs.vh"

  localparam BEATS_W = SK_BI_BEATS_W;
  localparam CARRY_W = 160;

  reg [BEATS_W-1:0] out_beat;
  reg [BEATS_W-1:0] body_beat;
  reg [CARRY_W-1:0] carry;
  reg [255:0] body_word;
  reg [255:0] beat_data;
  reg [CARRY_W-1:0] carry_next;

  // Decide whether this output beat takes a body beat
  wire head_beat = (out_beat == {BEATS_W{1'b0}});
  wire need_body = (body_beat != emit_read_beats) && !((emit_mode == SK_BI_MODE_V6) && head_beat);
  wire out_free = !m_axis_pkt_tvalid || m_axis_pkt_tready;
  wire fire = emit_valid && out_free && (body_valid || !need_body);
  wire beat_last = (out_beat == emit_out_last);

  assign body_pop = fire && need_body;
  assign emit_pop = fire && beat_last;

  // Patch the first text beat
  always @(*) begin
    body_word = need_body ? body_data : {256{1'b0}};
    if (body_beat == {BEATS_W{1'b0}}) begin
      if (emit_tos_en) begin
        body_word[8*1+:8] = emit_tos;
      end
      if (emit_word_sel[SK_BI_WORD_AT_6]) begin
        body_word[8*6+:16] = {emit_word[7:0], emit_word[15:8]};
      end
      if (emit_word_sel[SK_BI_WORD_AT_10]) begin
        body_word[8*10+:16] = {emit_word[7:0], emit_word[15:8]};
      end
      if (emit_word_sel[SK_BI_WORD_AT_16]) begin
        body_word[8*16+:16] = {emit_word[7:0], emit_word[15:8]};
      end
    end
  end

  // Shift the body behind the header or the carried bytes
  always @(*) begin
    case (emit_mode)
      SK_BI_MODE_V4: begin
        beat_data  = {body_word[95:0], head_beat ? emit_hdr[159:0] : carry};
        carry_next = body_word[255:96];
      end
      SK_BI_MODE_V6: begin
        if (head_beat) begin
          beat_data  = emit_hdr[255:0];
          carry_next = {96'd0, emit_hdr[319:256]};
        end else begin
          beat_data  = {body_word[191:0], carry[63:0]};
          carry_next = {96'd0, body_word[255:192]};
        end
      end
      default: begin
        beat_data  = body_word;
        carry_next = carry;
      end
    endcase
  end

  // Count beats within the packet
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat  <= {BEATS_W{1'b0}};
      body_beat <= {BEATS_W{1'b0}};
    end else if (fire) begin
      if (beat_last) begin
        out_beat  <= {BEATS_W{1'b0}};
        body_beat <= {BEATS_W{1'b0}};
      end else begin
        out_beat  <= out_beat + 1'b1;
        body_beat <= body_beat + {{(BEATS_W - 1) {1'b0}}, need_body};
      end
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      carry <= carry_next;
    end
  end

  // Register the output beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_pkt_tvalid <= 1'b0;
      m_axis_pkt_tlast  <= 1'b0;
      m_axis_pkt_tkeep  <= {32{1'b0}};
      m_axis_pkt_tuser  <= {32{1'b0}};
    end else begin
      if (out_free) begin
        m_axis_pkt_tvalid <= fire;
      end
      if (fire) begin
        m_axis_pkt_tlast <= beat_last;
        m_axis_pkt_tuser <= emit_user;
        if (beat_last && (emit_last_bytes != 5'd0)) begin
          m_axis_pkt_tkeep <= ~({32{1'b1}} << emit_last_bytes);
        end else begin
          m_axis_pkt_tkeep <= {32{1'b1}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (fire) begin
      m_axis_pkt_tdata <= beat_data;
    end
  end

endmodule
