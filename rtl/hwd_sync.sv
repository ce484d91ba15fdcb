// ============================================================================
// hwd_sync.sv  Multi-flop synchronizer wrapper
// ============================================================================

module hwd_sync #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  // Every bit is synchronized on its own, so a bus must be Gray coded or held
  // stable by a handshake while it is sampled.
  logic [STAGES-1:0][WIDTH-1:0] stage_r;
  logic [STAGES-1:0][WIDTH-1:0] stage_nxt;

  always_comb begin
    stage_nxt[0] = i_d;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_nxt[stage] = stage_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_r[stage] <= RESET_VALUE;
      end
    end else begin
      stage_r <= stage_nxt;
    end
  end

  assign o_q = stage_r[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "hwd_sync needs at least two stages");
  end
`endif

endmodule
