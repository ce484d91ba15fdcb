// ============================================================================
// hwd_split_slice.sv  Two-entry AXI register slice
// ============================================================================

module hwd_split_slice #(
    parameter int WIDTH = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_drop_skid,
    input logic i_flush,

    // Upstream
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_ready,

    // Downstream
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready
);

  // --------------------------------------------------------------------------
  // Output and skid registers
  // --------------------------------------------------------------------------
  // The ready toward the source is the empty skid entry, so neither side
  // sees a combinational path through the slice. It is low in reset.
  // A dropped skid entry never reaches the output, and a flush empties
  // both entries.
  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;

  logic             take;
  logic             out_free;

  assign o_ready  = i_rst_n && !skid_valid_r;
  assign take     = i_valid && o_ready;
  assign out_free = !out_valid_r || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r  <= (skid_valid_r && !i_drop_skid) || take;
      skid_valid_r <= 1'b0;
    end else if (take) begin
      skid_valid_r <= 1'b1;
    end else if (i_drop_skid) begin
      skid_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end else if (take) begin
      skid_data_r <= i_data;
    end
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_valid_held :
  assert property (disable iff (!i_rst_n) o_valid && !i_ready && !i_flush |=> o_valid && $stable(
      o_data
  ));

  a_skid_only_when_stalled :
  assert property (disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);

  a_ready_low_in_reset :
  assert property (!i_rst_n |-> !o_ready);
`endif

endmodule
