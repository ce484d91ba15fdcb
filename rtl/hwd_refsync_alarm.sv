// ============================================================================
// hwd_refsync_alarm.sv  Two-rail alarm receiver into the core domain
// ============================================================================

module hwd_refsync_alarm
  import hwd_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  tr_t  i_alarm,
    output tr_t  o_alarm
);

  // The true rail is synchronized inverted so that both synchronizers reset
  // to the code word TR_OK.
  logic true_n_sync;
  logic false_sync;
  tr_t  pair;
  logic noncode;
  logic noncode_r;
  tr_t  alarm_r;
  tr_t  alarm_nxt;

  hwd_sync #(
      .WIDTH(1)
  ) u_true_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (~i_alarm.t),
      .o_q    (true_n_sync)
  );

  hwd_sync #(
      .WIDTH(1)
  ) u_false_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_alarm.f),
      .o_q    (false_sync)
  );

  assign pair    = '{t: ~true_n_sync, f: false_sync};
  assign noncode = pair.t == pair.f;

  // Persistence filter
  // The rails resolve independently, so a code-to-code change can look
  // non-code for one cycle. Only a value held for two cycles is passed on.
  always_comb begin
    alarm_nxt = TR_OK;
    if (noncode && noncode_r) begin
      alarm_nxt = pair;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noncode_r <= 1'b0;
      alarm_r   <= TR_OK;
    end else begin
      noncode_r <= noncode;
      alarm_r   <= alarm_nxt;
    end
  end

  assign o_alarm = alarm_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_persist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alarm_r.t == alarm_r.f) |-> $past(
      noncode
  ) && $past(
      noncode_r
  ));

  a_code_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (alarm_r.t != alarm_r.f) |-> alarm_r == TR_OK);
`endif

endmodule
