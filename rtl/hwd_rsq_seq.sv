// ============================================================================
// hwd_rsq_seq.sv  One copy of the epoch and recovery sequencer
// ============================================================================

module hwd_rsq_seq
  import hwd_pkg::*;
#(
    parameter int TIMER_W  = 32,
    parameter int PERIOD_W = 16,
    parameter int FAULT_W  = 3,
    parameter int CLEAR_W  = 8,
    parameter int STAT_W   = 32,
    parameter int STATE_W  = 4,
    parameter int CORES    = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [ TIMER_W-1:0] i_epoch_timer,
    input logic [PERIOD_W-1:0] i_selftest_period,
    input logic [ FAULT_W-1:0] i_fault_limit,
    input logic [ CLEAR_W-1:0] i_clear_epochs,
    input logic [  SKEW_W-1:0] i_skew_cfg,

    // Close triggers
    input logic i_sw_close,
    input logic i_cbuf_hw,
    input logic i_undo_hw,
    input logic i_ni_pending,

    // Unit status
    input logic i_halted,
    input logic i_quiet,
    input logic i_cap_done,
    input logic i_cap_fail,
    input logic i_rest_done,
    input logic i_replay_done,
    input logic i_drained,
    input logic i_release_idle,
    input logic i_slot_wait,
    input logic i_test_done,
    input logic i_test_pass,

    // Fault unit
    input logic i_recover_req,
    input logic i_failstop,
    input logic i_ckpt_stop,

    // Verdict of this copy, read by the 3-core build only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAX_CORES-1:0] i_minor,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests
    input logic i_selftest_req,
    input logic i_split_req,
    input logic i_split_src,
    input logic i_idle,

    // Core controls
    output logic              o_halt_req,
    output logic              o_resume,
    output logic              o_core_rst_n,
    output logic              o_save_req,
    output logic              o_quiesce,
    output logic              o_irq_holdoff,
    output logic              o_ni_allow,
    output logic [SKEW_W-1:0] o_skew,

    // Self-test and fence
    output logic o_test_start,
    output logic o_test_active,
    output logic o_reopen,

    // Checkpoint, commit buffer and TCM
    output logic o_cap_start,
    output logic o_commit,
    output logic o_abort,
    output logic o_rest_start,
    output logic o_discard,
    output logic o_drain,
    output logic o_replay,

    // Mode
    output logic o_split,
    output logic o_half_swap,
    output logic o_save_src,

    // Faults
    output logic o_drain_timeout,
    output logic o_failstop_req,

    // Status
    output logic [        FAULT_W-1:0]             o_fault_count,
    output logic [         STAT_W-1:0]             o_epoch_count,
    output logic [         STAT_W-1:0]             o_stall_cycles,
    output logic [NUM_CLOSE_CAUSE-1:0][STAT_W-1:0] o_close_count,
    output logic [         STAT_W-1:0]             o_selftest_count,
    output logic [         STAT_W-1:0]             o_recovery_count,
    output logic [        STATE_W-1:0]             o_state,

    // Cores
    output logic [MAX_CORES-1:0]              o_mask,
    output logic [MAX_CORES-1:0]              o_retired,
    output logic [MAX_CORES-1:0][FAULT_W-1:0] o_fwd_count,
    output logic [   STAT_W-1:0]              o_resync_count,
    output logic [MAX_CORES-1:0]              o_minor_raise,
    output logic [MAX_CORES-1:0]              o_skip,
    output logic [MAX_CORES-1:0][CLEAR_W-1:0] o_clean,
    output logic                              o_resync_due,
    output logic                              o_resync_second
);

  // --------------------------------------------------------------------------
  // Timing
  // --------------------------------------------------------------------------
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned SKEW_SAMPLE = 8;
  localparam int RESET_CNT_W = 5;

  // A halted, quiet or drained status that the sequencer reads so soon after
  // its own request can still describe the cycles before it, because it
  // passes the skew line and the compare stages. Each wait therefore ignores
  // its status for a fixed number of cycles first.
  localparam int unsigned HALT_SETTLE = 2 * (MAX_SKEW + CMP_LAT) + 4;
  localparam int unsigned QUIET_SETTLE = 2;
  localparam int unsigned FLUSH_SETTLE = MAX_SKEW + CMP_LAT + 2;
  localparam int WAIT_CNT_W = 5;

  // The fence copies register the reopen, so the self-test window is held
  // open one cycle past it to keep the fail-safe pins toggling.
  localparam int unsigned REOPEN_CYCLES = 2;

  localparam int unsigned DRAIN_TIMEOUT = 1024;
  localparam int DRAIN_CNT_W = 11;

  // The release-idle flag falls only a few cycles after the commit that
  // releases the last epoch, so the switch to split mode ignores it as long
  // as the triggers mask the high-water flags after a resume.
  localparam int unsigned RELEASE_SETTLE = 4;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  rsq_state_e state_r, state_nxt;
  rsq_seq_e kind_r, kind_nxt;
  logic [RESET_CNT_W-1:0] reset_cnt_r, reset_cnt_nxt;
  logic [WAIT_CNT_W-1:0] wait_cnt_r, wait_cnt_nxt;
  logic [DRAIN_CNT_W-1:0] drain_cnt_r, drain_cnt_nxt;
  logic running_r, running_nxt;
  logic [FAULT_W-1:0] fault_count_r, fault_count_nxt;
  logic [CLEAR_W-1:0] clean_count_r, clean_count_nxt;
  logic [SKEW_W-1:0] skew_r, skew_nxt;
  close_cause_e close_cause_r, close_cause_nxt;

  logic drain_ok_r, drain_ok_nxt;
  logic replay_ok_r, replay_ok_nxt;
  logic replay_busy_r, replay_busy_nxt;
  logic rest_busy_r, rest_busy_nxt;
  logic cap_open_r, cap_open_nxt;
  logic cap_retry_r, cap_retry_nxt;
  logic exit_resync_r, exit_resync_nxt;
  logic holdoff_r, holdoff_nxt;
  logic fence_open_r, fence_open_nxt;
  logic timeout_r, timeout_nxt;
  logic failstop_req_r, failstop_req_nxt;
  logic close_start_r, close_start_nxt;
  logic stall_r, stall_nxt;

  // Mode
  logic split_r, split_nxt;
  logic half_swap_r, half_swap_nxt;
  logic source_r, source_nxt;
  logic mode_change_r, mode_change_nxt;

  // Registered control outputs
  logic halt_req_r, halt_req_nxt;
  logic resume_r, resume_nxt;
  logic core_rst_n_r, core_rst_n_nxt;
  logic save_req_r, save_req_nxt;
  logic quiesce_r, quiesce_nxt;
  logic test_start_r, test_start_nxt;
  logic test_active_r, test_active_nxt;
  logic reopen_r, reopen_nxt;
  logic cap_start_r, cap_start_nxt;
  logic commit_r, commit_nxt;
  logic abort_r, abort_nxt;
  logic rest_start_r, rest_start_nxt;
  logic discard_r, discard_nxt;
  logic drain_r, drain_nxt;
  logic replay_r, replay_nxt;

  // --------------------------------------------------------------------------
  // Fault count limit
  // --------------------------------------------------------------------------
  // One bit wider than the count so that a limit of 7 never wraps
  logic [FAULT_W:0] fault_inc;
  logic             limit_hit;
  logic [CLEAR_W:0] clean_inc;
  logic             clean_hit;

  assign fault_inc = {1'b0, fault_count_r} + 1'b1;
  assign limit_hit = (fault_inc >= {1'b0, i_fault_limit});
  assign clean_inc = {1'b0, clean_count_r} + 1'b1;
  assign clean_hit = (clean_inc >= {1'b0, i_clear_epochs});

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  logic enter_flush;
  logic enter_failstop;
  // Steps that only the 3-core build reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic resync_start;
  logic enter_second;
  logic mask_clear;
  /* verilator lint_on UNUSEDSIGNAL */
  logic close_due;
  close_cause_e cause;
  logic test_due;
  logic ni_armed;
  logic resync_due;
  logic resync_second;
  logic minor_fail;
  logic limit_stop;
  logic enter_hold;
  logic enter_split;
  logic reset_held;
  logic halt_settled;
  logic quiet_settled;
  logic reopen_done;
  logic release_settled;

  assign reset_held = (reset_cnt_r >= RESET_CNT_W'(RESET_CYCLES));
  assign halt_settled = (wait_cnt_r >= WAIT_CNT_W'(HALT_SETTLE));
  assign quiet_settled = (wait_cnt_r >= WAIT_CNT_W'(QUIET_SETTLE));
  assign reopen_done = (wait_cnt_r >= WAIT_CNT_W'(REOPEN_CYCLES - 1));
  assign release_settled = (wait_cnt_r >= WAIT_CNT_W'(RELEASE_SETTLE));

  // A lock entry takes the other core of the pair when LOCK_SRC names a
  // retired core
  logic entry_src;

  assign entry_src = i_split_src ? !o_retired[1] : o_retired[0];

  hwd_rsq_seq_step u_step (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state           (state_r),
      .i_kind            (kind_r),
      .i_close_cause     (close_cause_r),
      .i_failstop_req    (failstop_req_r),
      .i_source          (source_r),
      .i_mode_change     (mode_change_r),
      .i_cap_open        (cap_open_r),
      .i_rest_busy       (rest_busy_r),
      .i_replay_busy     (replay_busy_r),
      .i_drain_ok        (drain_ok_r),
      .i_replay_ok       (replay_ok_r),
      .i_cap_retry       (cap_retry_r),
      .i_exit_resync     (exit_resync_r),
      .i_reset_held      (reset_held),
      .i_halt_settled    (halt_settled),
      .i_quiet_settled   (quiet_settled),
      .i_reopen_done     (reopen_done),
      .i_release_settled (release_settled),
      .i_close_due       (close_due),
      .i_cause           (cause),
      .i_test_due        (test_due),
      .i_limit_hit       (limit_hit),
      .i_resync_due      (resync_due),
      .i_resync_second   (resync_second),
      .i_halted          (i_halted),
      .i_idle            (i_idle),
      .i_quiet           (i_quiet),
      .i_cap_done        (i_cap_done),
      .i_cap_fail        (i_cap_fail),
      .i_rest_done       (i_rest_done),
      .i_release_idle    (i_release_idle),
      .i_test_done       (i_test_done),
      .i_test_pass       (i_test_pass),
      .i_split_req       (i_split_req),
      .i_split_src       (entry_src),
      .i_recover_req     (i_recover_req || minor_fail),
      .i_failstop        (i_failstop),
      .i_ckpt_stop       (i_ckpt_stop),
      .o_state_nxt       (state_nxt),
      .o_kind_nxt        (kind_nxt),
      .o_close_cause_nxt (close_cause_nxt),
      .o_close_start_nxt (close_start_nxt),
      .o_failstop_req_nxt(failstop_req_nxt),
      .o_source_nxt      (source_nxt),
      .o_cap_retry_nxt   (cap_retry_nxt),
      .o_exit_resync_nxt (exit_resync_nxt),
      .o_enter_flush     (enter_flush),
      .o_enter_failstop  (enter_failstop),
      .o_limit_stop      (limit_stop),
      .o_enter_hold      (enter_hold),
      .o_enter_split     (enter_split),
      .o_test_start_nxt  (test_start_nxt),
      .o_reopen_nxt      (reopen_nxt),
      .o_cap_start_nxt   (cap_start_nxt),
      .o_commit_nxt      (commit_nxt),
      .o_abort_nxt       (abort_nxt),
      .o_rest_start_nxt  (rest_start_nxt),
      .o_discard_nxt     (discard_nxt),
      .o_replay_nxt      (replay_nxt),
      .o_resume_nxt      (resume_nxt),
      .o_resync_start    (resync_start),
      .o_enter_second    (enter_second),
      .o_mask_clear      (mask_clear)
  );

  // --------------------------------------------------------------------------
  // Triggers
  // --------------------------------------------------------------------------
  hwd_rsq_seq_trig #(
      .TIMER_W (TIMER_W),
      .PERIOD_W(PERIOD_W)
  ) u_trig (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_epoch_timer    (i_epoch_timer),
      .i_selftest_period(i_selftest_period),
      .i_sw_close       (i_sw_close),
      .i_cbuf_hw        (i_cbuf_hw),
      .i_undo_hw        (i_undo_hw),
      .i_ni_pending     (i_ni_pending),
      .i_release_idle   (i_release_idle),
      .i_selftest_req   (i_selftest_req),
      .i_state          (state_r),
      .i_state_nxt      (state_nxt),
      .i_running        (running_r),
      .i_resume_nxt     (resume_nxt),
      .i_test_start_nxt (test_start_nxt),
      .i_close_start_nxt(close_start_nxt),
      .i_commit_nxt     (commit_nxt),
      .i_mode_change_nxt(mode_change_nxt),
      .i_enter_flush    (enter_flush),
      .i_enter_failstop (enter_failstop),
      .o_close_due      (close_due),
      .o_cause          (cause),
      .o_test_due       (test_due),
      .o_ni_armed       (ni_armed),
      .o_ni_allow       (o_ni_allow)
  );

  // --------------------------------------------------------------------------
  // Third core
  // --------------------------------------------------------------------------
  if (CORES == MAX_CORES) begin : g_cores
    hwd_rsq_seq_core #(
        .FAULT_W(FAULT_W),
        .CLEAR_W(CLEAR_W),
        .STAT_W (STAT_W)
    ) u_core (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_fault_limit   (i_fault_limit),
        .i_clear_epochs  (i_clear_epochs),
        .i_minor         (i_minor),
        .i_state         (state_r),
        .i_kind          (kind_r),
        .i_mode_change   (mode_change_r),
        .i_commit_nxt    (commit_nxt),
        .i_enter_flush   (enter_flush),
        .i_enter_failstop(enter_failstop),
        .i_resync_start  (resync_start),
        .i_enter_second  (enter_second),
        .i_mask_clear    (mask_clear),
        .o_resync_due    (resync_due),
        .o_resync_second (resync_second),
        .o_minor_fail    (minor_fail),
        .o_mask          (o_mask),
        .o_retired       (o_retired),
        .o_fwd_count     (o_fwd_count),
        .o_resync_count  (o_resync_count),
        .o_minor_raise   (o_minor_raise),
        .o_skip          (o_skip),
        .o_clean         (o_clean)
    );
  end else begin : g_pair
    assign resync_due     = 1'b0;
    assign resync_second  = 1'b0;
    assign minor_fail     = 1'b0;
    assign o_mask         = '0;
    assign o_retired      = '0;
    assign o_fwd_count    = '0;
    assign o_resync_count = '0;
    assign o_minor_raise  = '0;
    assign o_skip         = '0;
    assign o_clean        = '0;
  end

  assign o_resync_due    = resync_due;
  assign o_resync_second = resync_second;

  // --------------------------------------------------------------------------
  // Counters and flags
  // --------------------------------------------------------------------------
  logic state_change;

  assign state_change = (state_nxt != state_r);

  always_comb begin
    // Cycles in the current state
    if (state_change) begin
      wait_cnt_nxt = '0;
    end else if (wait_cnt_r != '1) begin
      wait_cnt_nxt = wait_cnt_r + 1'b1;
    end else begin
      wait_cnt_nxt = wait_cnt_r;
    end

    // Cycles with the cores in reset
    if (enter_flush || enter_hold) begin
      reset_cnt_nxt = '0;
    end else if (((state_r == ST_RESET) || (state_r == ST_FLUSH)) &&
                 (reset_cnt_r < RESET_CNT_W'(RESET_CYCLES))) begin
      reset_cnt_nxt = reset_cnt_r + 1'b1;
    end else begin
      reset_cnt_nxt = reset_cnt_r;
    end

    // Skew and lock mode taken once both cores are in reset, so that the
    // skew line to core 1 holds reset values when it takes over
    skew_nxt = skew_r;
    split_nxt = split_r;
    half_swap_nxt = half_swap_r;
    if (((state_r == ST_RESET) || (state_r == ST_FLUSH)) &&
        (reset_cnt_r == RESET_CNT_W'(SKEW_SAMPLE))) begin
      skew_nxt = i_skew_cfg;
      if (split_r) begin
        split_nxt = 1'b0;
        half_swap_nxt = source_r;
      end
    end
    if (enter_split) begin
      split_nxt = 1'b1;
      half_swap_nxt = 1'b0;
    end

    // From the split request to the commit of the lock entry
    if ((state_r == ST_RUN) && (kind_nxt == SEQ_EXIT)) begin
      mode_change_nxt = 1'b1;
    end else if (commit_nxt && (kind_r == SEQ_ENTER)) begin
      mode_change_nxt = 1'b0;
    end else begin
      mode_change_nxt = mode_change_r;
    end

    // Drain with timeout
    drain_cnt_nxt = drain_cnt_r;
    drain_ok_nxt  = drain_ok_r;
    timeout_nxt   = timeout_r;
    if (enter_flush) begin
      drain_cnt_nxt = '0;
      drain_ok_nxt  = 1'b0;
      timeout_nxt   = 1'b0;
    end else if ((state_r == ST_FLUSH) && !drain_ok_r) begin
      drain_cnt_nxt = drain_cnt_r + 1'b1;
      if (i_drained && (reset_cnt_r >= RESET_CNT_W'(FLUSH_SETTLE))) begin
        drain_ok_nxt = 1'b1;
      end else if (drain_cnt_r >= DRAIN_CNT_W'(DRAIN_TIMEOUT - 1)) begin
        drain_ok_nxt = 1'b1;
        timeout_nxt  = 1'b1;
      end
    end

    // Undo replay, where a replay still running at entry is waited for
    replay_busy_nxt = (replay_busy_r && !i_replay_done) || replay_nxt;
    if (enter_flush) begin
      replay_ok_nxt = replay_busy_r && i_replay_done;
    end else if (state_r == ST_FLUSH) begin
      replay_ok_nxt = replay_ok_r || i_replay_done;
    end else begin
      replay_ok_nxt = replay_ok_r;
    end

    rest_busy_nxt = (rest_busy_r && !i_rest_done && !abort_nxt) || rest_start_nxt;
    cap_open_nxt  = (cap_open_r && !commit_nxt && !abort_nxt) || cap_start_nxt;

    // Interrupt hold-off
    // An access kept in the replay slot must be repeated before any request
    // is taken, so the hold then lasts until the buffer takes the repeat. The
    // commit of a lock exit ends it too, because split mode never repeats it.
    if (enter_flush) begin
      holdoff_nxt = 1'b1;
    end else if ((((state_r == ST_RESUME) || (state_r == ST_RUN)) && !i_slot_wait) ||
                 (commit_nxt && (kind_r == SEQ_EXIT))) begin
      holdoff_nxt = 1'b0;
    end else begin
      holdoff_nxt = holdoff_r;
    end

    // Fence state as this copy expects it
    if (reopen_nxt) begin
      fence_open_nxt = 1'b1;
    end else if (test_start_nxt || enter_flush || enter_failstop) begin
      fence_open_nxt = 1'b0;
    end else begin
      fence_open_nxt = fence_open_r;
    end

    // Transient and permanent fault count
    fault_count_nxt = fault_count_r;
    clean_count_nxt = clean_count_r;
    if (enter_flush || limit_stop) begin
      fault_count_nxt = fault_inc[FAULT_W-1:0];
      clean_count_nxt = '0;
    end else if (commit_nxt && (fault_count_r != '0)) begin
      if (clean_hit) begin
        fault_count_nxt = '0;
        clean_count_nxt = '0;
      end else begin
        clean_count_nxt = clean_inc[CLEAR_W-1:0];
      end
    end

    // Cycles that core 0 is held by the epoch machinery
    stall_nxt = (((kind_r == SEQ_CLOSE) || (kind_r == SEQ_SELFTEST) || (kind_r == SEQ_RESYNC)) &&
                 (state_r != ST_RUN) && (state_r != ST_TEST_FAIL) &&
                 (state_r != ST_FAILSTOP)) ||
        ((state_r == ST_RUN) && (i_cbuf_hw || i_undo_hw || ni_armed));
  end

  // --------------------------------------------------------------------------
  // Level outputs from the next state
  // --------------------------------------------------------------------------
  always_comb begin
    core_rst_n_nxt = !((state_nxt == ST_RESET) || (state_nxt == ST_FLUSH) ||
                       (state_nxt == ST_FAILSTOP));

    halt_req_nxt = (state_nxt == ST_FAILSTOP) ||
        ((state_nxt != ST_RUN) && (state_nxt != ST_RESUME) && (state_nxt != ST_SPLIT) &&
         (kind_nxt != SEQ_SELFTEST));

    quiesce_nxt = (state_nxt == ST_QUIESCE) || (state_nxt == ST_TEST) ||
        (state_nxt == ST_REOPEN) || (state_nxt == ST_CAPTURE) || (state_nxt == ST_COMMIT) ||
        (state_nxt == ST_RELEASE) || (state_nxt == ST_TEST_FAIL) || (state_nxt == ST_FAILSTOP);

    test_active_nxt = (state_nxt == ST_TEST) || (state_nxt == ST_REOPEN);

    // Cores out of halt, including a periodic self-test
    running_nxt = (state_nxt == ST_RUN) ||
        ((kind_nxt == SEQ_SELFTEST) &&
         ((state_nxt == ST_QUIESCE) || (state_nxt == ST_TEST) || (state_nxt == ST_REOPEN)));
    save_req_nxt = (state_nxt == ST_CAPTURE);
    drain_nxt = (state_nxt == ST_FLUSH) && !drain_ok_nxt;
  end

  // --------------------------------------------------------------------------
  // State registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_RESET;
      kind_r         <= SEQ_START;
      reset_cnt_r    <= '0;
      wait_cnt_r     <= '0;
      drain_cnt_r    <= '0;
      running_r      <= 1'b0;
      fault_count_r  <= '0;
      clean_count_r  <= '0;
      skew_r         <= '0;
      close_cause_r  <= CLOSE_TIMER;
      drain_ok_r     <= 1'b0;
      replay_ok_r    <= 1'b0;
      replay_busy_r  <= 1'b0;
      rest_busy_r    <= 1'b0;
      cap_open_r     <= 1'b0;
      cap_retry_r    <= 1'b0;
      exit_resync_r  <= 1'b0;
      holdoff_r      <= 1'b0;
      fence_open_r   <= 1'b0;
      timeout_r      <= 1'b0;
      failstop_req_r <= 1'b0;
      close_start_r  <= 1'b0;
      stall_r        <= 1'b0;
      split_r        <= 1'b0;
      half_swap_r    <= 1'b0;
      source_r       <= 1'b0;
      mode_change_r  <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      kind_r         <= kind_nxt;
      reset_cnt_r    <= reset_cnt_nxt;
      wait_cnt_r     <= wait_cnt_nxt;
      drain_cnt_r    <= drain_cnt_nxt;
      running_r      <= running_nxt;
      fault_count_r  <= fault_count_nxt;
      clean_count_r  <= clean_count_nxt;
      skew_r         <= skew_nxt;
      close_cause_r  <= close_cause_nxt;
      drain_ok_r     <= drain_ok_nxt;
      replay_ok_r    <= replay_ok_nxt;
      replay_busy_r  <= replay_busy_nxt;
      rest_busy_r    <= rest_busy_nxt;
      cap_open_r     <= cap_open_nxt;
      cap_retry_r    <= cap_retry_nxt;
      exit_resync_r  <= exit_resync_nxt;
      holdoff_r      <= holdoff_nxt;
      fence_open_r   <= fence_open_nxt;
      timeout_r      <= timeout_nxt;
      failstop_req_r <= failstop_req_nxt;
      close_start_r  <= close_start_nxt;
      stall_r        <= stall_nxt;
      split_r        <= split_nxt;
      half_swap_r    <= half_swap_nxt;
      source_r       <= source_nxt;
      mode_change_r  <= mode_change_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_req_r    <= 1'b1;
      resume_r      <= 1'b0;
      core_rst_n_r  <= 1'b0;
      save_req_r    <= 1'b0;
      quiesce_r     <= 1'b0;
      test_start_r  <= 1'b0;
      test_active_r <= 1'b0;
      reopen_r      <= 1'b0;
      cap_start_r   <= 1'b0;
      commit_r      <= 1'b0;
      abort_r       <= 1'b0;
      rest_start_r  <= 1'b0;
      discard_r     <= 1'b0;
      drain_r       <= 1'b0;
      replay_r      <= 1'b0;
    end else begin
      halt_req_r    <= halt_req_nxt;
      resume_r      <= resume_nxt;
      core_rst_n_r  <= core_rst_n_nxt;
      save_req_r    <= save_req_nxt;
      quiesce_r     <= quiesce_nxt;
      test_start_r  <= test_start_nxt;
      test_active_r <= test_active_nxt;
      reopen_r      <= reopen_nxt;
      cap_start_r   <= cap_start_nxt;
      commit_r      <= commit_nxt;
      abort_r       <= abort_nxt;
      rest_start_r  <= rest_start_nxt;
      discard_r     <= discard_nxt;
      drain_r       <= drain_nxt;
      replay_r      <= replay_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Statistics
  // --------------------------------------------------------------------------
  hwd_rsq_seq_stats #(
      .STAT_W(STAT_W)
  ) u_stats (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_commit        (commit_r),
      .i_close_start   (close_start_r),
      .i_close_cause   (close_cause_r),
      .i_stall         (stall_r),
      .i_test_start    (test_start_r),
      .i_recovery      (discard_r),
      .o_epoch_count   (o_epoch_count),
      .o_stall_cycles  (o_stall_cycles),
      .o_close_count   (o_close_count),
      .o_selftest_count(o_selftest_count),
      .o_recovery_count(o_recovery_count)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_halt_req      = halt_req_r;
  assign o_resume        = resume_r;
  assign o_core_rst_n    = core_rst_n_r;
  assign o_save_req      = save_req_r;
  assign o_quiesce       = quiesce_r;
  assign o_irq_holdoff   = holdoff_r;
  assign o_skew          = skew_r;
  assign o_test_start    = test_start_r;
  assign o_test_active   = test_active_r;
  assign o_reopen        = reopen_r;
  assign o_cap_start     = cap_start_r;
  assign o_commit        = commit_r;
  assign o_abort         = abort_r;
  assign o_rest_start    = rest_start_r;
  assign o_discard       = discard_r;
  assign o_drain         = drain_r;
  assign o_replay        = replay_r;
  assign o_split         = split_r;
  assign o_half_swap     = half_swap_r;
  assign o_save_src      = source_r;
  assign o_drain_timeout = timeout_r;
  assign o_failstop_req  = failstop_req_r;
  assign o_fault_count   = fault_count_r;
  assign o_state         = state_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_commit_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> $past(i_cap_done));

  a_commit_not_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> !o_abort);

  a_resume_fence_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resume |-> fence_open_r);

  a_resume_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resume |=> !o_resume);

  a_commit_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |=> !o_commit);

  a_reset_with_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_core_rst_n |-> o_halt_req);

  logic [RESET_CNT_W-1:0] hold_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_core_rst_n) begin
      hold_cycles_r <= '0;
    end else if (hold_cycles_r != '1) begin
      hold_cycles_r <= hold_cycles_r + 1'b1;
    end
  end

  // verilog_format: off
  a_reset_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(o_core_rst_n) |-> $past(hold_cycles_r) >= RESET_CNT_W'(RESET_CYCLES));

  a_skew_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$stable(o_skew) |-> !o_core_rst_n && $past(!o_core_rst_n, MAX_SKEW + 1));
  // verilog_format: on

  a_test_quiesced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_test_start |-> o_quiesce);

  a_save_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_save_req |-> o_halt_req);

  a_drain_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain |-> !o_core_rst_n);

  a_failstop_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_FAILSTOP |=> state_r == ST_FAILSTOP && !o_core_rst_n && !o_resume && !o_reopen);

  // verilog_format: off
  a_fault_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$stable(o_fault_count) && o_fault_count >= i_fault_limit |-> o_failstop_req);
  // verilog_format: on

  a_ni_allow_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ni_allow |-> !o_halt_req && !o_quiesce);

  // verilog_format: off
  a_split_from_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(o_split) |-> o_resume && $past(o_halt_req && o_quiesce && i_halted && i_idle));

  a_lock_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $fell(o_split) |-> !o_core_rst_n && $past(!o_core_rst_n, MAX_SKEW + 1));

  a_swap_with_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$stable(o_half_swap) |-> !$stable(o_split));

  a_split_no_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_split && o_core_rst_n |-> !o_test_start && !o_discard && !o_ni_allow && !o_rest_start);

  a_split_recover_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_change_r && i_recover_req |=> state_r == ST_FAILSTOP);

  a_entry_capture_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_split && o_save_req |-> i_idle && $stable(o_save_src));

  a_entry_source_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_split && o_save_req |-> !(o_save_src ? o_retired[1] : o_retired[0]));

  a_holdoff_from_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && enter_flush |=> o_irq_holdoff);

  a_holdoff_ends_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_RUN && !i_slot_wait && !enter_flush |=> !o_irq_holdoff);

  a_holdoff_kept_for_repeat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq_holdoff && i_slot_wait && !(commit_nxt && kind_r == SEQ_EXIT) |=> o_irq_holdoff);
  // verilog_format: on
`endif

endmodule
