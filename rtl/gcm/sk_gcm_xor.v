// GCM keystream XOR stage

module sk_gcm_xor #(
    parameter DIRECTION = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         active,
    input  wire         frm_fe_tvalid,
    output wire         gcm_fe_tready,
    input  wire [255:0] frm_fe_tdata,
    input  wire [ 31:0] frm_fe_tkeep,
    input  wire         frm_fe_tlast,
    input  wire         frm_fe_clear,
    input  wire [  1:0] frm_fe_kind,
    input  wire         ks_valid,
    output wire         ks_ready,
    input  wire [255:0] ks_data,
    input  wire         len_valid,
    output wire         len_ready,
    input  wire [ 13:0] len_data,
    output wire         gcm_be_tvalid,
    input  wire         frm_be_tready,
    output wire [255:0] gcm_be_tdata,
    output wire [ 31:0] gcm_be_tkeep,
    output wire         gcm_be_tlast,
    output wire         gcm_be_clear,
    output wire [  1:0] gcm_be_kind,
    output wire         tap_valid,
    output wire [255:0] tap_data,
    output wire         tap_first,
    output wire         tap_last,
    output wire         tap_upper
);

  `include "sk_defs.vh"

  localparam HASH_W = (DIRECTION != 0) ? SK_DATA_W : 0;
  localparam SIDE_W = 4;
  localparam BEAT_W = SK_DATA_W + SK_KEEP_W + 1 + 1 + 2;
  localparam ENTRY_W = HASH_W + SIDE_W + BEAT_W;

  reg                     first_q;
  reg     [ SK_LEN_W-1:0] left_q;
  wire    [ SK_LEN_W-1:0] left_now;
  wire                    text_beat;
  wire                    last_text;
  wire                    upper;
  wire    [          5:0] beat_bytes;
  reg     [SK_KEEP_W-1:0] byte_mask;
  reg     [SK_DATA_W-1:0] data_mask;
  wire    [SK_DATA_W-1:0] text_in;
  wire    [SK_DATA_W-1:0] text_out;
  wire                    accept;
  wire                    take_text;
  wire    [SK_DATA_W-1:0] out_data;
  wire    [SK_KEEP_W-1:0] out_keep;
  wire    [  ENTRY_W-1:0] entry_in;
  wire    [  ENTRY_W-1:0] entry_out;
  wire                    entry_ready;
  wire    [          1:0] entry_count;
  wire    [   SIDE_W-1:0] side_out;

  integer                 k;

  // Classify the beat
  assign text_beat = (frm_fe_kind == SK_KIND_PROCESS) & ~frm_fe_clear;
  assign left_now = first_q ? len_data : left_q;
  assign last_text = (left_now[SK_LEN_W-1:6] == {(SK_LEN_W - 6) {1'b0}}) &
                     (~left_now[5] | (left_now[4:0] == 5'd0));
  assign beat_bytes = last_text ? left_now[5:0] : 6'd32;
  assign upper = (beat_bytes > 6'd16);

  // Mask bytes past the text length
  always @(*) begin
    for (k = 0; k < SK_KEEP_W; k = k + 1) begin
      byte_mask[k] = (k < beat_bytes);
      data_mask[8*k+:8] = {8{byte_mask[k]}};
    end
  end

  // Accept when the output has room and text has keystream
  assign gcm_fe_tready = active & entry_ready & (~text_beat | (ks_valid & (~first_q | len_valid)));
  assign accept = frm_fe_tvalid & gcm_fe_tready;
  assign take_text = accept & text_beat;
  assign ks_ready = take_text;
  assign len_ready = take_text & first_q;

  // Combine keystream with text
  assign text_in = frm_fe_tdata & data_mask;
  assign text_out = text_in ^ (ks_data & data_mask);
  assign out_data = text_beat ? text_out : frm_fe_tdata;
  assign out_keep = text_beat ? (frm_fe_tkeep & byte_mask) : frm_fe_tkeep;

  // Track the text of the current packet
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b1;
    end else if (take_text) begin
      first_q <= last_text;
    end
  end

  always @(posedge clk) begin
    if (take_text) begin
      left_q <= left_now - SK_BEAT_BYTES[SK_LEN_W-1:0];
    end
  end

  // Queue the beat toward the back editor
  assign entry_in[BEAT_W-1:0] = {frm_fe_kind, frm_fe_clear, frm_fe_tlast, out_keep, out_data};
  assign entry_in[BEAT_W+:SIDE_W] = {text_beat, first_q, last_text, upper};

  generate
    if (DIRECTION != 0) begin : gen_cipher_hash
      assign entry_in[ENTRY_W-1-:HASH_W] = text_in;
      assign tap_data = entry_out[ENTRY_W-1-:HASH_W];
    end else begin : gen_output_hash
      assign tap_data = entry_out[SK_DATA_W-1:0];
    end
  endgenerate

  sk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (entry_ready),
      .in_data  (entry_in),
      .out_valid(gcm_be_tvalid),
      .out_ready(frm_be_tready),
      .out_data (entry_out),
      .count    (entry_count)
  );

  assign {gcm_be_kind, gcm_be_clear, gcm_be_tlast, gcm_be_tkeep, gcm_be_tdata} = entry_out[BEAT_W-1:0];
  assign side_out = entry_out[BEAT_W+:SIDE_W];

  // Tap text beats for GHASH as they leave
  assign tap_valid = gcm_be_tvalid & frm_be_tready & side_out[3];
  assign tap_first = side_out[2];
  assign tap_last = side_out[1];
  assign tap_upper = side_out[0];

endmodule
