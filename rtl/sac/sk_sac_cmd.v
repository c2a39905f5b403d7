// SA cache commands and SA maps

module sk_sac_cmd #(
    parameter DIRECTION = 0
) (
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

    // Map change made by a command, for the descriptor under lookup
    output wire cmd_map_valid,
    output wire cmd_map_installed,
    output wire cmd_map_faulted,

    // Lookup state and the ways of the command's own set
    input  wire        lk_idle,
    input  wire [11:0] lk_sa,
    output reg  [11:0] cmd_sa,
    input  wire [ 3:0] ln_cmd_valid,
    input  wire [23:0] ln_cmd_tag,

    // Allocations, which can take the command's line for another SA
    input wire       ln_alloc,
    input wire [7:0] lk_line,
    input wire [5:0] lk_tag,

    // State of the command's line, which counts as bad when it holds a fault or a failed fill
    output reg  [7:0] cmd_line,
    input  wire       cmd_line_valid,
    input  wire       cmd_line_idle,
    input  wire       cmd_line_unused,
    input  wire       cmd_line_unparked,
    input  wire       cmd_line_wr_busy,
    input  wire       cmd_line_bad,
    input  wire [8:0] cmd_line_pcnt,
    input  wire       cmd_line_pop,

    // Line actions
    output wire cmd_pin_valid,
    output wire cmd_pin_hold,
    output wire cmd_replay_stop,
    output wire cmd_snap_req,
    output wire cmd_snap_flush,
    output wire cmd_snap_zero,
    input  wire dsp_sn_take,
    output wire cmd_free_valid,
    output wire cmd_drop_valid,
    output wire cmd_fill_req,
    input  wire lk_fill_req,
    input  wire mem_fill_ready,
    input  wire snap_clear,

    // Jobs taken from dispatch and dispositions at the back editor, by path
    input wire job_take,
    input wire job_pool,
    input wire frm_disp_valid,
    input wire frm_disp_pool,

    // Writes toward host memory
    input wire        wr_take,
    input wire [ 1:0] wr_kind,
    input wire [11:0] wr_sa,
    input wire        mem_wd_valid,
    input wire        mem_wd_err,
    input wire        seq_snap_fail,
    input wire [11:0] seq_snap_sa,

    // Fault bus, one SA per source
    input wire [ 4:0] flt_valid,
    input wire [59:0] flt_sa,

    // SA fault events, and the number lost to a full queue
    output reg        sac_evt_valid,
    output reg [63:0] sac_evt_data,
    output reg [ 2:0] sac_evt_lost
);

  `include "sk_defs.vh"
  `include "sk_sac_defs.vh"

  // Command phases
  localparam [3:0] CMD_IDLE = 4'd0;
  localparam [3:0] CMD_PROBE = 4'd1;
  localparam [3:0] CMD_WAIT = 4'd2;
  localparam [3:0] CMD_REFILL = 4'd3;
  localparam [3:0] CMD_SNAP = 4'd4;
  localparam [3:0] CMD_WB = 4'd5;
  localparam [3:0] CMD_WBD = 4'd6;
  localparam [3:0] CMD_RELEASE = 4'd7;
  localparam [3:0] CMD_DONE = 4'd8;
  localparam [3:0] CMD_FENCE = 4'd9;

  localparam TAG_W = SK_SA_W - SK_SET_W;

  // Job counts, wide enough that jobs in flight never reach half the range
  localparam FENCE_W = 16;

  // Fault event queue
  localparam FQ_DEPTH = 8;
  localparam FQ_PTR_W = 3;
  localparam FQ_SRC = SAC_FLT_SRC;

  integer                 i;

  reg                     run_q;
  reg     [SK_SA_NUM-1:0] installed;
  reg     [SK_SA_NUM-1:0] faulted;

  reg     [          3:0] cmd_phase;
  reg     [          3:0] cmd_op;
  reg     [          7:0] cmd_tag;
  reg     [          7:0] cmd_status;
  reg     [          7:0] cmd_ticket;
  reg                     cmd_keep_load;
  reg     [SAC_CNT_W-1:0] cmd_keep;
  wire    [SAC_CNT_W-1:0] cmd_keep_now;
  reg     [          7:0] wr_issue_cnt;
  reg     [          7:0] wr_done_cnt;
  reg     [  FENCE_W-1:0] job_gcm_cnt;
  reg     [  FENCE_W-1:0] job_pool_cnt;
  reg     [  FENCE_W-1:0] disp_gcm_cnt;
  reg     [  FENCE_W-1:0] disp_pool_cnt;
  reg     [  FENCE_W-1:0] fence_gcm;
  reg     [  FENCE_W-1:0] fence_pool;
  reg                     fence_armed;
  reg                     cmd_fenced;
  wire    [  FENCE_W-1:0] fence_gcm_left;
  wire    [  FENCE_W-1:0] fence_pool_left;
  wire                    fence_arm;
  wire                    fence_drop;
  wire                    cmd_fence_used;
  wire                    cmd_ready;
  wire                    fence_idle;

  reg     [  SK_SA_W-1:0] fq_mem            [0:FQ_DEPTH-1];
  reg     [ FQ_PTR_W-1:0] fq_wp;
  reg     [ FQ_PTR_W-1:0] fq_rp;
  reg     [   FQ_PTR_W:0] fq_count;

  reg     [  SK_WAYS-1:0] cmd_hitv;
  reg     [          1:0] cmd_way;
  reg                     cmd_tag_ok;
  reg                     cmd_installed;
  reg                     flt_on_cmd;
  wire    [SK_LINE_W-1:0] cmd_probe_line;
  wire                    alloc_probe_line;
  wire                    alloc_cmd_line;
  wire                    alloc_same_tag;
  wire                    cmd_probe_go;
  wire                    cmd_probe_hit;
  wire                    cmd_is_install;
  wire                    cmd_is_uninstall;
  wire                    cmd_is_invalidate;
  wire                    cmd_is_flush;
  wire                    cmd_keeps_list;
  wire                    cmd_release;
  wire                    cmd_own_line;
  wire                    cmd_pin_park;
  wire                    cmd_settled;
  wire                    cmd_fill_take;
  reg     [   FQ_SRC-1:0] flt_new;
  reg     [   FQ_PTR_W:0] flt_pushes;
  reg     [          2:0] flt_lost;

  // Probe the command's own set
  always @(*) begin
    cmd_way = 2'd0;
    for (i = SK_WAYS - 1; i >= 0; i = i - 1) begin
      cmd_hitv[i] = ln_cmd_valid[i] && (ln_cmd_tag[TAG_W*i+:TAG_W] == cmd_sa[SK_SA_W-1:SK_SET_W]);
      if (cmd_hitv[i]) begin
        cmd_way = i[1:0];
      end
    end
  end

  assign cmd_probe_hit = |cmd_hitv;

  assign map_installed = installed[lk_query_sa];
  assign map_faulted = faulted[lk_query_sa];

  assign cmd_is_install = (cmd_op == SK_CMD_INSTALL);
  assign cmd_is_uninstall = (cmd_op == SK_CMD_UNINSTALL);
  assign cmd_is_invalidate = (cmd_op == SK_CMD_INVALIDATE);
  assign cmd_is_flush = (cmd_op == SK_CMD_FLUSH);

  // Install and invalidate stop the line and keep the descriptors parked on it for a new fill
  assign cmd_keeps_list = cmd_is_install || cmd_is_invalidate;

  // Probe once no earlier fault event is waiting and the lookup holds no descriptor of the
  // SA, so that the probe sees every line the lookup has allocated for it
  assign cmd_probe_go = (cmd_phase == CMD_PROBE) && (fq_count == {(FQ_PTR_W + 1) {1'b0}}) &&
      (lk_idle || (lk_sa != cmd_sa));

  // Change the map at the probe, and pass the change to a descriptor taken in that cycle
  assign cmd_map_valid = cmd_probe_go && (cmd_is_install || cmd_is_uninstall);
  assign cmd_map_installed = cmd_is_install;
  assign cmd_map_faulted = cmd_is_install ? 1'b0 : faulted[cmd_sa];

  // Follow the tag of the command's line in a flop. The tag changes only by allocation,
  // so the flop is set from the probe hit and cleared by an allocation for another SA.
  assign cmd_probe_line = {cmd_sa[SK_SET_W-1:0], cmd_way};
  assign alloc_probe_line = ln_alloc && (lk_line == cmd_probe_line);
  assign alloc_cmd_line = ln_alloc && (lk_line == cmd_line);
  assign alloc_same_tag = (lk_tag == cmd_sa[SK_SA_W-1:SK_SET_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_tag_ok <= 1'b0;
    end else if (cmd_phase == CMD_PROBE) begin
      cmd_tag_ok <= !alloc_probe_line || alloc_same_tag;
    end else if (alloc_cmd_line) begin
      cmd_tag_ok <= alloc_same_tag;
    end
  end

  // The line can leave the SA while the command waits, when a failed fill has replayed
  // its drops or a faulted line has drained, and in the probe cycle to a victim choice
  assign cmd_own_line = cmd_line_valid && cmd_tag_ok;

  // A settled line has no fill, replay or lease write. Install, invalidate and uninstall
  // also wait for the dispatched packets, and an uninstall lets the parked ones replay.
  assign cmd_settled = cmd_line_idle && !cmd_line_wr_busy && (cmd_is_flush || cmd_line_unused) &&
      (cmd_keeps_list || cmd_line_unparked);

  // Every command but an egress flush acts only after the jobs dispatched before it have their
  // dispositions. The fence is armed once the line settles, when no job of the SA can still be
  // on its way out of dispatch, and dropped whenever the line leaves that state.
  assign cmd_fence_used = !cmd_is_flush || (DIRECTION != 0);
  assign cmd_ready = cmd_settled && (cmd_fenced || !cmd_fence_used);
  assign fence_arm = !fence_armed && cmd_fence_used &&
      (((cmd_phase == CMD_WAIT) && cmd_own_line && cmd_settled) || (cmd_phase == CMD_FENCE));
  assign fence_drop = ((cmd_phase == CMD_WAIT) && !cmd_settled) || (cmd_phase == CMD_IDLE);

  // Skip the fence of a command that finds every job taken so far disposed of
  assign fence_idle = (job_gcm_cnt == disp_gcm_cnt) && (job_pool_cnt == disp_pool_cnt);

  // Disposition counts still short of the snapshot wrap below zero
  assign fence_gcm_left = disp_gcm_cnt - fence_gcm;
  assign fence_pool_left = disp_pool_cnt - fence_pool;

  // Pin the line against eviction until the command is done with it
  assign cmd_pin_valid = (cmd_phase == CMD_WAIT) || (cmd_phase == CMD_SNAP) ||
      (cmd_keeps_list && ((cmd_phase == CMD_WB) || (cmd_phase == CMD_WBD) ||
                          (cmd_phase == CMD_RELEASE) || (cmd_phase == CMD_REFILL)));
  assign cmd_pin_hold = cmd_pin_valid && cmd_keeps_list && cmd_tag_ok;
  assign cmd_pin_park = cmd_pin_hold && cmd_line_valid;

  // Descriptors parked before the line stopped still replay, so that commands in a row
  // cannot hold a parked list back for good. Count them from the first cycle of the wait
  // and stop the replay walker once they are gone.
  assign cmd_keep_now = cmd_keep_load ? cmd_line_pcnt : cmd_keep;
  assign cmd_replay_stop = cmd_pin_park &&
      (cmd_keep_load ? cmd_line_unparked : (cmd_keep == {SAC_CNT_W{1'b0}}));

  assign cmd_snap_req = (cmd_phase == CMD_SNAP);
  assign cmd_snap_flush = cmd_is_flush;
  assign cmd_snap_zero = cmd_is_invalidate;
  assign cmd_fill_req = (cmd_phase == CMD_REFILL);
  assign cmd_fill_take = cmd_fill_req && mem_fill_ready;
  assign sac_cmd_ready = run_q && (cmd_phase == CMD_IDLE);

  // Release a stopped line: free it, refill it for the parked descriptors, or replay them as
  // drops when the SA is no longer installed. An install releases once the line settles,
  // as does an invalidate of a faulted line, and an invalidate otherwise after its write-back.
  assign cmd_release = cmd_own_line && (cmd_phase == CMD_RELEASE);

  // An uninstall frees a faulted line at once, and any other line when its snapshot is taken
  assign cmd_free_valid = (cmd_release && cmd_line_unparked) ||
      ((cmd_phase == CMD_WAIT) && cmd_own_line && cmd_ready && cmd_is_uninstall &&
       cmd_line_bad) || (cmd_snap_req && dsp_sn_take && cmd_is_uninstall);
  assign cmd_drop_valid = cmd_release && !cmd_line_unparked && !cmd_installed;

  // Follow the installed bit of the command's SA in a flop, to keep the map read out of
  // the line and replay queue updates. The flop is valid from the cycle after the probe.
  always @(*) begin
    flt_on_cmd = 1'b0;
    for (i = 0; i < FQ_SRC; i = i + 1) begin
      if (flt_valid[i] && flt_sa[SK_SA_W*i+:SK_SA_W] == cmd_sa) begin
        flt_on_cmd = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_installed <= 1'b0;
    end else if (flt_on_cmd) begin
      cmd_installed <= 1'b0;
    end else if (cmd_map_valid) begin
      cmd_installed <= cmd_map_installed;
    end else begin
      cmd_installed <= installed[cmd_sa];
    end
  end

  // Raise one event per SA that was not faulted before
  always @(*) begin : p_flt_new
    integer j;
    flt_pushes = {(FQ_PTR_W + 1) {1'b0}};
    for (i = 0; i < FQ_SRC; i = i + 1) begin
      flt_new[i] = flt_valid[i] && !faulted[flt_sa[SK_SA_W*i+:SK_SA_W]];
    end
    for (i = 1; i < FQ_SRC; i = i + 1) begin
      for (j = 0; j < i; j = j + 1) begin
        if (flt_valid[j] && !faulted[flt_sa[SK_SA_W*j+:SK_SA_W]] &&
            flt_sa[SK_SA_W*j+:SK_SA_W] == flt_sa[SK_SA_W*i+:SK_SA_W]) begin
          flt_new[i] = 1'b0;
        end
      end
    end

    // Count an event as lost rather than overrun the queue. The SA is faulted either way.
    flt_lost = 3'd0;
    for (i = 0; i < FQ_SRC; i = i + 1) begin
      if (flt_new[i] && (fq_count + flt_pushes == FQ_DEPTH[FQ_PTR_W:0])) begin
        flt_new[i] = 1'b0;
        flt_lost   = flt_lost + 3'd1;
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
      cmd_keep_load <= 1'b0;
      cmd_keep <= {SAC_CNT_W{1'b0}};
      wr_issue_cnt <= 8'd0;
      wr_done_cnt <= 8'd0;
      job_gcm_cnt <= {FENCE_W{1'b0}};
      job_pool_cnt <= {FENCE_W{1'b0}};
      disp_gcm_cnt <= {FENCE_W{1'b0}};
      disp_pool_cnt <= {FENCE_W{1'b0}};
      fence_gcm <= {FENCE_W{1'b0}};
      fence_pool <= {FENCE_W{1'b0}};
      fence_armed <= 1'b0;
      cmd_fenced <= 1'b0;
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
      sac_evt_lost <= 3'd0;
    end else begin
      run_q <= 1'b1;

      // Write tickets, used to find an uninstall's own write-back
      if (wr_take) begin
        wr_issue_cnt <= wr_issue_cnt + 8'd1;
      end
      if (mem_wd_valid) begin
        wr_done_cnt <= wr_done_cnt + 8'd1;
      end

      // Count jobs by path as they leave dispatch and as they are disposed of
      if (job_take && !job_pool) begin
        job_gcm_cnt <= job_gcm_cnt + 1'b1;
      end
      if (job_take && job_pool) begin
        job_pool_cnt <= job_pool_cnt + 1'b1;
      end
      if (frm_disp_valid && !frm_disp_pool) begin
        disp_gcm_cnt <= disp_gcm_cnt + 1'b1;
      end
      if (frm_disp_valid && frm_disp_pool) begin
        disp_pool_cnt <= disp_pool_cnt + 1'b1;
      end

      // Fence the command behind the jobs counted so far
      if (fence_drop) begin
        fence_armed <= 1'b0;
        cmd_fenced  <= 1'b0;
      end else if (fence_arm) begin
        fence_armed <= 1'b1;
        fence_gcm   <= job_gcm_cnt;
        fence_pool  <= job_pool_cnt;
      end else if (fence_armed && !fence_gcm_left[FENCE_W-1] && !fence_pool_left[FENCE_W-1]) begin
        cmd_fenced <= 1'b1;
      end

      // Count down the descriptors that replay before the line stops
      cmd_keep_load <= (cmd_phase == CMD_PROBE) && cmd_probe_go && cmd_probe_hit;
      cmd_keep <= cmd_keep_now - {{(SAC_CNT_W - 1) {1'b0}}, cmd_line_pop};

      // Command phases
      sac_cmd_done <= 1'b0;
      case (cmd_phase)
        CMD_IDLE: begin
          if (evt_cmd_valid && sac_cmd_ready) begin
            cmd_op <= evt_cmd_op;
            cmd_sa <= evt_cmd_sa;
            cmd_tag <= evt_cmd_tag;
            cmd_status <= SK_CST_OK;
            if (evt_cmd_op == SK_CMD_INSTALL || evt_cmd_op == SK_CMD_UNINSTALL ||
                evt_cmd_op == SK_CMD_INVALIDATE || evt_cmd_op == SK_CMD_FLUSH) begin
              cmd_phase <= CMD_PROBE;
            end else begin
              cmd_status <= SK_CST_BAD_OP;
              cmd_phase  <= CMD_DONE;
            end
          end
        end
        CMD_PROBE: begin
          cmd_line <= {cmd_sa[SK_SET_W-1:0], cmd_way};
          if (cmd_probe_go) begin
            if (cmd_map_valid) begin
              installed[cmd_sa] <= cmd_map_installed;
              faulted[cmd_sa]   <= cmd_map_faulted;
            end
            if (cmd_is_flush && faulted[cmd_sa]) begin
              // A faulted SA has no state to save, whether or not its line is still cached
              cmd_status <= SK_CST_AXI_ERROR;
              cmd_phase  <= cmd_fence_used ? CMD_FENCE : CMD_DONE;
            end else begin
              cmd_phase <= cmd_probe_hit ? CMD_WAIT :
                ((cmd_fence_used && !fence_idle) ? CMD_FENCE : CMD_DONE);
            end
          end
        end
        CMD_WAIT: begin
          if (!cmd_own_line) begin
            cmd_phase <= cmd_fence_used ? CMD_FENCE : CMD_DONE;
          end else if (cmd_ready) begin
            if (cmd_is_install || (cmd_is_invalidate && cmd_line_bad)) begin
              cmd_phase <= CMD_RELEASE;
            end else if (cmd_free_valid) begin
              cmd_phase <= CMD_DONE;
            end else if (cmd_is_flush && cmd_line_bad) begin
              // A faulted line is never written, so the flush cannot save the state
              cmd_status <= SK_CST_AXI_ERROR;
              cmd_phase  <= CMD_DONE;
            end else begin
              cmd_phase <= CMD_SNAP;
            end
          end
        end
        CMD_RELEASE: begin
          if (!cmd_own_line || cmd_free_valid || cmd_drop_valid) begin
            cmd_phase <= CMD_DONE;
          end else if (!lk_fill_req && snap_clear) begin
            // Leave the fill channel to a request the lookup is already making
            cmd_phase <= CMD_REFILL;
          end
        end
        CMD_REFILL: begin
          if (cmd_fill_take) begin
            cmd_phase <= CMD_DONE;
          end
        end
        CMD_FENCE: begin
          if (cmd_fenced) begin
            cmd_phase <= CMD_DONE;
          end
        end
        CMD_SNAP: begin
          if (dsp_sn_take) begin
            cmd_phase <= CMD_WB;
          end
        end
        CMD_WB: begin
          if (seq_snap_fail && seq_snap_sa == cmd_sa) begin
            cmd_status <= SK_CST_AXI_ERROR;
            cmd_phase  <= cmd_is_invalidate ? CMD_RELEASE : CMD_DONE;
          end else if (wr_take && wr_sa == cmd_sa &&
                       wr_kind == (cmd_is_flush ? SAC_WR_FLUSH : SAC_WR_EVICT)) begin
            cmd_ticket <= wr_issue_cnt;
            cmd_phase  <= CMD_WBD;
          end
        end
        CMD_WBD: begin
          if (mem_wd_valid && wr_done_cnt == cmd_ticket) begin
            if (mem_wd_err) begin
              cmd_status <= SK_CST_AXI_ERROR;
            end
            cmd_phase <= cmd_is_invalidate ? CMD_RELEASE : CMD_DONE;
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
      for (i = 0; i < FQ_SRC; i = i + 1) begin
        if (flt_valid[i]) begin
          installed[flt_sa[SK_SA_W*i+:SK_SA_W]] <= 1'b0;
          faulted[flt_sa[SK_SA_W*i+:SK_SA_W]]   <= 1'b1;
        end
      end

      // Send one queued event a cycle
      fq_wp <= fq_wp + flt_pushes[FQ_PTR_W-1:0];
      sac_evt_valid <= (fq_count != {(FQ_PTR_W + 1) {1'b0}});
      sac_evt_data <= {SK_EVT_SA_FAULT, 4'd0, fq_mem[fq_rp], 40'd0};
      sac_evt_lost <= flt_lost;
      if (fq_count != {(FQ_PTR_W + 1) {1'b0}}) begin
        fq_rp <= fq_rp + 1'b1;
      end
      fq_count <= fq_count + flt_pushes - {{FQ_PTR_W{1'b0}}, (fq_count != {(FQ_PTR_W + 1) {1'b0}})};
    end
  end

endmodule
