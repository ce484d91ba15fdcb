// ============================================================================
// hwd_chan_tcm.sv  Per-core TCM read address and SECDED decode
// ============================================================================

module hwd_chan_tcm
  import hwd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_accept,
    input  logic      [TCM_ADDR_W-1:0] i_addr,
    input  tcm_code_t                  i_code,
    output logic      [TCM_DATA_W-1:0] o_rdata,
    output logic                       o_err
);

  // --------------------------------------------------------------------------
  // Read address
  // --------------------------------------------------------------------------
  // The check bits fold in the word address, so each core decodes with the
  // address it requested itself. A word from the wrong row then shows as
  // uncorrectable on that core.
  logic [TCM_ADDR_W-1:0] addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
    end else if (i_accept) begin
      addr_r <= i_addr;
    end
  end

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  // A corrected word raises nothing here, because the TCM controller counts
  // corrections from its own decoder.
  logic [ ECC_DATA_W-1:0] data;
  logic [ECC_CHECK_W-1:0] check;
  logic                   single;
  logic                   double;

  assign {check, data} = i_code.code;

  hwd_secded_dec #(
      .ADDR_W(TCM_ADDR_W)
  ) u_dec (
      .i_data  (data),
      .i_check (check),
      .i_addr  (addr_r),
      .o_data  (o_rdata),
      .o_single(single),
      .o_double(double)
  );

  assign o_err = i_code.valid & double;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_err_needs_valid :
  assert property (disable iff (!i_rst_n) o_err |-> i_code.valid);

  a_corrected_no_err :
  assert property (disable iff (!i_rst_n) single |-> !o_err);
`endif

endmodule
