// ============================================================================
// hwd_rsq_seq_core.sv  Core masks, retirement and forward-recovery counts
// ============================================================================

module hwd_rsq_seq_core
  import hwd_pkg::*;
#(
    parameter int FAULT_W = 3,
    parameter int CLEAR_W = 8,
    parameter int STAT_W  = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [FAULT_W-1:0] i_fault_limit,
    input logic [CLEAR_W-1:0] i_clear_epochs,

    // Verdict of this copy
    input logic [MAX_CORES-1:0] i_minor,

    // Sequencer
    input rsq_state_e i_state,
    input rsq_seq_e   i_kind,
    input logic       i_mode_change,
    input logic       i_commit_nxt,
    input logic       i_enter_flush,
    input logic       i_enter_failstop,
    input logic       i_resync_start,
    input logic       i_enter_second,
    input logic       i_mask_clear,

    // To the sequencer
    output logic o_resync_due,
    output logic o_resync_second,
    output logic o_minor_fail,

    // Core state
    output logic [MAX_CORES-1:0]              o_mask,
    output logic [MAX_CORES-1:0]              o_retired,
    output logic [MAX_CORES-1:0][FAULT_W-1:0] o_fwd_count,
    output logic [   STAT_W-1:0]              o_resync_count,
    output logic [MAX_CORES-1:0]              o_minor_raise,

    // Remaining state, for the copy compare
    output logic [MAX_CORES-1:0]              o_skip,
    output logic [MAX_CORES-1:0][CLEAR_W-1:0] o_clean
);

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic [MAX_CORES-1:0] mask_r, mask_nxt;
  logic [MAX_CORES-1:0] retired_r, retired_nxt;
  logic [MAX_CORES-1:0] skip_r, skip_nxt;
  logic [MAX_CORES-1:0][FAULT_W-1:0] count_r, count_nxt;
  logic [MAX_CORES-1:0][CLEAR_W-1:0] clean_r, clean_nxt;
  logic [STAT_W-1:0] resync_count_r, resync_count_nxt;
  logic pending_r, pending_nxt;
  logic second_r, second_nxt;
  logic [MAX_CORES-1:0] raise_r, raise_nxt;

  // --------------------------------------------------------------------------
  // Minority verdict
  // --------------------------------------------------------------------------
  logic [MAX_CORES-1:0] excluded;
  logic                 named;
  logic                 one_named;
  logic                 ignored;
  logic                 restoring;
  logic                 idle_state;
  logic                 exit_open;
  logic                 minor_fail;
  logic                 accept;

  assign excluded = mask_r | retired_r;
  assign named = |i_minor;
  assign one_named = named && ((i_minor & (i_minor - 1'b1)) == '0);
  assign ignored = |(i_minor & excluded);

  // A start or a rollback has no checkpoint of its own to resynchronize from
  // until its resume, so a minority there is taken as a no majority.
  assign restoring = ((i_kind == SEQ_START) || (i_kind == SEQ_RECOVER)) && (i_state != ST_RUN);
  assign idle_state = (i_state == ST_SPLIT) || (i_state == ST_FAILSTOP) ||
      (i_state == ST_TEST_FAIL);

  // A lock exit still has its own close to resynchronize from until its
  // commit, so only a minority after that is taken as a no majority.
  assign exit_open = (i_kind == SEQ_EXIT) && ((i_state == ST_HALT) || (i_state == ST_QUIESCE) ||
      (i_state == ST_TEST) || (i_state == ST_REOPEN) || (i_state == ST_CAPTURE));
  assign minor_fail = named && !idle_state &&
      (!one_named || restoring || (i_mode_change && !exit_open) ||
       (!ignored && (excluded != '0)));
  assign accept = named && one_named && !ignored && !minor_fail && !idle_state;

  // --------------------------------------------------------------------------
  // Counts, masks and retirement
  // --------------------------------------------------------------------------
  // One bit wider, so that a limit of 7 never wraps
  logic [MAX_CORES-1:0][FAULT_W:0] count_inc;
  logic [MAX_CORES-1:0][CLEAR_W:0] clean_inc;

  always_comb begin
    mask_nxt         = mask_r;
    retired_nxt      = retired_r;
    skip_nxt         = skip_r;
    count_nxt        = count_r;
    clean_nxt        = clean_r;
    resync_count_nxt = resync_count_r;
    pending_nxt      = pending_r;
    second_nxt       = second_r;
    raise_nxt        = '0;

    // Clean commits since each core's last forward recovery
    for (int core = 0; core < MAX_CORES; core++) begin
      count_inc[core] = {1'b0, count_r[core]} + 1'b1;
      clean_inc[core] = {1'b0, clean_r[core]} + 1'b1;
      if (i_commit_nxt && !retired_r[core]) begin
        if (skip_r[core]) begin
          skip_nxt[core] = 1'b0;
        end else begin
          if (clean_r[core] != '1) begin
            clean_nxt[core] = clean_inc[core][CLEAR_W-1:0];
          end
          if (clean_inc[core] >= {1'b0, i_clear_epochs}) begin
            count_nxt[core] = '0;
          end
        end
      end
    end

    // Minority taken
    if (accept) begin
      raise_nxt = i_minor;
      for (int core = 0; core < MAX_CORES; core++) begin
        if (i_minor[core]) begin
          if (count_inc[core] >= {1'b0, i_fault_limit}) begin
            retired_nxt[core] = 1'b1;
            mask_nxt[core]    = 1'b0;
            count_nxt[core]   = i_fault_limit;
          end else begin
            mask_nxt[core]   = 1'b1;
            skip_nxt[core]   = 1'b1;
            clean_nxt[core]  = '0;
            count_nxt[core]  = count_inc[core][FAULT_W-1:0];
            resync_count_nxt = resync_count_r + 1'b1;
            pending_nxt      = 1'b1;
          end
        end
      end
    end

    // Sequence progress
    if (i_resync_start || i_enter_second) begin
      pending_nxt = 1'b0;
    end
    if (i_enter_second) begin
      second_nxt = 1'b1;
    end
    if (i_mask_clear) begin
      second_nxt = 1'b0;
      mask_nxt   = '0;
    end

    // A rollback or fail-stop ends any forward recovery, and the counts keep
    // their step
    if (i_enter_flush || i_enter_failstop) begin
      pending_nxt = 1'b0;
      second_nxt  = 1'b0;
      mask_nxt    = '0;
      skip_nxt    = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r         <= '0;
      retired_r      <= '0;
      skip_r         <= '0;
      count_r        <= '0;
      clean_r        <= '0;
      resync_count_r <= '0;
      pending_r      <= 1'b0;
      second_r       <= 1'b0;
      raise_r        <= '0;
    end else begin
      mask_r         <= mask_nxt;
      retired_r      <= retired_nxt;
      skip_r         <= skip_nxt;
      count_r        <= count_nxt;
      clean_r        <= clean_nxt;
      resync_count_r <= resync_count_nxt;
      pending_r      <= pending_nxt;
      second_r       <= second_nxt;
      raise_r        <= raise_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_resync_due    = pending_r;
  assign o_resync_second = second_r;
  assign o_minor_fail    = minor_fail;
  assign o_mask          = mask_r;
  assign o_retired       = retired_r;
  assign o_fwd_count     = count_r;
  assign o_resync_count  = resync_count_r;
  assign o_minor_raise   = raise_r;
  assign o_skip          = skip_r;
  assign o_clean         = clean_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(mask_r));

  a_one_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(retired_r));

  a_retired_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |retired_r |=> retired_r == $past(
      retired_r
  ));

  a_retired_not_masked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mask_r & retired_r) == '0);
`endif

endmodule
