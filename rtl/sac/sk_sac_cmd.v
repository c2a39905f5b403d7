// SA cache commands and SA maps

module sk_sac_cmd (
    input wire clk,
    input wire rst_n,

    // Commands
    input  wire        evt_cmd_valid,
    output wire        sac_cmd_ready,
    input  wire [ 3:0] evt_cmd_op,
    input  wire [11:0] evt_cmd_sa,
    input  wire [ 7:0] evt_cmd_tag,
    output reg         sac_cmd_done,
    output reg  [ 7:0] sac_cmd_done_tag,
    output reg  [ 7:0] sac_cmd_done_status,
    output reg  [ 3:0] sac_cmd_done_op,
    output reg  [11:0] sac_cmd_done_sa,

    // Installed and faulted bits of the SA being looked up
    input  wire [11:0] lk_query_sa,
    output wire        map_installed,
    output wire        map_faulted,

    // Probe of the command's own SA
    output reg  [11:0] cmd_sa,
    input  wire        cmd_probe_hit,
    input  wire [ 7:0] cmd_probe_line,
    input  wire        cmd_line_quiet,
    input  wire        cmd_line_bad,
    input  wire        lk_idle,

    // Line actions
    output wire       cmd_hold,
    output wire       cmd_snap_req,
    output reg  [7:0] cmd_line,
    input  wire       dsp_sn_take,
    output wire       cmd_free_valid,
    output wire [7:0] cmd_free_line,

    // Writes toward host memory
    input wire        wr_take,
    input wire [ 1:0] wr_kind,
    input wire [11:0] wr_sa,
    input wire        mem_wd_valid,
    input wire [11:0] mem_wd_sa,
    input wire        mem_wd_err,
    input wire        seq_snap_fail,
    input wire [11:0] seq_snap_sa,

    // Other fault sources
    input wire        dsp_flt_valid,
    input wire [11:0] dsp_flt_sa,
    input wire        fd_flt_valid,
    input wire [11:0] fd_flt_sa,

    // SA fault events
    output reg        sac_evt_valid,
    output reg [63:0] sac_evt_data
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  // Command phases
  localparam [2:0] CMD_IDLE = 3'd0;
  localparam [2:0] CMD_HOLD = 3'd1;
  localparam [2:0] CMD_SNAP = 3'd2;
  localparam [2:0] CMD_WB = 3'd3;
  localparam [2:0] CMD_WBD = 3'd4;
  localparam [2:0] CMD_DONE = 3'd5;

  // Fault event queue
  localparam FQ_DEPTH = 8;
  localparam FQ_PTR_W = 3;
  localparam FQ_SRC = 4;

  integer                      i;

  reg                          run_q;
  reg     [     SK_SA_NUM-1:0] installed;
  reg     [     SK_SA_NUM-1:0] faulted;

  reg     [               2:0] cmd_phase;
  reg     [               3:0] cmd_op;
  reg     [               7:0] cmd_tag;
  reg     [               7:0] cmd_status;
  reg     [               7:0] cmd_ticket;
  reg     [               7:0] wr_issue_cnt;
  reg     [               7:0] wr_done_cnt;

  reg     [       SK_SA_W-1:0] fq_mem            [0:FQ_DEPTH-1];
  reg     [      FQ_PTR_W-1:0] fq_wp;
  reg     [      FQ_PTR_W-1:0] fq_rp;
  reg     [        FQ_PTR_W:0] fq_count;

  wire                         cmd_free;
  wire                         cmd_install_now;
  wire                         cmd_uninstall_now;
  wire    [        FQ_SRC-1:0] flt_valid;
  wire    [FQ_SRC*SK_SA_W-1:0] flt_sa;
  reg     [        FQ_SRC-1:0] flt_new;
  reg     [        FQ_PTR_W:0] flt_pushes;

  assign map_installed = installed[lk_query_sa];
  assign map_faulted = faulted[lk_query_sa];

  // A command holds the lookup until its line is settled
  assign cmd_hold = (cmd_phase == CMD_HOLD) || (cmd_phase == CMD_SNAP);
  assign cmd_free = (cmd_phase == CMD_HOLD) && lk_idle &&
      (fq_count == {(FQ_PTR_W + 1) {1'b0}}) && (!cmd_probe_hit || cmd_line_quiet);
  assign cmd_install_now = cmd_free && (cmd_op == SK_CMD_INSTALL);
  assign cmd_uninstall_now = cmd_free && (cmd_op == SK_CMD_UNINSTALL) &&
      (!cmd_probe_hit || cmd_line_bad);
  assign cmd_snap_req = (cmd_phase == CMD_SNAP);
  assign sac_cmd_ready = run_q && (cmd_phase == CMD_IDLE);

  // Free the line now, or once its snapshot is taken
  assign cmd_free_valid = ((cmd_install_now || cmd_uninstall_now) && cmd_probe_hit) ||
      (cmd_snap_req && dsp_sn_take);
  assign cmd_free_line = cmd_snap_req ? cmd_line : cmd_probe_line;

  // Fault sources: dispatch, write done, fill done and lost snapshots
  assign flt_valid = {seq_snap_fail, fd_flt_valid, mem_wd_valid && mem_wd_err, dsp_flt_valid};
  assign flt_sa = {seq_snap_sa, fd_flt_sa, mem_wd_sa, dsp_flt_sa};

  // Raise one event per SA that was not faulted before
  always @(*) begin
    flt_pushes = {(FQ_PTR_W + 1) {1'b0}};
    for (i = 0; i < FQ_SRC; i = i + 1) begin
      flt_new[i] = flt_valid[i] && !faulted[flt_sa[SK_SA_W*i+:SK_SA_W]];
    end
    for (i = 1; i < FQ_SRC; i = i + 1) begin
      if (flt_new[i]) begin
        if ((flt_new[0] && flt_sa[0+:SK_SA_W] == flt_sa[SK_SA_W*i+:SK_SA_W]) ||
            (i > 1 && flt_new[1] && flt_sa[SK_SA_W+:SK_SA_W] == flt_sa[SK_SA_W*i+:SK_SA_W]) ||
            (i > 2 && flt_new[2] &&
             flt_sa[2*SK_SA_W+:SK_SA_W] == flt_sa[SK_SA_W*i+:SK_SA_W])) begin
          flt_new[i] = 1'b0;
        end
      end
    end

    // Drop the event rather than overrun the queue
    for (i = 0; i < FQ_SRC; i = i + 1) begin
      if (fq_count + flt_pushes == FQ_DEPTH[FQ_PTR_W:0]) begin
        flt_new[i] = 1'b0;
      end
      flt_pushes = flt_pushes + {{FQ_PTR_W{1'b0}}, flt_new[i]};
    end
  end

  // Event queue storage
  always @(posedge clk) begin : p_fq_write
    reg [FQ_PTR_W-1:0] fq_slot;
    fq_slot = fq_wp;
    for (i = 0; i < FQ_SRC; i = i + 1) begin
      if (flt_new[i]) begin
        fq_mem[fq_slot] <= flt_sa[SK_SA_W*i+:SK_SA_W];
        fq_slot = fq_slot + 1'b1;
      end
    end
  end

  // Commands, maps and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      installed <= {SK_SA_NUM{1'b0}};
      faulted <= {SK_SA_NUM{1'b0}};
      cmd_phase <= CMD_IDLE;
      cmd_op <= 4'd0;
      cmd_sa <= {SK_SA_W{1'b0}};
      cmd_tag <= 8'd0;
      cmd_status <= 8'd0;
      cmd_line <= {SK_LINE_W{1'b0}};
      cmd_ticket <= 8'd0;
      wr_issue_cnt <= 8'd0;
      wr_done_cnt <= 8'd0;
      sac_cmd_done <= 1'b0;
      sac_cmd_done_tag <= 8'd0;
      sac_cmd_done_status <= 8'd0;
      sac_cmd_done_op <= 4'd0;
      sac_cmd_done_sa <= {SK_SA_W{1'b0}};
      fq_wp <= {FQ_PTR_W{1'b0}};
      fq_rp <= {FQ_PTR_W{1'b0}};
      fq_count <= {(FQ_PTR_W + 1) {1'b0}};
      sac_evt_valid <= 1'b0;
      sac_evt_data <= 64'd0;
    end else begin
      run_q <= 1'b1;

      // Write tickets, used to find an uninstall's own write-back
      if (wr_take) begin
        wr_issue_cnt <= wr_issue_cnt + 8'd1;
      end
      if (mem_wd_valid) begin
        wr_done_cnt <= wr_done_cnt + 8'd1;
      end

      // Command phases
      sac_cmd_done <= 1'b0;
      case (cmd_phase)
        CMD_IDLE: begin
          if (evt_cmd_valid && sac_cmd_ready) begin
            cmd_op <= evt_cmd_op;
            cmd_sa <= evt_cmd_sa;
            cmd_tag <= evt_cmd_tag;
            cmd_status <= SK_CST_OK;
            if (evt_cmd_op == SK_CMD_INSTALL || evt_cmd_op == SK_CMD_UNINSTALL) begin
              cmd_phase <= CMD_HOLD;
            end else begin
              cmd_status <= SK_CST_BAD_OP;
              cmd_phase  <= CMD_DONE;
            end
          end
        end
        CMD_HOLD: begin
          cmd_line <= cmd_probe_line;
          if (cmd_install_now) begin
            installed[cmd_sa] <= 1'b1;
            faulted[cmd_sa] <= 1'b0;
            cmd_phase <= CMD_DONE;
          end else if (cmd_uninstall_now) begin
            installed[cmd_sa] <= 1'b0;
            cmd_phase <= CMD_DONE;
          end else if (cmd_free && cmd_op == SK_CMD_UNINSTALL) begin
            cmd_phase <= CMD_SNAP;
          end
        end
        CMD_SNAP: begin
          if (dsp_sn_take) begin
            installed[cmd_sa] <= 1'b0;
            cmd_phase <= CMD_WB;
          end
        end
        CMD_WB: begin
          if (seq_snap_fail && seq_snap_sa == cmd_sa) begin
            cmd_status <= SK_CST_AXI_ERROR;
            cmd_phase  <= CMD_DONE;
          end else if (wr_take && wr_kind == SAC_WR_EVICT && wr_sa == cmd_sa) begin
            cmd_ticket <= wr_issue_cnt;
            cmd_phase  <= CMD_WBD;
          end
        end
        CMD_WBD: begin
          if (mem_wd_valid && wr_done_cnt == cmd_ticket) begin
            if (mem_wd_err) begin
              cmd_status <= SK_CST_AXI_ERROR;
            end
            cmd_phase <= CMD_DONE;
          end
        end
        default: begin
          sac_cmd_done <= 1'b1;
          sac_cmd_done_tag <= cmd_tag;
          sac_cmd_done_status <= cmd_status;
          sac_cmd_done_op <= cmd_op;
          sac_cmd_done_sa <= cmd_sa;
          cmd_phase <= CMD_IDLE;
        end
      endcase

      // Fault the SAs named this cycle, after any command on them
      if (flt_valid[0]) begin
        installed[dsp_flt_sa] <= 1'b0;
        faulted[dsp_flt_sa]   <= 1'b1;
      end
      if (flt_valid[1]) begin
        installed[mem_wd_sa] <= 1'b0;
        faulted[mem_wd_sa]   <= 1'b1;
      end
      if (flt_valid[2]) begin
        installed[fd_flt_sa] <= 1'b0;
        faulted[fd_flt_sa]   <= 1'b1;
      end
      if (flt_valid[3]) begin
        installed[seq_snap_sa] <= 1'b0;
        faulted[seq_snap_sa]   <= 1'b1;
      end

      // Send one queued event a cycle
      fq_wp <= fq_wp + flt_pushes[FQ_PTR_W-1:0];
      sac_evt_valid <= (fq_count != {(FQ_PTR_W + 1) {1'b0}});
      sac_evt_data <= {SK_EVT_SA_FAULT, 4'd0, fq_mem[fq_rp], 40'd0};
      if (fq_count != {(FQ_PTR_W + 1) {1'b0}}) begin
        fq_rp <= fq_rp + 1'b1;
      end
      fq_count <= fq_count + flt_pushes - {{FQ_PTR_W{1'b0}}, (fq_count != {(FQ_PTR_W + 1) {1'b0}})};
    end
  end

endmodule
