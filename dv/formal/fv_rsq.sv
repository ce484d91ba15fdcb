// ============================================================================
// fv_rsq.sv  Sequencer fault count, recovery and copy properties
// ============================================================================

module fv_rsq
  import hwd_pkg::*;
#(
    // Cycles within which the neighbours answer
    parameter int HALT_MAX   = 4,
    parameter int QUIET_MAX  = 4,
    parameter int DRAIN_MAX  = 8,
    parameter int REPLAY_MAX = 8,
    parameter int REST_MAX   = 8,
    parameter int TEST_MAX   = 16,
    // Recovery bound, from the discard pulse to the resume pulse
    parameter int RECOVER_MAX = 67
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [      7:0] i_epoch_timer,
    input logic [      7:0] i_selftest_period,
    input logic [      2:0] i_fault_limit,
    input logic [      7:0] i_clear_epochs,
    input logic             i_sw_close,
    input logic             i_cbuf_hw,
    input logic             i_undo_hw,
    input logic             i_ni_pending,
    input logic             i_halted,
    input logic             i_quiet,
    input logic             i_cap_done,
    input logic             i_rest_done,
    input logic             i_replay_done,
    input logic             i_drained,
    input logic             i_release_idle,
    input logic             i_slot_wait,
    input logic             i_test_done,
    input logic             i_test_pass,
    input logic             i_recover_req,
    input logic             i_failstop,
    input logic             i_selftest_req,
    input logic             i_split_req,
    input logic             i_split_src,
    input logic             i_idle
);

  localparam int FAULT_W = 3;
  localparam int CLEAR_W = 8;
  localparam int STAT_W = 8;
  localparam int AGE_W = 8;

  localparam logic [SKEW_W-1:0] SKEW = SKEW_W'(1);

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  logic              halt_req;
  logic              resume;
  logic              core_rst_n;
  logic              save_req;
  logic              quiesce;
  logic              irq_holdoff;
  logic              ni_allow;
  logic [SKEW_W-1:0] skew;
  logic              test_start;
  logic              test_active;
  logic              reopen       [2];
  logic              cap_start;
  logic              commit;
  logic              cap_abort;
  logic              rest_start;
  logic              discard;
  logic              drain;
  logic              replay;
  logic              split;
  logic              half_swap;
  logic              save_src;
  tr_t               src_rsq;
  tr_t               src_drain;
  tr_t               failstop_req;
  logic [FAULT_W-1:0] fault_count;
  logic [ STAT_W-1:0] epoch_count;
  logic [ STAT_W-1:0] stall_cycles;
  logic [ STAT_W-1:0] close_count [NUM_CLOSE_CAUSE];
  logic [ STAT_W-1:0] selftest_count;
  logic [ STAT_W-1:0] recovery_count;
  logic [        3:0] state;
  logic [MAX_CORES-1:0] mask_cmp      [        2];
  logic [MAX_CORES-1:0] mask;
  logic [MAX_CORES-1:0] core_hold;
  tr_t                  src_minor     [MAX_CORES];
  tr_t                  src_retire    [MAX_CORES];
  logic [  FAULT_W-1:0] fwd_count     [MAX_CORES];
  logic [   STAT_W-1:0] resync_count;

  hwd_rsq #(
      .TIMER_W (8),
      .PERIOD_W(8),
      .FAULT_W (FAULT_W),
      .CLEAR_W (CLEAR_W),
      .STAT_W  (STAT_W)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_epoch_timer    (i_epoch_timer),
      .i_selftest_period(i_selftest_period),
      .i_fault_limit    (i_fault_limit),
      .i_clear_epochs   (i_clear_epochs),
      .i_skew_cfg       (SKEW),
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
      .i_selftest_req   (i_selftest_req),
      .i_split_req      (i_split_req),
      .i_split_src      (i_split_src),
      .i_idle           (i_idle),
      .o_halt_req       (halt_req),
      .o_resume         (resume),
      .o_core_rst_n     (core_rst_n),
      .o_save_req       (save_req),
      .o_quiesce        (quiesce),
      .o_irq_holdoff    (irq_holdoff),
      .o_ni_allow       (ni_allow),
      .o_skew           (skew),
      .o_test_start     (test_start),
      .o_test_active    (test_active),
      .o_reopen         (reopen),
      .o_cap_start      (cap_start),
      .o_commit         (commit),
      .o_abort          (cap_abort),
      .o_rest_start     (rest_start),
      .o_discard        (discard),
      .o_drain          (drain),
      .o_replay         (replay),
      .o_split          (split),
      .o_half_swap      (half_swap),
      .o_save_src       (save_src),
      .o_src_rsq        (src_rsq),
      .o_src_drain      (src_drain),
      .o_failstop_req   (failstop_req),
      .o_fault_count    (fault_count),
      .o_epoch_count    (epoch_count),
      .o_stall_cycles   (stall_cycles),
      .o_close_count    (close_count),
      .o_selftest_count (selftest_count),
      .o_recovery_count (recovery_count),
      .o_state          (state),
      .i_minor          ('{default: '0}),
      .o_mask_cmp       (mask_cmp),
      .o_mask           (mask),
      .o_core_hold      (core_hold),
      .o_src_minor      (src_minor),
      .o_src_retire     (src_retire),
      .o_fwd_count      (fwd_count),
      .o_resync_count   (resync_count)
  );

  // ==========================================================================
  // Copy outputs at the forcing points
  // ==========================================================================
  // Copy 0 drives the reference model. Where copy 1 is cut free, the
  // combined outputs are checked against both ports.
  logic seq0_commit;
  logic seq0_rst_n;
  logic seq1_rst_n;
  logic copies_differ;

  assign seq0_commit = u_dut.u_seq0.o_commit;
  assign seq0_rst_n = u_dut.u_seq0.o_core_rst_n;
  assign seq1_rst_n = u_dut.u_seq1.o_core_rst_n;

  assign copies_differ =
      {u_dut.u_seq0.o_halt_req, u_dut.u_seq0.o_resume, u_dut.u_seq0.o_core_rst_n,
       u_dut.u_seq0.o_save_req, u_dut.u_seq0.o_quiesce, u_dut.u_seq0.o_irq_holdoff,
       u_dut.u_seq0.o_ni_allow, u_dut.u_seq0.o_skew, u_dut.u_seq0.o_test_start,
       u_dut.u_seq0.o_test_active, u_dut.u_seq0.o_reopen, u_dut.u_seq0.o_cap_start,
       u_dut.u_seq0.o_commit, u_dut.u_seq0.o_abort, u_dut.u_seq0.o_rest_start,
       u_dut.u_seq0.o_discard, u_dut.u_seq0.o_drain, u_dut.u_seq0.o_replay,
       u_dut.u_seq0.o_split, u_dut.u_seq0.o_half_swap, u_dut.u_seq0.o_save_src,
       u_dut.u_seq0.o_drain_timeout, u_dut.u_seq0.o_failstop_req,
       u_dut.u_seq0.o_fault_count, u_dut.u_seq0.o_epoch_count,
       u_dut.u_seq0.o_stall_cycles, u_dut.u_seq0.o_close_count,
       u_dut.u_seq0.o_selftest_count, u_dut.u_seq0.o_recovery_count, u_dut.u_seq0.o_state} !=
      {u_dut.u_seq1.o_halt_req, u_dut.u_seq1.o_resume, u_dut.u_seq1.o_core_rst_n,
       u_dut.u_seq1.o_save_req, u_dut.u_seq1.o_quiesce, u_dut.u_seq1.o_irq_holdoff,
       u_dut.u_seq1.o_ni_allow, u_dut.u_seq1.o_skew, u_dut.u_seq1.o_test_start,
       u_dut.u_seq1.o_test_active, u_dut.u_seq1.o_reopen, u_dut.u_seq1.o_cap_start,
       u_dut.u_seq1.o_commit, u_dut.u_seq1.o_abort, u_dut.u_seq1.o_rest_start,
       u_dut.u_seq1.o_discard, u_dut.u_seq1.o_drain, u_dut.u_seq1.o_replay,
       u_dut.u_seq1.o_split, u_dut.u_seq1.o_half_swap, u_dut.u_seq1.o_save_src,
       u_dut.u_seq1.o_drain_timeout, u_dut.u_seq1.o_failstop_req,
       u_dut.u_seq1.o_fault_count, u_dut.u_seq1.o_epoch_count,
       u_dut.u_seq1.o_stall_cycles, u_dut.u_seq1.o_close_count,
       u_dut.u_seq1.o_selftest_count, u_dut.u_seq1.o_recovery_count, u_dut.u_seq1.o_state};

  // ==========================================================================
  // Neighbour models
  // ==========================================================================
  // Each level wait counts the cycles that its request has been held, and
  // each pulse wait the cycles since its start pulse.
  logic [AGE_W-1:0] halt_age_r;
  logic [AGE_W-1:0] quiet_age_r;
  logic [AGE_W-1:0] drain_age_r;
  logic             replay_wait_r;
  logic [AGE_W-1:0] replay_age_r;
  logic             rest_wait_r;
  logic [AGE_W-1:0] rest_age_r;
  logic             test_wait_r;
  logic [AGE_W-1:0] test_age_r;

  function automatic logic [AGE_W-1:0] age_step(logic [AGE_W-1:0] age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_age_r    <= '0;
      quiet_age_r   <= '0;
      drain_age_r   <= '0;
      replay_wait_r <= 1'b0;
      replay_age_r  <= '0;
      rest_wait_r   <= 1'b0;
      rest_age_r    <= '0;
      test_wait_r   <= 1'b0;
      test_age_r    <= '0;
    end else begin
      halt_age_r  <= halt_req ? age_step(halt_age_r) : '0;
      quiet_age_r <= quiesce ? age_step(quiet_age_r) : '0;
      drain_age_r <= drain ? age_step(drain_age_r) : '0;

      if (replay) begin
        replay_wait_r <= 1'b1;
        replay_age_r  <= AGE_W'(1);
      end else if (i_replay_done) begin
        replay_wait_r <= 1'b0;
      end else if (replay_wait_r) begin
        replay_age_r <= age_step(replay_age_r);
      end

      if (rest_start) begin
        rest_wait_r <= 1'b1;
        rest_age_r  <= AGE_W'(1);
      end else if (i_rest_done || cap_abort) begin
        rest_wait_r <= 1'b0;
      end else if (rest_wait_r) begin
        rest_age_r <= age_step(rest_age_r);
      end

      if (test_start) begin
        test_wait_r <= 1'b1;
        test_age_r  <= AGE_W'(1);
      end else if (i_test_done) begin
        test_wait_r <= 1'b0;
      end else if (test_wait_r) begin
        test_age_r <= age_step(test_age_r);
      end
    end
  end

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

  // Lock mode with static configuration and the skew input tied to 1
  logic run_r;

  always_ff @(posedge i_clk) begin
    run_r <= i_rst_n;
  end

  always @(*) begin
    assume (!i_split_req);
  end

  always @(posedge i_clk) begin
    if (run_r && i_rst_n) begin
      assume (i_epoch_timer == $past(i_epoch_timer));
      assume (i_selftest_period == $past(i_selftest_period));
      assume (i_fault_limit == $past(i_fault_limit));
      assume (i_clear_epochs == $past(i_clear_epochs));
    end
  end

  // Answers come only while asked for, and at the latest at their bound
  always @(*) begin
    if (i_rst_n) begin
      assume (!i_replay_done || replay_wait_r);
      assume (!i_rest_done || rest_wait_r);
      assume (!i_test_done || test_wait_r);
      assume (!(halt_age_r >= AGE_W'(HALT_MAX)) || i_halted);
      assume (!(quiet_age_r >= AGE_W'(QUIET_MAX)) || i_quiet);
      assume (!(drain_age_r >= AGE_W'(DRAIN_MAX)) || i_drained);
      assume (!(replay_wait_r && replay_age_r >= AGE_W'(REPLAY_MAX)) || i_replay_done);
      assume (!(rest_wait_r && rest_age_r >= AGE_W'(REST_MAX)) || i_rest_done);
      assume (!(test_wait_r && test_age_r >= AGE_W'(TEST_MAX)) || i_test_done);
    end
  end

  // The recovery bound is proved with copy 1 cut and tied to copy 0, which
  // the copy agreement proof allows.
`ifdef FV_COPY_TIED
  always @(*) begin
    assume (!copies_differ);
  end
`endif

  // ==========================================================================
  // Fault count model
  // ==========================================================================
  // The model holds the count before the commit of the current cycle, which
  // the copies applied one cycle earlier when they registered the pulse.
  logic [FAULT_W:0] count_r;
  logic [CLEAR_W:0] clean_r;
  logic [FAULT_W:0] count_now;
  logic [CLEAR_W:0] clean_now;
  logic             limit_stop_r;
  logic             failstop_seen_r;
  logic             stopped;
  logic             limit_now;

  always_comb begin
    count_now = count_r;
    clean_now = clean_r;
    if (seq0_commit && count_r != '0) begin
      if (clean_r + 1'b1 >= {1'b0, i_clear_epochs}) begin
        count_now = '0;
        clean_now = '0;
      end else begin
        clean_now = clean_r + 1'b1;
      end
    end
  end

  // A request while the cores are held in reset by a recovery (the flush
  // state, 1) joins that recovery and is not counted.
  logic joins;

  assign joins = state == 4'd1;
  assign stopped = limit_stop_r || failstop_seen_r;
  assign limit_now = i_recover_req && !joins && !i_failstop && !stopped &&
      (count_now + 1'b1 >= {1'b0, i_fault_limit});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r         <= '0;
      clean_r         <= '0;
      limit_stop_r    <= 1'b0;
      failstop_seen_r <= 1'b0;
    end else if (!stopped) begin
      failstop_seen_r <= i_failstop;
      if (!i_failstop && i_recover_req && !joins) begin
        count_r      <= count_now + 1'b1;
        clean_r      <= '0;
        limit_stop_r <= limit_now;
      end else begin
        count_r <= count_now;
        clean_r <= clean_now;
      end
    end
  end

  // ==========================================================================
  // Recovery window
  // ==========================================================================
  // The window opens with the discard pulse and closes with the resume
  // pulse. A new recovery request, fail-stop or a failed self-test inside it
  // voids the bound.
  logic             window_r;
  logic [AGE_W-1:0] window_age_r;
  logic             disturbed_r;
  logic             disturb;

  assign disturb = i_recover_req || i_failstop || (i_test_done && !i_test_pass);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r     <= 1'b0;
      window_age_r <= '0;
      disturbed_r  <= 1'b0;
    end else if (discard) begin
      window_r     <= 1'b1;
      window_age_r <= AGE_W'(1);
      disturbed_r  <= disturb;
    end else begin
      if (resume) begin
        window_r <= 1'b0;
      end
      if (window_r) begin
        window_age_r <= age_step(window_age_r);
      end
      disturbed_r <= disturbed_r || disturb;
    end
  end

  // ==========================================================================
  // Capture window
  // ==========================================================================
  logic capture_r;
  logic cap_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r  <= 1'b0;
      cap_done_r <= 1'b0;
    end else begin
      cap_done_r <= i_cap_done;
      if (cap_start) begin
        capture_r <= 1'b1;
      end else if (commit || cap_abort || discard) begin
        capture_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Copy difference history
  // ==========================================================================
  logic [1:0] differ_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      differ_r <= '0;
    end else begin
      differ_r <= {differ_r[0], copies_differ};
    end
  end

  // ==========================================================================
  // Invariants that make the proofs inductive
  // ==========================================================================
  localparam logic [3:0] ST_FAILSTOP = 4'd12;

  h_seq0_state :
  assert property (@(posedge i_clk)
      !i_rst_n || (stopped == (u_dut.u_seq0.state_r == ST_FAILSTOP)));

  h_seq0_failstop :
  assert property (@(posedge i_clk)
      !i_rst_n || (u_dut.u_seq0.failstop_req_r == limit_stop_r));

  h_seq0_clean :
  assert property (@(posedge i_clk)
      !i_rst_n || stopped || ({1'b0, u_dut.u_seq0.clean_count_r} == clean_now));

  h_seq0_count :
  assert property (@(posedge i_clk)
      !i_rst_n || stopped || ({1'b0, u_dut.u_seq0.fault_count_r} == count_now));

  h_seq0_lock :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.u_seq0.mode_change_r);

  h_seq0_codes :
  assert property (@(posedge i_clk)
      !i_rst_n || (u_dut.u_seq0.state_r != 4'd15 && u_dut.u_seq0.kind_r <= 3'd5));

`ifndef FV_COPY_CUT
`ifndef FV_COPY_TIED
  // Both copies hold the same state, and the compare pipeline is clear
  logic seq_state_equal;

  assign seq_state_equal =
      {u_dut.u_seq0.abort_r, u_dut.u_seq0.cap_open_r, u_dut.u_seq0.cap_start_r,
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
       u_dut.u_seq0.u_stats.close_r} ==
      {u_dut.u_seq1.abort_r, u_dut.u_seq1.cap_open_r, u_dut.u_seq1.cap_start_r,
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
       u_dut.u_seq1.u_stats.close_r};

  h_copies_equal :
  assert property (@(posedge i_clk)
      !i_rst_n || (seq_state_equal && u_dut.chunk_diff_r == '0 && !u_dut.mismatch_r));
`endif

  // A capture or commit state has its capture window open
  h_capture :
  assert property (@(posedge i_clk)
      !i_rst_n || !(u_dut.u_seq0.state_r == 4'd7 || u_dut.u_seq0.state_r == 4'd8) ||
      capture_r || cap_start);

  // A replay still running at a new recovery is the one the model waits for
  h_replay :
  assert property (@(posedge i_clk)
      !i_rst_n || (u_dut.u_seq0.replay_busy_r == (replay_wait_r || replay)));
`endif

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  // Fault count as the model counts it
  p_count_model :
  assert property (@(posedge i_clk) !i_rst_n || stopped || fault_count == count_now[FAULT_W-1:0]);

  // The limit-th count gives fail-stop and never a core reset release
  p_limit_failstop :
  assert property (@(posedge i_clk)
      !i_rst_n || !limit_stop_r || (failstop_req.t == failstop_req.f));

  p_stop_no_release :
  assert property (@(posedge i_clk) !i_rst_n || !stopped || (!core_rst_n && !resume));

  p_stop_fence_shut :
  assert property (@(posedge i_clk) !i_rst_n || !stopped || !(reopen[0] && reopen[1]));

  // Cores released only when both copies release
  p_release_both :
  assert property (@(posedge i_clk) !i_rst_n || !core_rst_n || (seq0_rst_n && seq1_rst_n));

  // Commit only after the capture reported done
  p_commit_after_capture :
  assert property (@(posedge i_clk) !i_rst_n || !commit || cap_done_r);

  // A copy that differs raises the copy alarm two cycles later
  p_differ_alarm :
  assert property (@(posedge i_clk) !i_rst_n || !differ_r[1] || (src_rsq.t == src_rsq.f));

`ifndef FV_COPY_CUT
  // Fail-stop only at the limit
  p_no_early_failstop :
  assert property (@(posedge i_clk) !i_rst_n || limit_stop_r || (failstop_req == TR_OK));

  p_commit_opened :
  assert property (@(posedge i_clk) !i_rst_n || !commit || capture_r);

  p_copies_agree :
  assert property (@(posedge i_clk) !i_rst_n || (!copies_differ && src_rsq == TR_OK));

  // Recovery bound
  p_recover_bound :
  assert property (@(posedge i_clk)
      !i_rst_n || !window_r || disturbed_r || (window_age_r <= AGE_W'(RECOVER_MAX)));
`endif

  // ==========================================================================
  // Covers
  // ==========================================================================
`ifdef FV_COPY_CUT
  c_copies_differ :
  cover property (@(posedge i_clk) i_rst_n && copies_differ);
`endif

  c_limit_failstop :
  cover property (@(posedge i_clk) i_rst_n && limit_stop_r && count_r == 4'd4);

`ifndef FV_COPY_CUT
  c_recover_done :
  cover property (@(posedge i_clk) i_rst_n && window_r && !disturbed_r && resume);

  c_recover_slow :
  cover property (@(posedge i_clk)
      i_rst_n && window_r && !disturbed_r && resume && window_age_r == AGE_W'(RECOVER_MAX));
`endif

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================
`ifndef FORMAL
  default clocking @(posedge i_clk);
  endclocking

  a_count_model :
  assert property (disable iff (!i_rst_n) !stopped |-> fault_count == count_now[FAULT_W-1:0]);

  a_limit_failstop :
  assert property (disable iff (!i_rst_n) limit_now |=>
                   failstop_req.t == failstop_req.f && !core_rst_n);

  a_stop_no_release :
  assert property (disable iff (!i_rst_n) stopped |-> !core_rst_n && !resume);

  a_stop_fence_shut :
  assert property (disable iff (!i_rst_n) stopped |-> !(reopen[0] && reopen[1]));

  a_release_both :
  assert property (disable iff (!i_rst_n) core_rst_n |-> seq0_rst_n && seq1_rst_n);

  a_commit_after_capture :
  assert property (disable iff (!i_rst_n) commit |-> $past(i_cap_done));

  a_differ_alarm :
  assert property (disable iff (!i_rst_n) copies_differ |-> ##2 src_rsq.t == src_rsq.f);

  a_no_early_failstop :
  assert property (disable iff (!i_rst_n) !limit_stop_r |-> failstop_req == TR_OK);

  a_commit_opened :
  assert property (disable iff (!i_rst_n) commit |-> capture_r);

  a_copies_agree :
  assert property (disable iff (!i_rst_n) !copies_differ && src_rsq == TR_OK);

  a_recover_bound :
  assert property (disable iff (!i_rst_n)
      discard |-> ##[1:RECOVER_MAX] (resume || disturbed_r || discard));
`endif

endmodule
