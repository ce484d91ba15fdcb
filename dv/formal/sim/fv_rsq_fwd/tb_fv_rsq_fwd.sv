// ============================================================================
// tb_fv_rsq_fwd.sv  Neighbours and minorities for the forward recovery bound
// ============================================================================

module tb_fv_rsq_fwd;
  import hwd_pkg::*;

  localparam int CYCLES = 200000;

  logic                 clk;
  logic                 rst_n;
  logic                 sw_close;
  logic                 cbuf_hw;
  logic                 undo_hw;
  logic                 ni_pending;
  logic                 halted;
  logic                 quiet;
  logic                 cap_done;
  logic                 rest_done;
  logic                 release_idle;
  logic                 test_done;
  logic                 test_pass;
  logic                 recover_req;
  logic                 failstop;
  logic [MAX_CORES-1:0] minor;
  logic                 selftest_req;

  fv_rsq_fwd u_fv (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_epoch_timer    (8'd120),
      .i_selftest_period(8'd90),
      .i_fault_limit    (3'd4),
      .i_clear_epochs   (8'd3),
      .i_sw_close       (sw_close),
      .i_cbuf_hw        (cbuf_hw),
      .i_undo_hw        (undo_hw),
      .i_ni_pending     (ni_pending),
      .i_halted         (halted),
      .i_quiet          (quiet),
      .i_cap_done       (cap_done),
      .i_rest_done      (rest_done),
      .i_replay_done    (1'b1),
      .i_drained        (1'b1),
      .i_release_idle   (release_idle),
      .i_slot_wait      (1'b0),
      .i_test_done      (test_done),
      .i_test_pass      (test_pass),
      .i_recover_req    (recover_req),
      .i_failstop       (failstop),
      .i_minor          (minor),
      .i_selftest_req   (selftest_req),
      .i_idle           (1'b1)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Answers within the wrapper's bounds
  // ==========================================================================
  logic [4:0] chance;

  always_ff @(posedge clk) begin
    chance <= 5'($urandom());
  end

  always_comb begin
    halted = (u_fv.halt_age_r >= 10'(u_fv.HALT_MAX)) || chance[0];
    quiet = (u_fv.quiet_age_r >= 10'(u_fv.QUIET_MAX)) || chance[1];
    cap_done = u_fv.cap_wait_r && (u_fv.cap_age_r >= 10'(u_fv.CAP_MAX) || chance[2]);
    rest_done = u_fv.rest_wait_r && (u_fv.rest_age_r >= 10'(u_fv.REST_MAX) || chance[3]);
    test_done = u_fv.test_wait_r && (u_fv.test_age_r >= 10'(u_fv.TEST_MAX) || chance[4]);
  end

  // Forward recoveries that ran to their resume
  int unsigned completed;

  always_ff @(posedge clk) begin
    if (rst_n && u_fv.window_r && !u_fv.disturbed_r && u_fv.resume) begin
      completed <= completed + 1;
    end
  end

  // ==========================================================================
  // Triggers, minorities and faults
  // ==========================================================================
  initial begin
    rst_n        = 1'b0;
    sw_close     = 1'b0;
    cbuf_hw      = 1'b0;
    undo_hw      = 1'b0;
    ni_pending   = 1'b0;
    release_idle = 1'b1;
    test_pass    = 1'b1;
    recover_req  = 1'b0;
    failstop     = 1'b0;
    minor        = '0;
    selftest_req = 1'b0;
    completed    = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      rst_n        <= !(cycle % 20000 < 4);
      sw_close     <= $urandom_range(999) == 0;
      cbuf_hw      <= $urandom_range(1999) == 0;
      undo_hw      <= $urandom_range(1999) == 0;
      ni_pending   <= $urandom_range(2999) == 0;
      release_idle <= $urandom_range(3) != 0;
      test_pass    <= $urandom_range(999) != 0;
      selftest_req <= $urandom_range(1999) == 0;
      recover_req  <= $urandom_range(4999) == 0;
      failstop     <= $urandom_range(99999) == 0;
      minor        <= ($urandom_range(149) == 0) ? MAX_CORES'(1) << $urandom_range(MAX_CORES - 1) : '0;
    end

    $display("tb_fv_rsq_fwd: %0d cycles done, %0d forward recoveries completed", CYCLES, completed);
    if (completed == 0) $error("tb_fv_rsq_fwd: no forward recovery completed");
    else $display("PASS");
    $finish;
  end

endmodule
