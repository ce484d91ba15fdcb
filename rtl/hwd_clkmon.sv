// ============================================================================
// hwd_clkmon.sv  Core clock monitor and reference clock checks
// ============================================================================

module hwd_clkmon
  import hwd_pkg::*;
#(
    parameter int COUNT_W     = 24,
    parameter int WINDOW_W    = 16,
    parameter int STOP_CYCLES = 64
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_ref_clk,
    input  logic                i_ref_rst_n,
    input  logic                i_enable,
    input  logic [WINDOW_W-1:0] i_window,
    input  logic [ COUNT_W-1:0] i_low,
    input  logic [ COUNT_W-1:0] i_high,
    output logic [ COUNT_W-1:0] o_count,
    output logic                o_ref_in_reset,
    output logic                o_ref_known,
    output logic                o_ref_quiet,
    output tr_t                 o_src_clkmon,
    output tr_t                 o_src_ref_rst,
    output tr_t                 o_src_ref_stop
);

  localparam int CFG_W = 1 + WINDOW_W + 2 * COUNT_W;
  localparam int NUM_COPIES = 2;
  localparam int STOP_W = $clog2(STOP_CYCLES + 1);
  localparam logic [STOP_W-1:0] STOP_LIMIT = STOP_W'(STOP_CYCLES);
  localparam int SYNC_STAGES = 2;
  localparam int SAMPLE_WAIT = SYNC_STAGES + 2;
  localparam int STALL_CYCLES = STOP_CYCLES + 16;

  // --------------------------------------------------------------------------
  // Core-domain Gray counter
  // --------------------------------------------------------------------------
  logic [COUNT_W-1:0] core_count_r;
  logic [COUNT_W-1:0] core_count_nxt;
  logic [COUNT_W-1:0] core_gray_r;

  assign core_count_nxt = core_count_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_count_r <= '0;
      core_gray_r  <= '0;
    end else begin
      core_count_r <= core_count_nxt;
      core_gray_r  <= core_count_nxt ^ (core_count_nxt >> 1);
    end
  end

  // --------------------------------------------------------------------------
  // Reference-domain state seen from the core domain
  // --------------------------------------------------------------------------
  // Two copies of the liveness and toggle flops, each with its own
  // synchronizer and checks. Copy 0 drives the true rails of REF_RST and
  // REF_STOP and copy 1 the false rails.
  logic [NUM_COPIES-1:0] ref_rst_err;
  logic [NUM_COPIES-1:0] ref_stop_err;
  logic [           2:0] known_r;

  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_ref_state
    (* keep *)
    logic              ref_live_r;
    (* keep *)
    logic              ref_toggle_r;
    logic              ref_live_sync;
    logic              ref_toggle_sync;
    (* keep *)
    logic              ref_toggle_last_r;
    (* keep *)
    logic              ref_seen_r;
    (* keep *)
    logic [STOP_W-1:0] stop_count_r;
    logic [STOP_W-1:0] stop_count_nxt;
    logic              stopped;
    (* keep *)
    logic              ref_stop_err_r;
    (* keep *)
    logic              ref_in_reset_r;

    always_ff @(posedge i_ref_clk) begin
      if (!i_ref_rst_n) begin
        ref_live_r   <= 1'b0;
        ref_toggle_r <= 1'b0;
      end else begin
        ref_live_r   <= 1'b1;
        ref_toggle_r <= ~ref_toggle_r;
      end
    end

    hwd_sync #(
        .WIDTH(2)
    ) u_ref_state_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    ({ref_live_r, ref_toggle_r}),
        .o_q    ({ref_live_sync, ref_toggle_sync})
    );

    // The stop counter runs only while the reference domain is out of
    // reset, because a reference reset also stops the toggle and has its
    // own source.
    assign stopped = stop_count_r == STOP_LIMIT;

    always_comb begin
      stop_count_nxt = stop_count_r;
      if (!ref_live_sync || (ref_toggle_sync != ref_toggle_last_r)) begin
        stop_count_nxt = '0;
      end else if (!stopped) begin
        stop_count_nxt = stop_count_r + 1'b1;
      end
    end

    // REF_RST is armed once the reference domain has been seen out of
    // reset, so the start-up order of the two resets raises no fault.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ref_toggle_last_r <= 1'b0;
        ref_seen_r        <= 1'b0;
        stop_count_r      <= '0;
        ref_stop_err_r    <= 1'b0;
        ref_in_reset_r    <= 1'b1;
      end else begin
        ref_toggle_last_r <= ref_toggle_sync;
        ref_seen_r        <= ref_seen_r || ref_live_sync;
        stop_count_r      <= stop_count_nxt;
        ref_stop_err_r    <= stopped;
        ref_in_reset_r    <= !ref_live_sync;
      end
    end

    // The reset and stop errors read the flops that hold the alarm pairs
    // off, so either stuck in its alarm state shows as REF_RST or REF_STOP.
    assign ref_rst_err[copy]  = ref_seen_r && ref_in_reset_r;
    assign ref_stop_err[copy] = ref_stop_err_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else begin
      known_r <= {known_r[1:0], 1'b1};
    end
  end

  // The synchronizer restarts from its reset value, so the reference state is
  // known only once a sample taken after the core-domain reset has reached
  // ref_in_reset_r.
  assign o_ref_in_reset = g_ref_state[0].ref_in_reset_r;
  assign o_ref_known    = known_r[2];
  assign o_ref_quiet    = g_ref_state[0].ref_in_reset_r || g_ref_state[0].ref_stop_err_r;
  // Both copies raised must give a non-code pair, and 01 is a code word, so
  // the false rail rises only while the true rail is still high.
  assign o_src_ref_rst  = '{t: ~ref_rst_err[0], f: ref_rst_err[1] && !ref_rst_err[0]};
  assign o_src_ref_stop = '{t: ~ref_stop_err[0], f: ref_stop_err[1] && !ref_stop_err[0]};

  // --------------------------------------------------------------------------
  // Crossings into the reference domain
  // --------------------------------------------------------------------------
  logic                   cfg_synced;
  logic                   cfg_valid;
  logic                   cfg_enable;
  logic [   WINDOW_W-1:0] cfg_window;
  logic [    COUNT_W-1:0] cfg_low;
  logic [    COUNT_W-1:0] cfg_high;
  logic                   armed;
  logic [    COUNT_W-1:0] gray_sync;
  logic [    COUNT_W-1:0] sample_nxt;
  logic [    COUNT_W-1:0] sample_r;
  logic [SAMPLE_WAIT-1:0] sample_age_r;
  logic                   sample_ready;

  hwd_refsync_data #(
      .WIDTH(CFG_W)
  ) u_cfg_sync (
      .i_src_clk(i_clk),
      .i_src_rst_n(i_rst_n),
      .i_src_data({i_enable, i_window, i_low, i_high}),
      .o_src_synced(cfg_synced),
      .i_dst_clk(i_ref_clk),
      .i_dst_rst_n(i_ref_rst_n),
      .o_dst_data({cfg_enable, cfg_window, cfg_low, cfg_high}),
      .o_dst_valid(cfg_valid)
  );

  hwd_sync #(
      .WIDTH (COUNT_W),
      .STAGES(SYNC_STAGES)
  ) u_gray_sync (
      .i_clk  (i_ref_clk),
      .i_rst_n(i_ref_rst_n),
      .i_d    (core_gray_r),
      .o_q    (gray_sync)
  );

  always_comb begin
    sample_nxt[COUNT_W-1] = gray_sync[COUNT_W-1];
    for (int bit_index = COUNT_W - 2; bit_index >= 0; bit_index--) begin
      sample_nxt[bit_index] = sample_nxt[bit_index+1] ^ gray_sync[bit_index];
    end
  end

  always_ff @(posedge i_ref_clk) begin
    if (!i_ref_rst_n) begin
      sample_r     <= '0;
      sample_age_r <= '0;
    end else begin
      sample_r     <= sample_nxt;
      sample_age_r <= {sample_age_r[SAMPLE_WAIT-2:0], 1'b1};
    end
  end

  // The synchronizer and sample_r restart from 0 with a reference reset, so
  // the monitor arms only once the window start has been loaded from a
  // sample of the core count taken after the reset.
  assign sample_ready = sample_age_r[SAMPLE_WAIT-1];
  assign armed        = cfg_valid && cfg_enable && sample_ready;

  // --------------------------------------------------------------------------
  // Duplicated window counters
  // --------------------------------------------------------------------------
  // Copy 1 stores its state inverted, and the copies carry keep, so that
  // synthesis does not merge them.
  logic [NUM_COPIES-1:0][WINDOW_W-1:0] window_count;
  logic [NUM_COPIES-1:0][ COUNT_W-1:0] start;
  logic [NUM_COPIES-1:0][ COUNT_W-1:0] count;
  logic [NUM_COPIES-1:0]               alarm;

  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_copy
    localparam logic INVERT = copy == 1;

    (* keep *)
    logic [WINDOW_W-1:0] window_count_r;
    logic [WINDOW_W-1:0] window_count_nxt;
    (* keep *)
    logic [ COUNT_W-1:0] start_r;
    logic [ COUNT_W-1:0] start_nxt;
    (* keep *)
    logic [ COUNT_W-1:0] count_r;
    logic [ COUNT_W-1:0] count_nxt;
    (* keep *)
    logic                alarm_r;
    logic                alarm_nxt;
    logic [  WINDOW_W:0] elapsed;
    logic [ COUNT_W-1:0] delta;

    assign window_count[copy] = INVERT ? ~window_count_r : window_count_r;
    assign start[copy]        = INVERT ? ~start_r : start_r;
    assign count[copy]        = INVERT ? ~count_r : count_r;
    assign alarm[copy]        = INVERT ? ~alarm_r : alarm_r;

    assign elapsed            = {1'b0, window_count[copy]} + 1'b1;
    assign delta              = sample_r - start[copy];

    always_comb begin
      window_count_nxt = window_count[copy];
      start_nxt        = start[copy];
      count_nxt        = count[copy];
      alarm_nxt        = alarm[copy];
      if (!armed) begin
        window_count_nxt = '0;
        start_nxt        = sample_r;
        alarm_nxt        = 1'b0;
      end else if (elapsed >= {1'b0, cfg_window}) begin
        window_count_nxt = '0;
        start_nxt        = sample_r;
        count_nxt        = delta;
        alarm_nxt        = (delta < cfg_low) || (delta > cfg_high);
      end else begin
        window_count_nxt = elapsed[WINDOW_W-1:0];
      end
    end

    always_ff @(posedge i_ref_clk) begin
      if (!i_ref_rst_n) begin
        window_count_r <= INVERT ? '1 : '0;
        start_r        <= INVERT ? '1 : '0;
        count_r        <= INVERT ? '1 : '0;
        alarm_r        <= INVERT;
      end else begin
        window_count_r <= INVERT ? ~window_count_nxt : window_count_nxt;
        start_r        <= INVERT ? ~start_nxt : start_nxt;
        count_r        <= INVERT ? ~count_nxt : count_nxt;
        alarm_r        <= INVERT ? ~alarm_nxt : alarm_nxt;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Results into the core domain
  // --------------------------------------------------------------------------
  // Alarm level and heartbeat of each copy, as in the watchdog
  logic                  differ;
  logic [NUM_COPIES-1:0] alarm_out;
  logic [NUM_COPIES-1:0] beat;
  logic                  ignore;

  assign differ = (window_count[0] != window_count[1]) || (start[0] != start[1]) ||
                  (count[0] != count[1]) || (alarm[0] != alarm[1]);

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

  assign ignore = !cfg_synced || o_ref_quiet;

  hwd_refsync_alarm #(
      .STALL_CYCLES(STALL_CYCLES)
  ) u_alarm_sync (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_alarms(alarm_out),
      .i_beats (beat),
      .i_ignore(ignore),
      .o_alarm (o_src_clkmon)
  );

  // The count is only read by software, so a snapshot that is a few
  // reference cycles old is good enough.
  logic count_synced;
  logic count_valid;

  hwd_refsync_data #(
      .WIDTH(COUNT_W)
  ) u_count_sync (
      .i_src_clk(i_ref_clk),
      .i_src_rst_n(i_ref_rst_n),
      .i_src_data(count[0]),
      .o_src_synced(count_synced),
      .i_dst_clk(i_clk),
      .i_dst_rst_n(i_rst_n),
      .o_dst_data(o_count),
      .o_dst_valid(count_valid)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_differ_stops_rails :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n) differ |=> $stable(
      beat
  ) && (&alarm_out));

  a_gray_one_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      core_gray_r ^ $past(core_gray_r)
  ));

  a_stop_needs_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) g_ref_state[0].ref_stop_err_r |-> $past(
      g_ref_state[0].ref_live_sync
  ));

  a_armed_sample_ready :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n) armed |-> sample_ready);

  a_count_synced_stays :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n) count_synced |=> count_synced);

  a_count_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_valid |-> !$isunknown(o_count));
`endif

endmodule
