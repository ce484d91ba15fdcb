// ============================================================================
// hwd_chan_skew.sv  Skew delay line of zero to three stages
// ============================================================================

module hwd_chan_skew
  import hwd_pkg::*;
#(
    parameter int WIDTH = 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [SKEW_W-1:0] i_skew,
    input  logic [ WIDTH-1:0] i_data,
    output logic [ WIDTH-1:0] o_data
);

  // --------------------------------------------------------------------------
  // Delay stages
  // --------------------------------------------------------------------------
  // In reset every stage loads the input instead of zero. The line then holds
  // the reset-state vector of the cores when reset ends, and core 1 and the
  // staged core 0 vector agree during the first S cycles.
  logic [WIDTH-1:0] stage_r[MAX_SKEW];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < MAX_SKEW; k++) begin
        stage_r[k] <= i_data;
      end
    end else begin
      stage_r[0] <= i_data;
      for (int k = 1; k < MAX_SKEW; k++) begin
        stage_r[k] <= stage_r[k-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tap select
  // --------------------------------------------------------------------------
  always_comb begin
    o_data = i_data;
    for (int k = 1; k <= MAX_SKEW; k++) begin
      if (int'(i_skew) == k) begin
        o_data = stage_r[k-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  logic [MAX_SKEW-1:0] run_r;
  logic [  SKEW_W-1:0] skew_seen_r;

  // Cycles since reset or the last skew change, so that a tap is checked
  // only once it is filled at the present skew
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_skew != skew_seen_r) begin
      run_r       <= '0;
      skew_seen_r <= i_skew;
    end else begin
      run_r <= {run_r[MAX_SKEW-2:0], 1'b1};
    end
  end

  a_zero_delay :
  assert property (disable iff (!i_rst_n) i_skew == '0 |-> o_data === i_data);

  for (genvar k = 1; k <= MAX_SKEW; k++) begin : g_delay
    a_delay :
    assert property (disable iff (!i_rst_n) run_r[k-1] && int'(i_skew) == k |-> o_data === $past(
        i_data, k
    ));
  end
`endif

endmodule
