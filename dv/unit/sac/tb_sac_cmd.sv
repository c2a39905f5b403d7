// SA cache command block testbench

module tb_sac_cmd;

  localparam int CMD_INSTALL = 1;
  localparam int SAS = 32;
  localparam int FIRST_SA = 3000;

  logic        clk;
  logic        rst_n;
  logic        evt_cmd_valid;
  logic        sac_cmd_ready;
  logic [ 3:0] evt_cmd_op;
  logic [11:0] evt_cmd_sa;
  logic        sac_cmd_done;
  logic [ 7:0] sac_cmd_done_status;
  logic [11:0] lk_query_sa;
  logic        map_installed;
  logic        map_faulted;
  logic [ 3:0] flt_valid;
  logic [11:0] flt_sa       [4];
  logic        mem_wd_valid;
  logic        sac_evt_valid;
  logic [63:0] sac_evt_data;
  logic [ 2:0] sac_evt_lost;

  int          passed_tests;
  int          failed_tests;
  int          errors;
  int          events;
  int          lost;
  bit          event_seen   [int];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The line views say that no SA is cached, so every command completes at its probe
  sk_sac_cmd u_cmd (
      .clk                (clk),
      .rst_n              (rst_n),
      .evt_cmd_valid      (evt_cmd_valid),
      .sac_cmd_ready      (sac_cmd_ready),
      .evt_cmd_op         (evt_cmd_op),
      .evt_cmd_sa         (evt_cmd_sa),
      .evt_cmd_tag        (8'd0),
      .sac_cmd_done       (sac_cmd_done),
      .sac_cmd_done_tag   (),
      .sac_cmd_done_status(sac_cmd_done_status),
      .sac_cmd_done_op    (),
      .sac_cmd_done_sa    (),
      .lk_query_sa        (lk_query_sa),
      .map_installed      (map_installed),
      .map_faulted        (map_faulted),
      .cmd_map_valid      (),
      .cmd_map_installed  (),
      .cmd_map_faulted    (),
      .lk_idle            (1'b1),
      .lk_sa              (12'd0),
      .cmd_sa             (),
      .ln_cmd_valid       (4'd0),
      .ln_cmd_tag         (24'd0),
      .ln_alloc           (1'b0),
      .lk_line            (8'd0),
      .lk_tag             (6'd0),
      .cmd_line           (),
      .cmd_line_valid     (1'b0),
      .cmd_line_idle      (1'b1),
      .cmd_line_unused    (1'b1),
      .cmd_line_unparked  (1'b1),
      .cmd_line_wr_busy   (1'b0),
      .cmd_line_bad       (1'b0),
      .cmd_line_pcnt      (9'd0),
      .cmd_line_pop       (1'b0),
      .cmd_pin_valid      (),
      .cmd_pin_hold       (),
      .cmd_replay_stop    (),
      .cmd_snap_req       (),
      .cmd_snap_flush     (),
      .cmd_snap_zero      (),
      .dsp_sn_take        (1'b0),
      .cmd_free_valid     (),
      .cmd_drop_valid     (),
      .cmd_fill_req       (),
      .lk_fill_req        (1'b0),
      .mem_fill_ready     (1'b1),
      .snap_clear         (1'b1),
      .job_take           (1'b0),
      .job_pool           (1'b0),
      .frm_disp_valid     (1'b0),
      .frm_disp_pool      (1'b0),
      .wr_take            (1'b0),
      .wr_kind            (2'd0),
      .wr_sa              (12'd0),
      .mem_wd_valid       (mem_wd_valid),
      .mem_wd_err         (flt_valid[1]),
      .seq_snap_fail      (flt_valid[3]),
      .seq_snap_sa        (flt_sa[3]),
      .flt_valid          ({1'b0, flt_valid}),
      .flt_sa             ({12'd0, flt_sa[3], flt_sa[2], flt_sa[1], flt_sa[0]}),
      .sac_evt_valid      (sac_evt_valid),
      .sac_evt_data       (sac_evt_data),
      .sac_evt_lost       (sac_evt_lost)
  );

  assign mem_wd_valid = flt_valid[1];

  function automatic void check(bit ok, string msg);
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("sac_cmd: ERROR at %0t: %s", $time, msg);
    end
  endfunction

  // Count events and losses as the block reports them
  always @(posedge clk) begin
    if (rst_n) begin
      if (sac_evt_valid) begin
        events++;
        check(sac_evt_data[63:56] == 8'h03 && sac_evt_data[39:0] == 40'd0, "SA-fault event word");
        check(!event_seen.exists(int'(sac_evt_data[51:40])), $sformatf(
              "second event for SA %0d", sac_evt_data[51:40]));
        event_seen[int'(sac_evt_data[51:40])] = 1;
      end
      lost += int'(sac_evt_lost);
    end
  end

  task automatic install(int sa);
    int guard = 0;
    @(negedge clk);
    evt_cmd_valid = 1;
    evt_cmd_op = 4'(CMD_INSTALL);
    evt_cmd_sa = 12'(sa);
    while (!sac_cmd_ready) @(negedge clk);
    @(negedge clk);
    evt_cmd_valid = 0;
    while (!sac_cmd_done && guard++ < 100) @(negedge clk);
    check(sac_cmd_done && sac_cmd_done_status == 8'h00, $sformatf("install of SA %0d", sa));
  endtask

  // Read the maps of one SA
  task automatic query(int sa, output bit installed, output bit faulted);
    @(negedge clk);
    lk_query_sa = 12'(sa);
    #1;
    installed = map_installed;
    faulted = map_faulted;
  endtask

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed_tests++;
      $display("sac_cmd: %s passed", name);
    end else begin
      failed_tests++;
      $display("sac_cmd: %s FAILED with %0d errors", name, errors - errors_before);
    end
  endtask

  // Four new faults a cycle overrun the eight-entry queue, and every overrun counts
  task automatic test_burst();
    int e = errors;
    bit installed;
    bit faulted;
    $display("sac_cmd: %0d SAs fault four a cycle", SAS);
    for (int k = 0; k < SAS; k++) install(FIRST_SA + k);
    for (int k = 0; k < SAS; k += 4) begin
      @(negedge clk);
      flt_valid = 4'b1111;
      for (int s = 0; s < 4; s++) flt_sa[s] = 12'(FIRST_SA + k + s);
    end
    @(negedge clk);
    flt_valid = 4'b0000;
    repeat (20) @(negedge clk);
    $display("sac_cmd: %0d events sent and %0d lost", events, lost);
    check(events + lost == SAS, "every fault is sent or counted lost");
    check(lost > 0, "the queue overran");
    for (int k = 0; k < SAS; k++) begin
      query(FIRST_SA + k, installed, faulted);
      check(!installed && faulted, $sformatf("SA %0d faulted", FIRST_SA + k));
    end
    finish_test("burst", e);
  endtask

  // A fault of a faulted SA, and two sources naming one SA, raise no second event
  task automatic test_repeat();
    int e = errors;
    int events0 = events;
    int lost0 = lost;
    $display("sac_cmd: repeated faults raise one event per SA");
    @(negedge clk);
    flt_valid = 4'b1111;
    flt_sa[0] = 12'(FIRST_SA);
    flt_sa[1] = 12'(FIRST_SA + SAS);
    flt_sa[2] = 12'(FIRST_SA + SAS);
    flt_sa[3] = 12'(FIRST_SA + 1);
    @(negedge clk);
    flt_valid = 4'b0000;
    repeat (10) @(negedge clk);
    check(events - events0 == 1 && lost == lost0, $sformatf(
          "%0d events and %0d lost for one new SA", events - events0, lost - lost0));
    finish_test("repeat", e);
  endtask

  initial begin
    rst_n = 0;
    evt_cmd_valid = 0;
    evt_cmd_op = 0;
    evt_cmd_sa = 0;
    lk_query_sa = 0;
    flt_valid = 0;
    foreach (flt_sa[s]) flt_sa[s] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);
    test_burst();
    test_repeat();
    if (errors != 0 && failed_tests == 0) failed_tests = 1;
    $display("sac_cmd: %0d passed, %0d failed", passed_tests, failed_tests);
    $finish;
  end

  initial begin
    #1_000_000;
    $display("sac_cmd: watchdog expired");
    $display("sac_cmd: %0d passed, %0d failed", passed_tests, failed_tests + 1);
    $finish;
  end

endmodule
