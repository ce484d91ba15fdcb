// ============================================================================
// hwd_refsync_alarm.sv  Dynamic two-rail alarm receiver into the core domain
// ============================================================================

module hwd_refsync_alarm
  import hwd_pkg::*;
#(
    parameter int STALL_CYCLES = 64
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic [1:0] i_rails,
    input  logic       i_ignore,
    output tr_t        o_alarm
);

  localparam int NUM_RAILS = 2;
  localparam int STALL_W = $clog2(STALL_CYCLES + 1);
  localparam logic [STALL_W-1:0] STALL_LIMIT = STALL_W'(STALL_CYCLES);

  // Rail 0 comes from counter copy 0 and drives the true rail, rail 1 from
  // copy 1 and drives the false rail. Each has its own synchronizer, edge
  // detector and stall counter, so one stuck node silences one rail only.
  logic [NUM_RAILS-1:0] stalled;

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    logic               rail_sync;
    (* keep *)
    logic               last_r;
    (* keep *)
    logic [STALL_W-1:0] stall_count_r;
    logic [STALL_W-1:0] stall_count_nxt;
    (* keep *)
    logic               stalled_r;

    hwd_sync #(
        .WIDTH(1)
    ) u_rail_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_rails[rail]),
        .o_q    (rail_sync)
    );

    always_comb begin
      stall_count_nxt = stall_count_r;
      if (i_ignore || (rail_sync != last_r)) begin
        stall_count_nxt = '0;
      end else if (stall_count_r != STALL_LIMIT) begin
        stall_count_nxt = stall_count_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_r        <= 1'b0;
        stall_count_r <= '0;
        stalled_r     <= 1'b0;
      end else begin
        last_r        <= rail_sync;
        stall_count_r <= stall_count_nxt;
        stalled_r     <= stall_count_nxt == STALL_LIMIT;
      end
    end

    assign stalled[rail] = stalled_r;
  end

  // A stall of both rails must give a non-code pair, and 01 is a code word,
  // so the false rail rises only while the true rail is still high.
  assign o_alarm = '{t: ~stalled[0], f: stalled[1] && !stalled[0]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ignore_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ignore |=> o_alarm == TR_OK);

  a_stall_needs_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      stalled[0]
  ) |-> $past(
      g_rail[0].stall_count_r
  ) == STALL_LIMIT - 1'b1);
`endif

endmodule
