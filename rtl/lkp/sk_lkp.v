// Ingress SA table, one RAM word per 4-way set

module sk_lkp (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        frm_dsc_valid,
    output wire        lkp_dsc_ready,
    input  wire [ 7:0] frm_dsc_handle,
    input  wire [13:0] frm_dsc_len,
    input  wire [11:0] frm_dsc_sa,
    input  wire [15:0] frm_dsc_ord,
    input  wire        frm_dsc_v6,
    input  wire [ 6:0] frm_dsc_hlen,
    input  wire [ 7:0] frm_dsc_proto,
    input  wire [ 7:0] frm_dsc_tos,
    input  wire [ 1:0] frm_dsc_kind,
    input  wire [ 7:0] frm_dsc_rsn,
    input  wire [31:0] frm_dsc_spi,
    input  wire [ 7:0] frm_dsc_lai,
    input  wire [31:0] frm_dsc_seq_lo,
    input  wire [63:0] frm_dsc_iv,
    input  wire        frm_dsc_udp,
    input  wire [13:0] frm_dsc_text_len,
    output wire        lkp_dsc_valid,
    input  wire        sac_dsc_ready,
    output wire [ 7:0] lkp_dsc_handle,
    output wire [13:0] lkp_dsc_len,
    output wire [11:0] lkp_dsc_sa,
    output wire [15:0] lkp_dsc_ord,
    output wire        lkp_dsc_v6,
    output wire [ 6:0] lkp_dsc_hlen,
    output wire [ 7:0] lkp_dsc_proto,
    output wire [ 7:0] lkp_dsc_tos,
    output wire [ 1:0] lkp_dsc_kind,
    output wire [ 7:0] lkp_dsc_rsn,
    output wire [31:0] lkp_dsc_seq_lo,
    output wire [63:0] lkp_dsc_iv,
    output wire        lkp_dsc_udp,
    output wire [13:0] lkp_dsc_text_len,
    input  wire        evt_cmd_valid,
    output wire        lkp_cmd_ready,
    input  wire [ 3:0] evt_cmd_op,
    input  wire [11:0] evt_cmd_sa,
    input  wire [ 7:0] evt_cmd_tag,
    input  wire [31:0] evt_cmd_arg,
    input  wire [ 7:0] evt_cmd_lai,
    output reg         lkp_cmd_done,
    output reg  [ 7:0] lkp_cmd_done_tag,
    output reg  [ 7:0] lkp_cmd_done_status,
    output reg  [ 3:0] lkp_cmd_done_op,
    output reg  [11:0] lkp_cmd_done_sa
);

  `include "sk_defs.vh"

  // Way and set geometry
  localparam SPI_W = 32;
  localparam HLEN_W = 7;
  localparam BYTE_W = 8;
  localparam SEQ_W = 32;
  localparam IV_W = 64;
  localparam TAG_W = 8;
  localparam STATUS_W = 8;
  localparam KEY_W = SK_LKP_KEY_W;
  localparam WAY_W = KEY_W + SK_SA_W;
  localparam WAY_IDX_W = 2;
  localparam ROW_W = SK_LKP_WAYS * WAY_W;
  localparam VALID_W = SK_LKP_SETS * SK_LKP_WAYS;

  // Descriptor fields that pass the table unchanged, and the whole word
  localparam PASS_W = SK_HANDLE_W + SK_LEN_W + SK_ORD_W + 1 + HLEN_W + BYTE_W + BYTE_W + SEQ_W + IV_W
                      + 1 + SK_LEN_W;
  localparam DSC_W = SK_SA_W + 2 + SK_RSN_W + PASS_W;

  // Output FIFO, sized so that an accepted descriptor always finds room
  localparam OUT_DEPTH = 4;
  localparam OUT_CNT_W = 3;
  localparam [OUT_CNT_W-1:0] OUT_ROOM = OUT_DEPTH - 1;

  // Command states
  localparam CMD_ST_W = 2;
  localparam [CMD_ST_W-1:0] CMD_IDLE = 2'd0;
  localparam [CMD_ST_W-1:0] CMD_READ = 2'd1;
  localparam [CMD_ST_W-1:0] CMD_CHECK = 2'd2;
  localparam [CMD_ST_W-1:0] CMD_APPLY = 2'd3;

  // Fold the key into its set
  function [SK_LKP_SET_W-1:0] set_of;
    input [SPI_W-1:0] spi;
    input [SK_LAI_W-1:0] lai;
    begin
      set_of = spi[9:0] ^ spi[19:10] ^ spi[29:20] ^ {spi[31:30], lai};
    end
  endfunction

  // Leave reset one cycle before taking anything
  reg alive;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
    end else begin
      alive <= 1'b1;
    end
  end

  // Take a descriptor every other cycle while the output has room
  reg dsc_slot;
  reg valid_s1;
  reg valid_s2;
  wire [OUT_CNT_W-1:0] out_count;
  wire [OUT_CNT_W-1:0] out_claimed = out_count + {{(OUT_CNT_W - 1) {1'b0}}, valid_s1}
                                     + {{(OUT_CNT_W - 1) {1'b0}}, valid_s2};
  wire dsc_take = frm_dsc_valid & lkp_dsc_ready;

  assign lkp_dsc_ready = dsc_slot & (out_claimed <= OUT_ROOM);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_slot <= 1'b0;
    end else begin
      dsc_slot <= ~dsc_take;
    end
  end

  // Register the descriptor and its set
  reg look_s1;
  reg [SK_SA_W-1:0] sa_s1;
  reg [1:0] kind_s1;
  reg [SK_RSN_W-1:0] rsn_s1;
  reg [PASS_W-1:0] pass_s1;
  reg [KEY_W-1:0] key_s1;
  reg [SK_LKP_SET_W-1:0] set_s1;
  wire [PASS_W-1:0] pass_in = {
    frm_dsc_handle,
    frm_dsc_len,
    frm_dsc_ord,
    frm_dsc_v6,
    frm_dsc_hlen,
    frm_dsc_proto,
    frm_dsc_tos,
    frm_dsc_seq_lo,
    frm_dsc_iv,
    frm_dsc_udp,
    frm_dsc_text_len
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= dsc_take;
    end
  end

  always @(posedge clk) begin
    if (dsc_take) begin
      look_s1 <= (frm_dsc_kind == SK_KIND_PROCESS);
      sa_s1   <= frm_dsc_sa;
      kind_s1 <= frm_dsc_kind;
      rsn_s1  <= frm_dsc_rsn;
      pass_s1 <= pass_in;
      key_s1  <= {frm_dsc_spi, frm_dsc_lai};
      set_s1  <= set_of(frm_dsc_spi, frm_dsc_lai);
    end
  end

  // Command registers
  reg [CMD_ST_W-1:0] cmd_state;
  reg [SK_CMD_OP_W-1:0] cmd_op;
  reg [SK_SA_W-1:0] cmd_sa;
  reg [TAG_W-1:0] cmd_tag;
  reg [KEY_W-1:0] cmd_key;
  reg [SK_LKP_SET_W-1:0] cmd_set;
  reg [ROW_W-1:0] cmd_row;
  reg [WAY_IDX_W-1:0] cmd_way;
  reg cmd_hit;
  reg cmd_free;

  // Give the port to a lookup first, then to the command
  wire lkp_read = valid_s1 & look_s1;
  wire cmd_read = (cmd_state == CMD_READ) & ~lkp_read;
  wire cmd_insert = (cmd_op == SK_CMD_LKP_INSERT);
  wire cmd_write = (cmd_state == CMD_APPLY) & cmd_insert & ~cmd_hit & cmd_free & ~lkp_read;
  wire port_read = lkp_read | cmd_read;
  wire [SK_LKP_SET_W-1:0] port_set = lkp_read ? set_s1 : cmd_set;
  wire [ROW_W-1:0] row_rdata;
  reg [ROW_W-1:0] row_wdata;

  // Replace the chosen way in the row read at the check
  genvar way;

  generate
    for (way = 0; way < SK_LKP_WAYS; way = way + 1) begin : g_way_write
      always @(*) begin
        if (cmd_way == way) begin
          row_wdata[way*WAY_W+:WAY_W] = {cmd_sa, cmd_key};
        end else begin
          row_wdata[way*WAY_W+:WAY_W] = cmd_row[way*WAY_W+:WAY_W];
        end
      end
    end
  endgenerate

  sk_ram_sp #(
      .DEPTH (SK_LKP_SETS),
      .WIDTH (ROW_W),
      .ADDR_W(SK_LKP_SET_W)
  ) u_table (
      .clk  (clk),
      .en   (port_read | cmd_write),
      .we   (cmd_write),
      .addr (port_set),
      .wdata(row_wdata),
      .rdata(row_rdata)
  );

  // Sample the set's valid bits with the read
  reg [    VALID_W-1:0] valid_bits;
  reg [SK_LKP_WAYS-1:0] read_valid;
  reg                   cmd_read_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_read_s2 <= 1'b0;
    end else begin
      cmd_read_s2 <= cmd_read;
    end
  end

  always @(posedge clk) begin
    if (port_read) begin
      read_valid <= valid_bits[port_set*SK_LKP_WAYS+:SK_LKP_WAYS];
    end
  end

  // Advance the lookup stage
  reg                look_s2;
  reg [ SK_SA_W-1:0] sa_s2;
  reg [         1:0] kind_s2;
  reg [SK_RSN_W-1:0] rsn_s2;
  reg [  PASS_W-1:0] pass_s2;
  reg [   KEY_W-1:0] key_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      look_s2 <= look_s1;
      sa_s2   <= sa_s1;
      kind_s2 <= kind_s1;
      rsn_s2  <= rsn_s1;
      pass_s2 <= pass_s1;
      key_s2  <= key_s1;
    end
  end

  // Compare the key with every valid way in the cycle after the read
  wire [      KEY_W-1:0] match_key = cmd_read_s2 ? cmd_key : key_s2;
  reg  [SK_LKP_WAYS-1:0] way_match;
  reg                    match_hit;
  reg  [  WAY_IDX_W-1:0] match_way;
  reg  [    SK_SA_W-1:0] match_sa;
  reg                    free_any;
  reg  [  WAY_IDX_W-1:0] free_way;

  generate
    for (way = 0; way < SK_LKP_WAYS; way = way + 1) begin : g_way_match
      always @(*) begin
        way_match[way] = read_valid[way] & (row_rdata[way*WAY_W+:KEY_W] == match_key);
      end
    end
  endgenerate

  // Pick the lowest matching way and the lowest free way
  integer pick;

  always @(*) begin
    match_hit = 1'b0;
    match_way = {WAY_IDX_W{1'b0}};
    match_sa  = {SK_SA_W{1'b0}};
    free_any  = 1'b0;
    free_way  = {WAY_IDX_W{1'b0}};
    for (pick = SK_LKP_WAYS - 1; pick >= 0; pick = pick - 1) begin
      if (way_match[pick]) begin
        match_hit = 1'b1;
        match_way = pick[WAY_IDX_W-1:0];
        match_sa  = row_rdata[pick*WAY_W+KEY_W+:SK_SA_W];
      end
      if (!read_valid[pick]) begin
        free_any = 1'b1;
        free_way = pick[WAY_IDX_W-1:0];
      end
    end
  end

  // Turn a miss into a drop
  wire look_hit_s2 = look_s2 & match_hit;
  wire look_miss_s2 = look_s2 & ~match_hit;
  wire [DSC_W-1:0] dsc_out_s2 = {
    look_hit_s2 ? match_sa : sa_s2,
    look_miss_s2 ? SK_KIND_DROP : kind_s2,
    look_miss_s2 ? SK_RSN_NO_SA : rsn_s2,
    pass_s2
  };

  // Queue results toward sk_sac
  wire [DSC_W-1:0] out_data;
  wire out_in_ready;

  sk_fifo #(
      .WIDTH(DSC_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(OUT_CNT_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s2),
      .in_ready (out_in_ready),
      .in_data  (dsc_out_s2),
      .out_valid(lkp_dsc_valid),
      .out_ready(sac_dsc_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign {
    lkp_dsc_sa,
    lkp_dsc_kind,
    lkp_dsc_rsn,
    lkp_dsc_handle,
    lkp_dsc_len,
    lkp_dsc_ord,
    lkp_dsc_v6,
    lkp_dsc_hlen,
    lkp_dsc_proto,
    lkp_dsc_tos,
    lkp_dsc_seq_lo,
    lkp_dsc_iv,
    lkp_dsc_udp,
    lkp_dsc_text_len
  } = out_data;

  // Run one command at a time
  wire cmd_take = evt_cmd_valid & lkp_cmd_ready;
  wire cmd_known = (evt_cmd_op == SK_CMD_LKP_INSERT) | (evt_cmd_op == SK_CMD_LKP_DELETE);
  wire cmd_finish = (cmd_state == CMD_APPLY) & ~(cmd_insert & ~cmd_hit & cmd_free & lkp_read);
  reg [STATUS_W-1:0] cmd_status;

  assign lkp_cmd_ready = alive & (cmd_state == CMD_IDLE) & ~lkp_cmd_done;

  always @(*) begin
    if (!(cmd_op == SK_CMD_LKP_INSERT || cmd_op == SK_CMD_LKP_DELETE)) begin
      cmd_status = SK_CST_BAD_OP;
    end else if (cmd_insert) begin
      cmd_status = cmd_hit ? SK_CST_EXISTS : (cmd_free ? SK_CST_OK : SK_CST_SET_FULL);
    end else begin
      cmd_status = cmd_hit ? SK_CST_OK : SK_CST_NOT_FOUND;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state <= CMD_IDLE;
    end else begin
      case (cmd_state)
        CMD_IDLE: begin
          if (cmd_take) begin
            cmd_state <= cmd_known ? CMD_READ : CMD_APPLY;
          end
        end
        CMD_READ: begin
          if (cmd_read) begin
            cmd_state <= CMD_CHECK;
          end
        end
        CMD_CHECK: begin
          cmd_state <= CMD_APPLY;
        end
        default: begin
          if (cmd_finish) begin
            cmd_state <= CMD_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cmd_take) begin
      cmd_op   <= evt_cmd_op;
      cmd_sa   <= evt_cmd_sa;
      cmd_tag  <= evt_cmd_tag;
      cmd_key  <= {evt_cmd_arg, evt_cmd_lai};
      cmd_set  <= set_of(evt_cmd_arg, evt_cmd_lai);
      cmd_hit  <= 1'b0;
      cmd_free <= 1'b0;
    end
    if (cmd_state == CMD_CHECK) begin
      cmd_row  <= row_rdata;
      cmd_hit  <= match_hit;
      cmd_free <= free_any;
      cmd_way  <= cmd_insert ? free_way : match_way;
    end
  end

  // Set the valid bit with the insert write, or clear it for a delete
  wire cmd_clear = cmd_finish & ~cmd_insert & cmd_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_bits <= {VALID_W{1'b0}};
    end else if (cmd_write || cmd_clear) begin
      valid_bits[{cmd_set, cmd_way}] <= cmd_write;
    end
  end

  // Report completion after the table has changed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_cmd_done <= 1'b0;
    end else begin
      lkp_cmd_done <= cmd_finish;
    end
  end

  always @(posedge clk) begin
    if (cmd_finish) begin
      lkp_cmd_done_tag    <= cmd_tag;
      lkp_cmd_done_status <= cmd_status;
      lkp_cmd_done_op     <= cmd_op;
      lkp_cmd_done_sa     <= cmd_sa;
    end
  end

  wire unused_ok = &{1'b0, out_in_ready};

endmodule
