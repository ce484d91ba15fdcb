// ============================================================================
// hwd_region.sv  Non-idempotent region decode
// ============================================================================

module hwd_region
  import hwd_pkg::*;
(
    input  logic [AXI_ADDR_W-1:REGION_GRAIN] i_page,
    input  logic [AXI_ADDR_W-1:REGION_GRAIN] i_base [NUM_REGIONS],
    input  logic [AXI_ADDR_W-1:REGION_GRAIN] i_limit[NUM_REGIONS],
    input  logic [          NUM_REGIONS-1:0] i_en,
    output logic                             o_hit
);

  // --------------------------------------------------------------------------
  // Range compare
  // --------------------------------------------------------------------------
  // Both bounds are inclusive page numbers, and an empty range (limit below
  // base) never hits.
  logic [NUM_REGIONS-1:0] in_range;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      in_range[r] = i_en[r] && i_page >= i_base[r] && i_page <= i_limit[r];
    end
  end

  assign o_hit = |in_range;

endmodule
