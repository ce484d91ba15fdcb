// ============================================================================
// hwd_rsq_seq_step.sv  Next state and step pulses of one sequencer copy
// ============================================================================

module hwd_rsq_seq_step
  import hwd_pkg::*;
(
    // Clock and reset of the assertions
    input logic i_clk,
    input logic i_rst_n,

    // Sequencer registers
    input rsq_state_e   i_state,
    input rsq_seq_e     i_kind,
    input close_cause_e i_close_cause,
    input logic         i_failstop_req,
    input logic         i_source,
    input logic         i_mode_change,
    input logic         i_cap_open,
    input logic         i_rest_busy,
    input logic         i_replay_busy,
    input logic         i_drain_ok,
    input logic         i_replay_ok,
    input logic         i_cap_retry,
    input logic         i_exit_resync,

    // Waits
    input logic i_reset_held,
    input logic i_halt_settled,
    input logic i_quiet_settled,
    input logic i_reopen_done,
    input logic i_release_settled,

    // Triggers
    input logic         i_close_due,
    input close_cause_e i_cause,
    input logic         i_test_due,
    input logic         i_limit_hit,
    input logic         i_resync_due,
    input logic         i_resync_second,

    // Unit status
    input logic i_halted,
    input logic i_idle,
    input logic i_quiet,
    input logic i_cap_done,
    input logic i_cap_fail,
    input logic i_rest_done,
    input logic i_release_idle,
    input logic i_test_done,
    input logic i_test_pass,
    input logic i_split_req,
    input logic i_split_src,
    input logic i_recover_req,
    input logic i_failstop,
    input logic i_ckpt_stop,

    // Next register values
    output rsq_state_e   o_state_nxt,
    output rsq_seq_e     o_kind_nxt,
    output close_cause_e o_close_cause_nxt,
    output logic         o_close_start_nxt,
    output logic         o_failstop_req_nxt,
    output logic         o_source_nxt,
    output logic         o_cap_retry_nxt,
    output logic         o_exit_resync_nxt,

    // Steps
    output logic o_enter_flush,
    output logic o_enter_failstop,
    output logic o_limit_stop,
    output logic o_enter_hold,
    output logic o_enter_split,
    output logic o_test_start_nxt,
    output logic o_reopen_nxt,
    output logic o_cap_start_nxt,
    output logic o_commit_nxt,
    output logic o_abort_nxt,
    output logic o_rest_start_nxt,
    output logic o_discard_nxt,
    output logic o_replay_nxt,
    output logic o_resume_nxt,
    output logic o_resync_start,
    output logic o_enter_second,
    output logic o_mask_clear
);

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  rsq_state_e   state_nxt;
  rsq_seq_e     kind_nxt;
  close_cause_e close_cause_nxt;
  logic         close_start_nxt;
  logic         failstop_req_nxt;
  logic         source_nxt;
  logic         enter_flush;
  logic         enter_failstop;
  logic         limit_stop;
  logic         enter_hold;
  logic         enter_split;
  logic         test_start_nxt;
  logic         reopen_nxt;
  logic         cap_start_nxt;
  logic         commit_nxt;
  logic         abort_nxt;
  logic         rest_start_nxt;
  logic         discard_nxt;
  logic         replay_nxt;
  logic         resume_nxt;
  logic         resync_start;
  logic         enter_second;
  logic         mask_clear;
  logic         close_first;
  logic         cap_retry_nxt;
  logic         exit_resync_nxt;
  logic         cap_recover;
  logic         recover_req;

  // First half of a forward recovery runs as an epoch close
  assign close_first = (i_kind == SEQ_CLOSE) || (i_kind == SEQ_EXIT) ||
      ((i_kind == SEQ_RESYNC) && !i_resync_second);

  // A failed capture in a close is taken as a capture cut short by a
  // mismatch, so it rolls back through the recovery below.
  assign cap_recover = (i_state == ST_CAPTURE) && i_cap_fail && (i_kind != SEQ_ENTER);
  assign recover_req = i_recover_req || cap_recover;

  always_comb begin
    state_nxt = i_state;
    kind_nxt = i_kind;
    close_cause_nxt = i_close_cause;
    close_start_nxt = 1'b0;
    failstop_req_nxt = i_failstop_req;
    source_nxt = i_source;
    cap_retry_nxt = i_cap_retry;
    exit_resync_nxt = i_exit_resync;
    enter_flush = 1'b0;
    enter_failstop = 1'b0;
    limit_stop = 1'b0;
    enter_hold = 1'b0;
    enter_split = 1'b0;

    test_start_nxt = 1'b0;
    reopen_nxt = 1'b0;
    cap_start_nxt = 1'b0;
    commit_nxt = 1'b0;
    abort_nxt = 1'b0;
    rest_start_nxt = 1'b0;
    discard_nxt = 1'b0;
    replay_nxt = 1'b0;
    resume_nxt = 1'b0;
    resync_start = 1'b0;
    enter_second = 1'b0;
    mask_clear = 1'b0;

    case (i_state)
      // Cores held in reset after block reset
      ST_RESET: begin
        if (i_reset_held) begin
          state_nxt = ST_HALT;
        end
      end

      // Discard, drain and replay with the cores in reset
      ST_FLUSH: begin
        if (i_drain_ok && i_replay_ok && i_reset_held) begin
          state_nxt = ST_HALT;
        end
      end

      ST_HALT: begin
        if (i_halted && i_halt_settled) begin
          if (close_first) begin
            state_nxt = ST_QUIESCE;
          end else if (i_kind == SEQ_ENTER) begin
            if (i_idle) begin
              state_nxt = ST_CAPTURE;
              cap_start_nxt = 1'b1;
            end
          end else begin
            state_nxt = ST_RESTORE;
            rest_start_nxt = 1'b1;
          end
        end
      end

      ST_RESTORE: begin
        if (i_rest_done) begin
          state_nxt = ST_QUIESCE;
        end
      end

      ST_QUIESCE: begin
        if (i_quiet && i_quiet_settled) begin
          state_nxt = ST_TEST;
          test_start_nxt = 1'b1;
        end
      end

      // A failed test leaves everything held for the fault unit to act on
      ST_TEST: begin
        if (i_test_done) begin
          if (i_test_pass) begin
            state_nxt  = ST_REOPEN;
            reopen_nxt = 1'b1;
          end else begin
            state_nxt = ST_TEST_FAIL;
          end
        end
      end

      ST_REOPEN: begin
        if (i_reopen_done) begin
          unique case (i_kind)
            SEQ_CLOSE, SEQ_EXIT: begin
              state_nxt = ST_CAPTURE;
              cap_start_nxt = 1'b1;
            end
            SEQ_SELFTEST: begin
              state_nxt = ST_RUN;
            end
            SEQ_START, SEQ_RECOVER, SEQ_ENTER: begin
              state_nxt  = ST_RESUME;
              resume_nxt = 1'b1;
            end
            SEQ_RESYNC: begin
              if (i_resync_second && i_exit_resync) begin
                state_nxt       = ST_RELEASE;
                kind_nxt        = SEQ_EXIT;
                mask_clear      = 1'b1;
                exit_resync_nxt = 1'b0;
              end else if (i_resync_second) begin
                state_nxt  = ST_RESUME;
                resume_nxt = 1'b1;
                mask_clear = 1'b1;
              end else begin
                state_nxt = ST_CAPTURE;
                cap_start_nxt = 1'b1;
              end
            end
          endcase
        end
      end

      // The source core of a lock entry is still halted with its state, so
      // a failed capture is taken again once before the entry stops.
      ST_CAPTURE: begin
        if (i_cap_done) begin
          state_nxt     = ST_COMMIT;
          commit_nxt    = 1'b1;
          cap_retry_nxt = 1'b0;
        end else if (i_cap_fail && (i_kind == SEQ_ENTER)) begin
          if (i_cap_retry) begin
            enter_failstop   = 1'b1;
            failstop_req_nxt = 1'b1;
          end else begin
            state_nxt     = ST_HALT;
            cap_retry_nxt = 1'b1;
          end
        end
      end

      // Lock exit keeps the cores halted, and lock entry restarts them from
      // the checkpoint just committed along the start-up path. A minority
      // taken during a lock exit makes its commit the close of a forward
      // recovery, which goes on to the release with the cores still halted.
      ST_COMMIT: begin
        if ((i_kind == SEQ_EXIT) && i_resync_due) begin
          state_nxt       = ST_RESET;
          kind_nxt        = SEQ_RESYNC;
          enter_hold      = 1'b1;
          enter_second    = 1'b1;
          exit_resync_nxt = 1'b1;
        end else if (i_kind == SEQ_EXIT) begin
          state_nxt = ST_RELEASE;
        end else if (i_kind == SEQ_ENTER) begin
          state_nxt  = ST_RESET;
          kind_nxt   = SEQ_START;
          enter_hold = 1'b1;
        end else if ((i_kind == SEQ_RESYNC) || i_resync_due) begin
          // A minority during a close makes it the first half of the forward
          // recovery, so the new checkpoint is loaded into every core
          state_nxt    = ST_RESET;
          kind_nxt     = SEQ_RESYNC;
          enter_hold   = 1'b1;
          enter_second = 1'b1;
        end else begin
          state_nxt  = ST_RESUME;
          resume_nxt = 1'b1;
        end
      end

      ST_RESUME: begin
        state_nxt = ST_RUN;
      end

      ST_RUN: begin
        if (i_resync_due) begin
          state_nxt    = ST_HALT;
          kind_nxt     = SEQ_RESYNC;
          resync_start = 1'b1;
        end else if (i_split_req) begin
          state_nxt = ST_HALT;
          kind_nxt  = SEQ_EXIT;
        end else if (i_close_due) begin
          state_nxt = ST_HALT;
          kind_nxt = SEQ_CLOSE;
          close_start_nxt = 1'b1;
          close_cause_nxt = i_cause;
        end else if (i_test_due) begin
          state_nxt = ST_QUIESCE;
          kind_nxt  = SEQ_SELFTEST;
        end
      end

      // Released writes drain before port 0 changes hands
      ST_RELEASE: begin
        if (i_release_idle && i_release_settled) begin
          state_nxt   = ST_SPLIT;
          resume_nxt  = 1'b1;
          enter_split = 1'b1;
        end
      end

      ST_SPLIT: begin
        if (!i_split_req) begin
          state_nxt  = ST_HALT;
          kind_nxt   = SEQ_ENTER;
          source_nxt = i_split_src;
        end
      end

      ST_TEST_FAIL: begin
      end

      ST_FAILSTOP: begin
      end

      default: begin
        state_nxt = ST_FAILSTOP;
      end
    endcase

    // Fail-stop and recovery override every step. No checkpoint fits the
    // memory between a split request and the commit of the lock entry, so a
    // recovery there is taken as fail-stop. A request that arrives while the
    // cores are still held in reset by a recovery comes from the same event
    // (one flip can raise both alarms and a TCM decoder error a few cycles
    // apart), so it joins that recovery and is not counted again.
    // A failed restore leaves no state to resume from, so the checkpoint
    // stop wins over every reaction.
    if (i_state != ST_FAILSTOP) begin
      if (i_failstop) begin
        enter_failstop = 1'b1;
      end else if (i_ckpt_stop) begin
        enter_failstop   = 1'b1;
        failstop_req_nxt = 1'b1;
      end else if (recover_req && i_mode_change) begin
        enter_failstop   = 1'b1;
        failstop_req_nxt = 1'b1;
      end else if (recover_req && (i_state == ST_FLUSH)) begin
        enter_flush = 1'b0;
      end else if (recover_req && i_limit_hit) begin
        enter_failstop = 1'b1;
        limit_stop = 1'b1;
        failstop_req_nxt = 1'b1;
      end else if (recover_req) begin
        enter_flush = 1'b1;
      end
    end

    if (enter_failstop || enter_flush) begin
      state_nxt = enter_failstop ? ST_FAILSTOP : ST_FLUSH;
      kind_nxt = SEQ_RECOVER;
      close_start_nxt = 1'b0;
      test_start_nxt = 1'b0;
      reopen_nxt = 1'b0;
      cap_start_nxt = 1'b0;
      commit_nxt = 1'b0;
      rest_start_nxt = 1'b0;
      resume_nxt = 1'b0;
      enter_hold = 1'b0;
      enter_split = 1'b0;
      resync_start = 1'b0;
      enter_second = 1'b0;
      mask_clear = 1'b0;
      cap_retry_nxt = 1'b0;
      exit_resync_nxt = 1'b0;
      abort_nxt = i_cap_open || i_rest_busy;
      discard_nxt = enter_flush;
      replay_nxt = enter_flush && !i_replay_busy;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_state_nxt        = state_nxt;
  assign o_kind_nxt         = kind_nxt;
  assign o_close_cause_nxt  = close_cause_nxt;
  assign o_close_start_nxt  = close_start_nxt;
  assign o_failstop_req_nxt = failstop_req_nxt;
  assign o_source_nxt       = source_nxt;
  assign o_cap_retry_nxt    = cap_retry_nxt;
  assign o_exit_resync_nxt  = exit_resync_nxt;
  assign o_enter_flush      = enter_flush;
  assign o_enter_failstop   = enter_failstop;
  assign o_limit_stop       = limit_stop;
  assign o_enter_hold       = enter_hold;
  assign o_enter_split      = enter_split;
  assign o_test_start_nxt   = test_start_nxt;
  assign o_reopen_nxt       = reopen_nxt;
  assign o_cap_start_nxt    = cap_start_nxt;
  assign o_commit_nxt       = commit_nxt;
  assign o_abort_nxt        = abort_nxt;
  assign o_rest_start_nxt   = rest_start_nxt;
  assign o_discard_nxt      = discard_nxt;
  assign o_replay_nxt       = replay_nxt;
  assign o_resume_nxt       = resume_nxt;
  assign o_resync_start     = resync_start;
  assign o_enter_second     = enter_second;
  assign o_mask_clear       = mask_clear;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_one_exit :
  assert property (disable iff (!i_rst_n) !(enter_flush && enter_failstop));

  a_ckpt_stop :
  assert property (disable iff (!i_rst_n) i_ckpt_stop |-> state_nxt == ST_FAILSTOP);

  a_entry_capture_twice :
  assert property (disable iff (!i_rst_n)
      i_state == ST_CAPTURE && i_kind == SEQ_ENTER && i_cap_fail && i_cap_retry |->
      state_nxt == ST_FAILSTOP);

  a_recovery_alone :
  assert property (disable iff (!i_rst_n) enter_flush || enter_failstop |->
      !(commit_nxt || resume_nxt || reopen_nxt || test_start_nxt || cap_start_nxt));

  a_resync_from_run :
  assert property (disable iff (!i_rst_n) resync_start |-> i_state == ST_RUN);

  a_mask_clear_resumes :
  assert property (disable iff (!i_rst_n) mask_clear |->
      (resume_nxt || state_nxt == ST_RELEASE) && i_kind == SEQ_RESYNC);

  a_failstop_kept :
  assert property (disable iff (!i_rst_n) i_state == ST_FAILSTOP |-> state_nxt == ST_FAILSTOP);
`endif

endmodule
