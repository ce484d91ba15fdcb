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
    input  logic [1:0] i_alarms,
    input  logic [1:0] i_beats,
    input  logic       i_ignore,
    output tr_t        o_alarm
);

  localparam int NUM_RAILS = 2;
  localparam int STALL_W = $clog2(STALL_CYCLES + 1);
  localparam logic [STALL_W-1:0] STALL_LIMIT = STALL_W'(STALL_CYCLES);

  // Copy 0 drives the true rail and copy 1 the false rail. Each copy sends
  // its alarm level and a heartbeat that toggles while it is healthy, each
  // through its own synchronizer, edge detector and stall counter. The level
  // gives the short latency, and the heartbeat shows a stuck node anywhere
  // on the copy's path without a real alarm.
  logic [NUM_RAILS-1:0] error;

  for (genvar rail = 0; rail < NUM_RAILS; rail++) begin : g_rail
    logic               alarm_sync;
    logic               beat_sync;
    (* keep *)
    logic               last_r;
    (* keep *)
    logic [STALL_W-1:0] stall_count_r;
    logic [STALL_W-1:0] stall_count_nxt;
    (* keep *)
    logic               error_r;
    logic               error_nxt;

    hwd_sync #(
        .WIDTH(2)
    ) u_rail_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    ({i_alarms[rail], i_beats[rail]}),
        .o_q    ({alarm_sync, beat_sync})
    );

    always_comb begin
      stall_count_nxt = stall_count_r;
      if (i_ignore || (beat_sync != last_r)) begin
        stall_count_nxt = '0;
      end else if (stall_count_r != STALL_LIMIT) begin
        stall_count_nxt = stall_count_r + 1'b1;
      end
      error_nxt = !i_ignore && (alarm_sync || (stall_count_nxt == STALL_LIMIT));
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_r        <= 1'b0;
        stall_count_r <= '0;
        error_r       <= 1'b0;
      end else begin
        last_r        <= beat_sync;
        stall_count_r <= stall_count_nxt;
        error_r       <= error_nxt;
      end
    end

    assign error[rail] = error_r;
  end

  // An error of both copies must give a non-code pair, and 01 is a code
  // word, so the false rail rises only while the true rail is still high.
  assign o_alarm = '{t: ~error[0], f: error[1] && !error[0]};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ignore_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ignore |=> o_alarm == TR_OK);
`endif

endmodule
