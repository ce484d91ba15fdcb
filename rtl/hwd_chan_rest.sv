// ============================================================================
// hwd_chan_rest.sv  Per-core restore word SECDED decode
// ============================================================================

module hwd_chan_rest
  import hwd_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  rest_code_t i_rest,
    input  logic       i_ready,
    output stream_t    o_rest,
    output logic       o_ce,
    output logic       o_ue
);

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  // The last flag is folded into the check bits, so the core's own last flag
  // is decoded with the word.
  logic [ ECC_DATA_W-1:0] data;
  logic [ECC_CHECK_W-1:0] check;
  logic [ ECC_DATA_W-1:0] corrected;
  logic                   single;
  logic                   double;
  logic                   taken;

  assign {check, data} = i_rest.data;

  hwd_secded_dec #(
      .ADDR_W(1)
  ) u_dec (
      .i_data  (data),
      .i_check (check),
      .i_addr  (i_rest.last),
      .o_data  (corrected),
      .o_single(single),
      .o_double(double)
  );

  assign o_rest = '{valid: i_rest.valid, data: corrected, last: i_rest.last};

  // --------------------------------------------------------------------------
  // Reports
  // --------------------------------------------------------------------------
  // A word is reported once, when the core takes it.
  assign taken  = i_rest.valid & i_ready;
  assign o_ce   = taken & single;
  assign o_ue   = taken & double;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_reports_need_take :
  assert property (disable iff (!i_rst_n) o_ce || o_ue |-> taken);

  a_one_report :
  assert property (disable iff (!i_rst_n) !(o_ce && o_ue));

  a_clean_word_passes :
  assert property (disable iff (!i_rst_n) i_rest.valid && !single && !double |->
                   o_rest.data == data);
`endif

endmodule
