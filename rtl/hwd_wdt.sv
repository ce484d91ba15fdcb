// ============================================================================
// hwd_wdt.sv  Windowed watchdog on the reference clock
// ============================================================================

module hwd_wdt
  import hwd_pkg::*;
#(
    parameter int COUNT_W      = 24,
    parameter int STALL_CYCLES = 80
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_ref_clk,
    input  logic               i_ref_rst_n,
    input  logic               i_enable,
    input  logic [COUNT_W-1:0] i_window_min,
    input  logic [COUNT_W-1:0] i_window_max,
    input  logic               i_kick,
    input  logic               i_bad_kick,
    input  logic               i_ref_quiet,
    output tr_t                o_src_wdt
);

  localparam int CFG_W = 1 + 2 * COUNT_W;
  localparam int NUM_COPIES = 2;
  localparam logic [COUNT_W-1:0] COUNT_TOP = '1;

  // --------------------------------------------------------------------------
  // Crossings into the reference domain
  // --------------------------------------------------------------------------
  logic               cfg_synced;
  logic               cfg_valid;
  logic               cfg_enable;
  logic [COUNT_W-1:0] cfg_min;
  logic [COUNT_W-1:0] cfg_max;
  logic               kick;
  logic               bad_kick;
  logic               armed;

  hwd_refsync_data #(
      .WIDTH(CFG_W)
  ) u_cfg_sync (
      .i_src_clk(i_clk),
      .i_src_rst_n(i_rst_n),
      .i_src_data({i_enable, i_window_min, i_window_max}),
      .o_src_synced(cfg_synced),
      .i_dst_clk(i_ref_clk),
      .i_dst_rst_n(i_ref_rst_n),
      .o_dst_data({cfg_enable, cfg_min, cfg_max}),
      .o_dst_valid(cfg_valid)
  );

  hwd_refsync_event #(
      .WIDTH(2)
  ) u_kick_sync (
      .i_src_clk  (i_clk),
      .i_src_rst_n(i_rst_n),
      .i_src_event({i_bad_kick, i_kick}),
      .i_dst_clk  (i_ref_clk),
      .i_dst_rst_n(i_ref_rst_n),
      .o_dst_event({bad_kick, kick})
  );

  // A core-domain reset drops cfg_valid, which disarms the watchdog.
  assign armed = cfg_valid && cfg_enable;

  // --------------------------------------------------------------------------
  // Duplicated window counters
  // --------------------------------------------------------------------------
  // Copy 1 stores its state inverted, and the copies carry keep, so that
  // synthesis does not merge them.
  logic [NUM_COPIES-1:0][COUNT_W-1:0] count;
  logic [NUM_COPIES-1:0]              alarm;

  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_copy
    localparam logic INVERT = copy == 1;

    (* keep *)
    logic [COUNT_W-1:0] count_r;
    logic [COUNT_W-1:0] count_nxt;
    (* keep *)
    logic               alarm_r;
    logic               alarm_nxt;
    logic               early;
    logic               late;

    assign count[copy] = INVERT ? ~count_r : count_r;
    assign alarm[copy] = INVERT ? ~alarm_r : alarm_r;

    assign early = kick && (count[copy] < cfg_min);
    assign late = count[copy] >= cfg_max;

    always_comb begin
      count_nxt = count[copy];
      alarm_nxt = alarm[copy];
      if (!armed) begin
        count_nxt = '0;
        alarm_nxt = 1'b0;
      end else begin
        if (kick) begin
          count_nxt = '0;
        end else if (count[copy] != COUNT_TOP) begin
          count_nxt = count[copy] + 1'b1;
        end
        if (bad_kick || early || late) begin
          alarm_nxt = 1'b1;
        end
      end
    end

    always_ff @(posedge i_ref_clk) begin
      if (!i_ref_rst_n) begin
        count_r <= INVERT ? '1 : '0;
        alarm_r <= INVERT;
      end else begin
        count_r <= INVERT ? ~count_nxt : count_nxt;
        alarm_r <= INVERT ? ~alarm_nxt : alarm_nxt;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Alarm into the core domain
  // --------------------------------------------------------------------------
  // Each copy drives its alarm level and a heartbeat of its own. The
  // heartbeat toggles while the copy's alarm is clear and the copies agree,
  // so that it also stops for a stuck node anywhere on the copy's path.
  logic                  differ;
  logic [NUM_COPIES-1:0] alarm_out;
  logic [NUM_COPIES-1:0] beat;
  logic                  ignore;

  assign differ = (count[0] != count[1]) || (alarm[0] != alarm[1]);

  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_rail
    logic healthy;
    (* keep *)
    logic alarm_out_r;
    (* keep *)
    logic beat_r;

    assign healthy = !alarm[copy] && !differ;

    always_ff @(posedge i_ref_clk) begin
      if (!i_ref_rst_n) begin
        alarm_out_r <= 1'b0;
        beat_r      <= 1'(copy);
      end else begin
        alarm_out_r <= !healthy;
        beat_r      <= beat_r ^ healthy;
      end
    end

    assign alarm_out[copy] = alarm_out_r;
    assign beat[copy]      = beat_r;
  end

  // After a core-domain reset the reference side may still hold the alarm
  // for a few reference cycles, so the pair is ignored until the settings
  // sent after the reset have been acknowledged. It is also ignored while
  // the reference domain is in reset or its clock has stopped, which raise
  // sources of their own.
  assign ignore = !cfg_synced || i_ref_quiet;

  hwd_refsync_alarm #(
      .STALL_CYCLES(STALL_CYCLES)
  ) u_alarm_sync (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_alarms(alarm_out),
      .i_beats (beat),
      .i_ignore(ignore),
      .o_alarm (o_src_wdt)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_differ_stops_rails :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n) differ |=> $stable(
      beat
  ) && (&alarm_out));

  a_alarm_sticky :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n)
    armed && alarm[0] |=> alarm[0] || !armed);

  a_disarmed_quiet :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n)
    !armed |=> count[0] == '0 && !alarm[0]);
`endif

endmodule
