// ============================================================================
// hwd_tr_cell.sv  Two-rail checker cell
// ============================================================================

module hwd_tr_cell
  import hwd_pkg::tr_t;
(
    input  tr_t i_a,
    input  tr_t i_b,
    output tr_t o_z
);

  assign o_z.t = (i_a.t & i_b.t) | (i_a.f & i_b.f);
  assign o_z.f = (i_a.t & i_b.f) | (i_a.f & i_b.t);

endmodule
