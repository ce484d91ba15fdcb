// ============================================================================
// fv_rsq_tmr.sv  Sequencer mask, retirement and count properties, 3 cores
// ============================================================================

module fv_rsq_tmr
  import hwd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [          7:0] i_epoch_timer,
    input logic [          7:0] i_selftest_period,
    input logic [          2:0] i_fault_limit,
    input logic [          7:0] i_clear_epochs,
    input logic                 i_sw_close,
    input logic                 i_cbuf_hw,
    input logic                 i_undo_hw,
    input logic                 i_ni_pending,
    input logic                 i_halted,
    input logic                 i_quiet,
    input logic                 i_cap_done,
    input logic                 i_rest_done,
    input logic                 i_replay_done,
    input logic                 i_drained,
    input logic                 i_release_idle,
    input logic                 i_slot_wait,
    input logic                 i_test_done,
    input logic                 i_test_pass,
    input logic                 i_recover_req,
    input logic                 i_failstop,
    input logic [MAX_CORES-1:0] i_minor,
    input logic                 i_selftest_req,
    input logic                 i_split_req,
    input logic                 i_split_src,
    input logic                 i_idle
);

  localparam int FAULT_W = 3;
  localparam int STAT_W = 8;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  // Both comparator copies name the same core, so the copies stay equal and
  // each property is stated per copy.
  logic [MAX_CORES-1:0] minor         [        2];
  logic                 reopen        [        2];
  logic [   STAT_W-1:0] close_count   [NUM_CLOSE_CAUSE];
  logic [MAX_CORES-1:0] mask_cmp      [        2];
  tr_t                  src_minor     [MAX_CORES];
  tr_t                  src_retire    [MAX_CORES];
  logic [  FAULT_W-1:0] fwd_count     [MAX_CORES];

  assign minor[0] = i_minor;
  assign minor[1] = i_minor;

  hwd_rsq #(
      .TIMER_W (8),
      .PERIOD_W(8),
      .FAULT_W (FAULT_W),
      .CLEAR_W (8),
      .STAT_W  (STAT_W),
      .CORES   (MAX_CORES)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_epoch_timer    (i_epoch_timer),
      .i_selftest_period(i_selftest_period),
      .i_fault_limit    (i_fault_limit),
      .i_clear_epochs   (i_clear_epochs),
      .i_skew_cfg       ('0),
      .i_sw_close       (i_sw_close),
      .i_cbuf_hw        (i_cbuf_hw),
      .i_undo_hw        (i_undo_hw),
      .i_ni_pending     (i_ni_pending),
      .i_halted         (i_halted),
      .i_quiet          (i_quiet),
      .i_cap_done       (i_cap_done),
      .i_cap_fail       (1'b0),
      .i_rest_done      (i_rest_done),
      .i_replay_done    (i_replay_done),
      .i_drained        (i_drained),
      .i_release_idle   (i_release_idle),
      .i_slot_wait      (i_slot_wait),
      .i_test_done      (i_test_done),
      .i_test_pass      (i_test_pass),
      .i_recover_req    (i_recover_req),
      .i_failstop       (i_failstop),
      .i_ckpt_stop      (1'b0),
      .i_minor          (minor),
      .i_selftest_req   (i_selftest_req),
      .i_split_req      (i_split_req),
      .i_split_src      (i_split_src),
      .i_idle           (i_idle),
      .o_halt_req       (),
      .o_resume         (),
      .o_core_rst_n     (),
      .o_save_req       (),
      .o_quiesce        (),
      .o_irq_holdoff    (),
      .o_flag_clear     (),
      .o_ni_allow       (),
      .o_skew           (),
      .o_test_start     (),
      .o_test_active    (),
      .o_reopen         (reopen),
      .o_cap_start      (),
      .o_commit         (),
      .o_abort          (),
      .o_rest_start     (),
      .o_discard        (),
      .o_drain          (),
      .o_replay         (),
      .o_split          (),
      .o_half_swap      (),
      .o_save_src       (),
      .o_src_rsq        (),
      .o_src_drain      (),
      .o_failstop_req   (),
      .o_fault_count    (),
      .o_epoch_count    (),
      .o_stall_cycles   (),
      .o_close_count    (close_count),
      .o_selftest_count (),
      .o_recovery_count (),
      .o_state          (),
      .o_mask_cmp       (mask_cmp),
      .o_mask           (),
      .o_core_hold      (),
      .o_src_minor      (src_minor),
      .o_src_retire     (src_retire),
      .o_fwd_count      (fwd_count),
      .o_resync_count   ()
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // One reset cycle at the start of every trace
`ifdef FORMAL
  logic started_r = 1'b0;

  always @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always @(*) begin
    assume (i_rst_n == started_r);
  end
`endif

  // The limit is static outside reset
  logic run_r;

  always_ff @(posedge i_clk) begin
    run_r <= i_rst_n;
  end

  always @(posedge i_clk) begin
    if (run_r && i_rst_n) begin
      assume (i_fault_limit == $past(i_fault_limit));
    end
  end

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  for (genvar k = 0; k < 2; k++) begin : g_copy
    logic [MAX_CORES-1:0]              mask;
    logic [MAX_CORES-1:0]              retired;
    logic [MAX_CORES-1:0][FAULT_W-1:0] count;

    if (k == 0) begin : g_seq0
      assign mask    = u_dut.u_seq0.o_mask;
      assign retired = u_dut.u_seq0.o_retired;
      assign count   = u_dut.u_seq0.o_fwd_count;
    end else begin : g_seq1
      assign mask    = u_dut.u_seq1.o_mask;
      assign retired = u_dut.u_seq1.o_retired;
      assign count   = u_dut.u_seq1.o_fwd_count;
    end

    // At most one core set aside
    logic [MAX_CORES-1:0] aside;

    assign aside = mask | retired;

    p_one_aside :
    assert property (@(posedge i_clk) !i_rst_n || ((aside & (aside - 1'b1)) == '0));

    p_comparator_mask :
    assert property (@(posedge i_clk) !i_rst_n || (mask_cmp[k] == (mask | retired)));

    // A retired core stays retired until reset
    p_retired_kept :
    assert property (@(posedge i_clk)
        !i_rst_n || !run_r || ((retired & $past(retired)) == $past(retired)));

    // Each count stays within the limit
    for (genvar n = 0; n < MAX_CORES; n++) begin : g_core
      p_count_bounded :
      assert property (@(posedge i_clk) !i_rst_n || !run_r || (count[n] <= i_fault_limit));
    end
  end

  // A forward recovery counts in no close cause
  for (genvar c = 0; c < NUM_CLOSE_CAUSE; c++) begin : g_cause
    p_close_cause :
    assert property (@(posedge i_clk)
        !i_rst_n || !run_r || !u_dut.u_seq0.close_start_r ||
        (u_dut.u_seq0.close_cause_r != CLOSE_RESYNC));
  end

endmodule
