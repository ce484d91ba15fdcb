// ============================================================================
// hwd_chan_outstanding.sv  Outstanding AXI read and write count of one core
// ============================================================================

module hwd_chan_outstanding
  import hwd_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_count_en,
    input  logic i_ar_handshake,
    input  logic i_r_last_handshake,
    input  logic i_aw_handshake,
    input  logic i_b_handshake,
    output logic o_idle
);

  // One spare bit so that a miscount shows in the assertions instead of
  // wrapping to zero.
  localparam int READ_CNT_W = $clog2(AXI_MAX_READS + 1) + 1;
  localparam int WRITE_CNT_W = $clog2(AXI_MAX_WRITES + 1) + 1;
  localparam logic [READ_CNT_W-1:0] READS_MAX = READ_CNT_W'(AXI_MAX_READS);
  localparam logic [WRITE_CNT_W-1:0] WRITES_MAX = WRITE_CNT_W'(AXI_MAX_WRITES);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // Transactions of a core held in reset are abandoned, and the commit buffer
  // drains them, so the counts restart from zero whenever counting is off.
  logic [ READ_CNT_W-1:0] reads_r;
  logic [ READ_CNT_W-1:0] reads_nxt;
  logic [WRITE_CNT_W-1:0] writes_r;
  logic [WRITE_CNT_W-1:0] writes_nxt;
  logic                   idle_r;

  always_comb begin
    reads_nxt  = reads_r + READ_CNT_W'(i_ar_handshake) - READ_CNT_W'(i_r_last_handshake);
    writes_nxt = writes_r + WRITE_CNT_W'(i_aw_handshake) - WRITE_CNT_W'(i_b_handshake);
    if (!i_count_en) begin
      reads_nxt  = '0;
      writes_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r  <= '0;
      writes_r <= '0;
      idle_r   <= 1'b1;
    end else begin
      reads_r  <= reads_nxt;
      writes_r <= writes_nxt;
      idle_r   <= reads_nxt == '0 && writes_nxt == '0;
    end
  end

  assign o_idle = idle_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_read_bound :
  assert property (disable iff (!i_rst_n) reads_r <= READS_MAX);

  a_write_bound :
  assert property (disable iff (!i_rst_n) writes_r <= WRITES_MAX);

  a_r_last_outstanding :
  assert property (disable iff (!i_rst_n || !i_count_en) i_r_last_handshake |-> reads_r != '0);

  a_b_outstanding :
  assert property (disable iff (!i_rst_n || !i_count_en) i_b_handshake |-> writes_r != '0);
`endif

endmodule
