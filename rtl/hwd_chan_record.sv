// ============================================================================
// hwd_chan_record.sv  Request lines seen low since the last commit
// ============================================================================

module hwd_chan_record
  import hwd_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_commit,
    input  logic               i_hold,
    input  logic [NUM_IRQ-1:0] i_irq,
    input  logic               i_dbg_req,
    output logic [NUM_IRQ-1:0] o_hide_irq,
    output logic               o_hide_dbg
);

  // --------------------------------------------------------------------------
  // Low record
  // --------------------------------------------------------------------------
  // The commit cycle's own lines start the new record, because the cores
  // can already see them after the resume that follows.
  logic [NUM_IRQ-1:0] irq_low_r;
  logic [NUM_IRQ-1:0] irq_low_nxt;
  logic               dbg_low_r;
  logic               dbg_low_nxt;

  always_comb begin
    irq_low_nxt = i_commit ? ~i_irq : irq_low_r | ~i_irq;
    dbg_low_nxt = i_commit ? !i_dbg_req : dbg_low_r | !i_dbg_req;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_low_r <= '0;
      dbg_low_r <= 1'b0;
    end else begin
      irq_low_r <= irq_low_nxt;
      dbg_low_r <= dbg_low_nxt;
    end
  end

  // Lines shown low
  assign o_hide_irq = i_hold ? irq_low_r : '0;
  assign o_hide_dbg = i_hold & dbg_low_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_hide_only_held :
  assert property (!i_hold |-> o_hide_irq == '0 && !o_hide_dbg);

  // Lines and commit of the previous cycle
  logic [NUM_IRQ-1:0] irq_seen_r;
  logic               dbg_seen_r;
  logic               commit_seen_r;
  logic               run_r;

  always_ff @(posedge i_clk) begin
    irq_seen_r    <= i_irq;
    dbg_seen_r    <= i_dbg_req;
    commit_seen_r <= i_commit;
    run_r         <= i_rst_n;
  end

  a_low_recorded :
  assert property (disable iff (!i_rst_n)
      run_r |-> (~irq_seen_r & ~irq_low_r) == '0 && (dbg_seen_r || dbg_low_r));

  a_commit_clears :
  assert property (disable iff (!i_rst_n)
      run_r && commit_seen_r |-> irq_low_r == ~irq_seen_r && dbg_low_r == !dbg_seen_r);
`endif

endmodule
