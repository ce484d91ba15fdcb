// ============================================================================
// hwd_regs.sv  APB4 register block
// ============================================================================

module hwd_regs
  import hwd_pkg::*;
  import hwd_regs_pkg::*;
  import hwd_tr_tree_pkg::*;
#(
    parameter int CORES = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_apb_rst_n,

    // APB4 subordinate
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    // PPROT is accepted but does not restrict any access. Only the protocol
    // assertions read it.
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // Configuration
    output logic   [           SKEW_W-1:0] o_skew,
    output logic   [    EPOCH_TIMER_W-1:0] o_epoch_timer,
    output logic   [    FAULT_LIMIT_W-1:0] o_fault_limit,
    output logic   [   CLEAR_EPOCHS_W-1:0] o_clear_epochs,
    output logic   [      HW_BURSTS_W-1:0] o_hw_bursts,
    output logic   [       HW_BEATS_W-1:0] o_hw_beats,
    output logic   [        UNDO_HW_W-1:0] o_undo_hw,
    output logic   [SELFTEST_PERIOD_W-1:0] o_selftest_period,
    output logic                           o_scrub_en,
    output logic                           o_split_req,
    output logic                           o_lock_src,
    output logic                           o_sw_close,
    output logic                           o_selftest_req,
    output logic   [         REGION_W-1:0] o_region_base    [NUM_REGIONS],
    output logic   [         REGION_W-1:0] o_region_limit   [NUM_REGIONS],
    output logic   [      NUM_REGIONS-1:0] o_region_en,
    output react_e                         o_react          [    NUM_SRC],
    output logic   [          NUM_SRC-1:0] o_inject,
    output logic   [          NUM_SRC-1:0] o_status_clear,

    // Reaction select sweep of the fault unit
    input  logic                i_sweep,
    input  logic                i_sweep_spread,
    input  logic [SELECT_W-1:0] i_sweep_select,
    input  logic [ NUM_SRC-1:0] i_sweep_inject,
    input  logic [SELECT_W-1:0] i_sweep_flip,
    input  logic [ NUM_SRC-1:0] i_sweep_walk,
    input  logic                i_sweep_hold,
    input  logic                i_check_sweep,
    input  logic                i_check_spread,
    input  logic [SELECT_W-1:0] i_check_select,
    input  logic [ NUM_SRC-1:0] i_check_inject,
    input  logic [SELECT_W-1:0] i_check_flip,
    input  logic [ NUM_SRC-1:0] i_check_walk,
    input  logic                i_check_hold,
    output logic [SELECT_W-1:0] o_select      [NUM_SRC],
    output logic [SELECT_W-1:0] o_select_check[NUM_SRC],
    output logic [ NUM_SRC-1:0] o_gate_inject,
    output logic [ NUM_SRC-1:0] o_gate_check,
    output logic [ NUM_SRC-1:0] o_stop_check,
    output tr_t                 o_repair_hold,

    // Watchdog and clock monitor configuration
    output logic                       o_wdt_enable,
    output logic [    WDT_COUNT_W-1:0] o_wdt_min,
    output logic [    WDT_COUNT_W-1:0] o_wdt_max,
    output logic                       o_wdt_kick,
    output logic                       o_wdt_bad_kick,
    output logic                       o_clkmon_enable,
    output logic [CLKMON_WINDOW_W-1:0] o_clkmon_window,
    output logic [ CLKMON_COUNT_W-1:0] o_clkmon_low,
    output logic [ CLKMON_COUNT_W-1:0] o_clkmon_high,

    // Status
    input logic                      i_mode,
    input logic                      i_failstop,
    input logic                      i_fence_open,
    input logic                      i_active_ckpt,
    input logic [   SEQ_STATE_W-1:0] i_seq_state,
    input logic [ FAULT_LIMIT_W-1:0] i_fault_count,
    input logic [   STATE_CNT_W-1:0] i_ckpt_words,
    input logic [       NUM_SRC-1:0] i_fcu_status,
    input logic                      i_first_valid,
    input logic [         SRC_W-1:0] i_first_src,
    input logic [     COUNTER_W-1:0] i_epoch_count,
    input logic [     COUNTER_W-1:0] i_stall_cycles,
    input logic [     COUNTER_W-1:0] i_close_count   [NUM_CLOSE_CAUSE],
    input logic [     COUNTER_W-1:0] i_selftest_count,
    input logic [     COUNTER_W-1:0] i_recovery_count,
    input logic [CLKMON_COUNT_W-1:0] i_clkmon_count,
    input logic                      i_ref_in_reset,
    input logic                      i_ref_known,

    // Core configuration, read only with three cores
    // The 2-core build reads none of these
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  MAX_CORES-1:0] i_core_mask,
    input logic [  MAX_CORES-1:0] i_core_retired,
    input logic [FWD_COUNT_W-1:0] i_fwd_count   [MAX_CORES],
    input logic [  COUNTER_W-1:0] i_resync_count,
    /* verilator lint_on UNUSEDSIGNAL */

    // Double-storage check
    output tr_t o_src_reg,
    output tr_t o_src_reg_ce
);

  localparam safe_cfg_t CFG_RESET = cfg_reset(CORES);

  safe_cfg_t cfg;
  safe_cfg_t write_mask;
  safe_cfg_t write_data;
  logic      lock_cfg;
  logic      lock_fcu;
  react_e    react      [NUM_SRC];

  // --------------------------------------------------------------------------
  // Access, read-back and pulses
  // --------------------------------------------------------------------------
  hwd_regs_apb #(
      .CORES(CORES)
  ) u_apb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_apb_rst_n     (i_apb_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .i_cfg           (cfg),
      .o_write_mask    (write_mask),
      .o_write_data    (write_data),
      .o_split_req     (o_split_req),
      .o_lock_src      (o_lock_src),
      .o_lock_cfg      (lock_cfg),
      .o_lock_fcu      (lock_fcu),
      .o_sw_close      (o_sw_close),
      .o_selftest_req  (o_selftest_req),
      .o_wdt_kick      (o_wdt_kick),
      .o_wdt_bad_kick  (o_wdt_bad_kick),
      .o_status_clear  (o_status_clear),
      .i_mode          (i_mode),
      .i_failstop      (i_failstop),
      .i_fence_open    (i_fence_open),
      .i_active_ckpt   (i_active_ckpt),
      .i_seq_state     (i_seq_state),
      .i_fault_count   (i_fault_count),
      .i_ckpt_words    (i_ckpt_words),
      .i_fcu_status    (i_fcu_status),
      .i_first_valid   (i_first_valid),
      .i_first_src     (i_first_src),
      .i_epoch_count   (i_epoch_count),
      .i_stall_cycles  (i_stall_cycles),
      .i_close_count   (i_close_count),
      .i_selftest_count(i_selftest_count),
      .i_recovery_count(i_recovery_count),
      .i_clkmon_count  (i_clkmon_count),
      .i_ref_in_reset  (i_ref_in_reset),
      .i_ref_known     (i_ref_known),
      .i_core_mask     (i_core_mask),
      .i_core_retired  (i_core_retired),
      .i_fwd_count     (i_fwd_count),
      .i_resync_count  (i_resync_count)
  );

  // --------------------------------------------------------------------------
  // Sweep flips in place
  // --------------------------------------------------------------------------
  // The select and injection copies hold the configuration flipped by the
  // walk mask of the last cycle. Each copy removes that mask and applies the
  // next one itself, so the walk never loads a copy from anywhere else.
  logic [SELECT_W-1:0] sweep_flip_r;
  (* keep *)
  logic [SELECT_W-1:0] check_flip_r;
  logic [ NUM_SRC-1:0] sweep_walk_r;
  (* keep *)
  logic [ NUM_SRC-1:0] check_walk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_flip_r <= '0;
      check_flip_r <= '0;
      sweep_walk_r <= '0;
      check_walk_r <= '0;
    end else begin
      sweep_flip_r <= i_sweep_flip;
      check_flip_r <= i_check_flip;
      sweep_walk_r <= i_sweep_walk;
      check_walk_r <= i_check_walk;
    end
  end

  // --------------------------------------------------------------------------
  // Stored fields
  // --------------------------------------------------------------------------
  // Every field of safe_cfg_t has two copies, and the fault unit's select,
  // check and injection lines come from two more copies of the reaction and
  // injection fields. The copies are packed, so that synthesis does not take
  // them for a memory.
  typedef logic [NUM_SRC-1:0][SELECT_W-1:0] select_t;

  react_table_t                  react_inv;
  select_t                       select_r;
  select_t                       check_inv_r;
  logic         [   NUM_SRC-1:0] gate_r;
  logic         [   NUM_SRC-1:0] gate_inv_r;
  logic         [NUM_FIELDS-1:0] field_repair;
  logic         [NUM_FIELDS-1:0] field_corrected;
  logic         [NUM_FIELDS-1:0] field_error;

  for (genvar field = 0; field < NUM_FIELDS; field++) begin : g_field
    localparam int LSB = field_lsb(field);
    localparam int W = FIELD_W[field];
    localparam logic [W-1:0] RESET = CFG_RESET[LSB+:W];

    logic [  1:0][W-1:0] flip;
    logic [  1:0][W-1:0] flip_nxt;
    // Each kind of field reads only some of the outputs of its copies
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  1:0][W-1:0] copy;
    logic [W-1:0]        value;
    /* verilator lint_on UNUSEDSIGNAL */

    if (field == FIELD_SELECT) begin : g_select_copies
      assign flip        = {{NUM_SRC{check_flip_r}}, {NUM_SRC{sweep_flip_r}}};
      assign flip_nxt    = {{NUM_SRC{i_check_flip}}, {NUM_SRC{i_sweep_flip}}};
      assign select_r    = select_t'(copy[0]);
      assign check_inv_r = select_t'(copy[1]);
    end else if (field == FIELD_GATE) begin : g_gate_copies
      assign flip       = {check_walk_r, sweep_walk_r};
      assign flip_nxt   = {i_check_walk, i_sweep_walk};
      assign gate_r     = copy[0];
      assign gate_inv_r = copy[1];
    end else if (field == FIELD_REACT) begin : g_react_copies
      assign flip        = '0;
      assign flip_nxt    = '0;
      assign cfg[LSB+:W] = value;
      assign react_inv   = react_table_t'(copy[1]);
    end else begin : g_config
      assign flip        = '0;
      assign flip_nxt    = '0;
      assign cfg[LSB+:W] = value;
    end

    hwd_regs_copies #(
        .WIDTH(W),
        .RESET(RESET)
    ) u_copies (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_write_mask(write_mask[LSB+:W]),
        .i_write_data(write_data[LSB+:W]),
        .i_flip      (flip),
        .i_flip_nxt  (flip_nxt),
        .o_copy      (copy),
        .o_value     (value),
        .o_repair    (field_repair[field]),
        .o_corrected (field_corrected[field]),
        .o_error     (field_error[field])
    );
  end

  // Configured reactions
  // Codes 5 to 7 are taken as fail-stop.
  for (genvar source = 0; source < NUM_SRC; source++) begin : g_react
    assign react[source] = (cfg.react[source] > REACT_W'(REACT_FAILSTOP)) ? REACT_FAILSTOP :
        react_e'(cfg.react[source]);
  end

  // --------------------------------------------------------------------------
  // Double-storage check
  // --------------------------------------------------------------------------
  logic reg_err_r;
  logic reg_ce_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_err_r <= 1'b0;
      reg_ce_r  <= 1'b0;
    end else begin
      reg_err_r <= |field_error;
      reg_ce_r  <= |field_corrected;
    end
  end

  assign o_src_reg    = '{t: ~reg_err_r, f: 1'b0};
  assign o_src_reg_ce = '{t: ~reg_ce_r, f: 1'b0};

  // --------------------------------------------------------------------------
  // Repair hold-off
  // --------------------------------------------------------------------------
  // The flags rise in the cycle after a first reload of the select or
  // injection copies, and after the sweep's hold-off test. The second flag is
  // stored inverted, and each is kept from rising twice in a row on its own
  // state, so that a stuck repair term cannot hold off the fault unit's
  // check for good.
  logic repair;
  (* keep *)
  logic hold_r;
  logic hold_nxt;
  (* keep *)
  logic hold_inv_r;
  logic hold_inv_nxt;

  assign repair       = field_repair[FIELD_SELECT] | field_repair[FIELD_GATE];
  assign hold_nxt     = (repair & ~hold_r) | i_sweep_hold;
  assign hold_inv_nxt = ~((repair & hold_inv_r) | i_check_hold);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r     <= 1'b0;
      hold_inv_r <= 1'b1;
    end else begin
      hold_r     <= hold_nxt;
      hold_inv_r <= hold_inv_nxt;
    end
  end

  assign o_repair_hold     = '{t: hold_r, f: hold_inv_r};

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_skew            = cfg.skew;
  assign o_epoch_timer     = cfg.epoch_timer;
  assign o_fault_limit     = cfg.fault_limit;
  assign o_clear_epochs    = cfg.clear_epochs;
  assign o_hw_bursts       = cfg.hw_bursts;
  assign o_hw_beats        = cfg.hw_beats;
  assign o_undo_hw         = cfg.undo_hw;
  assign o_selftest_period = cfg.selftest_period;
  assign o_scrub_en        = cfg.scrub_en;
  assign o_region_en       = cfg.region_en;
  assign o_inject          = cfg.inject;
  assign o_wdt_enable      = cfg.wdt_enable;
  assign o_wdt_min         = cfg.wdt_min;
  assign o_wdt_max         = cfg.wdt_max;
  assign o_clkmon_enable   = cfg.clkmon_enable;
  assign o_clkmon_window   = cfg.clkmon_window;
  assign o_clkmon_low      = cfg.clkmon_low;
  assign o_clkmon_high     = cfg.clkmon_high;

  for (genvar region = 0; region < NUM_REGIONS; region++) begin : g_region
    assign o_region_base[region]  = cfg.region_base[region];
    assign o_region_limit[region] = cfg.region_limit[region];
  end

  assign o_react = react;

  // --------------------------------------------------------------------------
  // Select sweep
  // --------------------------------------------------------------------------
  // The fault unit reads the select codes and gate injections through these
  // outputs, and the code and spread parts of the sweep replace them. The
  // check outputs come from their own inverted copies and their own sweep
  // drive, so a stuck line differs from its check.
  for (genvar source = 0; source < NUM_SRC; source++) begin : g_select
    logic [SELECT_W-1:0] sweep_code;
    logic [SELECT_W-1:0] check_code;

    assign sweep_code = i_sweep_spread ? spread_code(source) : i_sweep_select ^ sweep_key(source);
    assign check_code = i_check_spread ? spread_code(source) : i_check_select ^ sweep_key(source);
    assign o_select[source] = i_sweep ? sweep_code : select_r[source];
    assign o_select_check[source] = i_check_sweep ? check_code : ~check_inv_r[source];
    assign o_stop_check[source] = ~react_inv[source][REACT_W-1];
  end

  assign o_gate_inject = i_sweep ? i_sweep_inject : gate_r;
  assign o_gate_check  = i_check_sweep ? i_check_inject : ~gate_inv_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  safe_cfg_t cfg_lock_view;
  safe_cfg_t cfg_fcu_view;
  logic [NUM_FIELDS-1:0] field_disturbed;
  logic busy;

  // Upsets and their repair change stored values without a write, so the
  // checks that assume a quiet store are not applied while any field is
  // disturbed.
  for (genvar field = 0; field < NUM_FIELDS; field++) begin : g_disturbed
    assign field_disturbed[field] = g_field[field].u_copies.disturbed;
  end

  assign busy = |field_disturbed;

  always_comb begin
    cfg_lock_view        = cfg;
    cfg_lock_view.react  = '0;
    cfg_lock_view.inject = '0;
    cfg_fcu_view         = '0;
    cfg_fcu_view.react   = cfg.react;
    cfg_fcu_view.inject  = cfg.inject;
  end

  a_lock_cfg_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_cfg && !busy |=> busy || $stable(
      cfg_lock_view
  ));

  a_lock_fcu_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_fcu && !busy |=> busy || $stable(
      cfg_fcu_view
  ));

  a_error_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |field_error |=> o_src_reg.t == o_src_reg.f);

  a_correction_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |field_corrected |=> o_src_reg_ce.t == o_src_reg_ce.f);

  a_quiet_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    field_error == '0 && field_corrected == '0 |=> o_src_reg == TR_OK && o_src_reg_ce == TR_OK);

  for (genvar source = 0; source < NUM_SRC; source++) begin : g_copy_check
    a_select_copies_follow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !busy |-> select_r[source] == (cfg.react[source] ^ sweep_flip_r));

    a_check_copies_follow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !busy |-> check_inv_r[source] == ~select_r[source]);
  end

  a_gate_copies_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !busy |-> gate_r == (cfg.inject ^ sweep_walk_r) && gate_inv_r == ~(cfg.inject ^ check_walk_r));

  // The hold-off test walks one injection of the first drive alone
  a_walk_flips_codes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |i_sweep_walk && i_check_walk == i_sweep_walk |-> |i_sweep_flip);

  a_check_drive_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    {i_check_sweep, i_check_spread, i_check_select, i_check_inject, i_check_flip, i_check_hold} ==
    {i_sweep, i_sweep_spread, i_sweep_select, i_sweep_inject, i_sweep_flip, i_sweep_hold} &&
    (i_check_walk & ~i_sweep_walk) == '0);

  a_hold_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r != hold_inv_r);

  a_hold_after_repair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) repair && !hold_r |=> hold_r);
`endif

endmodule
