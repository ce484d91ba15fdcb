// ============================================================================
// hwd_rsq_seq_trig.sv  Epoch close and self-test triggers
// ============================================================================

module hwd_rsq_seq_trig
  import hwd_pkg::*;
#(
    parameter int TIMER_W  = 32,
    parameter int PERIOD_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [ TIMER_W-1:0] i_epoch_timer,
    input logic [PERIOD_W-1:0] i_selftest_period,

    // Close triggers and requests
    input logic i_sw_close,
    input logic i_cbuf_hw,
    input logic i_undo_hw,
    input logic i_ni_pending,
    input logic i_release_idle,
    input logic i_selftest_req,

    // Sequencer
    input rsq_state_e i_state,
    input rsq_state_e i_state_nxt,
    input logic       i_running,
    input logic       i_resume_nxt,
    input logic       i_test_start_nxt,
    input logic       i_close_start_nxt,
    input logic       i_commit_nxt,
    input logic       i_mode_change_nxt,
    input logic       i_enter_flush,
    input logic       i_enter_failstop,

    // To the sequencer
    output logic         o_close_due,
    output close_cause_e o_cause,
    output logic         o_test_due,
    output logic         o_ni_armed,
    output logic         o_ni_allow
);

  // --------------------------------------------------------------------------
  // Timing
  // --------------------------------------------------------------------------
  // The channel drops its pending flag the cycle after the allow, so the
  // non-idempotent trigger is masked for that long.
  localparam int unsigned NI_MASK_CYCLES = 2;
  localparam int NI_MASK_W = 2;

  // The high-water flags fall only a few cycles after the commit that empties
  // the undo log and releases the buffer, so they are ignored that long after
  // a resume. A buffer close also waits for the previous release to drain,
  // because a close cannot free what is already released.
  localparam int unsigned HW_MASK_CYCLES = 4;
  localparam int HW_MASK_W = 3;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic [TIMER_W-1:0] timer_r, timer_nxt;
  logic timer_due_r, timer_due_nxt;
  logic [PERIOD_W-1:0] period_r, period_nxt;
  logic [NI_MASK_W-1:0] ni_mask_r, ni_mask_nxt;
  logic [HW_MASK_W-1:0] hw_mask_r, hw_mask_nxt;
  logic sw_pending_r, sw_pending_nxt;
  logic test_pending_r, test_pending_nxt;
  logic ni_arm_r, ni_arm_nxt;
  logic ni_allow_r, ni_allow_nxt;

  // --------------------------------------------------------------------------
  // Triggers
  // --------------------------------------------------------------------------
  logic timer_due;
  logic period_due;
  logic ni_due;
  logic cbuf_due;
  logic undo_due;

  assign timer_due = timer_due_r || (timer_r[TIMER_W-1:1] == '0);
  assign period_due = (period_r[PERIOD_W-1:1] == '0);
  assign ni_due = i_ni_pending && !ni_arm_r && (ni_mask_r == '0);
  assign cbuf_due = i_cbuf_hw && i_release_idle && (hw_mask_r == '0);
  assign undo_due = i_undo_hw && (hw_mask_r == '0);
  assign o_close_due = ni_due || cbuf_due || undo_due || sw_pending_r || timer_due;
  assign o_test_due = period_due || test_pending_r;

  // One cause per close, so the per-cause counts add up to the closes
  always_comb begin
    if (ni_due) begin
      o_cause = CLOSE_NI;
    end else if (cbuf_due) begin
      o_cause = CLOSE_CBUF;
    end else if (undo_due) begin
      o_cause = CLOSE_UNDO;
    end else if (sw_pending_r) begin
      o_cause = CLOSE_SW;
    end else begin
      o_cause = CLOSE_TIMER;
    end
  end

  // --------------------------------------------------------------------------
  // Counters and flags
  // --------------------------------------------------------------------------
  always_comb begin
    // Epoch timer, reloaded as the cores resume. The expiry is latched so
    // that the count needs no saturation, which keeps the enable off the
    // carry chain.
    if (i_resume_nxt) begin
      timer_nxt = i_epoch_timer;
      timer_due_nxt = 1'b0;
    end else begin
      timer_nxt = i_running ? timer_r - 1'b1 : timer_r;
      timer_due_nxt = timer_due;
    end

    // Self-test period, reloaded by every self-test
    if (i_test_start_nxt) begin
      period_nxt = i_selftest_period;
    end else if ((i_state == ST_RUN) && (period_r != '0)) begin
      period_nxt = period_r - 1'b1;
    end else begin
      period_nxt = period_r;
    end

    // Software requests wait for the next close or self-test. A close
    // request is dropped during a mode change, which has no epochs.
    sw_pending_nxt   = ((sw_pending_r && !i_close_start_nxt) || i_sw_close) && !i_mode_change_nxt;
    test_pending_nxt = (test_pending_r && !i_test_start_nxt) || i_selftest_req;

    // High-water triggers masked after a resume
    if (i_resume_nxt) begin
      hw_mask_nxt = HW_MASK_W'(HW_MASK_CYCLES);
    end else begin
      hw_mask_nxt = (hw_mask_r != '0) ? hw_mask_r - 1'b1 : hw_mask_r;
    end

    // Held non-idempotent access, allowed once the old epoch has drained
    ni_allow_nxt = 1'b0;
    ni_arm_nxt   = ni_arm_r;
    ni_mask_nxt  = (ni_mask_r != '0) ? ni_mask_r - 1'b1 : ni_mask_r;
    if (i_enter_flush || i_enter_failstop) begin
      ni_arm_nxt = 1'b0;
    end else if (i_commit_nxt) begin
      ni_arm_nxt = i_ni_pending;
    end else if ((i_state == ST_RUN) && (i_state_nxt == ST_RUN) && ni_arm_r && i_release_idle) begin
      ni_allow_nxt = 1'b1;
      ni_arm_nxt   = 1'b0;
      ni_mask_nxt  = NI_MASK_W'(NI_MASK_CYCLES);
    end
  end

  // --------------------------------------------------------------------------
  // State registers
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r        <= '0;
      timer_due_r    <= 1'b0;
      period_r       <= '0;
      ni_mask_r      <= '0;
      hw_mask_r      <= '0;
      sw_pending_r   <= 1'b0;
      test_pending_r <= 1'b0;
      ni_arm_r       <= 1'b0;
      ni_allow_r     <= 1'b0;
    end else begin
      timer_r        <= timer_nxt;
      timer_due_r    <= timer_due_nxt;
      period_r       <= period_nxt;
      ni_mask_r      <= ni_mask_nxt;
      hw_mask_r      <= hw_mask_nxt;
      sw_pending_r   <= sw_pending_nxt;
      test_pending_r <= test_pending_nxt;
      ni_arm_r       <= ni_arm_nxt;
      ni_allow_r     <= ni_allow_nxt;
    end
  end

  assign o_ni_armed = ni_arm_r;
  assign o_ni_allow = ni_allow_r;

endmodule
