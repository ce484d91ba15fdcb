// ============================================================================
// hwd_rsq_seq_stats.sv  Epoch, close, stall, self-test and recovery counters
// ============================================================================

module hwd_rsq_seq_stats
  import hwd_pkg::*;
#(
    parameter int STAT_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Events
    input logic         i_commit,
    input logic         i_close_start,
    input close_cause_e i_close_cause,
    input logic         i_stall,
    input logic         i_test_start,
    input logic         i_recovery,

    // Counts
    output logic [         STAT_W-1:0]             o_epoch_count,
    output logic [         STAT_W-1:0]             o_stall_cycles,
    output logic [NUM_CLOSE_CAUSE-1:0][STAT_W-1:0] o_close_count,
    output logic [         STAT_W-1:0]             o_selftest_count,
    output logic [         STAT_W-1:0]             o_recovery_count
);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // Every counter wraps, as the status registers are read as free-running.
  logic [STAT_W-1:0] epoch_r;
  logic [STAT_W-1:0] stall_r;
  logic [STAT_W-1:0] selftest_r;
  logic [STAT_W-1:0] recovery_r;
  logic [NUM_CLOSE_CAUSE-1:0][STAT_W-1:0] close_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r    <= '0;
      stall_r    <= '0;
      selftest_r <= '0;
      recovery_r <= '0;
    end else begin
      if (i_commit) begin
        epoch_r <= epoch_r + 1'b1;
      end
      if (i_stall) begin
        stall_r <= stall_r + 1'b1;
      end
      if (i_test_start) begin
        selftest_r <= selftest_r + 1'b1;
      end
      if (i_recovery) begin
        recovery_r <= recovery_r + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CLOSE_CAUSE; c++) begin : g_close
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        close_r[c] <= '0;
      end else if (i_close_start && (i_close_cause == close_cause_e'(c))) begin
        close_r[c] <= close_r[c] + 1'b1;
      end
    end
  end

  assign o_epoch_count    = epoch_r;
  assign o_stall_cycles   = stall_r;
  assign o_close_count    = close_r;
  assign o_selftest_count = selftest_r;
  assign o_recovery_count = recovery_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cause_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close_start |-> int'(i_close_cause) < NUM_CLOSE_CAUSE);

  a_commit_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> !i_commit);
`endif

endmodule
