// ============================================================================
// hwd_tcm_check_cmp.sv  Compare of the two write check-bit sets
// ============================================================================

module hwd_tcm_check_cmp
  import hwd_pkg::*;
(
    // Self-test pair, taken in place of the encoders
    input  logic                   i_test,
    input  logic [ECC_CHECK_W-1:0] i_test_a,
    input  logic [ECC_CHECK_W-1:0] i_test_b,
    // Check bits of the data path and of the copy
    input  logic [ECC_CHECK_W-1:0] i_data_check,
    input  logic [ECC_CHECK_W-1:0] i_copy_check,
    output logic                   o_differ
);

  logic [ECC_CHECK_W-1:0] compare_a;
  logic [ECC_CHECK_W-1:0] compare_b;

  assign compare_a = i_test ? i_test_a : i_data_check;
  assign compare_b = i_test ? i_test_b : i_copy_check;
  assign o_differ  = compare_a != compare_b;

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  always_comb begin
    if (i_test && !$isunknown({i_test_a, i_test_b})) assert (o_differ == (i_test_a != i_test_b));
  end
`endif

endmodule
