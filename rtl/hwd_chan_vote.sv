// ============================================================================
// hwd_chan_vote.sv  Bitwise two-of-three majority
// ============================================================================

module hwd_chan_vote #(
    parameter int WIDTH = 1
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic [WIDTH-1:0] i_c,
    output logic [WIDTH-1:0] o_z
);

  assign o_z = (i_a & i_b) | (i_a & i_c) | (i_b & i_c);

endmodule
