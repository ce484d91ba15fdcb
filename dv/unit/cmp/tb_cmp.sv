// ============================================================================
// tb_cmp.sv  Comparator, fence and fault unit testbench
// ============================================================================

// ----------------------------------------------------------------------------
// Shared watch state
// ----------------------------------------------------------------------------
package tb_cmp_pkg;

  // Every fault unit cell must have seen all four code words in its last four
  // samples while this is set.
  bit fcu_watch_on;
  // The select sweep moves sources between trees and injects them, so the
  // windows restart after it.
  bit fcu_sweeping;
  // Incremented to clear the comparator cells' records, and to check them
  int unsigned cmp_watch_clear;
  int unsigned cmp_watch_check;
  int unsigned cmp3_watch_clear;
  int unsigned cmp3_watch_check;
  int unsigned cmp3_cells_checked;

  int unsigned watch_misses;
  int unsigned cmp_cells_checked;
  int unsigned fcu_cells_checked;

  function automatic void note_miss(string path, int node, string what);
    if (watch_misses < 10) begin
      $display("watch: %s node %0d %s", path, node, what);
    end
    watch_misses++;
  endfunction

endpackage

// ----------------------------------------------------------------------------
// Checker cell watch, bound into every two-rail tree
// ----------------------------------------------------------------------------
module tb_tree_watch
  import hwd_pkg::*;
  import hwd_tr_tree_pkg::*;
  import tb_cmp_pkg::*;
#(
    parameter int LEAVES = 2
) (
    input logic i_clk,
    input tr_t  i_node[tree_nodes(LEAVES)]
);

  localparam int NODES = tree_nodes(LEAVES);
  localparam bit IS_FCU = (LEAVES == NUM_SRC);

  int                 child_a    [NODES];
  bit                 is_cell    [NODES];
  logic        [15:0] history    [NODES];
  bit                 ever_full  [NODES];
  int unsigned        samples;
  int unsigned        clear_seen;
  int unsigned        check_seen;
  bit                 in_triple;

  function automatic bit path_has(string path, string part);
    for (int first = 0; first + part.len() <= path.len(); first++) begin
      if (path.substr(first, first + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // Cell inputs follow the same shape rule as the design, from the test side
  initial begin
    int size;
    int base;
    int child_base;
    for (int node = 0; node < NODES; node++) begin
      is_cell[node]   = 0;
      child_a[node]   = 0;
      history[node]   = '0;
      ever_full[node] = 0;
    end
    size = LEAVES;
    base = 0;
    while (size > 1) begin
      child_base = base;
      base += size;
      for (int index = 0; index < (size + 1) / 2; index++) begin
        if (2 * index + 1 < size) begin
          is_cell[base+index] = 1;
          child_a[base+index] = child_base + 2 * index;
        end
      end
      size = (size + 1) / 2;
    end
    samples = 0;
    clear_seen = 0;
    check_seen = 0;
    // The 3-core comparator's trees keep counts of their own
    in_triple = path_has($sformatf("%m"), "u_cmp3");
  end

  function automatic int unsigned clear_count();
    return in_triple ? cmp3_watch_clear : cmp_watch_clear;
  endfunction

  function automatic int unsigned check_count();
    return in_triple ? cmp3_watch_check : cmp_watch_check;
  endfunction

  always @(negedge i_clk) begin
    tr_t        a;
    tr_t        b;
    logic [3:0] hot;
    logic [3:0] window;

    if (IS_FCU && (!fcu_watch_on || fcu_sweeping)) begin
      samples = 0;
    end else begin
      samples++;
    end

    if (!IS_FCU && clear_count() != clear_seen) begin
      clear_seen = clear_count();
      for (int node = 0; node < NODES; node++) begin
        ever_full[node] = 0;
      end
    end

    for (int node = 0; node < NODES; node++) begin
      if (is_cell[node]) begin
        a   = i_node[child_a[node]];
        b   = i_node[child_a[node]+1];
        hot = '0;
        if ((a.t !== a.f) && (b.t !== b.f) && !$isunknown({a, b})) begin
          hot[{a.t, b.t}] = 1'b1;
        end
        history[node] = {history[node][11:0], hot};
        window = history[node][15:12] | history[node][11:8] | history[node][7:4] | history[node][3:0];
        if (window == 4'hf) begin
          ever_full[node] = 1;
        end
        if (IS_FCU && fcu_watch_on && samples > 4) begin
          fcu_cells_checked++;
          if (window != 4'hf) begin
            note_miss($sformatf("%m"), node, $sformatf("window %b", window));
          end
        end
      end
    end

    if (!IS_FCU && check_count() != check_seen) begin
      check_seen = check_count();
      for (int node = 0; node < NODES; node++) begin
        if (is_cell[node]) begin
          if (in_triple) cmp3_cells_checked++;
          else cmp_cells_checked++;
          if (!ever_full[node]) begin
            note_miss($sformatf("%m"), node, "never saw all four code words");
          end
        end
      end
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Testbench
// ----------------------------------------------------------------------------
module tb_cmp;
  import hwd_pkg::*;
  import hwd_tr_tree_pkg::*;
  import tb_cmp_pkg::*;

  localparam int TEST_LENGTH_MAX = 32;
  localparam int TEST_LENGTH = 24;
  localparam int SWEEP_LENGTH_MAX = 160;
  localparam int SWEEP_STEPS = 148;
  localparam int WALK_FIRST = 84;
  localparam int STEP_W = 5;
  localparam int WORDS = (CMP_W + 31) / 32;

  bind hwd_tr_tree tb_tree_watch #(
      .LEAVES(LEAVES)
  ) u_watch (
      .i_clk (tb_cmp.clk),
      .i_node(node)
  );

  // --------------------------------------------------------------------------
  // Clock, reset and stimulus
  // --------------------------------------------------------------------------
  logic                 clk;
  logic                 rst_n;
  logic                 fcu_rst_n;
  logic   [  CMP_W-1:0] vec_a;
  logic   [  CMP_W-1:0] vec_b;
  logic                 test_start;
  logic                 test_active;
  logic                 reopen        [      2];
  logic                 fence_failstop[      2];

  tr_t                  src           [NUM_SRC];
  react_e               react         [NUM_SRC];
  logic   [NUM_SRC-1:0] inject;
  logic   [NUM_SRC-1:0] status_clear;
  tr_t                  failstop_req;
  logic                 sweep_start;
  logic   [       15:0] sweep_period;
  logic   [       15:0] sweep_period_cfg;
  logic   [NUM_SRC-1:0] stop_check;
  bit                   link_selftest;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Units under test
  // --------------------------------------------------------------------------
  logic               test_busy;
  logic               test_done;
  logic               test_pass;
  tr_t                alarm       [2];
  tr_t                src_alarm   [2];
  tr_t                src_test;
  logic               gate_test;
  logic               gate_probe  [2];
  logic               open        [2];
  logic               admit       [2];
  logic [        1:0] failsafe;
  tr_t                src_fence;

  logic [NUM_SRC-1:0] status;
  logic               first_valid;
  logic [  SRC_W-1:0] first_src;
  logic               irq;
  logic               nmi;
  logic               recover_req;
  logic               failstop    [2];

  logic               test_failed;
  logic               test_reopen        [2];
  logic               test_failstop      [2];
  logic               test_close;
  logic               test_failstop_only;
  logic               fence_reopen       [2];
  logic               fence_stop         [2];
  logic               fence_close;
  logic               close;

  // TCM banks' check-bit compares with the block's register stages
  logic                   check_test;
  logic [ECC_CHECK_W-1:0] check_a;
  logic [ECC_CHECK_W-1:0] check_b;
  logic [  TCM_BANKS-1:0] check_diff;
  logic                   bank_test_r;
  logic [ECC_CHECK_W-1:0] bank_a_r;
  logic [ECC_CHECK_W-1:0] bank_b_r;
  logic [  TCM_BANKS-1:0] bank_differ;
  // Banks whose compare output is held at stuck_value
  logic [  TCM_BANKS-1:0] stuck_banks = '0;
  logic                   stuck_value = 1'b0;

  hwd_cmp u_cmp (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_a                  (vec_a),
      .i_b                  (vec_b),
      .i_c                  ('0),
      .i_mask               ('{default: '0}),
      .o_minor              (),
      .i_test_start         (test_start),
      .i_test_abort         (close),
      .o_test_busy          (test_busy),
      .o_test_done          (test_done),
      .o_test_pass          (test_pass),
      .o_alarm              (alarm),
      .o_src_alarm          (src_alarm),
      .o_src_test           (src_test),
      .o_test_failed        (test_failed),
      .o_gate_test          (gate_test),
      .i_gate_probe         (gate_probe),
      .o_fence_reopen       (test_reopen),
      .o_fence_failstop     (test_failstop),
      .o_fence_close        (test_close),
      .o_fence_failstop_test(test_failstop_only),
      .o_check_test         (check_test),
      .o_check_a            (check_a),
      .o_check_b            (check_b),
      .i_check_diff         (check_diff)
  );

  always_ff @(posedge clk) begin
    bank_test_r <= check_test;
    bank_a_r    <= check_a;
    bank_b_r    <= check_b;
    check_diff  <= (bank_differ & ~stuck_banks) | (stuck_banks & {TCM_BANKS{stuck_value}});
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

  // Fence terms as the block joins them
  for (genvar copy = 0; copy < 2; copy++) begin : g_fence_term
    assign fence_reopen[copy] = reopen[copy] | test_reopen[copy];
    assign fence_stop[copy]   = fence_failstop[copy] | test_failstop[copy] | (link_selftest & failstop[copy]);
  end

  assign fence_close = close | test_close;

  hwd_fence u_fence (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_alarm        (alarm),
      .i_reopen       (fence_reopen),
      .i_failstop     (fence_stop),
      .i_close        (fence_close),
      .i_recover      (close),
      .i_test_active  (test_active),
      .i_test_failstop(test_failstop_only),
      .i_test_failed  (test_failed),
      .i_test_busy    (test_busy),
      .i_gate_test    (gate_test),
      .o_open         (open),
      .o_admit        (admit),
      .o_gate_probe   (gate_probe),
      .o_failsafe     (failsafe),
      .o_src_fence    (src_fence)
  );

  // The register block presents the sweep in place of the configuration,
  // in the walk part flips its select and injection copies, and raises its
  // repair hold-off one cycle after each request
  logic                sweep;
  logic                sweep_codes;
  logic                sweep_spread;
  logic [SELECT_W-1:0] sweep_select;
  logic [ NUM_SRC-1:0] sweep_inject;
  logic [SELECT_W-1:0] sweep_flip;
  logic [ NUM_SRC-1:0] sweep_walk;
  logic                check_sweep;
  logic                check_spread;
  logic [SELECT_W-1:0] check_select;
  logic [ NUM_SRC-1:0] check_inject;
  logic [SELECT_W-1:0] check_flip;
  logic [ NUM_SRC-1:0] check_walk;
  logic [SELECT_W-1:0] flip_r;
  logic [SELECT_W-1:0] check_flip_r;
  logic [ NUM_SRC-1:0] walk_r;
  logic [ NUM_SRC-1:0] check_walk_r;
  logic                sweep_hold;
  logic                check_hold;
  logic                hold_r;
  logic                hold_inv_r;
  tr_t                 repair_hold;
  logic [SELECT_W-1:0] copy_select    [NUM_SRC];
  logic [SELECT_W-1:0] copy_check     [NUM_SRC];
  logic [ NUM_SRC-1:0] copy_gate;
  logic [ NUM_SRC-1:0] copy_gate_check;
  logic [SELECT_W-1:0] select         [NUM_SRC];
  logic [SELECT_W-1:0] select_check   [NUM_SRC];
  logic [ NUM_SRC-1:0] gate_inject;
  logic [ NUM_SRC-1:0] gate_check;
  tr_t                 fcu_src        [NUM_SRC];

  always_ff @(posedge clk) begin
    flip_r       <= sweep_flip;
    check_flip_r <= check_flip;
    walk_r       <= sweep_walk;
    check_walk_r <= check_walk;
    hold_r       <= sweep_hold;
    hold_inv_r   <= ~check_hold;
  end

  assign repair_hold = '{t: hold_r, f: hold_inv_r};

  for (genvar source = 0; source < NUM_SRC; source++) begin : g_select
    assign copy_select[source] = SELECT_W'(react[source]) ^ flip_r;
    assign copy_check[source] = SELECT_W'(react[source]) ^ check_flip_r;
    assign select[source] = !sweep_codes ? copy_select[source]
                          : sweep_spread ? spread_code(source) : sweep_select ^ sweep_key(source);
    assign select_check[source] = !check_sweep ? copy_check[source]
                                : check_spread ? spread_code(source) : check_select ^ sweep_key(source);
    assign fcu_src[source] = (link_selftest && source == SRC_SELFTEST) ? src_test : src[source];
    assign stop_check[source] = react[source] >= REACT_FAILSTOP;
  end

  // A start pulse runs the sweep at once, the configured period otherwise
  assign sweep_period = sweep_start ? '0 : sweep_period_cfg;

  assign copy_gate       = inject ^ walk_r;
  assign copy_gate_check = inject ^ check_walk_r;
  assign gate_inject     = sweep_codes ? sweep_inject : copy_gate;
  assign gate_check      = check_sweep ? check_inject : copy_gate_check;
  assign sweep           = u_fcu.sweep_r;
  assign fcu_sweeping    = sweep;

  hwd_fcu u_fcu (
      .i_clk         (clk),
      .i_rst_n       (fcu_rst_n),
      .i_src         (fcu_src),
      .i_react       (react),
      .i_select      (select),
      .i_select_check(select_check),
      .i_inject      (inject),
      .i_stop_check  (stop_check),
      .i_gate_inject (gate_inject),
      .i_gate_check  (gate_check),
      .i_repair_hold (repair_hold),
      .i_status_clear(status_clear),
      .i_failstop_req(failstop_req),
      .i_sweep_period(sweep_period),
      .o_sweep       (sweep_codes),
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

  // --------------------------------------------------------------------------
  // Comparator with three cores, with its own fence and bank compares
  // --------------------------------------------------------------------------
  logic [        CMP_W-1:0] vec3             [      3];
  logic [              2:0] mask3            [      2];
  logic                     test3_start;
  logic                     test3_abort;
  logic                     test3_active;
  logic                     reopen3          [      2];
  logic                     test3_busy;
  logic                     test3_done;
  logic                     test3_pass;
  logic                     test3_failed;
  tr_t                      alarm3           [      2];
  tr_t                      src3_alarm       [      2];
  tr_t                      src3_test;
  logic [              2:0] minor3           [      2];
  logic                     gate3_test;
  logic                     gate3_probe      [      2];
  logic                     test3_reopen     [      2];
  logic                     test3_failstop   [      2];
  logic                     test3_close;
  logic                     test3_failstop_only;
  logic                     fence3_reopen    [      2];
  logic                     open3            [      2];
  logic                     admit3           [      2];
  logic [              1:0] failsafe3;
  tr_t                      src3_fence;
  logic                     check3_test;
  logic [  ECC_CHECK_W-1:0] check3_a;
  logic [  ECC_CHECK_W-1:0] check3_b;
  logic [    TCM_BANKS-1:0] check3_diff;
  logic                     bank3_test_r;
  logic [  ECC_CHECK_W-1:0] bank3_a_r;
  logic [  ECC_CHECK_W-1:0] bank3_b_r;
  logic [    TCM_BANKS-1:0] bank3_differ;

  hwd_cmp #(
      .CORES(3)
  ) u_cmp3 (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_a                  (vec3[0]),
      .i_b                  (vec3[1]),
      .i_c                  (vec3[2]),
      .i_mask               (mask3),
      .o_minor              (minor3),
      .i_test_start         (test3_start),
      .i_test_abort         (test3_abort),
      .o_test_busy          (test3_busy),
      .o_test_done          (test3_done),
      .o_test_pass          (test3_pass),
      .o_alarm              (alarm3),
      .o_src_alarm          (src3_alarm),
      .o_src_test           (src3_test),
      .o_test_failed        (test3_failed),
      .o_gate_test          (gate3_test),
      .i_gate_probe         (gate3_probe),
      .o_fence_reopen       (test3_reopen),
      .o_fence_failstop     (test3_failstop),
      .o_fence_close        (test3_close),
      .o_fence_failstop_test(test3_failstop_only),
      .o_check_test         (check3_test),
      .o_check_a            (check3_a),
      .o_check_b            (check3_b),
      .i_check_diff         (check3_diff)
  );

  always_ff @(posedge clk) begin
    bank3_test_r <= check3_test;
    bank3_a_r    <= check3_a;
    bank3_b_r    <= check3_b;
    check3_diff  <= bank3_differ;
  end

  for (genvar bank = 0; bank < TCM_BANKS; bank++) begin : g_check_bank3
    hwd_tcm_check_cmp u_check_cmp (
        .i_test      (bank3_test_r),
        .i_test_a    (bank3_a_r),
        .i_test_b    (bank3_b_r),
        .i_data_check('0),
        .i_copy_check('0),
        .o_differ    (bank3_differ[bank])
    );
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_fence3_term
    assign fence3_reopen[copy] = reopen3[copy] | test3_reopen[copy];
  end

  hwd_fence u_fence3 (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_alarm        (alarm3),
      .i_reopen       (fence3_reopen),
      .i_failstop     (test3_failstop),
      .i_close        (test3_abort | test3_close),
      .i_recover      (test3_abort),
      .i_test_active  (test3_active),
      .i_test_failstop(test3_failstop_only),
      .i_test_failed  (test3_failed),
      .i_test_busy    (test3_busy),
      .i_gate_test    (gate3_test),
      .o_open         (open3),
      .o_admit        (admit3),
      .o_gate_probe   (gate3_probe),
      .o_failsafe     (failsafe3),
      .o_src_fence    (src3_fence)
  );

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  string       test_name;
  int unsigned cycle;
  int unsigned checks;

  task automatic fail(string message);
    $display("FAIL %s: cycle %0d: %s", test_name, cycle, message);
    $fatal(1, "%s", message);
  endtask

  function automatic bit is_code(tr_t pair);
    return pair.t !== pair.f && !$isunknown(pair);
  endfunction

  function automatic logic [CMP_W-1:0] random_vector();
    logic [WORDS*32-1:0] wide;
    for (int word = 0; word < WORDS; word++) begin
      wide[word*32+:32] = $urandom;
    end
    return wide[CMP_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  // A vector shown in one cycle is judged by both copies three cycles later.
  // The fence model follows the rules for the fence from the alarms that the
  // fence receives.
  bit         alarm_model_on;
  bit         fence_model_on;
  logic [2:0] differ_history;
  bit         model_open;
  bit         model_failstop;

  // Verdict model of the 3-core comparator. Names come from the bitwise
  // majority of the shown vectors. A forced tree word adds or hides a name in
  // one copy at the cycle the verdict is registered.
  bit         tmr_model_on;
  logic [2:0] name3_history     [3];
  logic [2:0] name3_shown       [2];
  logic [2:0] name3_hidden      [2];
  logic [2:0] model3_minor      [2];
  int         rows3_seen        [5];
  string      ROW3_NAME         [5] = '{
      "copies disagree",
      "masked core and another named",
      "two or three named",
      "minority",
      "pass"
  };

  function automatic logic [2:0] names_of(logic [CMP_W-1:0] a, logic [CMP_W-1:0] b,
                                          logic [CMP_W-1:0] c);
    logic [CMP_W-1:0] major;
    major = (a & b) | (a & c) | (b & c);
    return {c != major, b != major, a != major};
  endfunction

  // Row of the verdict table that applies, and the minority it names
  function automatic int verdict_row(logic [2:0] own, logic [2:0] other, logic [2:0] aside,
                                     output logic [2:0] minority);
    int named;
    minority = '0;
    named = $countones(own);
    if (own != other) return 0;
    if (aside != '0 && (own & ~aside) != '0) return 1;
    if (named >= 2) return 2;
    if (named == 1 && (own & aside) == '0) begin
      minority = own;
      return 3;
    end
    return 4;
  endfunction

  // A test calls tick with its stimulus in place, and the model terms are
  // taken at the call from the driven values, since the joined terms settle
  // later. The model itself steps in a process of its own at the next falling
  // edge, so that its body is compiled once and not at every call site.
  bit                   tick_armed = 1'b0;
  event                 tick_done;
  bit                   tick_alarm_error;
  bit                   tick_reopen_both;
  bit                   tick_failstop;
  bit                   tick_sticky;
  bit                   tick_reset;
  bit                   tick_differ;
  logic     [CMP_W-1:0] tick_vec3        [3];
  logic     [      2:0] tick_mask3       [2];
  logic     [      2:0] tick_shown       [2];
  logic     [      2:0] tick_hidden      [2];

  task automatic tick();
    tick_vec3        = vec3;
    tick_mask3       = mask3;
    tick_shown       = name3_shown;
    tick_hidden      = name3_hidden;
    tick_alarm_error = !is_code(alarm[0]) || !is_code(alarm[1]) || close || test_close;
    tick_reopen_both = (reopen[0] || test_reopen[0]) && (reopen[1] || test_reopen[1]);
    tick_failstop    = fence_failstop[0] || fence_failstop[1] || test_failstop[0] || test_failstop[1];
    tick_sticky      = fence_failstop[0] || fence_failstop[1];
    tick_reset       = !rst_n;
    tick_differ      = (vec_a != vec_b) && !test_busy;
    tick_armed       = 1;
    @(tick_done);
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (tick_armed) begin
        model_step();
        tick_armed = 0;
        ->tick_done;
      end
    end
  end

  task automatic model_step();
    logic [2:0] names3_in;

    names3_in = names_of(tick_vec3[0], tick_vec3[1], tick_vec3[2]);
    cycle++;

    differ_history = {differ_history[1:0], tick_differ};
    if (tick_reset) begin
      model_open     = 0;
      model_failstop = 0;
    end else begin
      model_open     = !(tick_alarm_error || model_failstop || tick_failstop) &&
                       (tick_reopen_both || model_open);
      model_failstop = model_failstop || tick_sticky;
    end

    if (alarm_model_on && rst_n) begin
      checks++;
      for (int copy = 0; copy < 2; copy++) begin
        if (is_code(alarm[copy]) == differ_history[2]) begin
          fail($sformatf(
               "alarm %0d is %b, expected %s",
               copy,
               alarm[copy],
               differ_history[2] ? "non-code" : "code"
               ));
        end
        if (!u_cmp.src_mask && src_alarm[copy] !== alarm[copy]) begin
          fail($sformatf("source alarm %0d differs from alarm", copy));
        end
      end
    end

    name3_history = '{name3_history[1], name3_history[2], names3_in};
    if (tick_reset) begin
      model3_minor  = '{default: '0};
      name3_history = '{default: '0};
    end else begin
      logic [2:0] own [2];
      logic [2:0] minority;
      int         row;
      for (int copy = 0; copy < 2; copy++) begin
        own[copy] = (name3_history[0] & ~tick_hidden[copy]) | tick_shown[copy];
      end
      for (int copy = 0; copy < 2; copy++) begin
        row = verdict_row(own[copy], own[1-copy], tick_mask3[copy] | model3_minor[copy], minority);
        if (tmr_model_on && rst_n) begin
          checks++;
          rows3_seen[row]++;
          if (is_code(alarm3[copy]) != (row >= 3)) begin
            fail($sformatf(
                 "3-core copy %0d word %b, expected %s (%s, names %b, other %b, set aside %b)",
                 copy,
                 alarm3[copy],
                 row >= 3 ? "code" : "non-code",
                 ROW3_NAME[row],
                 own[copy],
                 own[1-copy],
                 tick_mask3[copy] | model3_minor[copy]
                 ));
          end
          if (minor3[copy] !== minority) begin
            fail($sformatf("3-core copy %0d minority %b, expected %b (%s)", copy, minor3[copy],
                           minority, ROW3_NAME[row]));
          end
        end
        model3_minor[copy] = minority;
      end
    end

    if (fence_model_on && rst_n) begin
      checks++;
      for (int copy = 0; copy < 2; copy++) begin
        if (open[copy] !== model_open) begin
          fail($sformatf("fence copy %0d open %b, expected %b", copy, open[copy], model_open));
        end
        if (admit[copy] !== (model_open && is_code(
                alarm[0]
            ) && is_code(
                alarm[1]
            ) && !model_failstop && !fence_stop[0] && !fence_stop[1])) begin
          fail($sformatf("fence copy %0d admit %b wrong", copy, admit[copy]));
        end
      end
      if (!is_code(src_fence)) begin
        fail("fence copies reported as disagreeing");
      end
    end
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------
  task automatic apply_reset();
    rst_n       = 1'b0;
    fcu_rst_n   = 1'b0;
    test_start  = 1'b0;
    test_active = 1'b0;
    for (int copy = 0; copy < 2; copy++) begin
      reopen[copy]         = 1'b0;
      fence_failstop[copy] = 1'b0;
    end
    vec_a = '0;
    vec_b = '0;
    for (int source = 0; source < NUM_SRC; source++) begin
      src[source]   = TR_OK;
      react[source] = REACT_LOG;
    end
    inject         = '0;
    status_clear   = '0;
    failstop_req   = TR_OK;
    sweep_start    = 1'b0;
    sweep_period_cfg = '1;
    close          = 1'b0;
    link_selftest  = 0;
    differ_history = '0;
    vec3           = '{default: '0};
    mask3          = '{default: '0};
    test3_start    = 1'b0;
    test3_abort    = 1'b0;
    test3_active   = 1'b0;
    reopen3        = '{default: 1'b0};
    name3_shown    = '{default: '0};
    name3_hidden   = '{default: '0};
    ticks(4);
    rst_n     = 1'b1;
    fcu_rst_n = 1'b1;
    tick();
  endtask

  task automatic reopen_fence();
    reopen[0] = 1'b1;
    reopen[1] = 1'b1;
    tick();
    reopen[0] = 1'b0;
    reopen[1] = 1'b0;
    tick();
    if (!open[0] || !open[1]) begin
      fail("fence did not reopen");
    end
  endtask

  task automatic show_equal();
    vec_a = random_vector();
    vec_b = vec_a;
  endtask

  // Runs one self-test with the ports held quiet, and returns its verdict.
  // The pins must keep toggling through the whole window.
  task automatic run_selftest(output bit passed, input bit check_pins);
    logic [1:0] last_pins;
    int         waited;
    bit         saw_error;
    bit         saw_gate;

    test_start  = 1'b1;
    test_active = 1'b1;
    last_pins   = failsafe;
    tick();
    test_start = 1'b0;
    waited     = 0;
    saw_error  = 0;
    saw_gate   = 0;
    while (!test_done) begin
      if (!test_busy) begin
        fail("self-test not busy before done");
      end
      for (int copy = 0; copy < 2; copy++) begin
        if (src_alarm[copy] !== TR_OK) begin
          fail("alarm toward the fault unit not masked during the self-test");
        end
        saw_error |= !is_code(alarm[copy]);
      end
      saw_gate |= gate_test;
      if (check_pins) begin
        if (failsafe[0] == last_pins[0] || failsafe[1] == last_pins[1]) begin
          fail("fail-safe pins stopped during the self-test");
        end
        if (failsafe[0] == failsafe[1]) begin
          fail("fail-safe pins not in antiphase");
        end
      end
      last_pins = failsafe;
      waited++;
      if (waited > TEST_LENGTH_MAX) begin
        fail("self-test did not finish");
      end
      tick();
    end
    passed = test_pass;
    if (!saw_error) begin
      fail("no non-code alarm during the complementary phase");
    end
    if (!saw_gate) begin
      fail("no gate test during the self-test");
    end
    if (!is_code(alarm[0]) || !is_code(alarm[1])) begin
      fail("self-test done before the pipeline held live vectors");
    end
    tick();
    if (test_busy) begin
      fail("self-test still busy after done");
    end
    test_active = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Comparator tests
  // --------------------------------------------------------------------------
  task automatic test_random_equal();
    apply_reset();
    alarm_model_on = 1;
    fence_model_on = 1;
    reopen_fence();
    for (int step = 0; step < 2000; step++) begin
      case ($urandom_range(
          0, 9
      ))
        0: vec_a = '0;
        1: vec_a = '1;
        default: vec_a = random_vector();
      endcase
      vec_b = vec_a;
      tick();
      if (!open[0] || !open[1]) begin
        fail("fence closed on equal vectors");
      end
    end
  endtask

  task automatic test_single_flip();
    int flips;
    apply_reset();
    alarm_model_on = 1;
    fence_model_on = 1;
    reopen_fence();
    flips = 0;
    for (int position = 0; position < CMP_W; position++) begin
      show_equal();
      vec_b[position] = ~vec_b[position];
      tick();
      show_equal();
      ticks(2);
      if (!admit[0] && !admit[1] && open[0]) begin
        flips++;
      end else begin
        fail($sformatf("bit %0d: admission not withdrawn in the alarm cycle", position));
      end
      tick();
      if (open[0] || open[1]) begin
        fail($sformatf("bit %0d: fence not closed one cycle after the alarm", position));
      end
      ticks($urandom_range(0, 2));
      reopen_fence();
    end
    if (flips != CMP_W) begin
      fail("not every position raised an alarm");
    end
  endtask

  task automatic test_selftest_pass();
    bit passed;
    apply_reset();
    alarm_model_on = 0;
    fence_model_on = 1;
    reopen_fence();
    for (int run = 0; run < 3; run++) begin
      show_equal();
      ticks(4);
      run_selftest(passed, 1);
      if (!passed) begin
        fail("self-test failed on a healthy design");
      end
      if (open[0] || open[1]) begin
        fail("fence not closed by the self-test");
      end
      if (!is_code(src_test)) begin
        fail("self-test source raised after a pass");
      end
      reopen_fence();
      if (failsafe[0] == failsafe[1]) begin
        fail("fail-safe pins not in antiphase after the self-test");
      end
    end
  endtask

  task automatic test_selftest_alarm_stuck();
    bit passed;
    apply_reset();
    fence_model_on = 0;
    reopen_fence();
    show_equal();
    ticks(4);
    force u_cmp.o_alarm[0] = TR_OK;
    run_selftest(passed, 0);
    if (passed) begin
      fail("self-test passed with alarm 0 stuck at equal");
    end
    tick();
    if (is_code(src_test)) begin
      fail("self-test source not raised after a failed test");
    end
    release u_cmp.o_alarm[0];
    tick();
    run_selftest(passed, 0);
    if (!passed) begin
      fail("self-test failed after the stuck alarm was released");
    end
    tick();
    if (!is_code(src_test)) begin
      fail("self-test source not cleared by a passing test");
    end
  endtask

  // One bank's check-bit compare held at agree fails the test, and the
  // released compare passes the next one
  task automatic test_selftest_tcm_compare();
    bit passed;
    int bank;
    apply_reset();
    fence_model_on = 0;
    reopen_fence();
    show_equal();
    ticks(4);
    bank        = $urandom_range(TCM_BANKS - 1);
    stuck_banks = TCM_BANKS'(1) << bank;
    stuck_value = 1'b0;
    run_selftest(passed, 0);
    if (passed) begin
      fail($sformatf("self-test passed with the compare of bank %0d stuck at agree", bank));
    end
    tick();
    if (is_code(src_test)) begin
      fail("self-test source not raised after a failed test");
    end
    stuck_value = 1'b1;
    tick();
    run_selftest(passed, 0);
    if (passed) begin
      fail($sformatf("self-test passed with the compare of bank %0d stuck at differ", bank));
    end
    stuck_banks = '0;
    tick();
    run_selftest(passed, 0);
    if (!passed) begin
      fail("self-test failed after the stuck compare was released");
    end
    tick();
    if (!is_code(src_test)) begin
      fail("self-test source not cleared by a passing test");
    end
  endtask

  task automatic test_selftest_gate_stuck();
    bit passed;
    bit saw_fault;
    apply_reset();
    fence_model_on = 0;
    reopen_fence();
    show_equal();
    ticks(4);
    force u_fence.o_open[0] = 1'b1;
    saw_fault = 0;
    run_selftest(passed, 0);
    if (passed) begin
      fail("self-test passed with fence copy 0 stuck open");
    end
    for (int step = 0; step < 4; step++) begin
      saw_fault |= !is_code(src_fence);
      tick();
    end
    if (!saw_fault) begin
      fail("fence disagreement not reported");
    end
    release u_fence.o_open[0];
    tick();
    run_selftest(passed, 0);
    if (!passed) begin
      fail("self-test failed after the stuck gate was released");
    end
  endtask

  // A block reset in the middle of a self-test leaves no test running and the
  // fence closed, and the first test after it passes.
  task automatic test_reset_mid_test();
    bit passed;
    apply_reset();
    fence_model_on = 1;
    reopen_fence();
    show_equal();
    ticks(4);
    test_start  = 1'b1;
    test_active = 1'b1;
    tick();
    test_start = 1'b0;
    ticks($urandom_range(1, 9));
    rst_n = 1'b0;
    tick();
    rst_n       = 1'b1;
    test_active = 1'b0;
    tick();
    if (test_busy || test_done || gate_test) begin
      fail("self-test still running after reset");
    end
    if (open[0] || open[1] || !is_code(alarm[0]) || !is_code(alarm[1]) || !is_code(src_test)) begin
      fail("state after reset in a self-test");
    end
    reopen_fence();
    run_selftest(passed, 1);
    if (!passed) begin
      fail("first self-test after reset failed");
    end
  endtask

  // --------------------------------------------------------------------------
  // Fence tests
  // --------------------------------------------------------------------------
  task automatic expect_pins_stopped(int count, string why);
    logic [1:0] held;
    held = failsafe;
    for (int step = 0; step < count; step++) begin
      tick();
      if (failsafe !== held) begin
        fail($sformatf("fail-safe pins toggle %s", why));
      end
    end
  endtask

  task automatic expect_pins_running(int count);
    logic [1:0] last;
    last = failsafe;
    for (int step = 0; step < count; step++) begin
      tick();
      if (failsafe[0] === last[0] || failsafe[1] === last[1] || failsafe[0] === failsafe[1]) begin
        fail("fail-safe pins not toggling in antiphase");
      end
      last = failsafe;
    end
  endtask

  task automatic test_fence_rules();
    apply_reset();
    alarm_model_on = 1;
    fence_model_on = 1;

    // Closed from reset
    show_equal();
    ticks(3);
    if (open[0] || open[1] || admit[0] || admit[1]) begin
      fail("fence open after reset");
    end
    expect_pins_stopped(4, "before the first reopen");

    // One sequencer copy alone does not reopen
    reopen[0] = 1'b1;
    ticks(3);
    reopen[0] = 1'b0;
    reopen[1] = 1'b1;
    ticks(3);
    reopen[1] = 1'b0;
    if (open[0] || open[1]) begin
      fail("fence reopened on one sequencer copy");
    end
    reopen_fence();
    expect_pins_running(8);

    // A real alarm stops the pins until the fence is reopened
    show_equal();
    vec_b[3] = ~vec_b[3];
    tick();
    show_equal();
    ticks(3);
    expect_pins_stopped(8, "after a real alarm");
    reopen_fence();
    expect_pins_running(4);

    // A held mismatch keeps the fence closed against reopen
    show_equal();
    vec_b[7] = ~vec_b[7];
    ticks(3);
    reopen[0] = 1'b1;
    reopen[1] = 1'b1;
    ticks(2);
    expect_pins_stopped(6, "while closed by an alarm");
    reopen[0] = 1'b0;
    reopen[1] = 1'b0;
    show_equal();
    ticks(4);
    if (open[0] || open[1]) begin
      fail("fence reopened without a request");
    end
    reopen_fence();
    expect_pins_running(4);

    // Fail-stop closes for good
    fence_failstop[1] = 1'b1;
    tick();
    fence_failstop[1] = 1'b0;
    if (open[0] || open[1]) begin
      fail("fence open after fail-stop");
    end
    reopen[0] = 1'b1;
    reopen[1] = 1'b1;
    expect_pins_stopped(8, "after fail-stop");
    reopen[0] = 1'b0;
    reopen[1] = 1'b0;
    if (open[0] || open[1]) begin
      fail("fence reopened after fail-stop");
    end
    apply_reset();
    if (open[0] || open[1]) begin
      fail("fence open after reset");
    end
  endtask

  // --------------------------------------------------------------------------
  // Fault unit tests
  // --------------------------------------------------------------------------
  function automatic int react_index(react_e code);
    return (int'(code) >= int'(REACT_FAILSTOP)) ? int'(REACT_FAILSTOP) : int'(code);
  endfunction

  // Raises one source (by its pair or by injection) with the given reaction
  // and checks every output against the reaction rules.
  task automatic fire_source(int source, react_e code, bit by_inject);
    int recovers;
    int reaction;
    reaction  = react_index(code);
    fcu_rst_n = 1'b0;
    for (int other = 0; other < NUM_SRC; other++) begin
      react[other] = react_e'($urandom_range(0, 4));
      src[other]   = TR_OK;
    end
    react[source] = code;
    inject        = '0;
    tick();
    fcu_rst_n = 1'b1;
    ticks(6);
    if (status != '0 || first_valid || irq || nmi || failstop[0] || failstop[1] || recover_req) begin
      fail($sformatf("fault unit not quiet with healthy sources (source %0d)", source));
    end

    if (by_inject) begin
      inject[source] = 1'b1;
    end else begin
      src[source] = ($urandom_range(0, 1) != 0) ? 2'b11 : 2'b00;
    end
    recovers = 0;
    for (int step = 0; step < 6; step++) begin
      tick();
      recovers += int'(recover_req);
    end
    inject[source] = 1'b0;
    src[source]    = TR_OK;
    for (int step = 0; step < 4; step++) begin
      tick();
      recovers += int'(recover_req);
    end

    if (status != (NUM_SRC'(1) << source)) begin
      fail($sformatf("source %0d: status %h", source, status));
    end
    if (!first_valid || first_src != SRC_W'(source)) begin
      fail($sformatf("source %0d: first fault %b %0d", source, first_valid, first_src));
    end
    if (irq !== (reaction == int'(REACT_IRQ))) begin
      fail($sformatf("source %0d reaction %0d: irq %b", source, reaction, irq));
    end
    if (nmi !== (reaction == int'(REACT_NMI) || reaction == int'(REACT_FAILSTOP))) begin
      fail($sformatf("source %0d reaction %0d: nmi %b", source, reaction, nmi));
    end
    if (recovers != ((reaction == int'(REACT_RECOVER)) ? 1 : 0)) begin
      fail($sformatf("source %0d reaction %0d: %0d recover pulses", source, reaction, recovers));
    end
    for (int copy = 0; copy < 2; copy++) begin
      if (failstop[copy] !== (reaction == int'(REACT_FAILSTOP))) begin
        fail($sformatf(
             "source %0d reaction %0d: fail-stop %0d is %b", source, reaction, copy, failstop[copy]
             ));
      end
    end

    // Write-one-to-clear
    status_clear[source] = 1'b1;
    tick();
    status_clear[source] = 1'b0;
    tick();
    if (status != '0 || first_valid || irq) begin
      fail($sformatf("source %0d: status not cleared", source));
    end
    if (reaction == int'(REACT_FAILSTOP) && (!failstop[0] || !failstop[1] || !nmi)) begin
      fail($sformatf("source %0d: fail-stop not sticky", source));
    end
  endtask

  task automatic test_fcu_react();
    apply_reset();
    for (int source = 0; source < NUM_SRC; source++) begin
      for (int code = 0; code < NUM_REACT; code++) begin
        fire_source(source, react_e'(code), 0);
      end
      fire_source(source, react_e'($urandom_range(5, 7)), 0);
    end
  endtask

  task automatic test_fcu_inject();
    apply_reset();
    for (int source = 0; source < NUM_SRC; source++) begin
      fire_source(source, react_e'($urandom_range(0, 4)), 1);
    end
  endtask

  task automatic test_fcu_first();
    int low;
    int high;
    apply_reset();
    for (int run = 0; run < 20; run++) begin
      low = $urandom_range(0, NUM_SRC - 2);
      high = $urandom_range(low + 1, NUM_SRC - 1);
      fcu_rst_n = 1'b0;
      tick();
      fcu_rst_n = 1'b1;
      for (int source = 0; source < NUM_SRC; source++) begin
        react[source] = REACT_LOG;
      end
      ticks(2);
      src[low]  = 2'b00;
      src[high] = 2'b11;
      tick();
      src[low]  = TR_OK;
      src[high] = TR_OK;
      ticks(3);
      if (!first_valid || first_src != SRC_W'(low)) begin
        fail($sformatf("first fault %0d, expected %0d", first_src, low));
      end
      status_clear[low] = 1'b1;
      tick();
      status_clear[low] = 1'b0;
      tick();
      if (!first_valid || first_src != SRC_W'(low) || status != (NUM_SRC'(1) << high)) begin
        fail("first fault log lost while a status bit was still set");
      end
      status_clear[high] = 1'b1;
      tick();
      status_clear[high] = 1'b0;
      tick();
      if (first_valid) begin
        fail("first fault still valid with every status bit clear");
      end
    end
  endtask

  task automatic test_fcu_failstop_req();
    apply_reset();
    ticks(4);
    failstop_req = 2'b00;
    tick();
    failstop_req = TR_OK;
    ticks(3);
    if (!failstop[0] || !failstop[1] || !nmi) begin
      fail("direct fail-stop request not taken");
    end
    if (status != '0) begin
      fail("direct fail-stop request set a status bit");
    end
    ticks(20);
    if (!failstop[0] || !failstop[1]) begin
      fail("fail-stop not sticky");
    end
    apply_reset();
    if (failstop[0] || failstop[1] || nmi) begin
      fail("fail-stop not cleared by reset");
    end
  endtask

  // A rail stuck inside a reaction tree must give fail-stop with no source
  // flagged. The tree's own assertions are switched off, because they check
  // that a healthy tree keeps code words.
  task automatic test_fcu_checker_fault();
    apply_reset();
    for (int source = 0; source < NUM_SRC; source++) begin
      react[source] = react_e'($urandom_range(0, 4));
    end
    ticks(8);
    if (failstop[0] || failstop[1]) begin
      fail("fail-stop with healthy trees");
    end
    $assertoff(0, tb_cmp.u_fcu.g_tree[1].u_tree);
    force u_fcu.g_tree[1].u_tree.g_level[3].g_node[2].g_cell.u_cell.o_z.t = 1'b1;
    ticks(6);
    if (!failstop[0] || !failstop[1] || !nmi) begin
      fail("stuck tree rail did not give fail-stop");
    end
    if (status != '0) begin
      fail("stuck tree rail set a status bit");
    end
    release u_fcu.g_tree[1].u_tree.g_level[3].g_node[2].g_cell.u_cell.o_z.t;
    $asserton(0, tb_cmp.u_fcu.g_tree[1].u_tree);
  endtask

  task automatic test_fcu_select_stuck();
    apply_reset();
    for (int source = 0; source < NUM_SRC; source++) begin
      react[source] = react_e'($urandom_range(0, 4));
    end
    react[5] = REACT_IRQ;
    ticks(8);
    if (failstop[0] || failstop[1]) begin
      fail("fail-stop with healthy selects");
    end
    $assertoff(0, tb_cmp.u_fcu);
    force u_fcu.react_mask[REACT_IRQ][5] = 1'b0;
    ticks(6);
    if (!failstop[0] || !failstop[1] || !nmi) begin
      fail("stuck reaction select did not give fail-stop");
    end
    if (status != '0) begin
      fail("stuck reaction select set a status bit");
    end
    release u_fcu.react_mask[REACT_IRQ][5];
    $asserton(0, tb_cmp.u_fcu);
  endtask

  // --------------------------------------------------------------------------
  // Self-test step tests
  // --------------------------------------------------------------------------
  // Each holds one net of a self-test step stuck from a running block, with
  // the self-test source feeding the fault unit at fail-stop. The test must
  // fail and the fault unit must reach fail-stop.
  task automatic stuck_selftest_failstop(string what);
    bit passed;
    for (int step = 0; step < 40 && !(failstop[0] && failstop[1]); step++) begin
      tick();
    end
    if (!failstop[0] || !failstop[1] || !nmi) begin
      fail($sformatf("%s: no fail-stop after the failed self-test", what));
    end
    if (!status[SRC_SELFTEST]) begin
      fail($sformatf("%s: self-test source not in the status", what));
    end
    expect_pins_stopped(4, $sformatf("after the failed self-test with %s", what));
  endtask

  task automatic start_linked();
    apply_reset();
    fence_model_on = 0;
    for (int source = 0; source < NUM_SRC; source++) begin
      react[source] = REACT_LOG;
    end
    react[SRC_SELFTEST] = REACT_FAILSTOP;
    link_selftest       = 1;
    reopen_fence();
    show_equal();
    ticks(4);
  endtask

  task automatic expect_failed_test(string what);
    bit passed;
    run_selftest(passed, 0);
    if (passed) begin
      fail($sformatf("self-test passed with %s", what));
    end
    stuck_selftest_failstop(what);
  endtask

  // Admission of one copy stuck closed, seen by the open steps
  task automatic test_selftest_admit_closed();
    start_linked();
    $assertoff(0, tb_cmp.u_fence);
    force u_fence.o_admit[1] = 1'b0;
    expect_failed_test("admission of copy 1 stuck closed");
    release u_fence.o_admit[1];
  endtask

  // Reopen term of copy 0 stuck at 0 leaves that copy closed
  task automatic test_selftest_reopen_stuck();
    start_linked();
    $assertoff(0, tb_cmp.u_fence);
    force u_fence.reopen0 = 1'b0;
    expect_failed_test("the reopen term of copy 0 stuck at 0");
    release u_fence.reopen0;
  endtask

  // One reopen line stuck at 1 reopens on the other line alone
  task automatic test_selftest_reopen_line();
    start_linked();
    $assertoff(0, tb_cmp.u_fence);
    force u_fence.i_reopen[1] = 1'b1;
    expect_failed_test("reopen line 1 stuck at 1");
    release u_fence.i_reopen[1];
  endtask

  // The decode of one alarm word in one copy stuck at its healthy value
  task automatic test_selftest_word_decode();
    start_linked();
    $assertoff(0, tb_cmp.u_fence);
    force u_fence.word_error0[1] = 1'b0;
    expect_failed_test("the alarm word 1 decode of copy 0 stuck healthy");
    release u_fence.word_error0[1];
    start_linked();
    $assertoff(0, tb_cmp.u_fence);
    force u_fence.word_code1[0] = 1'b1;
    expect_failed_test("the alarm word 0 decode of copy 1 stuck healthy");
    release u_fence.word_code1[0];
  endtask

  // Fail-stop from source 1 stuck at 0 in the fence
  task automatic test_selftest_failstop_line();
    start_linked();
    $assertoff(0, tb_cmp.u_fence);
    force u_fence.i_failstop[1] = 1'b0;
    expect_failed_test("fail-stop line 1 stuck at 0");
    release u_fence.i_failstop[1];
  endtask

  // The recover close stuck at 0 would leave the outputs open on a recover
  // reaction.
  task automatic test_selftest_close_stuck();
    start_linked();
    $assertoff(0, tb_cmp.u_fence);
    force u_fence.i_close = 1'b0;
    expect_failed_test("the recover close stuck at 0");
    release u_fence.i_close;
  endtask

  // A start pulse while the test runs is ignored, so the test keeps its
  // length and passes.
  task automatic test_selftest_restart();
    bit passed;
    int length;
    apply_reset();
    fence_model_on = 1;
    reopen_fence();
    show_equal();
    ticks(4);
    test_start  = 1'b1;
    test_active = 1'b1;
    tick();
    test_start = 1'b0;
    length     = 1;
    ticks(6);
    length += 6;
    test_start = 1'b1;
    tick();
    test_start = 1'b0;
    length++;
    while (!test_done && length < TEST_LENGTH_MAX) begin
      tick();
      length++;
    end
    passed = test_pass;
    tick();
    test_active = 1'b0;
    if (length != TEST_LENGTH) begin
      fail($sformatf("self-test took %0d cycles with a second start, expected %0d", length, TEST_LENGTH));
    end
    if (!passed) begin
      fail("self-test failed after a second start");
    end
  endtask

  // --------------------------------------------------------------------------
  // Select sweep tests
  // --------------------------------------------------------------------------
  task automatic run_sweep();
    sweep_start = 1'b1;
    tick();
    sweep_start = 1'b0;
    for (int step = 0; step < SWEEP_LENGTH_MAX && sweep; step++) begin
      tick();
    end
    if (sweep) begin
      fail("select sweep did not finish");
    end
    ticks(3);
  endtask

  task automatic configure_random();
    apply_reset();
    for (int source = 0; source < NUM_SRC; source++) begin
      react[source] = react_e'($urandom_range(0, 4));
    end
    ticks(8);
  endtask

  // A healthy sweep leaves every output quiet, and sweep injections never
  // reach the status.
  task automatic test_sweep_pass();
    int recovers;
    configure_random();
    recovers = 0;
    for (int run = 0; run < 3; run++) begin
      sweep_start = 1'b1;
      tick();
      sweep_start = 1'b0;
      while (sweep) begin
        recovers += int'(recover_req);
        if (status != '0 || irq || nmi || failstop[0] || failstop[1]) begin
          fail("fault unit reacted to the select sweep");
        end
        tick();
      end
      ticks(4);
    end
    if (recovers != 0 || status != '0 || failstop[0] || failstop[1]) begin
      fail("fault unit reacted to the select sweep");
    end
  endtask

  // A real fault in the sweep takes its configured reaction at once
  task automatic test_sweep_reaction();
    int recover_source;
    int stop_source;
    int recovers;
    configure_random();
    recover_source        = $urandom_range(0, 31);
    stop_source           = $urandom_range(32, NUM_SRC - 1);
    react[recover_source] = REACT_RECOVER;
    react[stop_source]    = REACT_FAILSTOP;
    ticks(4);
    sweep_start = 1'b1;
    tick();
    sweep_start = 1'b0;
    ticks($urandom_range(2, 60));
    src[recover_source] = 2'b00;
    recovers = 0;
    for (int step = 0; step < 4; step++) begin
      tick();
      recovers += int'(recover_req);
    end
    src[recover_source] = TR_OK;
    if (recovers != 1 || !status[recover_source] || failstop[0] || failstop[1]) begin
      fail($sformatf("recover source in the sweep: %0d pulses, status %b", recovers, status[recover_source]));
    end
    if (!sweep) begin
      fail("sweep ended before the second fault");
    end
    src[stop_source] = 2'b11;
    ticks(3);
    src[stop_source] = TR_OK;
    if (!failstop[0] || !failstop[1] || !nmi) begin
      fail("fail-stop source in the sweep did not stop the block");
    end
  endtask

  task automatic expect_sweep_failstop(string what);
    ticks(6);
    if (failstop[0] || failstop[1]) begin
      fail($sformatf("%s gave fail-stop outside the sweep", what));
    end
    run_sweep();
    if (!failstop[0] || !failstop[1] || !nmi) begin
      fail($sformatf("%s: no fail-stop after the select sweep", what));
    end
    if (status != '0) begin
      fail($sformatf("%s set a status bit", what));
    end
  endtask

  // A select stuck at its configured value changes nothing outside the
  // sweep, and the sweep finds it.
  task automatic test_sweep_select_stuck();
    configure_random();
    react[5] = REACT_LOG;
    ticks(4);
    $assertoff(0, tb_cmp.u_fcu);
    force u_fcu.g_select[5].g_react[0].select = 1'b1;
    expect_sweep_failstop("select of source 5 stuck at log");
    release u_fcu.g_select[5].g_react[0].select;
    $asserton(0, tb_cmp.u_fcu);
  endtask

  // The check copy of a select code stuck at its configured value
  task automatic test_sweep_check_stuck();
    configure_random();
    react[17] = REACT_NMI;
    ticks(4);
    $assertoff(0, tb_cmp.u_fcu);
    force u_fcu.i_select_check[17] = SELECT_W'(REACT_NMI);
    expect_sweep_failstop("check code of source 17 stuck at NMI");
    release u_fcu.i_select_check[17];
    $asserton(0, tb_cmp.u_fcu);
  endtask

  // An injection gate stuck at 0 is found by the spread part of the sweep
  task automatic test_sweep_inject_stuck();
    configure_random();
    $assertoff(0, tb_cmp.u_fcu);
    force u_fcu.g_leaf[9].inject = 1'b0;
    expect_sweep_failstop("injection gate of source 9 stuck at 0");
    release u_fcu.g_leaf[9].inject;
    $asserton(0, tb_cmp.u_fcu);
  endtask

  // The blocked input of a leaf multiplexer, seen when the sweep selects it
  task automatic test_sweep_leaf_stuck();
    configure_random();
    react[40] = REACT_IRQ;
    ticks(4);
    $assertoff(0, tb_cmp.u_fcu);
    force u_fcu.g_leaf[40].g_tree_leaf[3].f_rail = 1'b1;
    expect_sweep_failstop("blocked leaf input of source 40 in the recover tree");
    release u_fcu.g_leaf[40].g_tree_leaf[3].f_rail;
    $asserton(0, tb_cmp.u_fcu);
  endtask

  // --------------------------------------------------------------------------
  // Recover request inside the self-test
  // --------------------------------------------------------------------------
  // The request ends the test without a verdict, closes the fence and stops
  // the pins. The recovery's own test then passes with the pins stopped, and
  // only the sequencer's reopen restarts them.
  task automatic recover_in_test(int at_step);
    int waited;
    start_linked();
    test_start  = 1'b1;
    test_active = 1'b1;
    tick();
    test_start = 1'b0;
    while (!(test_busy && u_cmp.step_r == STEP_W'(at_step))) begin
      tick();
    end
    close = 1'b1;
    tick();
    close       = 1'b0;
    test_active = 1'b0;
    if (test_busy || test_done) begin
      fail($sformatf("self-test not ended by a recover request in step %0d", at_step));
    end
    if (open[0] || open[1]) begin
      fail("fence open after a recover request");
    end

    // Test vectors still in the trees stay masked from the fault unit
    for (int cycle = 0; cycle < CMP_LAT; cycle++) begin
      if (src_alarm[0] !== TR_OK || src_alarm[1] !== TR_OK) begin
        fail($sformatf("source alarm unmasked %0d cycles after an abort in step %0d", cycle + 1,
                       at_step));
      end
      tick();
    end
    expect_pins_stopped(30, $sformatf("after a recover request in step %0d", at_step));
    if (test_failed || !is_code(src_test) || status[SRC_SELFTEST] || failstop[0] || failstop[1]) begin
      fail($sformatf("recover request in step %0d taken as a failed self-test", at_step));
    end

    // Own test of the recovery
    test_start  = 1'b1;
    test_active = 1'b1;
    tick();
    test_start = 1'b0;
    waited     = 0;
    while (!test_done && waited < TEST_LENGTH_MAX) begin
      expect_pins_stopped(1, "in the self-test of the recovery");
      waited++;
    end
    if (!test_pass) begin
      fail("self-test of the recovery failed");
    end
    tick();
    expect_pins_stopped(4, "between the recovery's test and the reopen");
    reopen_fence();
    test_active = 1'b0;
    expect_pins_running(8);
    if (failstop[0] || failstop[1] || status[SRC_SELFTEST]) begin
      fail("fail-stop after the recovery");
    end
  endtask

  task automatic test_selftest_recover();
    recover_in_test(4);
    recover_in_test(12);
    recover_in_test(21);
  endtask

  // --------------------------------------------------------------------------
  // Fail-stop copies during the sweep
  // --------------------------------------------------------------------------
  // With the configured fail-stop flag of copy 1 stuck at 0, copy 0 must still
  // stop the block from its own decode in the middle of the sweep.
  task automatic test_sweep_copy_split();
    int waited;
    configure_random();
    react[SRC_CBUF_UE] = REACT_FAILSTOP;
    ticks(4);
    $assertoff(0, tb_cmp.u_fcu);
    force u_fcu.stop_flag_r = 1'b0;
    sweep_start = 1'b1;
    tick();
    sweep_start = 1'b0;
    while (u_fcu.sweep_step_r != 40) begin
      tick();
    end
    src[SRC_CBUF_UE] = 2'b00;
    tick();
    src[SRC_CBUF_UE] = TR_OK;
    waited = 0;
    while (!failstop[0] && waited < 4) begin
      tick();
      waited++;
    end
    if (!failstop[0] || !nmi) begin
      fail("source 11 at sweep step 40 gave no fail-stop with the flag of copy 1 stuck");
    end
    if (waited > 2) begin
      fail($sformatf("fail-stop %0d cycles after the flag", waited));
    end
    release u_fcu.stop_flag_r;
  endtask

  // --------------------------------------------------------------------------
  // Sweep timer
  // --------------------------------------------------------------------------
  // Sweeps start one period after the last start and always run all their
  // steps. A period shorter than the sweep runs them back to back.
  task automatic check_sweep_spacing(logic [15:0] period, int expected);
    int last_start;
    int starts;
    int steps;
    apply_reset();
    sweep_period_cfg = period;
    last_start = -1;
    starts = 0;
    steps = 0;
    for (int step = 0; step < 1200; step++) begin
      if (sweep && u_fcu.sweep_step_r == 0) begin
        if (last_start >= 0 && steps != SWEEP_STEPS) begin
          fail($sformatf("sweep ran %0d steps, expected %0d", steps, SWEEP_STEPS));
        end
        if (last_start >= 0 && step - last_start != expected) begin
          fail($sformatf("sweeps %0d cycles apart with period %0d", step - last_start, period));
        end
        last_start = step;
        starts++;
        steps = 0;
      end
      steps += int'(sweep);
      sweep_start = sweep && (step % 7) == 3;
      tick();
    end
    sweep_start = 1'b0;
    if (starts < 3) begin
      fail($sformatf("%0d sweeps in 1,200 cycles with period %0d", starts, period));
    end
  endtask

  task automatic test_sweep_timer();
    check_sweep_spacing(16'd200, 201);
    check_sweep_spacing(16'd10, SWEEP_STEPS + 1);
  endtask

  // --------------------------------------------------------------------------
  // Walk part of the sweep
  // --------------------------------------------------------------------------
  // A line from a select or injection copy held at its configured value
  // changes nothing in the code and spread parts, where the sweep drive
  // replaces it, and must give fail-stop with no status bit in the walk part.
  task automatic expect_walk_failstop(string what);
    int stopped_at;
    ticks(6);
    if (failstop[0] || failstop[1]) begin
      fail($sformatf("%s gave fail-stop outside the sweep", what));
    end
    sweep_start = 1'b1;
    tick();
    sweep_start = 1'b0;
    stopped_at  = -1;
    for (int step = 0; step < SWEEP_LENGTH_MAX && sweep; step++) begin
      if (stopped_at < 0 && (failstop[0] || failstop[1])) begin
        stopped_at = int'(u_fcu.sweep_step_r);
      end
      tick();
    end
    ticks(3);
    if (!failstop[0] || !failstop[1] || !nmi) begin
      fail($sformatf("%s: no fail-stop after the select sweep", what));
    end
    if (stopped_at >= 0 && stopped_at <= WALK_FIRST) begin
      fail($sformatf("%s: fail-stop in sweep step %0d, before the walk part", what, stopped_at));
    end
    if (status != '0) begin
      fail($sformatf("%s set a status bit", what));
    end
    $display("%s: fail-stop in sweep step %0d", what, stopped_at);
  endtask

  task automatic test_sweep_copy_stuck();
    string which;
    if (!$value$plusargs("copy=%s", which)) begin
      which = "select";
    end
    configure_random();
    $assertoff(0, tb_cmp.u_fcu);
    case (which)
      "select": begin
        react[5] = REACT_IRQ;
        force copy_select[5] = SELECT_W'(REACT_IRQ);
        expect_walk_failstop("select copy of source 5 held at interrupt");
        release copy_select[5];
      end
      "check": begin
        react[40] = REACT_FAILSTOP;
        force copy_check[40] = SELECT_W'(REACT_FAILSTOP);
        expect_walk_failstop("check copy of source 40 held at fail-stop");
        release copy_check[40];
      end
      "gate": begin
        force copy_gate[9] = 1'b0;
        expect_walk_failstop("injection copy of source 9 held at 0");
        release copy_gate[9];
      end
      default: fail($sformatf("unknown copy %s", which));
    endcase
    $asserton(0, tb_cmp.u_fcu);
  endtask

  // Repair hold-off that does not rise
  // The register block's hold-off rails are held at their quiet values, one
  // or both. The sweep's hold-off test then leaves a gate line apart from
  // its check, or the pair non-code, and fail-stop follows the sweep.
  task automatic test_sweep_hold_stuck();
    string which;
    if (!$value$plusargs("rail=%s", which)) begin
      which = "both";
    end
    configure_random();
    $assertoff(0, tb_cmp.u_fcu);
    if (which != "f") force hold_r = 1'b0;
    if (which != "t") force hold_inv_r = 1'b1;
    expect_walk_failstop($sformatf("repair hold-off rail %s held quiet", which));
    release hold_r;
    release hold_inv_r;
    $asserton(0, tb_cmp.u_fcu);
  endtask

  // A real fault in the walk part takes its configured reaction with the
  // latency of normal operation: the recover pulse one cycle after the pair
  // turns non-code, status, interrupt and both fail-stop copies two cycles
  // after it.
  task automatic wait_walk_step(int step);
    while (!(sweep && int'(u_fcu.sweep_step_r) == WALK_FIRST + step)) begin
      tick();
    end
  endtask

  task automatic test_sweep_walk_reaction();
    int recover_source;
    int irq_source;
    int stop_source;
    configure_random();
    recover_source        = $urandom_range(0, 20);
    irq_source            = $urandom_range(21, 41);
    stop_source           = $urandom_range(42, NUM_SRC - 1);
    react[recover_source] = REACT_RECOVER;
    react[irq_source]     = REACT_IRQ;
    react[stop_source]    = REACT_FAILSTOP;
    ticks(4);
    sweep_start = 1'b1;
    tick();
    sweep_start = 1'b0;

    // Recover source on its own walk step, where its injection copies flip
    wait_walk_step(recover_source);
    src[recover_source] = 2'b00;
    tick();
    if (!recover_req) begin
      fail("recover source in the walk part: no recover pulse one cycle later");
    end
    tick();
    src[recover_source] = TR_OK;
    if (recover_req || !status[recover_source] || failstop[0] || failstop[1]) begin
      fail($sformatf("recover source in the walk part: pulse %b, status %b, fail-stop %b%b", recover_req,
                     status[recover_source], failstop[0], failstop[1]));
    end

    // Interrupt source on another source's walk step
    wait_walk_step(irq_source - 3);
    src[irq_source] = 2'b11;
    ticks(2);
    src[irq_source] = TR_OK;
    if (!irq || !status[irq_source] || failstop[0] || failstop[1]) begin
      fail("interrupt source in the walk part: no interrupt two cycles later");
    end

    // Fail-stop source while the codes are flipped
    wait_walk_step(stop_source - 1);
    src[stop_source] = 2'b00;
    tick();
    if (failstop[0] || failstop[1]) begin
      fail("fail-stop source in the walk part: fail-stop after one cycle");
    end
    tick();
    src[stop_source] = TR_OK;
    if (!failstop[0] || !failstop[1] || !nmi || !status[stop_source]) begin
      fail($sformatf("fail-stop source in the walk part: fail-stop %b%b two cycles later", failstop[0],
                     failstop[1]));
    end
    if (!sweep) begin
      fail("sweep ended before the last fault");
    end
  endtask

  // --------------------------------------------------------------------------
  // Checker cell coverage
  // --------------------------------------------------------------------------
  task automatic test_cell_cover();
    bit passed;
    apply_reset();
    for (int source = 0; source < NUM_SRC; source++) begin
      react[source] = react_e'($urandom_range(0, 4));
    end
    reopen_fence();
    fcu_watch_on = 1;
    show_equal();
    ticks(8);
    cmp_watch_clear++;
    run_selftest(passed, 1);
    cmp_watch_check++;
    ticks(2);
    if (!passed) begin
      fail("self-test failed on a healthy design");
    end
    ticks(100);
    fcu_watch_on = 0;
    tick();
    if (watch_misses != 0) begin
      fail($sformatf("%0d checker cell windows without all four code words", watch_misses));
    end
    if (cmp_cells_checked != 2 * (CMP_W - 1) || fcu_cells_checked == 0) begin
      fail($sformatf(
           "cell watch covered %0d comparator cells, %0d fault unit samples",
           cmp_cells_checked,
           fcu_cells_checked
           ));
    end
    if (failstop[0] || failstop[1] || status != '0) begin
      fail("fault unit reacted with every source healthy");
    end
    $display("cell watch: %0d comparator cells, %0d fault unit cell samples", cmp_cells_checked,
             fcu_cells_checked);
  endtask

  // --------------------------------------------------------------------------
  // Comparator with three cores
  // --------------------------------------------------------------------------
  localparam int TMR_TEST_LENGTH = 38;

  task automatic reopen_fence3();
    reopen3 = '{default: 1'b1};
    tick();
    reopen3 = '{default: 1'b0};
    tick();
    if (!open3[0] || !open3[1]) begin
      fail("3-core fence did not reopen");
    end
  endtask

  // Shows one vector to all cores and flips bits in the cores of the set.
  // Each core gets its own positions, so the majority stays the shown vector.
  task automatic show_triple(logic [2:0] cores, int flips);
    logic [CMP_W-1:0] base;
    int               position;
    base = random_vector();
    vec3 = '{default: base};
    for (int core = 0; core < 3; core++) begin
      if (cores[core]) begin
        for (int flip = 0; flip < flips; flip++) begin
          position = $urandom_range(CMP_W / 3 - 1) * 3 + core;
          vec3[core][position] = ~base[position];
        end
      end
    end
  endtask

  // The vector is drawn once, because Verilator calls a function in a
  // default pattern once for each element.
  task automatic show_triple_equal();
    logic [CMP_W-1:0] base;
    base = random_vector();
    vec3 = '{default: base};
  endtask

  task automatic expect_rows3(logic [4:0] rows);
    for (int row = 0; row < 5; row++) begin
      if (rows[row] && rows3_seen[row] == 0) begin
        fail($sformatf("verdict row '%s' never reached", ROW3_NAME[row]));
      end
    end
    $display("verdict rows: %0d %0d %0d %0d %0d", rows3_seen[0], rows3_seen[1], rows3_seen[2],
             rows3_seen[3], rows3_seen[4]);
  endtask

  // Every name set under every mask, with the fence closing exactly on a
  // no majority
  task automatic test_tmr_verdict_table();
    logic [2:0] masks[4] = '{3'b000, 3'b001, 3'b010, 3'b100};
    logic [2:0] minority;
    int         row;
    apply_reset();
    tmr_model_on = 1;
    reopen_fence3();
    foreach (masks[index]) begin
      mask3 = '{default: masks[index]};
      show_triple_equal();
      ticks(3);
      for (int cores = 0; cores < 8; cores++) begin
        for (int flips = 1; flips <= 3; flips++) begin
          row = verdict_row(3'(cores), 3'(cores), masks[index], minority);
          show_triple(3'(cores), flips);
          tick();
          show_triple_equal();
          ticks(2);
          if (admit3[0] != (row >= 3) || admit3[1] != (row >= 3)) begin
            fail($sformatf("names %b mask %b: admission %b%b in the verdict cycle", cores,
                           masks[index], admit3[1], admit3[0]));
          end
          tick();
          if (open3[0] != (row >= 3)) begin
            fail($sformatf("names %b mask %b: fence open %b after a %s", cores, masks[index],
                           open3[0], ROW3_NAME[row]));
          end
          ticks(2);
          if (!open3[0]) begin
            reopen_fence3();
          end
        end
      end
    end
    expect_rows3(5'b11110);
  endtask

  // Random vectors with faults in up to three cores, on shared or own bits,
  // and masks that change at random and may differ between the copies
  task automatic test_tmr_verdict_random();
    logic [2:0] cores;
    apply_reset();
    tmr_model_on = 1;
    for (int cycle_index = 0; cycle_index < 4000; cycle_index++) begin
      if ($urandom_range(40) == 0) begin
        mask3[0] = 3'(1 << $urandom_range(2)) & {3{$urandom_range(2) != 0}};
        mask3[1] = $urandom_range(5) == 0 ? 3'($urandom_range(7)) : mask3[0];
      end
      cores = 3'($urandom_range(7));
      case ($urandom_range(5))
        0, 1: show_triple_equal();
        2, 3: show_triple(cores, $urandom_range(1, 4));
        default: begin
          show_triple_equal();
          for (int core = 0; core < 3; core++) begin
            if (cores[core]) vec3[core] = random_vector();
          end
        end
      endcase
      tick();
    end
    expect_rows3(5'b11110);
  endtask

  // Forces need constant selects, so each tree word and majority bit is named
  task automatic hold_word_equal(int copy, int core);
    case (copy * 3 + core)
      0: force u_cmp3.g_triple.word[0][0] = TR_OK;
      1: force u_cmp3.g_triple.word[0][1] = TR_OK;
      2: force u_cmp3.g_triple.word[0][2] = TR_OK;
      3: force u_cmp3.g_triple.word[1][0] = TR_OK;
      4: force u_cmp3.g_triple.word[1][1] = TR_OK;
      5: force u_cmp3.g_triple.word[1][2] = TR_OK;
      default: fail("no such tree");
    endcase
  endtask

  task automatic hold_word_differ(int copy, int core);
    case (copy * 3 + core)
      0: force u_cmp3.g_triple.word[0][0] = 2'b00;
      1: force u_cmp3.g_triple.word[0][1] = 2'b00;
      2: force u_cmp3.g_triple.word[0][2] = 2'b00;
      3: force u_cmp3.g_triple.word[1][0] = 2'b00;
      4: force u_cmp3.g_triple.word[1][1] = 2'b00;
      5: force u_cmp3.g_triple.word[1][2] = 2'b00;
      default: fail("no such tree");
    endcase
  endtask

  task automatic free_word(int copy, int core);
    case (copy * 3 + core)
      0: release u_cmp3.g_triple.word[0][0];
      1: release u_cmp3.g_triple.word[0][1];
      2: release u_cmp3.g_triple.word[0][2];
      3: release u_cmp3.g_triple.word[1][0];
      4: release u_cmp3.g_triple.word[1][1];
      5: release u_cmp3.g_triple.word[1][2];
      default: fail("no such tree");
    endcase
  endtask

  localparam int MAJOR_BITS = 4;
  localparam int MAJOR_BIT_A = 137;
  localparam int MAJOR_BIT_B = 250;

  task automatic hold_major(int copy, int index, bit value);
    case ({copy[0], index[1:0], value})
      4'b0000: force u_cmp3.g_triple.copy0_major[0] = 1'b0;
      4'b0001: force u_cmp3.g_triple.copy0_major[0] = 1'b1;
      4'b0010: force u_cmp3.g_triple.copy0_major[CMP_W - 1] = 1'b0;
      4'b0011: force u_cmp3.g_triple.copy0_major[CMP_W - 1] = 1'b1;
      4'b0100: force u_cmp3.g_triple.copy0_major[MAJOR_BIT_A] = 1'b0;
      4'b0101: force u_cmp3.g_triple.copy0_major[MAJOR_BIT_A] = 1'b1;
      4'b0110: force u_cmp3.g_triple.copy0_major[MAJOR_BIT_B] = 1'b0;
      4'b0111: force u_cmp3.g_triple.copy0_major[MAJOR_BIT_B] = 1'b1;
      4'b1000: force u_cmp3.g_triple.copy1_major_n[0] = 1'b0;
      4'b1001: force u_cmp3.g_triple.copy1_major_n[0] = 1'b1;
      4'b1010: force u_cmp3.g_triple.copy1_major_n[CMP_W - 1] = 1'b0;
      4'b1011: force u_cmp3.g_triple.copy1_major_n[CMP_W - 1] = 1'b1;
      4'b1100: force u_cmp3.g_triple.copy1_major_n[MAJOR_BIT_A] = 1'b0;
      4'b1101: force u_cmp3.g_triple.copy1_major_n[MAJOR_BIT_A] = 1'b1;
      4'b1110: force u_cmp3.g_triple.copy1_major_n[MAJOR_BIT_B] = 1'b0;
      4'b1111: force u_cmp3.g_triple.copy1_major_n[MAJOR_BIT_B] = 1'b1;
      default: fail("no such majority bit");
    endcase
  endtask

  task automatic free_major(int copy, int index);
    case ({copy[0], index[1:0]})
      3'b000: release u_cmp3.g_triple.copy0_major[0];
      3'b001: release u_cmp3.g_triple.copy0_major[CMP_W - 1];
      3'b010: release u_cmp3.g_triple.copy0_major[MAJOR_BIT_A];
      3'b011: release u_cmp3.g_triple.copy0_major[MAJOR_BIT_B];
      3'b100: release u_cmp3.g_triple.copy1_major_n[0];
      3'b101: release u_cmp3.g_triple.copy1_major_n[CMP_W - 1];
      3'b110: release u_cmp3.g_triple.copy1_major_n[MAJOR_BIT_A];
      3'b111: release u_cmp3.g_triple.copy1_major_n[MAJOR_BIT_B];
      default: fail("no such majority bit");
    endcase
  endtask

  // A tree word forced in one copy makes the copies disagree
  task automatic test_tmr_copies_disagree();
    apply_reset();
    tmr_model_on = 1;
    $assertoff(0, tb_cmp.u_cmp3.g_triple_check);
    for (int copy = 0; copy < 2; copy++) begin
      for (int core = 0; core < 3; core++) begin
        show_triple_equal();
        ticks(3);
        name3_shown[copy][core] = 1'b1;
        hold_word_differ(copy, core);
        ticks(4);
        free_word(copy, core);
        name3_shown[copy][core] = 1'b0;
        ticks(3);
        name3_hidden[copy][core] = 1'b1;
        hold_word_equal(copy, core);
        for (int shown = 0; shown < 6; shown++) begin
          show_triple(3'(1 << core), 1);
          tick();
        end
        show_triple_equal();
        ticks(3);
        free_word(copy, core);
        name3_hidden[copy][core] = 1'b0;
        ticks(3);
      end
    end
    expect_rows3(5'b10001);
  endtask

  // A named core is set aside from the next verdict on, before any mask
  task automatic test_tmr_set_aside();
    logic [2:0] cores;
    apply_reset();
    tmr_model_on = 1;
    for (int core = 0; core < 3; core++) begin
      for (int other = 0; other < 3; other++) begin
        show_triple_equal();
        ticks(3);
        show_triple(3'(1 << core), 2);
        tick();
        show_triple(3'(1 << other), 2);
        tick();
        show_triple_equal();
        tick();
        if (minor3[0] != 3'(1 << core) || minor3[1] != 3'(1 << core)) begin
          fail($sformatf("core %0d not named as the minority", core));
        end
        tick();
        if ((other == core) == !is_code(alarm3[0])) begin
          fail($sformatf("core %0d then core %0d: word %b", core, other, alarm3[0]));
        end
        ticks(2);
      end
    end
    expect_rows3(5'b11010);
  endtask

  // Runs one 3-core self-test and returns its verdict and length
  task automatic run_selftest3(output bit passed, output int length);
    test3_start  = 1'b1;
    test3_active = 1'b1;
    tick();
    test3_start = 1'b0;
    length      = 1;
    while (!test3_done) begin
      if (!test3_busy) begin
        fail("3-core self-test not busy before done");
      end
      if (src3_alarm[0] !== TR_OK || src3_alarm[1] !== TR_OK) begin
        fail("3-core alarm toward the fault unit not masked during the self-test");
      end
      if (length >= CMP_LAT && (minor3[0] != '0 || minor3[1] != '0)) begin
        fail("minority reported from a test load");
      end
      length++;
      if (length > TMR_TEST_LENGTH + CMP_LAT) begin
        fail("3-core self-test did not finish");
      end
      tick();
    end
    passed = test3_pass;
    tick();
    if (test3_busy) begin
      fail("3-core self-test still busy after done");
    end
    test3_active = 1'b0;
  endtask

  task automatic test_tmr_selftest_pass();
    bit         passed;
    int         length;
    logic [2:0] masks[4] = '{3'b000, 3'b001, 3'b010, 3'b100};
    apply_reset();
    reopen_fence3();
    foreach (masks[index]) begin
      mask3 = '{default: masks[index]};
      show_triple_equal();
      ticks(4);
      run_selftest3(passed, length);
      if (!passed) begin
        fail($sformatf("3-core self-test failed on a healthy design with mask %b", masks[index]));
      end
      if (length != TMR_TEST_LENGTH) begin
        fail($sformatf("3-core self-test took %0d cycles, expected %0d", length, TMR_TEST_LENGTH));
      end
      if (open3[0] || open3[1]) begin
        fail("3-core fence not closed by the self-test");
      end
      if (!is_code(src3_test) || !is_code(src3_fence)) begin
        fail("self-test or fence source raised after a pass");
      end
      reopen_fence3();
      tmr_model_on = 1;
      for (int shown = 0; shown < 50; shown++) begin
        show_triple(3'($urandom_range(7)) & ~masks[index], $urandom_range(1, 2));
        tick();
      end
      show_triple_equal();
      ticks(3);
      tmr_model_on = 0;
      if (!open3[0]) begin
        reopen_fence3();
      end
    end
  endtask

  task automatic expect_failed_test3(string what);
    bit passed;
    int length;
    show_triple_equal();
    ticks(4);
    run_selftest3(passed, length);
    if (passed) begin
      fail($sformatf("3-core self-test passed with %s", what));
    end
    tick();
    if (is_code(src3_test)) begin
      fail($sformatf("self-test source not raised with %s", what));
    end
  endtask

  task automatic expect_passed_test3(string what);
    bit passed;
    int length;
    show_triple_equal();
    ticks(4);
    run_selftest3(passed, length);
    if (!passed) begin
      fail($sformatf("3-core self-test failed after %s", what));
    end
  endtask

  // Every cell of the six trees sees all four code words in the test
  task automatic test_tmr_cell_cover();
    bit passed;
    int length;
    apply_reset();
    reopen_fence3();
    show_triple_equal();
    ticks(8);
    cmp3_watch_clear++;
    run_selftest3(passed, length);
    cmp3_watch_check++;
    ticks(2);
    if (!passed) begin
      fail("3-core self-test failed on a healthy design");
    end
    if (watch_misses != 0) begin
      fail($sformatf("%0d 3-core checker cells without all four code words", watch_misses));
    end
    if (cmp3_cells_checked != 6 * (CMP_W - 1)) begin
      fail($sformatf("cell watch covered %0d 3-core comparator cells", cmp3_cells_checked));
    end
    $display("cell watch: %0d 3-core comparator cells", cmp3_cells_checked);
  endtask

  // Each of the six trees held at equal fails the test
  task automatic test_tmr_selftest_tree_stuck();
    for (int copy = 0; copy < 2; copy++) begin
      for (int core = 0; core < 3; core++) begin
        apply_reset();
        reopen_fence3();
        hold_word_equal(copy, core);
        expect_failed_test3($sformatf("the tree of core %0d in copy %0d stuck at equal", core, copy));
        free_word(copy, core);
        tick();
        expect_passed_test3("the stuck tree was released");
      end
    end
  endtask

  // A bit of either majority forced to 0 or 1 fails the test
  task automatic test_tmr_selftest_major_stuck();
    for (int copy = 0; copy < 2; copy++) begin
      for (int index = 0; index < MAJOR_BITS; index++) begin
        for (int value = 0; value < 2; value++) begin
          $assertoff(0, tb_cmp.u_cmp3.g_triple_check);
          apply_reset();
          hold_major(copy, index, 1'(value));
          expect_failed_test3($sformatf("majority %0d bit %0d held at %0d", copy, index, value));
          free_major(copy, index);
          ticks(CMP_LAT);
          $asserton(0, tb_cmp.u_cmp3.g_triple_check);
          expect_passed_test3("the forced majority bit was released");
        end
      end
    end
  endtask

  // Verdict stage lines that only the minority, set-aside, split and
  // one-copy steps of the test reach
  localparam int VOTE_LINES = 3;
  string VOTE_LINE_NAME[VOTE_LINES] = '{
      "minority register held at 0",
      "test mask held at 0",
      "two-name decode held at 0"
  };

  task automatic hold_vote_line(int copy, int line);
    case ({copy[0], line[1:0]})
      3'b000: force u_cmp3.g_triple.g_verdict[0].minor_r = '0;
      3'b001: force u_cmp3.g_triple.vote_mask[0] = '0;
      3'b010: force u_cmp3.g_triple.g_verdict[0].several = 1'b0;
      3'b100: force u_cmp3.g_triple.g_verdict[1].minor_r = '0;
      3'b101: force u_cmp3.g_triple.vote_mask[1] = '0;
      3'b110: force u_cmp3.g_triple.g_verdict[1].several = 1'b0;
      default: fail("no such verdict line");
    endcase
  endtask

  task automatic free_vote_line(int copy, int line);
    case ({copy[0], line[1:0]})
      3'b000: release u_cmp3.g_triple.g_verdict[0].minor_r;
      3'b001: release u_cmp3.g_triple.vote_mask[0];
      3'b010: release u_cmp3.g_triple.g_verdict[0].several;
      3'b100: release u_cmp3.g_triple.g_verdict[1].minor_r;
      3'b101: release u_cmp3.g_triple.vote_mask[1];
      3'b110: release u_cmp3.g_triple.g_verdict[1].several;
      default: fail("no such verdict line");
    endcase
  endtask

  // Each held line fails the test, with the sequencer's mask at 0 and at
  // core 0. The mask is applied after the forced line is released.
  task automatic test_tmr_selftest_vote_stuck();
    logic [2:0] masks[2] = '{3'b000, 3'b001};
    foreach (masks[index]) begin
      for (int copy = 0; copy < 2; copy++) begin
        for (int line = 0; line < VOTE_LINES; line++) begin
          $assertoff(0, tb_cmp.u_cmp3.g_triple_check);
          apply_reset();
          mask3 = '{default: masks[index]};
          hold_vote_line(copy, line);
          expect_failed_test3($sformatf("%s in copy %0d, mask %b", VOTE_LINE_NAME[line], copy,
                                        masks[index]));
          free_vote_line(copy, line);
          ticks(CMP_LAT);
          $asserton(0, tb_cmp.u_cmp3.g_triple_check);
          expect_passed_test3($sformatf("the %s was released", VOTE_LINE_NAME[line]));
        end
      end
    end
  endtask

  // Checked steps of the two-name loads 28 to 30. Both words are non-code
  // there, so either one keeps the fence closed and only the word check sees
  // the other.
  localparam int TWO_NAME_FIRST = 31;
  localparam int TWO_NAME_LAST = 33;

  task automatic hold_word3_code(int copy);
    case (copy)
      0: force u_cmp3.o_alarm[0] = TR_OK;
      1: force u_cmp3.o_alarm[1] = TR_OK;
      default: fail("no such alarm word");
    endcase
  endtask

  task automatic free_word3(int copy);
    case (copy)
      0: release u_cmp3.o_alarm[0];
      1: release u_cmp3.o_alarm[1];
      default: fail("no such alarm word");
    endcase
  endtask

  // Each copy's word held at code in the two-name steps fails the test
  task automatic test_tmr_selftest_word_hidden();
    int step;
    for (int copy = 0; copy < 2; copy++) begin
      apply_reset();
      reopen_fence3();
      show_triple_equal();
      ticks(4);

      test3_start  = 1'b1;
      test3_active = 1'b1;
      tick();
      test3_start = 1'b0;
      step        = 0;
      while (!test3_done) begin
        if (step == TWO_NAME_FIRST) begin
          hold_word3_code(copy);
        end
        if (step >= TWO_NAME_FIRST && step <= TWO_NAME_LAST && (admit3[0] || admit3[1])) begin
          fail($sformatf("admission in two-name step %0d with word %0d held at code", step, copy));
        end
        if (step == TWO_NAME_LAST + 1) begin
          free_word3(copy);
        end
        step++;
        if (step > TMR_TEST_LENGTH + CMP_LAT) begin
          fail("3-core self-test did not finish");
        end
        tick();
      end
      free_word3(copy);
      if (test3_pass) begin
        fail($sformatf("3-core self-test passed with word %0d held at code in the two-name steps",
                       copy));
      end
      tick();
      if (is_code(src3_test)) begin
        fail($sformatf("self-test source not raised with word %0d held at code", copy));
      end
      test3_active = 1'b0;

      expect_passed_test3($sformatf("word %0d was released", copy));
    end
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    cycle          = 0;
    checks         = 0;
    alarm_model_on = 0;
    fence_model_on = 0;
    model_open     = 0;
    model_failstop = 0;
    tmr_model_on   = 0;
    rows3_seen     = '{default: 0};
    model3_minor   = '{default: '0};
    name3_history  = '{default: '0};
    name3_shown    = '{default: '0};
    name3_hidden   = '{default: '0};
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random_equal";
    end
    case (test_name)
      "random_equal":         test_random_equal();
      "single_flip":          test_single_flip();
      "selftest_pass":        test_selftest_pass();
      "selftest_alarm_stuck": test_selftest_alarm_stuck();
      "selftest_gate_stuck":  test_selftest_gate_stuck();
      "selftest_tcm_compare": test_selftest_tcm_compare();
      "reset_mid_test":       test_reset_mid_test();
      "fence_rules":          test_fence_rules();
      "fcu_react":            test_fcu_react();
      "fcu_inject":           test_fcu_inject();
      "fcu_first":            test_fcu_first();
      "fcu_failstop_req":     test_fcu_failstop_req();
      "fcu_checker_fault":    test_fcu_checker_fault();
      "fcu_select_stuck":     test_fcu_select_stuck();
      "cell_cover":           test_cell_cover();
      "selftest_admit_closed": test_selftest_admit_closed();
      "selftest_reopen_stuck": test_selftest_reopen_stuck();
      "selftest_reopen_line": test_selftest_reopen_line();
      "selftest_word_decode": test_selftest_word_decode();
      "selftest_failstop_line": test_selftest_failstop_line();
      "selftest_close_stuck": test_selftest_close_stuck();
      "selftest_restart":     test_selftest_restart();
      "sweep_pass":           test_sweep_pass();
      "sweep_reaction":       test_sweep_reaction();
      "sweep_select_stuck":   test_sweep_select_stuck();
      "sweep_check_stuck":    test_sweep_check_stuck();
      "sweep_inject_stuck":   test_sweep_inject_stuck();
      "sweep_leaf_stuck":     test_sweep_leaf_stuck();
      "selftest_recover":     test_selftest_recover();
      "sweep_copy_split":     test_sweep_copy_split();
      "sweep_timer":          test_sweep_timer();
      "sweep_copy_stuck":     test_sweep_copy_stuck();
      "sweep_hold_stuck":     test_sweep_hold_stuck();
      "sweep_walk_reaction":  test_sweep_walk_reaction();
      "tmr_verdict_table":    test_tmr_verdict_table();
      "tmr_verdict_random":   test_tmr_verdict_random();
      "tmr_copies_disagree":  test_tmr_copies_disagree();
      "tmr_set_aside":        test_tmr_set_aside();
      "tmr_selftest_pass":    test_tmr_selftest_pass();
      "tmr_selftest_tree_stuck": test_tmr_selftest_tree_stuck();
      "tmr_selftest_major_stuck": test_tmr_selftest_major_stuck();
      "tmr_cell_cover":       test_tmr_cell_cover();
      "tmr_selftest_vote_stuck": test_tmr_selftest_vote_stuck();
      "tmr_selftest_word_hidden": test_tmr_selftest_word_hidden();
      default:                fail($sformatf("unknown test %s", test_name));
    endcase
    $display("%s: %0d cycles, %0d model checks", test_name, cycle, checks);
    $display("PASS");
    $finish;
  end

endmodule
