// ============================================================================
// tb_trace.sv  Trace of the self-test patterns for fault simulation
// ============================================================================

module tb_trace #(
    parameter int CORES = 2
);

  import hwd_pkg::*;
  import hwd_regs_pkg::*;
  import hwd_tr_tree_pkg::*;

  localparam int TRACE_CYCLES = 180;

  logic i_clk;
  logic i_rst_n;

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = ~i_clk;
  end

  // --------------------------------------------------------------------------
  // Units, wired as in the block
  // --------------------------------------------------------------------------
  logic [CMP_W-1:0] vector;
  logic             test_start;
  logic             test_busy;
  logic             test_done;
  logic             test_pass;
  logic             test_failed;
  tr_t              alarm              [2];
  tr_t              src_alarm          [2];
  tr_t              src_test;
  logic             gate_test;
  logic             gate_probe         [2];
  logic             cmp_fence_reopen   [2];
  logic             cmp_fence_failstop [2];
  logic             cmp_fence_close;
  logic             cmp_fence_failstop_test;
  logic             seq_reopen         [2];
  logic             fence_reopen       [2];
  logic             fence_failstop     [2];
  logic             fence_close;
  logic             fence_open         [2];
  logic             fence_admit        [2];
  logic [      1:0] failsafe;
  tr_t              src_fence;

  // TCM check-bit compares of every bank with the block's register stages
  logic                   check_test;
  logic [ECC_CHECK_W-1:0] check_a;
  logic [ECC_CHECK_W-1:0] check_b;
  logic [  TCM_BANKS-1:0] check_diff;
  logic                   bank_test_r;
  logic [ECC_CHECK_W-1:0] bank_a_r;
  logic [ECC_CHECK_W-1:0] bank_b_r;
  logic [  TCM_BANKS-1:0] bank_differ;

  hwd_cmp #(
      .CORES(CORES)
  ) u_cmp (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_a                  (vector),
      .i_b                  (vector),
      .i_c                  (CORES == 3 ? vector : '0),
      .i_mask               ('{default: '0}),
      .o_minor              (),
      .i_test_start         (test_start),
      .i_test_abort         (1'b0),
      .o_test_busy          (test_busy),
      .o_test_done          (test_done),
      .o_test_pass          (test_pass),
      .o_alarm              (alarm),
      .o_src_alarm          (src_alarm),
      .o_src_test           (src_test),
      .o_test_failed        (test_failed),
      .o_gate_test          (gate_test),
      .i_gate_probe         (gate_probe),
      .o_fence_reopen       (cmp_fence_reopen),
      .o_fence_failstop     (cmp_fence_failstop),
      .o_fence_close        (cmp_fence_close),
      .o_fence_failstop_test(cmp_fence_failstop_test),
      .o_check_test         (check_test),
      .o_check_a            (check_a),
      .o_check_b            (check_b),
      .i_check_diff         (check_diff)
  );

  always_ff @(posedge i_clk) begin
    bank_test_r <= check_test;
    bank_a_r    <= check_a;
    bank_b_r    <= check_b;
    check_diff  <= bank_differ;
  end

  for (genvar bank = 0; bank < TCM_BANKS; bank++) begin : g_check_bank
    hwd_tcm_check_cmp u_check_cmp (
        .i_test      (bank_test_r),
        .i_test_a    (bank_a_r),
        .i_test_b    (bank_b_r),
        .i_data_check('0),
        .i_copy_check('0),
        .o_differ    (bank_differ[bank])
    );
  end

  logic failstop[2];
  logic recover_req;

  for (genvar copy = 0; copy < 2; copy++) begin : g_fence_term
    assign fence_reopen[copy]   = seq_reopen[copy] | cmp_fence_reopen[copy];
    assign fence_failstop[copy] = failstop[copy] | cmp_fence_failstop[copy];
  end

  assign fence_close = recover_req | cmp_fence_close;

  hwd_fence u_fence (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alarm        (alarm),
      .i_reopen       (fence_reopen),
      .i_failstop     (fence_failstop),
      .i_close        (fence_close),
      .i_recover      (recover_req),
      .i_test_active  (test_busy),
      .i_test_failstop(cmp_fence_failstop_test),
      .i_test_failed  (test_failed),
      .i_test_busy    (test_busy),
      .i_gate_test    (gate_test),
      .o_open         (fence_open),
      .o_admit        (fence_admit),
      .o_gate_probe   (gate_probe),
      .o_failsafe     (failsafe),
      .o_src_fence    (src_fence)
  );

  // Fault unit and the register block at its reset configuration
  tr_t                   src          [NUM_SRC];
  react_e                react        [NUM_SRC];
  logic   [SELECT_W-1:0] select       [NUM_SRC];
  logic   [SELECT_W-1:0] select_check [NUM_SRC];
  logic   [ NUM_SRC-1:0] inject;
  logic   [ NUM_SRC-1:0] stop_check;
  logic   [        15:0] sweep_period;
  logic   [ NUM_SRC-1:0] gate_inject;
  logic   [ NUM_SRC-1:0] gate_check;
  logic   [ NUM_SRC-1:0] status_clear;
  logic                  sweep;
  logic   [SELECT_W-1:0] sweep_flip;
  logic                  check_sweep;
  logic                  check_spread;
  logic   [SELECT_W-1:0] check_select;
  logic   [ NUM_SRC-1:0] check_inject;
  logic   [SELECT_W-1:0] check_flip;
  logic   [ NUM_SRC-1:0] check_walk;
  logic   [ NUM_SRC-1:0] sweep_walk;
  logic                  sweep_spread;
  logic   [SELECT_W-1:0] sweep_select;
  logic   [ NUM_SRC-1:0] sweep_inject;
  logic                  sweep_hold;
  logic                  check_hold;
  tr_t                   repair_hold;
  logic   [ NUM_SRC-1:0] status;
  logic                  first_valid;
  logic   [   SRC_W-1:0] first_src;
  logic                  irq;
  logic                  nmi;

  for (genvar source = 0; source < NUM_SRC; source++) begin : g_src
    assign src[source] = TR_OK;
  end

  hwd_fcu u_fcu (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_src         (src),
      .i_react       (react),
      .i_select      (select),
      .i_select_check(select_check),
      .i_inject      (inject),
      .i_stop_check  (stop_check),
      .i_gate_inject (gate_inject),
      .i_gate_check  (gate_check),
      .i_repair_hold (repair_hold),
      .i_status_clear(status_clear),
      .i_failstop_req(TR_OK),
      .i_sweep_period(sweep_period),
      .o_sweep       (sweep),
      .o_sweep_spread(sweep_spread),
      .o_sweep_select(sweep_select),
      .o_sweep_inject(sweep_inject),
      .o_sweep_flip  (sweep_flip),
      .o_sweep_walk  (sweep_walk),
      .o_sweep_hold  (sweep_hold),
      .o_check_sweep (check_sweep),
      .o_check_spread(check_spread),
      .o_check_select(check_select),
      .o_check_inject(check_inject),
      .o_check_flip  (check_flip),
      .o_check_walk  (check_walk),
      .o_check_hold  (check_hold),
      .o_status      (status),
      .o_first_valid (first_valid),
      .o_first_src   (first_src),
      .o_irq         (irq),
      .o_nmi         (nmi),
      .o_recover_req (recover_req),
      .o_failstop    (failstop)
  );

  logic [                APB_DATA_W-1:0] prdata;
  logic                                  pready;
  logic                                  pslverr;
  logic [                    SKEW_W-1:0] skew;
  logic [             EPOCH_TIMER_W-1:0] epoch_timer;
  logic [             FAULT_LIMIT_W-1:0] fault_limit;
  logic [            CLEAR_EPOCHS_W-1:0] clear_epochs;
  logic [               HW_BURSTS_W-1:0] hw_bursts;
  logic [                HW_BEATS_W-1:0] hw_beats;
  logic [                 UNDO_HW_W-1:0] undo_hw;
  logic [         SELFTEST_PERIOD_W-1:0] selftest_period;
  logic                                  scrub_en;
  logic                                  split_req;
  logic                                  lock_src;
  logic                                  sw_close;
  logic                                  selftest_req;
  logic [                  REGION_W-1:0] region_base     [    NUM_REGIONS];
  logic [                  REGION_W-1:0] region_limit    [    NUM_REGIONS];
  logic [               NUM_REGIONS-1:0] region_en;
  logic                                  wdt_enable;
  logic [               WDT_COUNT_W-1:0] wdt_min;
  logic [               WDT_COUNT_W-1:0] wdt_max;
  logic                                  wdt_kick;
  logic                                  wdt_bad_kick;
  logic                                  clkmon_enable;
  logic [           CLKMON_WINDOW_W-1:0] clkmon_window;
  logic [            CLKMON_COUNT_W-1:0] clkmon_low;
  logic [            CLKMON_COUNT_W-1:0] clkmon_high;
  logic [                 COUNTER_W-1:0] close_count     [NUM_CLOSE_CAUSE];
  tr_t                                   src_reg;
  tr_t                                   src_reg_ce;

  for (genvar cause = 0; cause < NUM_CLOSE_CAUSE; cause++) begin : g_close
    assign close_count[cause] = '0;
  end

  hwd_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (1'b0),
      .i_penable        (1'b0),
      .i_pwrite         (1'b0),
      .i_paddr          ('0),
      .i_pwdata         ('0),
      .i_pstrb          ('0),
      .i_pprot          ('0),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_skew           (skew),
      .o_epoch_timer    (epoch_timer),
      .o_fault_limit    (fault_limit),
      .o_clear_epochs   (clear_epochs),
      .o_hw_bursts      (hw_bursts),
      .o_hw_beats       (hw_beats),
      .o_undo_hw        (undo_hw),
      .o_selftest_period(selftest_period),
      .o_scrub_en       (scrub_en),
      .o_split_req      (split_req),
      .o_lock_src       (lock_src),
      .o_sw_close       (sw_close),
      .o_selftest_req   (selftest_req),
      .o_region_base    (region_base),
      .o_region_limit   (region_limit),
      .o_region_en      (region_en),
      .o_react          (react),
      .o_inject         (inject),
      .o_status_clear   (status_clear),
      .i_sweep          (sweep),
      .i_sweep_spread   (sweep_spread),
      .i_sweep_select   (sweep_select),
      .i_sweep_inject   (sweep_inject),
      .i_sweep_flip     (sweep_flip),
      .i_sweep_walk     (sweep_walk),
      .i_sweep_hold     (sweep_hold),
      .i_check_sweep    (check_sweep),
      .i_check_spread   (check_spread),
      .i_check_select   (check_select),
      .i_check_inject   (check_inject),
      .i_check_flip     (check_flip),
      .i_check_walk     (check_walk),
      .i_check_hold     (check_hold),
      .o_select         (select),
      .o_select_check   (select_check),
      .o_gate_inject    (gate_inject),
      .o_gate_check     (gate_check),
      .o_stop_check     (stop_check),
      .o_repair_hold    (repair_hold),
      .o_wdt_enable     (wdt_enable),
      .o_wdt_min        (wdt_min),
      .o_wdt_max        (wdt_max),
      .o_wdt_kick       (wdt_kick),
      .o_wdt_bad_kick   (wdt_bad_kick),
      .o_clkmon_enable  (clkmon_enable),
      .o_clkmon_window  (clkmon_window),
      .o_clkmon_low     (clkmon_low),
      .o_clkmon_high    (clkmon_high),
      .i_mode           (1'b0),
      .i_failstop       (1'b0),
      .i_fence_open     (1'b1),
      .i_active_ckpt    (1'b0),
      .i_seq_state      ('0),
      .i_fault_count    ('0),
      .i_ckpt_words     ('0),
      .i_fcu_status     (status),
      .i_first_valid    (first_valid),
      .i_first_src      (first_src),
      .i_epoch_count    ('0),
      .i_stall_cycles   ('0),
      .i_close_count    (close_count),
      .i_selftest_count ('0),
      .i_recovery_count ('0),
      .i_clkmon_count   ('0),
      .i_ref_in_reset   (1'b0),
      .o_src_reg        (src_reg),
      .o_src_reg_ce     (src_reg_ce)
  );

  // The sweep timer is cut short at the test start, so that the trace holds
  // the sweep from its first step.
  assign sweep_period = test_start ? '0 : selftest_period;

  // --------------------------------------------------------------------------
  // Trace
  // --------------------------------------------------------------------------
  // One line per unit and cycle from the test start: the comparator tree
  // leaves of copy 0, the fence inputs with the test's expected gate state,
  // and the fault unit inputs with its leaf phase. The check-bit compare
  // line gives the pair at the compare in every cycle in which the test
  // drives one, and the hold line the inputs of the fault unit's repair
  // hold-off.
  task automatic trace_cycle(int cycle);
    $write("cmp %0d %0d %0d ", cycle, test_busy, u_cmp.step_r);
    for (int leaf = CMP_W - 1; leaf >= 0; leaf--) begin
      $write("%b%b", u_cmp.copy0_leaf[leaf].t, u_cmp.copy0_leaf[leaf].f);
    end
    $write("\n");
    $write("fence %0d %0d %0d", cycle, test_busy, u_cmp.step_r);
    $write(" i_alarm=%b%b%b%b", alarm[0].t, alarm[0].f, alarm[1].t, alarm[1].f);
    $write(" i_reopen=%b%b", fence_reopen[0], fence_reopen[1]);
    $write(" i_failstop=%b%b", fence_failstop[0], fence_failstop[1]);
    $write(" i_close=%b i_test_failstop=%b", fence_close, cmp_fence_failstop_test);
    $write(" i_seq_reopen=%b%b", seq_reopen[0], seq_reopen[1]);
    $write(" i_test_reopen=%b%b", cmp_fence_reopen[0], cmp_fence_reopen[1]);
    $write(" i_stop=%b%b", failstop[0], failstop[1]);
    $write(" i_test_stop=%b%b", cmp_fence_failstop[0], cmp_fence_failstop[1]);
    $write(" i_recover=%b i_test_close=%b", recover_req, cmp_fence_close);
    $write(" i_test_active=%b i_test_failed=%b i_test_busy=%b", test_busy, test_failed, test_busy);
    $write(" i_gate_test=%b expect_open=%b", gate_test, u_cmp.gate_open);
    $write(" check=%b", u_cmp.check);
    $write(" probe=%b%b\n", gate_probe[0], gate_probe[1]);
    $write("fcu %0d %0d %0d %0d ", cycle, u_fcu.sweep_r, u_fcu.sweep_step_r, u_fcu.phase_r);
    for (int source = NUM_SRC - 1; source >= 0; source--) begin
      $write("%b%b%b%b%03b%03b", src[source].t, src[source].f, gate_inject[source], inject[source],
             select[source], select_check[source]);
    end
    $write("\n");
    $write("check %0d %b %b %b\n", cycle, bank_test_r, bank_a_r, bank_b_r);
    $write("regs %0d %b %b %b %b ", cycle, sweep, sweep_spread, sweep_select, sweep_inject);
    $write("%b %b %b %b ", check_sweep, check_spread, check_select, check_inject);
    $write("%b %b %b %b\n", u_regs.select_r, u_regs.check_inv_r, u_regs.gate_r, u_regs.gate_inv_r);
    $write("hold %0d %b%b %b %b %b %b\n", cycle, repair_hold.t, repair_hold.f, u_fcu.line_error,
           u_fcu.swept_r, u_fcu.stop_check_r, u_fcu.root_error_r);
  endtask

  // Input registers and verdict stage of copy 0 with three cores, printed
  // from a block of their own because the names exist only in that build
  event traced;
  int   traced_cycle;

  if (CORES == 3) begin : g_trace_triple
    always @(traced) begin
      $write("cmp3 %0d %0d %0d %b %b %b\n", traced_cycle, test_busy, u_cmp.step_r, u_cmp.copy0_a_r,
             u_cmp.copy0_b_r, u_cmp.g_triple.copy0_c_r);
      $write("vote %0d %b ", traced_cycle, u_cmp.check);
      for (int copy = 0; copy < 2; copy++) begin
        for (int core = 0; core < 3; core++) begin
          $write("%b%b", u_cmp.g_triple.word[copy][core].t, u_cmp.g_triple.word[copy][core].f);
        end
      end
      $write(" %b %b %b %b\n", u_cmp.g_triple.g_verdict[0].name_r,
             u_cmp.g_triple.g_verdict[0].minor_r, u_cmp.g_triple.g_verdict[0].no_major,
             u_cmp.g_triple.vote_mask[0]);
    end
  end

  logic passed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed <= 1'b0;
    end else if (test_done) begin
      passed <= test_pass;
    end
  end

  initial begin
    vector     = '0;
    test_start = 1'b0;
    seq_reopen = '{1'b0, 1'b0};
    i_rst_n    = 1'b0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (8) @(posedge i_clk);
    seq_reopen <= '{1'b1, 1'b1};
    @(posedge i_clk);
    seq_reopen <= '{1'b0, 1'b0};
    repeat (8) @(posedge i_clk);
    test_start <= 1'b1;
    @(posedge i_clk);
    test_start <= 1'b0;
    for (int cycle = 0; cycle < TRACE_CYCLES; cycle++) begin
      @(negedge i_clk);
      trace_cycle(cycle);
      traced_cycle = cycle;
      ->traced;
    end
    @(negedge i_clk);
    $display("trace: test %s", passed ? "passed" : "failed");
    $finish;
  end

endmodule
