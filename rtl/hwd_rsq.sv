// ============================================================================
// hwd_rsq.sv  Duplicated recovery and resynchronization sequencer
// ============================================================================

module hwd_rsq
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

    // Minority verdicts, one per comparator copy
    input logic [MAX_CORES-1:0] i_minor[2],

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
    output logic              o_flag_clear,
    output logic              o_ni_allow,
    output logic [SKEW_W-1:0] o_skew,

    // Self-test and fence
    output logic o_test_start,
    output logic o_test_active,
    output logic o_reopen     [2],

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
    output tr_t o_src_rsq,
    output tr_t o_src_drain,
    output tr_t o_failstop_req,

    // Status
    output logic [ FAULT_W-1:0] o_fault_count,
    output logic [  STAT_W-1:0] o_epoch_count,
    output logic [  STAT_W-1:0] o_stall_cycles,
    output logic [  STAT_W-1:0] o_close_count   [NUM_CLOSE_CAUSE],
    output logic [  STAT_W-1:0] o_selftest_count,
    output logic [  STAT_W-1:0] o_recovery_count,
    output logic [ STATE_W-1:0] o_state,

    // Cores
    output logic [MAX_CORES-1:0] o_mask_cmp    [        2],
    output logic [MAX_CORES-1:0] o_mask,
    output logic [MAX_CORES-1:0] o_core_hold,
    output tr_t                  o_src_minor   [MAX_CORES],
    output tr_t                  o_src_retire  [MAX_CORES],
    output logic [  FAULT_W-1:0] o_fwd_count   [MAX_CORES],
    output logic [   STAT_W-1:0] o_resync_count
);

  // ==========================================================================
  // Sequencer copies
  // ==========================================================================

  // Everything one copy drives, compared bit for bit
  typedef struct packed {
    logic                                   halt_req;
    logic                                   resume;
    logic                                   core_rst_n;
    logic                                   save_req;
    logic                                   quiesce;
    logic                                   irq_holdoff;
    logic                                   ni_allow;
    logic [SKEW_W-1:0]                      skew;
    logic                                   test_start;
    logic                                   test_active;
    logic                                   reopen;
    logic                                   cap_start;
    logic                                   commit;
    logic                                   cap_abort;
    logic                                   rest_start;
    logic                                   discard;
    logic                                   drain;
    logic                                   replay;
    logic                                   split;
    logic                                   half_swap;
    logic                                   save_src;
    logic                                   drain_timeout;
    logic                                   failstop_req;
    logic [FAULT_W-1:0]                     fault_count;
    logic [STAT_W-1:0]                      epoch_count;
    logic [STAT_W-1:0]                      stall_cycles;
    logic [NUM_CLOSE_CAUSE-1:0][STAT_W-1:0] close_count;
    logic [STAT_W-1:0]                      selftest_count;
    logic [STAT_W-1:0]                      recovery_count;
    logic [STATE_W-1:0]                     state;
  } seq_out_t;

  localparam int SEQ_OUT_W = $bits(seq_out_t);

  // Core state of one copy, all zero with two cores
  typedef struct packed {
    logic [MAX_CORES-1:0]              mask;
    logic [MAX_CORES-1:0]              retired;
    logic [MAX_CORES-1:0][FAULT_W-1:0] fwd_count;
    logic [STAT_W-1:0]                 resync_count;
    logic [MAX_CORES-1:0]              minor_raise;
    logic [MAX_CORES-1:0]              skip;
    logic [MAX_CORES-1:0][CLEAR_W-1:0] clean;
    logic                              resync_due;
    logic                              resync_second;
  } core_state_t;

  localparam int CORE_STATE_W = $bits(core_state_t);

  core_state_t core          [2];

  seq_out_t    seq           [2];

  // The reset release of each copy is its own net, so that a stuck value
  // forced on one copy's port is what the AND and the compare below read.
  logic        seq_core_rst_n[2];

  hwd_rsq_seq #(
      .TIMER_W (TIMER_W),
      .PERIOD_W(PERIOD_W),
      .FAULT_W (FAULT_W),
      .CLEAR_W (CLEAR_W),
      .STAT_W  (STAT_W),
      .STATE_W (STATE_W),
      .CORES   (CORES)
  ) u_seq0 (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_epoch_timer    (i_epoch_timer),
      .i_selftest_period(i_selftest_period),
      .i_fault_limit    (i_fault_limit),
      .i_clear_epochs   (i_clear_epochs),
      .i_skew_cfg       (i_skew_cfg),
      .i_sw_close       (i_sw_close),
      .i_cbuf_hw        (i_cbuf_hw),
      .i_undo_hw        (i_undo_hw),
      .i_ni_pending     (i_ni_pending),
      .i_halted         (i_halted),
      .i_quiet          (i_quiet),
      .i_cap_done       (i_cap_done),
      .i_cap_fail       (i_cap_fail),
      .i_rest_done      (i_rest_done),
      .i_replay_done    (i_replay_done),
      .i_drained        (i_drained),
      .i_release_idle   (i_release_idle),
      .i_slot_wait      (i_slot_wait),
      .i_test_done      (i_test_done),
      .i_test_pass      (i_test_pass),
      .i_recover_req    (i_recover_req),
      .i_failstop       (i_failstop),
      .i_ckpt_stop      (i_ckpt_stop),
      .i_minor          (i_minor[0]),
      .i_selftest_req   (i_selftest_req),
      .i_split_req      (i_split_req),
      .i_split_src      (i_split_src),
      .i_idle           (i_idle),
      .o_halt_req       (seq[0].halt_req),
      .o_resume         (seq[0].resume),
      .o_core_rst_n     (seq_core_rst_n[0]),
      .o_save_req       (seq[0].save_req),
      .o_quiesce        (seq[0].quiesce),
      .o_irq_holdoff    (seq[0].irq_holdoff),
      .o_ni_allow       (seq[0].ni_allow),
      .o_skew           (seq[0].skew),
      .o_test_start     (seq[0].test_start),
      .o_test_active    (seq[0].test_active),
      .o_reopen         (seq[0].reopen),
      .o_cap_start      (seq[0].cap_start),
      .o_commit         (seq[0].commit),
      .o_abort          (seq[0].cap_abort),
      .o_rest_start     (seq[0].rest_start),
      .o_discard        (seq[0].discard),
      .o_drain          (seq[0].drain),
      .o_replay         (seq[0].replay),
      .o_split          (seq[0].split),
      .o_half_swap      (seq[0].half_swap),
      .o_save_src       (seq[0].save_src),
      .o_drain_timeout  (seq[0].drain_timeout),
      .o_failstop_req   (seq[0].failstop_req),
      .o_fault_count    (seq[0].fault_count),
      .o_epoch_count    (seq[0].epoch_count),
      .o_stall_cycles   (seq[0].stall_cycles),
      .o_close_count    (seq[0].close_count),
      .o_selftest_count (seq[0].selftest_count),
      .o_recovery_count (seq[0].recovery_count),
      .o_state          (seq[0].state),
      .o_mask           (core[0].mask),
      .o_retired        (core[0].retired),
      .o_fwd_count      (core[0].fwd_count),
      .o_resync_count   (core[0].resync_count),
      .o_minor_raise    (core[0].minor_raise),
      .o_skip           (core[0].skip),
      .o_clean          (core[0].clean),
      .o_resync_due     (core[0].resync_due),
      .o_resync_second  (core[0].resync_second)
  );

  hwd_rsq_seq #(
      .TIMER_W (TIMER_W),
      .PERIOD_W(PERIOD_W),
      .FAULT_W (FAULT_W),
      .CLEAR_W (CLEAR_W),
      .STAT_W  (STAT_W),
      .STATE_W (STATE_W),
      .CORES   (CORES)
  ) u_seq1 (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_epoch_timer    (i_epoch_timer),
      .i_selftest_period(i_selftest_period),
      .i_fault_limit    (i_fault_limit),
      .i_clear_epochs   (i_clear_epochs),
      .i_skew_cfg       (i_skew_cfg),
      .i_sw_close       (i_sw_close),
      .i_cbuf_hw        (i_cbuf_hw),
      .i_undo_hw        (i_undo_hw),
      .i_ni_pending     (i_ni_pending),
      .i_halted         (i_halted),
      .i_quiet          (i_quiet),
      .i_cap_done       (i_cap_done),
      .i_cap_fail       (i_cap_fail),
      .i_rest_done      (i_rest_done),
      .i_replay_done    (i_replay_done),
      .i_drained        (i_drained),
      .i_release_idle   (i_release_idle),
      .i_slot_wait      (i_slot_wait),
      .i_test_done      (i_test_done),
      .i_test_pass      (i_test_pass),
      .i_recover_req    (i_recover_req),
      .i_failstop       (i_failstop),
      .i_ckpt_stop      (i_ckpt_stop),
      .i_minor          (i_minor[1]),
      .i_selftest_req   (i_selftest_req),
      .i_split_req      (i_split_req),
      .i_split_src      (i_split_src),
      .i_idle           (i_idle),
      .o_halt_req       (seq[1].halt_req),
      .o_resume         (seq[1].resume),
      .o_core_rst_n     (seq_core_rst_n[1]),
      .o_save_req       (seq[1].save_req),
      .o_quiesce        (seq[1].quiesce),
      .o_irq_holdoff    (seq[1].irq_holdoff),
      .o_ni_allow       (seq[1].ni_allow),
      .o_skew           (seq[1].skew),
      .o_test_start     (seq[1].test_start),
      .o_test_active    (seq[1].test_active),
      .o_reopen         (seq[1].reopen),
      .o_cap_start      (seq[1].cap_start),
      .o_commit         (seq[1].commit),
      .o_abort          (seq[1].cap_abort),
      .o_rest_start     (seq[1].rest_start),
      .o_discard        (seq[1].discard),
      .o_drain          (seq[1].drain),
      .o_replay         (seq[1].replay),
      .o_split          (seq[1].split),
      .o_half_swap      (seq[1].half_swap),
      .o_save_src       (seq[1].save_src),
      .o_drain_timeout  (seq[1].drain_timeout),
      .o_failstop_req   (seq[1].failstop_req),
      .o_fault_count    (seq[1].fault_count),
      .o_epoch_count    (seq[1].epoch_count),
      .o_stall_cycles   (seq[1].stall_cycles),
      .o_close_count    (seq[1].close_count),
      .o_selftest_count (seq[1].selftest_count),
      .o_recovery_count (seq[1].recovery_count),
      .o_state          (seq[1].state),
      .o_mask           (core[1].mask),
      .o_retired        (core[1].retired),
      .o_fwd_count      (core[1].fwd_count),
      .o_resync_count   (core[1].resync_count),
      .o_minor_raise    (core[1].minor_raise),
      .o_skip           (core[1].skip),
      .o_clean          (core[1].clean),
      .o_resync_due     (core[1].resync_due),
      .o_resync_second  (core[1].resync_second)
  );

  assign seq[0].core_rst_n = seq_core_rst_n[0];
  assign seq[1].core_rst_n = seq_core_rst_n[1];

  // ==========================================================================
  // Copy compare
  // ==========================================================================

  // The difference is folded per chunk into a register and the chunk flags
  // into a second one, so the compare costs two cycles and no long path.
  localparam int CHUNK_W = 32;
  localparam int NUM_CHUNKS = (SEQ_OUT_W + CHUNK_W - 1) / CHUNK_W;
  localparam int PAD_W = NUM_CHUNKS * CHUNK_W;

  logic [     PAD_W-1:0] diff;
  logic [NUM_CHUNKS-1:0] chunk_diff_r;
  logic                  mismatch_r;
  logic                  core_diff;
  logic                  core_mismatch;

  logic                  copies_differ;

  assign diff = PAD_W'(seq[0] ^ seq[1]);
  assign copies_differ = |diff || core_diff;

  // Core state compare, folded the same way
  if (CORES == MAX_CORES) begin : g_core_compare
    localparam int CORE_CHUNKS = (CORE_STATE_W + CHUNK_W - 1) / CHUNK_W;
    localparam int CORE_PAD_W = CORE_CHUNKS * CHUNK_W;

    logic [ CORE_PAD_W-1:0] core_bits;
    logic [CORE_CHUNKS-1:0] core_chunk_r;

    assign core_bits = CORE_PAD_W'(core[0] ^ core[1]);
    assign core_diff = |core_bits;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        core_chunk_r <= '0;
      end else begin
        for (int c = 0; c < CORE_CHUNKS; c++) begin
          core_chunk_r[c] <= |core_bits[c*CHUNK_W+:CHUNK_W];
        end
      end
    end

    assign core_mismatch = |core_chunk_r;
  end else begin : g_no_core_compare
    assign core_diff     = 1'b0;
    assign core_mismatch = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_diff_r <= '0;
      mismatch_r   <= 1'b0;
    end else begin
      for (int c = 0; c < NUM_CHUNKS; c++) begin
        chunk_diff_r[c] <= |diff[c*CHUNK_W+:CHUNK_W];
      end
      mismatch_r <= |chunk_diff_r || core_mismatch;
    end
  end

  assign o_src_rsq = '{t: !mismatch_r, f: 1'b0};

  // ==========================================================================
  // Combined outputs
  // ==========================================================================

  // A control that lets the cores or the epoch go ahead needs both copies. A
  // control that holds or rolls back takes either copy. A copy that fails
  // alone therefore leaves the block held until the compare stops it.
  assign o_core_rst_n = seq[0].core_rst_n && seq[1].core_rst_n;
  assign o_resume = seq[0].resume && seq[1].resume;
  assign o_save_req = seq[0].save_req && seq[1].save_req;
  assign o_ni_allow = seq[0].ni_allow && seq[1].ni_allow;
  assign o_test_start = seq[0].test_start && seq[1].test_start;
  assign o_test_active = seq[0].test_active && seq[1].test_active;
  assign o_cap_start = seq[0].cap_start && seq[1].cap_start;
  assign o_commit = seq[0].commit && seq[1].commit;
  assign o_rest_start = seq[0].rest_start && seq[1].rest_start;

  assign o_halt_req = seq[0].halt_req || seq[1].halt_req;
  assign o_quiesce = seq[0].quiesce || seq[1].quiesce;
  assign o_irq_holdoff = seq[0].irq_holdoff || seq[1].irq_holdoff;
  assign o_flag_clear = (seq[0].state == STATE_W'(ST_RELEASE)) ||
      (seq[1].state == STATE_W'(ST_RELEASE));
  assign o_abort = seq[0].cap_abort || seq[1].cap_abort;
  assign o_discard = seq[0].discard || seq[1].discard;
  assign o_drain = seq[0].drain || seq[1].drain;
  assign o_replay = seq[0].replay || seq[1].replay;

  assign o_reopen[0] = seq[0].reopen;
  assign o_reopen[1] = seq[1].reopen;

  assign o_src_drain = '{t: !(seq[0].drain_timeout || seq[1].drain_timeout), f: 1'b0};
  assign o_failstop_req = '{t: !(seq[0].failstop_req || seq[1].failstop_req), f: 1'b0};

  // Status from copy 0
  assign o_skew = seq[0].skew;
  assign o_fault_count = seq[0].fault_count;
  assign o_epoch_count = seq[0].epoch_count;
  assign o_stall_cycles = seq[0].stall_cycles;
  assign o_selftest_count = seq[0].selftest_count;
  assign o_recovery_count = seq[0].recovery_count;
  assign o_state = seq[0].state;

  for (genvar c = 0; c < NUM_CLOSE_CAUSE; c++) begin : g_close_count
    assign o_close_count[c] = seq[0].close_count[c];
  end

  // ==========================================================================
  // Cores
  // ==========================================================================
  // A mask or a retirement in either copy sets the core aside, so a copy that
  // fails alone can only hold a core out until the compare stops the block.
  for (genvar k = 0; k < 2; k++) begin : g_mask_cmp
    assign o_mask_cmp[k] = core[k].mask | core[k].retired;
  end

  assign o_mask      = o_mask_cmp[0] | o_mask_cmp[1];
  assign o_core_hold = core[0].retired | core[1].retired;

  for (genvar n = 0; n < MAX_CORES; n++) begin : g_core_status
    assign o_src_minor[n]  = '{t: !(core[0].minor_raise[n] || core[1].minor_raise[n]), f: 1'b0};
    assign o_src_retire[n] = '{t: !(core[0].retired[n] || core[1].retired[n]), f: 1'b0};
    assign o_fwd_count[n]  = core[0].fwd_count[n];
  end

  assign o_resync_count = core[0].resync_count;

  // ==========================================================================
  // Mode
  // ==========================================================================

  // A mode change needs both copies
  assign o_split = seq[0].split && seq[1].split;
  assign o_half_swap = seq[0].half_swap && seq[1].half_swap;
  assign o_save_src = seq[0].save_src && seq[1].save_src;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_copies_compared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      copies_differ |-> ##2 o_src_rsq != TR_OK);

  a_release_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_core_rst_n |-> seq_core_rst_n[0] && seq_core_rst_n[1]);

  a_commit_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit |-> seq[0].commit && seq[1].commit && !o_abort);

  a_resume_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_resume |-> seq[0].resume && seq[1].resume && o_core_rst_n);

  // verilog_format: off
  a_src_rsq_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_src_rsq == TR_OK |-> !$past(copies_differ, 2));
  // verilog_format: on

  a_split_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_split |-> seq[0].split && seq[1].split);

  a_mask_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_mask_cmp[0]
  ) && $onehot0(
      o_mask_cmp[1]
  ));

  a_retired_until_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (~o_core_hold & $past(
      o_core_hold
  )) == '0);

  a_capture_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_save_req |-> i_idle);
`endif

endmodule
