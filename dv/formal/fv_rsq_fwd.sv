// ============================================================================
// fv_rsq_fwd.sv  Forward recovery bound of one sequencer copy, 3 cores
// ============================================================================

module fv_rsq_fwd
  import hwd_pkg::*;
#(
    // Cycles within which the neighbours answer
    parameter int HALT_MAX  = 4,
    parameter int QUIET_MAX = 4,
    parameter int CAP_MAX   = 261,
    parameter int REST_MAX  = 261,
    parameter int TEST_MAX  = 38,
    parameter int AGE_W     = 10
) (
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
    input logic                 i_idle
);

  localparam int FAULT_W = 3;

  // ==========================================================================
  // Sequencer copy
  // ==========================================================================
  // The copies are proved equal in rsq_tmr.sby, so one copy stands for both.
  logic       halt_req;
  logic       resume;
  logic       quiesce;
  logic       test_start;
  logic       cap_start;
  logic       commit;
  logic       cap_abort;
  logic       rest_start;
  logic       discard;
  logic [3:0] state;
  logic       resync_due;

  hwd_rsq_seq #(
      .TIMER_W (8),
      .PERIOD_W(8),
      .FAULT_W (FAULT_W),
      .CLEAR_W (8),
      .STAT_W  (8),
      .CORES   (MAX_CORES)
  ) u_seq (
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
      .i_minor          (i_minor),
      .i_selftest_req   (i_selftest_req),
      .i_split_req      (1'b0),
      .i_split_src      (1'b0),
      .i_idle           (i_idle),
      .o_halt_req       (halt_req),
      .o_resume         (resume),
      .o_core_rst_n     (),
      .o_save_req       (),
      .o_quiesce        (quiesce),
      .o_irq_holdoff    (),
      .o_ni_allow       (),
      .o_skew           (),
      .o_test_start     (test_start),
      .o_test_active    (),
      .o_reopen         (),
      .o_cap_start      (cap_start),
      .o_commit         (commit),
      .o_abort          (cap_abort),
      .o_rest_start     (rest_start),
      .o_discard        (discard),
      .o_drain          (),
      .o_replay         (),
      .o_split          (),
      .o_half_swap      (),
      .o_save_src       (),
      .o_drain_timeout  (),
      .o_failstop_req   (),
      .o_fault_count    (),
      .o_epoch_count    (),
      .o_stall_cycles   (),
      .o_close_count    (),
      .o_selftest_count (),
      .o_recovery_count (),
      .o_state          (state),
      .o_mask           (),
      .o_retired        (),
      .o_fwd_count      (),
      .o_resync_count   (),
      .o_minor_raise    (),
      .o_skip           (),
      .o_clean          (),
      .o_resync_due     (resync_due),
      .o_resync_second  ()
  );

  // ==========================================================================
  // Neighbour models
  // ==========================================================================
  // Each level wait counts the cycles that its request has been held, and
  // each pulse wait the cycles since its start pulse.
  logic [AGE_W-1:0] halt_age_r;
  logic [AGE_W-1:0] quiet_age_r;
  logic             cap_wait_r;
  logic [AGE_W-1:0] cap_age_r;
  logic             rest_wait_r;
  logic [AGE_W-1:0] rest_age_r;
  logic             test_wait_r;
  logic [AGE_W-1:0] test_age_r;

  function automatic logic [AGE_W-1:0] age_step(logic [AGE_W-1:0] age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_age_r  <= '0;
      quiet_age_r <= '0;
      cap_wait_r  <= 1'b0;
      cap_age_r   <= '0;
      rest_wait_r <= 1'b0;
      rest_age_r  <= '0;
      test_wait_r <= 1'b0;
      test_age_r  <= '0;
    end else begin
      halt_age_r  <= halt_req ? age_step(halt_age_r) : '0;
      quiet_age_r <= quiesce ? age_step(quiet_age_r) : '0;

      if (cap_start) begin
        cap_wait_r <= 1'b1;
        cap_age_r  <= AGE_W'(1);
      end else if (i_cap_done || cap_abort || discard) begin
        cap_wait_r <= 1'b0;
      end else if (cap_wait_r) begin
        cap_age_r <= age_step(cap_age_r);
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

  // Lock mode with static configuration
  logic run_r;

  always_ff @(posedge i_clk) begin
    run_r <= i_rst_n;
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
      assume (!i_cap_done || cap_wait_r);
      assume (!i_rest_done || rest_wait_r);
      assume (!i_test_done || test_wait_r);
      assume (!(halt_age_r >= AGE_W'(HALT_MAX)) || i_halted);
      assume (!(quiet_age_r >= AGE_W'(QUIET_MAX)) || i_quiet);
      assume (!(cap_wait_r && cap_age_r >= AGE_W'(CAP_MAX)) || i_cap_done);
      assume (!(rest_wait_r && rest_age_r >= AGE_W'(REST_MAX)) || i_rest_done);
      assume (!(test_wait_r && test_age_r >= AGE_W'(TEST_MAX)) || i_test_done);
    end
  end

  // ==========================================================================
  // Forward recovery window
  // ==========================================================================
  // The window opens when the sequencer takes a minority and closes with the
  // resume pulse. A rollback, fail-stop or failed self-test inside it voids
  // the bound, because the recovery of section 5.7 takes over.
  localparam logic [3:0] ST_FLUSH = 4'd1;
  localparam logic [3:0] ST_TEST_FAIL = 4'd11;
  localparam logic [3:0] ST_FAILSTOP = 4'd12;

  logic             resync_due_r;
  logic             opens;
  logic             window_r;
  logic [AGE_W-1:0] window_age_r;
  logic             disturbed_r;
  logic             disturb;

  assign opens   = resync_due && !resync_due_r && !window_r;
  assign disturb = (state == ST_FLUSH) || (state == ST_TEST_FAIL) || (state == ST_FAILSTOP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resync_due_r <= 1'b0;
      window_r     <= 1'b0;
      window_age_r <= '0;
      disturbed_r  <= 1'b0;
    end else begin
      resync_due_r <= resync_due;
      if (opens) begin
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
  end

  // ==========================================================================
  // Bound
  // ==========================================================================
  // Last cycle in each state, counted by the sequencer's own wait_cnt_r from
  // 0. The settle counts are those of hwd_rsq_seq.
  localparam int HALT_SETTLE = 2 * (MAX_SKEW + CMP_LAT) + 4;
  localparam int RESET_CYCLES = 16;
  localparam int QUIET_SETTLE = 2;

  localparam int LAST_HALT = (HALT_SETTLE > HALT_MAX) ? HALT_SETTLE : HALT_MAX;
  localparam int LAST_QUIET = (QUIET_SETTLE > QUIET_MAX) ? QUIET_SETTLE : QUIET_MAX;
  localparam int LAST_TEST = TEST_MAX;
  localparam int LAST_CAP = CAP_MAX;
  localparam int LAST_REST = REST_MAX;
  localparam int LAST_REOPEN = 1;
  localparam int LAST_RESET = RESET_CYCLES;

  // Cycles still to come after the last cycle of each step, up to the cycle
  // of the resume pulse. Steps of the second half end in 2, those of the
  // first half or of the close that serves as it in 1, and those of a
  // self-test that was running when the minority came in S.
  localparam int AFTER_REOPEN2 = 1;
  localparam int AFTER_TEST2 = AFTER_REOPEN2 + LAST_REOPEN + 1;
  localparam int AFTER_QUIET2 = AFTER_TEST2 + LAST_TEST + 1;
  localparam int AFTER_REST = AFTER_QUIET2 + LAST_QUIET + 1;
  localparam int AFTER_HALT2 = AFTER_REST + LAST_REST + 1;
  localparam int AFTER_RESET = AFTER_HALT2 + LAST_HALT + 1;
  localparam int AFTER_COMMIT = AFTER_RESET + LAST_RESET + 1;
  localparam int AFTER_CAP = AFTER_COMMIT + 1;
  localparam int AFTER_REOPEN1 = AFTER_CAP + LAST_CAP + 1;
  localparam int AFTER_TEST1 = AFTER_REOPEN1 + LAST_REOPEN + 1;
  localparam int AFTER_QUIET1 = AFTER_TEST1 + LAST_TEST + 1;
  localparam int AFTER_HALT1 = AFTER_QUIET1 + LAST_QUIET + 1;
  localparam int AFTER_RUN = AFTER_HALT1 + LAST_HALT + 1;
  localparam int AFTER_RESUME = AFTER_RUN + 1;
  localparam int AFTER_REOPENS = AFTER_RUN + 1;
  localparam int AFTER_TESTS = AFTER_REOPENS + LAST_REOPEN + 1;
  localparam int AFTER_QUIETS = AFTER_TESTS + LAST_TEST + 1;

  // The longest window starts one cycle into the quiesce step of a
  // self-test, which gives 179 cycles with the default bounds
  localparam int FWD_MAX = AFTER_QUIETS + LAST_QUIET;

  localparam logic [3:0] ST_HALT = 4'd2;
  localparam logic [3:0] ST_RESTORE = 4'd3;
  localparam logic [3:0] ST_QUIESCE = 4'd4;
  localparam logic [3:0] ST_TEST = 4'd5;
  localparam logic [3:0] ST_REOPEN = 4'd6;
  localparam logic [3:0] ST_CAPTURE = 4'd7;
  localparam logic [3:0] ST_COMMIT = 4'd8;
  localparam logic [3:0] ST_RESUME = 4'd9;
  localparam logic [3:0] ST_RUN = 4'd10;
  localparam logic [3:0] ST_RESET = 4'd0;
  localparam int BEYOND = 1000;

  logic [4:0] wait_cnt;
  logic [2:0] kind;
  logic       second;
  logic       first;
  logic       half2;
  logic       selftest;

  assign wait_cnt = u_seq.wait_cnt_r;
  assign kind     = u_seq.kind_r;
  assign second   = u_seq.g_cores.u_core.second_r;
  assign first    = (kind == 3'd1) || (kind == 3'd6 && !second);
  assign half2    = (kind == 3'd6) && second;
  assign selftest = (kind == 3'd2);

  // The capture, the restore and the self-test outlast wait_cnt_r, which
  // stops at 31, so their cycles are counted by the neighbour model's waits
  int position;
  int cap_position;
  int rest_position;
  int test_position;

  assign position      = int'(wait_cnt);
  assign cap_position  = cap_start ? 0 : int'(cap_age_r);
  assign rest_position = rest_start ? 0 : int'(rest_age_r);
  assign test_position = (wait_cnt == '0) ? 0 : int'(test_age_r);

  function automatic int step_left(int after, int last, int cycle);
    return (cycle > last) ? BEYOND : after + last - cycle;
  endfunction

  // Most cycles from now to the resume pulse
  int remain;

  always_comb begin
    remain = BEYOND;
    case (state)
      ST_RUN:     remain = AFTER_RUN;
      ST_RESUME:  remain = (kind == 3'd6) ? 0 : (kind == 3'd1) ? AFTER_RESUME : BEYOND;
      ST_HALT:    remain = first ? step_left(AFTER_HALT1, LAST_HALT, position) :
                           half2 ? step_left(AFTER_HALT2, LAST_HALT, position) : BEYOND;
      ST_QUIESCE: remain = selftest ? step_left(AFTER_QUIETS, LAST_QUIET, position) :
                           first ? step_left(AFTER_QUIET1, LAST_QUIET, position) :
                           half2 ? step_left(AFTER_QUIET2, LAST_QUIET, position) : BEYOND;
      ST_TEST:    remain = selftest ? step_left(AFTER_TESTS, LAST_TEST, test_position) :
                           first ? step_left(AFTER_TEST1, LAST_TEST, test_position) :
                           half2 ? step_left(AFTER_TEST2, LAST_TEST, test_position) : BEYOND;
      ST_REOPEN:  remain = selftest ? step_left(AFTER_REOPENS, LAST_REOPEN, position) :
                           first ? step_left(AFTER_REOPEN1, LAST_REOPEN, position) :
                           half2 ? step_left(AFTER_REOPEN2, LAST_REOPEN, position) : BEYOND;
      ST_CAPTURE: remain = first ? step_left(AFTER_CAP, LAST_CAP, cap_position) : BEYOND;
      ST_COMMIT:  remain = first ? AFTER_COMMIT : BEYOND;
      ST_RESET:   remain = half2 ? step_left(AFTER_RESET, LAST_RESET, position) : BEYOND;
      ST_RESTORE: remain = half2 ? step_left(AFTER_REST, LAST_REST, rest_position) : BEYOND;
      default:    remain = BEYOND;
    endcase
  end

  // ==========================================================================
  // Invariants that make the proof inductive
  // ==========================================================================
  logic counted;

  assign counted = window_r && !disturbed_r && !disturb;

  h_codes :
  assert property (@(posedge i_clk)
      !i_rst_n || (state != 4'd15 && state != 4'd13 && state != 4'd14 && kind <= 3'd6 &&
                   kind != 3'd4 && kind != 3'd5 && !u_seq.mode_change_r &&
                   !u_seq.exit_resync_r && !u_seq.cap_retry_r));

  // Steps that each sequence passes through
  logic in_half1;
  logic in_half2;
  logic in_selftest;

  assign in_half1 = state inside {ST_HALT, ST_QUIESCE, ST_TEST, ST_REOPEN, ST_CAPTURE, ST_COMMIT,
                                  ST_RESUME, ST_RUN, ST_TEST_FAIL};
  assign in_half2 = state inside {ST_RESET, ST_HALT, ST_RESTORE, ST_QUIESCE, ST_TEST, ST_REOPEN,
                                  ST_TEST_FAIL};
  assign in_selftest = state inside {ST_QUIESCE, ST_TEST, ST_REOPEN, ST_RUN, ST_TEST_FAIL};

  h_steps :
  assert property (@(posedge i_clk)
      !i_rst_n || ((!second || (kind == 3'd6 && in_half2)) &&
                   (!(kind == 3'd6 && !second) || in_half1) &&
                   (kind != 3'd1 || in_half1) && (kind != 3'd2 || in_selftest)));

  // Each wait of the neighbour model started with its step
  h_halt_age :
  assert property (@(posedge i_clk)
      !i_rst_n || state != ST_HALT || (halt_age_r >= AGE_W'(wait_cnt)));

  h_quiet_age :
  assert property (@(posedge i_clk)
      !i_rst_n || state != ST_QUIESCE || (quiet_age_r >= AGE_W'(wait_cnt)));

  h_test_age :
  assert property (@(posedge i_clk)
      !i_rst_n || state != ST_TEST || wait_cnt == '0 ||
      (test_wait_r && (wait_cnt == '1 ? test_age_r >= AGE_W'(wait_cnt) :
                       test_age_r == AGE_W'(wait_cnt))));

  h_cap_age :
  assert property (@(posedge i_clk)
      !i_rst_n || state != ST_CAPTURE ||
      ((wait_cnt == '0) == cap_start && (cap_start || cap_wait_r)));

  h_rest_age :
  assert property (@(posedge i_clk)
      !i_rst_n || state != ST_RESTORE ||
      ((wait_cnt == '0) == rest_start && (rest_start || rest_wait_r)));

  h_reset_count :
  assert property (@(posedge i_clk)
      !i_rst_n || state != ST_RESET || (u_seq.reset_cnt_r == wait_cnt));

  // The minority is pending until the first half starts or ends
  h_pending :
  assert property (@(posedge i_clk)
      !i_rst_n || !counted || (state != ST_RUN && kind == 3'd6) || resync_due);

  h_remain :
  assert property (@(posedge i_clk)
      !i_rst_n || !counted || (int'(window_age_r) + remain <= FWD_MAX));

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  p_fwd_bound :
  assert property (@(posedge i_clk)
      !i_rst_n || !window_r || disturbed_r || (window_age_r <= AGE_W'(FWD_MAX)));

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================
`ifndef FORMAL
  default clocking @(posedge i_clk);
  endclocking

  a_fwd_bound :
  assert property (disable iff (!i_rst_n) opens |-> ##[1:FWD_MAX] (resume || disturbed_r || disturb));
`endif

endmodule
