// ============================================================================
// hwd_alarm_filter.sv  Persistence filter of the external alarm pairs
// ============================================================================

module hwd_alarm_filter
  import hwd_pkg::*;
#(
    parameter int PAIRS = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [PAIRS-1:0] i_t,
    input  logic [PAIRS-1:0] i_f,
    output tr_t              o_alarm[PAIRS]
);

  // The rails are synchronized one by one, so a change between the two code
  // words can look non-code for one cycle. The first non-code cycle of a
  // pair is passed on as TR_OK, and a pair is an alarm from its second.
  logic [PAIRS-1:0] noncode;
  logic [PAIRS-1:0] noncode_r;

  assign noncode = ~(i_t ^ i_f);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noncode_r <= '0;
    end else begin
      noncode_r <= noncode;
    end
  end

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    assign o_alarm[pair] = (noncode[pair] && !noncode_r[pair]) ? TR_OK : '{
            t: i_t[pair],
            f: i_f[pair]
        };
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_check
    a_persist :
    assert property (o_alarm[pair].t == o_alarm[pair].f |-> noncode[pair] && noncode_r[pair]);

    a_code_kept :
    assert property (!noncode[pair] |-> o_alarm[pair].t == i_t[pair] && o_alarm[pair].f == i_f[pair]);
  end
`endif

endmodule
