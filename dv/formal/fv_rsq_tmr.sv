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
  tr_t                  src_rsq;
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
      .o_src_rsq        (src_rsq),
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
  logic                 run_r;
  logic [MAX_CORES-1:0] minor_r;

  always_ff @(posedge i_clk) begin
    run_r   <= i_rst_n;
    minor_r <= i_minor;
  end

  always @(posedge i_clk) begin
    if (run_r && i_rst_n) begin
      assume (i_fault_limit == $past(i_fault_limit));
    end
  end

  // ==========================================================================
  // Invariants that make the proofs inductive
  // ==========================================================================
  // Both copies hold the same state, and the compare pipeline is clear
  logic seq_state_equal;

  assign seq_state_equal =
      {u_dut.u_seq0.abort_r, u_dut.u_seq0.cap_open_r, u_dut.u_seq0.cap_retry_r, u_dut.u_seq0.exit_resync_r, u_dut.u_seq0.cap_start_r,
       u_dut.u_seq0.clean_count_r, u_dut.u_seq0.close_cause_r, u_dut.u_seq0.close_start_r,
       u_dut.u_seq0.commit_r, u_dut.u_seq0.core_rst_n_r, u_dut.u_seq0.discard_r,
       u_dut.u_seq0.drain_cnt_r, u_dut.u_seq0.drain_ok_r, u_dut.u_seq0.drain_r,
       u_dut.u_seq0.failstop_req_r, u_dut.u_seq0.fault_count_r, u_dut.u_seq0.fence_open_r,
       u_dut.u_seq0.half_swap_r, u_dut.u_seq0.halt_req_r, u_dut.u_seq0.holdoff_r,
       u_dut.u_seq0.u_trig.hw_mask_r, u_dut.u_seq0.kind_r, u_dut.u_seq0.mode_change_r,
       u_dut.u_seq0.u_trig.ni_allow_r, u_dut.u_seq0.u_trig.ni_arm_r, u_dut.u_seq0.u_trig.ni_mask_r,
       u_dut.u_seq0.u_trig.period_r, u_dut.u_seq0.quiesce_r, u_dut.u_seq0.reopen_r,
       u_dut.u_seq0.replay_busy_r, u_dut.u_seq0.replay_ok_r, u_dut.u_seq0.replay_r,
       u_dut.u_seq0.reset_cnt_r, u_dut.u_seq0.rest_busy_r, u_dut.u_seq0.rest_start_r,
       u_dut.u_seq0.resume_r, u_dut.u_seq0.running_r, u_dut.u_seq0.save_req_r,
       u_dut.u_seq0.skew_r, u_dut.u_seq0.source_r, u_dut.u_seq0.split_r, u_dut.u_seq0.stall_r,
       u_dut.u_seq0.state_r, u_dut.u_seq0.u_trig.sw_pending_r, u_dut.u_seq0.test_active_r,
       u_dut.u_seq0.u_trig.test_pending_r, u_dut.u_seq0.test_start_r, u_dut.u_seq0.timeout_r,
       u_dut.u_seq0.u_trig.timer_due_r, u_dut.u_seq0.u_trig.timer_r, u_dut.u_seq0.wait_cnt_r,
       u_dut.u_seq0.u_stats.epoch_r, u_dut.u_seq0.u_stats.stall_r,
       u_dut.u_seq0.u_stats.selftest_r, u_dut.u_seq0.u_stats.recovery_r,
       u_dut.u_seq0.u_stats.close_r, u_dut.u_seq0.g_cores.u_core.mask_r,
       u_dut.u_seq0.g_cores.u_core.retired_r, u_dut.u_seq0.g_cores.u_core.skip_r,
       u_dut.u_seq0.g_cores.u_core.count_r, u_dut.u_seq0.g_cores.u_core.clean_r,
       u_dut.u_seq0.g_cores.u_core.resync_count_r, u_dut.u_seq0.g_cores.u_core.pending_r,
       u_dut.u_seq0.g_cores.u_core.second_r, u_dut.u_seq0.g_cores.u_core.raise_r} ==
      {u_dut.u_seq1.abort_r, u_dut.u_seq1.cap_open_r, u_dut.u_seq1.cap_retry_r, u_dut.u_seq1.exit_resync_r, u_dut.u_seq1.cap_start_r,
       u_dut.u_seq1.clean_count_r, u_dut.u_seq1.close_cause_r, u_dut.u_seq1.close_start_r,
       u_dut.u_seq1.commit_r, u_dut.u_seq1.core_rst_n_r, u_dut.u_seq1.discard_r,
       u_dut.u_seq1.drain_cnt_r, u_dut.u_seq1.drain_ok_r, u_dut.u_seq1.drain_r,
       u_dut.u_seq1.failstop_req_r, u_dut.u_seq1.fault_count_r, u_dut.u_seq1.fence_open_r,
       u_dut.u_seq1.half_swap_r, u_dut.u_seq1.halt_req_r, u_dut.u_seq1.holdoff_r,
       u_dut.u_seq1.u_trig.hw_mask_r, u_dut.u_seq1.kind_r, u_dut.u_seq1.mode_change_r,
       u_dut.u_seq1.u_trig.ni_allow_r, u_dut.u_seq1.u_trig.ni_arm_r, u_dut.u_seq1.u_trig.ni_mask_r,
       u_dut.u_seq1.u_trig.period_r, u_dut.u_seq1.quiesce_r, u_dut.u_seq1.reopen_r,
       u_dut.u_seq1.replay_busy_r, u_dut.u_seq1.replay_ok_r, u_dut.u_seq1.replay_r,
       u_dut.u_seq1.reset_cnt_r, u_dut.u_seq1.rest_busy_r, u_dut.u_seq1.rest_start_r,
       u_dut.u_seq1.resume_r, u_dut.u_seq1.running_r, u_dut.u_seq1.save_req_r,
       u_dut.u_seq1.skew_r, u_dut.u_seq1.source_r, u_dut.u_seq1.split_r, u_dut.u_seq1.stall_r,
       u_dut.u_seq1.state_r, u_dut.u_seq1.u_trig.sw_pending_r, u_dut.u_seq1.test_active_r,
       u_dut.u_seq1.u_trig.test_pending_r, u_dut.u_seq1.test_start_r, u_dut.u_seq1.timeout_r,
       u_dut.u_seq1.u_trig.timer_due_r, u_dut.u_seq1.u_trig.timer_r, u_dut.u_seq1.wait_cnt_r,
       u_dut.u_seq1.u_stats.epoch_r, u_dut.u_seq1.u_stats.stall_r,
       u_dut.u_seq1.u_stats.selftest_r, u_dut.u_seq1.u_stats.recovery_r,
       u_dut.u_seq1.u_stats.close_r, u_dut.u_seq1.g_cores.u_core.mask_r,
       u_dut.u_seq1.g_cores.u_core.retired_r, u_dut.u_seq1.g_cores.u_core.skip_r,
       u_dut.u_seq1.g_cores.u_core.count_r, u_dut.u_seq1.g_cores.u_core.clean_r,
       u_dut.u_seq1.g_cores.u_core.resync_count_r, u_dut.u_seq1.g_cores.u_core.pending_r,
       u_dut.u_seq1.g_cores.u_core.second_r, u_dut.u_seq1.g_cores.u_core.raise_r};

  // Only defined state and sequence codes, which the case statements decode
  h_codes :
  assert property (@(posedge i_clk)
      !i_rst_n || (u_dut.u_seq0.state_r != 4'd15 && u_dut.u_seq0.kind_r <= 3'd6));

  h_copies_equal :
  assert property (@(posedge i_clk)
      !i_rst_n || (seq_state_equal && u_dut.chunk_diff_r == '0 &&
                   u_dut.g_core_compare.core_chunk_r == '0 && !u_dut.mismatch_r));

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

    // Previous values are kept in registers in place of $past. For a net
    // declared in this loop, Verilator takes that history from the other copy.
    logic [MAX_CORES-1:0] retired_r;
    logic [MAX_CORES-1:0] aside_r;

    always_ff @(posedge i_clk) begin
      retired_r <= retired;
      aside_r   <= aside;
    end

    p_one_aside :
    assert property (@(posedge i_clk) !i_rst_n || ((aside & (aside - 1'b1)) == '0));

    p_comparator_mask :
    assert property (@(posedge i_clk) !i_rst_n || (mask_cmp[k] == (mask | retired)));

    // A retired core stays retired until reset
    p_retired_kept :
    assert property (@(posedge i_clk) !i_rst_n || !run_r || ((retired & retired_r) == retired_r));

    // A core is set aside only after the comparator named it
    p_aside_named :
    assert property (@(posedge i_clk) !i_rst_n || !run_r || ((aside & ~aside_r & ~minor_r) == '0));

    // Each count stays within the limit
    for (genvar n = 0; n < MAX_CORES; n++) begin : g_core
      p_count_bounded :
      assert property (@(posedge i_clk) !i_rst_n || !run_r || (count[n] <= i_fault_limit));
    end
  end

  // The masks, retirements and counts of the two copies never differ
  p_copies_mask :
  assert property (@(posedge i_clk) !i_rst_n || (g_copy[0].mask == g_copy[1].mask));

  p_copies_retired :
  assert property (@(posedge i_clk) !i_rst_n || (g_copy[0].retired == g_copy[1].retired));

  p_copies_count :
  assert property (@(posedge i_clk) !i_rst_n || (g_copy[0].count == g_copy[1].count));

  p_copies_agree :
  assert property (@(posedge i_clk) !i_rst_n || (!u_dut.copies_differ && src_rsq == TR_OK));

  // A forward recovery counts in no close cause
  for (genvar c = 0; c < NUM_CLOSE_CAUSE; c++) begin : g_cause
    p_close_cause :
    assert property (@(posedge i_clk)
        !i_rst_n || !run_r || !u_dut.u_seq0.close_start_r ||
        (u_dut.u_seq0.close_cause_r != CLOSE_RESYNC));
  end

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================
`ifndef FORMAL
  default clocking @(posedge i_clk);
  endclocking

  for (genvar k = 0; k < 2; k++) begin : g_copy_check
    a_one_aside :
    assert property (disable iff (!i_rst_n) $onehot0(g_copy[k].aside));

    a_comparator_mask :
    assert property (disable iff (!i_rst_n) mask_cmp[k] == g_copy[k].aside);

    a_retired_kept :
    assert property (disable iff (!i_rst_n) g_copy[k].retired != '0 |=>
                     (g_copy[k].retired & $past(g_copy[k].retired)) == $past(g_copy[k].retired));

    for (genvar n = 0; n < MAX_CORES; n++) begin : g_core_check
      a_aside_named :
      assert property (disable iff (!i_rst_n) $rose(g_copy[k].aside[n]) |-> $past(i_minor[n]));

      a_count_bounded :
      assert property (disable iff (!i_rst_n) g_copy[k].count[n] <= i_fault_limit);
    end
  end

  a_copies_mask :
  assert property (disable iff (!i_rst_n) g_copy[0].mask == g_copy[1].mask);

  a_copies_retired :
  assert property (disable iff (!i_rst_n) g_copy[0].retired == g_copy[1].retired);

  a_copies_count :
  assert property (disable iff (!i_rst_n) g_copy[0].count == g_copy[1].count);

  a_copies_agree :
  assert property (disable iff (!i_rst_n) !u_dut.copies_differ && src_rsq == TR_OK);

  a_close_cause :
  assert property (disable iff (!i_rst_n) u_dut.u_seq0.close_start_r |->
                   u_dut.u_seq0.close_cause_r != CLOSE_RESYNC);
`endif

endmodule
