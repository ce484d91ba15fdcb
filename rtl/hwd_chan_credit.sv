// ============================================================================
// hwd_chan_credit.sv  Credit counter for one forwarded channel
// ============================================================================

module hwd_chan_credit #(
    parameter int CREDITS = 8
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_take,
    input  logic i_return,
    input  logic i_drop,
    output logic o_avail
);

  localparam int COUNT_W = $clog2(CREDITS + 1);
  localparam logic [COUNT_W-1:0] COUNT_INIT = COUNT_W'(CREDITS);

  // --------------------------------------------------------------------------
  // Counter
  // --------------------------------------------------------------------------
  // A transfer that the fence does not admit never reaches the consumer, so
  // its credit comes back here on the drop pulse instead.
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               avail_r;

  always_comb begin
    count_nxt = count_r - COUNT_W'(i_take) + COUNT_W'(i_return) + COUNT_W'(i_drop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= COUNT_INIT;
      avail_r <= 1'b1;
    end else begin
      count_r <= count_nxt;
      avail_r <= count_nxt != '0;
    end
  end

  assign o_avail = avail_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_no_take_empty :
  assert property (disable iff (!i_rst_n) i_take |-> count_r != '0);

  a_not_above_init :
  assert property (disable iff (!i_rst_n) count_r <= COUNT_INIT);

  a_no_overflow :
  assert property (disable iff (!i_rst_n) count_nxt <= COUNT_INIT);

  a_avail_matches :
  assert property (disable iff (!i_rst_n) o_avail == (count_r != '0));
`endif

endmodule
