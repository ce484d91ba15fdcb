// ============================================================================
// hwd_cmp.sv  Duplicated output comparator with two-phase self-test
// ============================================================================

module hwd_cmp
  import hwd_pkg::*;
  import hwd_tr_tree_pkg::*;
#(
    parameter  int CORES  = 2,
    localparam int VOTE_W = 3
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [      CMP_W-1:0] i_a,
    input  logic [      CMP_W-1:0] i_b,
    input  logic [      CMP_W-1:0] i_c,
    input  logic [     VOTE_W-1:0] i_mask               [2],
    output logic [     VOTE_W-1:0] o_minor              [2],
    input  logic                   i_test_start,
    input  logic                   i_test_abort,
    output logic                   o_test_busy,
    output logic                   o_test_done,
    output logic                   o_test_pass,
    output tr_t                    o_alarm              [2],
    output tr_t                    o_src_alarm          [2],
    output tr_t                    o_src_test,
    output logic                   o_test_failed,
    output logic                   o_gate_test,
    input  logic                   i_gate_probe         [2],
    output logic                   o_fence_reopen       [2],
    output logic                   o_fence_failstop     [2],
    output logic                   o_fence_close,
    output logic                   o_fence_failstop_test,
    // TCM check-bit compare of every bank
    output logic                   o_check_test,
    output logic [ECC_CHECK_W-1:0] o_check_a,
    output logic [ECC_CHECK_W-1:0] o_check_b,
    input  logic [  TCM_BANKS-1:0] i_check_diff
);

  // --------------------------------------------------------------------------
  // Tree and self-test schedule
  // --------------------------------------------------------------------------
  // 380 leaves make nine levels of cells. The register after level five
  // leaves five cell levels behind the input register and four ahead of the
  // alarm register.
  localparam int TREE_PIPE_LEVEL = 5;

  // Three cores add three checked steps at step 16, and the schedule from
  // there on moves by three
  localparam bit TRIPLE = (CORES == 3);
  localparam int INSERTED = TRIPLE ? 3 : 0;
  localparam int INSERT_CHECK_FIRST = 16;
  localparam int STEPS = 24 + INSERTED;
  localparam int STEP_W = $clog2(STEPS);
  localparam int STEP_SPAN = 2 ** STEP_W;
  localparam int CHECK_DELAY = CMP_LAT;
  localparam logic [STEP_W-1:0] FIRST_STEP = '0;
  localparam logic [STEP_W-1:0] LIVE_FIRST = STEP_W'(20 + INSERTED);
  localparam logic [STEP_W-1:0] CHECK_FIRST = STEP_W'(CHECK_DELAY);
  localparam logic [STEP_W-1:0] CHECK_LAST = STEP_W'(STEPS - 2);
  localparam logic [STEP_W-1:0] GATE_FIRST = STEP_W'(4);
  localparam logic [STEP_W-1:0] DONE_STEP = STEP_W'(STEPS - 1);
  localparam int FLUSH_W = $clog2(CMP_LAT + 1);
  localparam logic [FLUSH_W-1:0] FLUSH_CYCLES = FLUSH_W'(CMP_LAT);

  function automatic logic [STEP_SPAN-1:0] step_bit(int step);
    return {{(STEP_SPAN - 1) {1'b0}}, 1'b1} << step;
  endfunction

  function automatic logic [STEP_SPAN-1:0] moved(logic [STEP_SPAN-1:0] steps);
    logic [STEP_SPAN-1:0] early;
    early = steps & (step_bit(INSERT_CHECK_FIRST) - 1'b1);
    return early | ((steps & ~early) << INSERTED);
  endfunction

  // Loads that make each copy non-code on its own, and those of them that
  // carry a = 1 rather than a = 0. With three cores they name core 1 in one
  // copy only, so both no-majority words are non-code.
  localparam logic [STEP_SPAN-1:0] DIFF_LOAD[2] = '{
      step_bit(4) | step_bit(10),
      step_bit(7) | step_bit(12)
  };
  localparam logic [STEP_SPAN-1:0] ONE_LOAD = step_bit(10) | step_bit(12);

  // Fence terms driven by the test, by step. Each non-code alarm word meets
  // an open fence, each close term blocks a reopen or closes an open fence,
  // and the fence is open with code alarms in steps 4 to 6 and 21 (24 with
  // three cores).
  localparam logic [STEP_SPAN-1:0] REOPEN_EARLY = step_bit(3) | step_bit(9) | step_bit(12);
  localparam logic [STEP_SPAN-1:0] REOPEN_LATE = step_bit(14) | step_bit(16) | step_bit(18);
  localparam logic [STEP_SPAN-1:0] REOPEN_BOTH = REOPEN_EARLY | REOPEN_LATE | step_bit(20);
  localparam logic [STEP_SPAN-1:0] REOPEN_STEP[2] = '{
      moved(REOPEN_BOTH | step_bit(8)),
      moved(REOPEN_BOTH | step_bit(11))
  };
  localparam logic [STEP_SPAN-1:0] FAILSTOP_STEP[2] = '{moved(step_bit(17)), moved(step_bit(19))};
  localparam logic [STEP_SPAN-1:0] CLOSE_STEP = moved(step_bit(21));
  localparam logic [STEP_SPAN-1:0] OPEN_EARLY = step_bit(4) | step_bit(5) | step_bit(6);
  localparam logic [STEP_SPAN-1:0] OPEN_STEP = moved(OPEN_EARLY | step_bit(21));

  // Inserted steps of the 3-core test. Copy 0 inverts core s and copy 1
  // core s + 1 in the load of step 13 + s, and the names are checked three
  // cycles later, while the fence is closed.
  localparam int INSERT_LOAD_FIRST = INSERT_CHECK_FIRST - CHECK_DELAY;

  typedef logic [STEP_SPAN-1:0][VOTE_W-1:0] core_table_t;

  function automatic core_table_t inverted_cores(int copy, int delay);
    core_table_t table_value;
    table_value = '0;
    for (int turn = 0; turn < INSERTED; turn++) begin
      table_value[INSERT_LOAD_FIRST+delay+turn][(turn+copy)%VOTE_W] = 1'b1;
    end
    return table_value;
  endfunction

  localparam core_table_t INVERT_LOAD[2] = '{inverted_cores(0, 0), inverted_cores(1, 0)};

  // Expected names, core 1 in the complementary loads and the inverted core
  // in the inserted steps
  function automatic core_table_t expected_names(int copy);
    core_table_t table_value;
    table_value = inverted_cores(copy, CHECK_DELAY);
    for (int step = 0; step < STEP_SPAN - CHECK_DELAY; step++) begin
      if (TRIPLE && DIFF_LOAD[copy][step]) table_value[step+CHECK_DELAY] = VOTE_W'(2);
    end
    return table_value;
  endfunction

  localparam core_table_t NAME_EXPECT[2] = '{expected_names(0), expected_names(1)};

  // Pairs for the TCM check-bit compare, from step 4 on: both sides 0, both
  // sides 1, then one differing bit at a time on alternate sides. The
  // verdict of each bank returns three cycles after its pair leaves. Outside
  // the pairs the two sides differ, so that a test select stuck on marks
  // every write uncorrectable rather than blinding the compare.
  localparam int CHECK_PAIRS = 2 + ECC_CHECK_W;
  localparam int CHECK_PAIR_FIRST = 4;
  localparam int CHECK_RETURN = 3;

  typedef logic [STEP_SPAN-1:0][ECC_CHECK_W-1:0] pair_table_t;

  function automatic pair_table_t check_pairs(int side);
    pair_table_t table_value;
    int          pair;
    table_value = '0;
    for (int step = 0; step < STEP_SPAN; step++) begin
      pair = step - CHECK_PAIR_FIRST;
      if (pair == 1) table_value[step] = '1;
      else if (pair >= 2 && pair < CHECK_PAIRS && (pair % 2) == side)
        table_value[step] = {{(ECC_CHECK_W - 1) {1'b0}}, 1'b1} << (pair - 2);
      else if ((pair < 0 || pair >= CHECK_PAIRS) && side == 1)
        table_value[step] = {{(ECC_CHECK_W - 1) {1'b0}}, 1'b1};
    end
    return table_value;
  endfunction

  function automatic logic [STEP_SPAN-1:0] step_span(int first, int count);
    logic [STEP_SPAN-1:0] steps;
    steps = '0;
    for (int step = first; step < first + count; step++) steps |= step_bit(step);
    return steps;
  endfunction

  localparam pair_table_t CHECK_A = check_pairs(0);
  localparam pair_table_t CHECK_B = check_pairs(1);
  localparam logic [STEP_SPAN-1:0] CHECK_PAIR_STEP = step_span(CHECK_PAIR_FIRST, CHECK_PAIRS);
  localparam logic [STEP_SPAN-1:0] CHECK_VERDICT_STEP = CHECK_PAIR_STEP << CHECK_RETURN;
  localparam logic [STEP_SPAN-1:0] CHECK_DIFFER_STEP = step_span(
      CHECK_PAIR_FIRST + 2, ECC_CHECK_W
  ) << CHECK_RETURN;

  // Alarm words expected non-code. With three cores a load that names a
  // core in one copy only makes both no-majority words non-code.
  localparam logic [STEP_SPAN-1:0] INSERT_CHECK = step_span(INSERT_CHECK_FIRST, INSERTED);
  localparam logic [STEP_SPAN-1:0] DIFF_BOTH = (DIFF_LOAD[0] | DIFF_LOAD[1]) << CHECK_DELAY;
  localparam logic [STEP_SPAN-1:0] ERROR_CHECK[2] = '{
      TRIPLE ? DIFF_BOTH | INSERT_CHECK : DIFF_LOAD[0] << CHECK_DELAY,
      TRIPLE ? DIFF_BOTH | INSERT_CHECK : DIFF_LOAD[1] << CHECK_DELAY
  };

  localparam column_table_t COLUMN = leaf_columns(CMP_W);

  function automatic logic [CMP_W-1:0] code_pattern(logic [PHASE_W-1:0] phase);
    logic [CMP_W-1:0] pattern;
    for (int leaf = 0; leaf < CMP_W; leaf++) begin
      pattern[leaf] = COLUMN[leaf][phase];
    end
    return pattern;
  endfunction

  localparam logic [CMP_W-1:0] CODE_PATTERN[TREE_PHASES] = '{
      code_pattern(2'd0),
      code_pattern(2'd1),
      code_pattern(2'd2),
      code_pattern(2'd3)
  };

  // --------------------------------------------------------------------------
  // Self-test sequencer
  // --------------------------------------------------------------------------
  logic              busy_r;
  logic              busy_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;
  logic              test_start;
  logic              test_abort;
  logic              test_done;

  // A recover request or a fail-stop inside the window ends the test without
  // a verdict, so the recovery is not taken as a failed test and its fence
  // stays closed. A miss found before the abort still fails the test, because
  // the fault that the test found may itself be what raised the fail-stop.
  assign test_start = i_test_start & ~busy_r & ~i_test_abort;
  assign test_abort = busy_r & i_test_abort;
  assign test_done  = busy_r & (step_r == DONE_STEP) & ~i_test_abort;

  always_comb begin
    busy_nxt = busy_r;
    step_nxt = step_r;
    if (test_start) begin
      busy_nxt = 1'b1;
      step_nxt = FIRST_STEP;
    end else if (test_done || test_abort) begin
      busy_nxt = 1'b0;
      step_nxt = FIRST_STEP;
    end else if (busy_r) begin
      step_nxt = step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= FIRST_STEP;
    end else begin
      busy_r <= busy_nxt;
      step_r <= step_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Alarm mask after an abort
  // --------------------------------------------------------------------------
  // The test vectors of an aborted window are still in the trees for CMP_LAT
  // cycles, so the source mask is held that long after the abort.
  logic [FLUSH_W-1:0] flush_r;
  logic [FLUSH_W-1:0] flush_nxt;
  logic               src_mask;

  always_comb begin
    flush_nxt = flush_r;
    if (test_abort) begin
      flush_nxt = FLUSH_CYCLES;
    end else if (flush_r != '0) begin
      flush_nxt = flush_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= '0;
    end else begin
      flush_r <= flush_nxt;
    end
  end

  assign src_mask = busy_r | (flush_r != '0);

  // --------------------------------------------------------------------------
  // Input selection
  // --------------------------------------------------------------------------
  // Each copy loads its own vectors, so one alarm word can be non-code while
  // the other is a code word.
  logic [CMP_W-1:0] in_a[2];
  logic [CMP_W-1:0] in_b[2];

  for (genvar copy = 0; copy < 2; copy++) begin : g_select
    always_comb begin
      in_a[copy] = i_a;
      in_b[copy] = i_b;
      if (busy_r && step_r < LIVE_FIRST && DIFF_LOAD[copy][step_r]) begin
        in_a[copy] = {CMP_W{ONE_LOAD[step_r]}};
        in_b[copy] = ~in_a[copy];
      end else if (busy_r && step_r < LIVE_FIRST) begin
        in_a[copy] = CODE_PATTERN[step_r[PHASE_W-1:0]] ^ {CMP_W{INVERT_LOAD[copy][step_r][0]}};
        in_b[copy] = CODE_PATTERN[step_r[PHASE_W-1:0]] ^ {CMP_W{INVERT_LOAD[copy][step_r][1]}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input registers
  // --------------------------------------------------------------------------
  // Copy 1 stores both vectors inverted, and the registers of both copies are
  // kept. Synthesis otherwise proves the copies equal and joins them into one.
  (* keep *)
  logic [CMP_W-1:0] copy0_a_r;
  (* keep *)
  logic [CMP_W-1:0] copy0_b_r;
  (* keep *)
  logic [CMP_W-1:0] copy1_a_n_r;
  (* keep *)
  logic [CMP_W-1:0] copy1_b_n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy0_a_r   <= '0;
      copy0_b_r   <= '0;
      copy1_a_n_r <= '1;
      copy1_b_n_r <= '1;
    end else begin
      copy0_a_r   <= in_a[0];
      copy0_b_r   <= in_b[0];
      copy1_a_n_r <= ~in_a[1];
      copy1_b_n_r <= ~in_b[1];
    end
  end

  // --------------------------------------------------------------------------
  // Checker trees
  // --------------------------------------------------------------------------
  tr_t              copy0_leaf  [CMP_W];
  tr_t              copy1_leaf  [CMP_W];
  tr_t              root        [    2];

  // Core 0's tree compares with core 1's vector in the 2-core build and
  // with the copy's own majority in the 3-core build
  logic [CMP_W-1:0] copy0_ref;
  logic [CMP_W-1:0] copy1_ref_n;

  for (genvar leaf = 0; leaf < CMP_W; leaf++) begin : g_leaf
    assign copy0_leaf[leaf] = '{t: copy0_a_r[leaf], f: ~copy0_ref[leaf]};
    assign copy1_leaf[leaf] = '{t: ~copy1_a_n_r[leaf], f: copy1_ref_n[leaf]};
  end

  hwd_tr_tree #(
      .LEAVES    (CMP_W),
      .PIPE_LEVEL(TREE_PIPE_LEVEL)
  ) u_tree0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_leaf (copy0_leaf),
      .o_root (root[0])
  );

  hwd_tr_tree #(
      .LEAVES    (CMP_W),
      .PIPE_LEVEL(TREE_PIPE_LEVEL)
  ) u_tree1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_leaf (copy1_leaf),
      .o_root (root[1])
  );

  // --------------------------------------------------------------------------
  // Pair or triple
  // --------------------------------------------------------------------------
  tr_t               alarm_nxt[2];
  logic [VOTE_W-1:0] minor    [2];
  logic [VOTE_W-1:0] name     [2];

  if (!TRIPLE) begin : g_pair
    assign copy0_ref    = copy0_b_r;
    assign copy1_ref_n  = copy1_b_n_r;
    assign alarm_nxt[0] = root[0];
    assign alarm_nxt[1] = root[1];
    assign minor[0]     = '0;
    assign minor[1]     = '0;
    assign name[0]      = '0;
    assign name[1]      = '0;
  end else begin : g_triple
    // Core 2's load. It follows core 0 in the complementary steps, so that
    // core 1 is the one named there.
    logic [CMP_W-1:0] in_c[2];

    for (genvar copy = 0; copy < 2; copy++) begin : g_select_core2
      always_comb begin
        in_c[copy] = i_c;
        if (busy_r && step_r < LIVE_FIRST && DIFF_LOAD[copy][step_r]) begin
          in_c[copy] = {CMP_W{ONE_LOAD[step_r]}};
        end else if (busy_r && step_r < LIVE_FIRST) begin
          in_c[copy] = CODE_PATTERN[step_r[PHASE_W-1:0]] ^ {CMP_W{INVERT_LOAD[copy][step_r][2]}};
        end
      end
    end

    // Core 2's registers, inverted in copy 1 as the others
    (* keep *)
    logic [CMP_W-1:0] copy0_c_r;
    (* keep *)
    logic [CMP_W-1:0] copy1_c_n_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        copy0_c_r   <= '0;
        copy1_c_n_r <= '1;
      end else begin
        copy0_c_r   <= in_c[0];
        copy1_c_n_r <= ~in_c[1];
      end
    end

    // Majority of each copy. The majority of the inverted vectors is the
    // inverted majority, so copy 1 needs no inverter.
    (* keep *)
    logic [CMP_W-1:0] copy0_major;
    (* keep *)
    logic [CMP_W-1:0] copy1_major_n;

    assign copy0_major = (copy0_a_r & copy0_b_r) | (copy0_a_r & copy0_c_r) |
        (copy0_b_r & copy0_c_r);
    assign copy1_major_n = (copy1_a_n_r & copy1_b_n_r) | (copy1_a_n_r & copy1_c_n_r) |
        (copy1_b_n_r & copy1_c_n_r);
    assign copy0_ref = copy0_major;
    assign copy1_ref_n = copy1_major_n;

    // Trees of cores 1 and 2
    logic [CMP_W-1:0] copy0_vector  [VOTE_W];
    logic [CMP_W-1:0] copy1_vector_n[VOTE_W];
    tr_t              word          [     2] [VOTE_W];

    assign copy0_vector[1]   = copy0_b_r;
    assign copy0_vector[2]   = copy0_c_r;
    assign copy1_vector_n[1] = copy1_b_n_r;
    assign copy1_vector_n[2] = copy1_c_n_r;
    assign word[0][0]        = root[0];
    assign word[1][0]        = root[1];

    for (genvar core = 1; core < VOTE_W; core++) begin : g_core
      tr_t leaf0[CMP_W];
      tr_t leaf1[CMP_W];

      for (genvar leaf = 0; leaf < CMP_W; leaf++) begin : g_core_leaf
        assign leaf0[leaf] = '{t: copy0_vector[core][leaf], f: ~copy0_major[leaf]};
        assign leaf1[leaf] = '{t: ~copy1_vector_n[core][leaf], f: copy1_major_n[leaf]};
      end

      hwd_tr_tree #(
          .LEAVES    (CMP_W),
          .PIPE_LEVEL(TREE_PIPE_LEVEL)
      ) u_core_tree0 (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_leaf (leaf0),
          .o_root (word[0][core])
      );

      hwd_tr_tree #(
          .LEAVES    (CMP_W),
          .PIPE_LEVEL(TREE_PIPE_LEVEL)
      ) u_core_tree1 (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_leaf (leaf1),
          .o_root (word[1][core])
      );
    end

    // Verdict of each copy, from the words of both copies. The copy sets
    // aside the core it has just named for the one cycle before the
    // sequencer mask holds it.
    for (genvar copy = 0; copy < 2; copy++) begin : g_verdict
      (* keep *)
      logic [VOTE_W-1:0] name_own;
      (* keep *)
      logic [VOTE_W-1:0] name_other;
      logic [VOTE_W-1:0] set_aside;
      logic [VOTE_W-1:0] outside;
      logic              disagree;
      logic              several;
      logic              no_major;
      (* keep *)
      logic [VOTE_W-1:0] minor_r;
      (* keep *)
      logic [VOTE_W-1:0] name_r;

      for (genvar core = 0; core < VOTE_W; core++) begin : g_name
        assign name_own[core]   = word[copy][core].t ~^ word[copy][core].f;
        assign name_other[core] = word[1-copy][core].t ~^ word[1-copy][core].f;
      end

      assign set_aside = i_mask[copy] | minor_r;
      assign outside = name_own & ~set_aside;
      assign disagree = name_own != name_other;
      assign several = (name_own[0] & name_own[1]) | (name_own[0] & name_own[2]) |
          (name_own[1] & name_own[2]);
      assign no_major = disagree | several | ((set_aside != '0) & (outside != '0));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          minor_r <= '0;
          name_r  <= '0;
        end else begin
          minor_r <= no_major ? '0 : outside;
          name_r  <= name_own;
        end
      end

      assign alarm_nxt[copy] = '{t: ~no_major, f: 1'b0};
      assign minor[copy]     = minor_r;
      assign name[copy]      = name_r;
    end
  end

  // --------------------------------------------------------------------------
  // Alarm registers
  // --------------------------------------------------------------------------
  (* keep *)
  tr_t alarm_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alarm_r[0] <= TR_OK;
      alarm_r[1] <= TR_OK;
    end else begin
      alarm_r[0] <= alarm_nxt[0];
      alarm_r[1] <= alarm_nxt[1];
    end
  end

  assign o_alarm[0] = alarm_r[0];
  assign o_alarm[1] = alarm_r[1];

  // --------------------------------------------------------------------------
  // Check-bit compare pairs
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_check_test <= 1'b0;
    end else begin
      o_check_test <= busy_r & CHECK_PAIR_STEP[step_r];
    end
  end

  always_ff @(posedge i_clk) begin
    o_check_a <= CHECK_A[step_r];
    o_check_b <= CHECK_B[step_r];
  end

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  // The checks read the o_alarm nets, not alarm_r, so that a stuck alarm
  // output is seen by the test exactly as the fence sees it.
  logic alarm_code [2];
  logic expect_code[2];
  logic alarm_miss [2];
  logic name_miss  [2];
  logic check;
  logic gate_open;
  logic gate_miss;
  logic check_miss;
  logic miss;
  logic fail_r;
  logic fail_nxt;
  logic failed_r;
  logic failed_nxt;

  assign check = busy_r & (step_r >= CHECK_FIRST) & (step_r <= CHECK_LAST);

  for (genvar copy = 0; copy < 2; copy++) begin : g_check
    assign alarm_code[copy] = o_alarm[copy].t ^ o_alarm[copy].f;
    assign expect_code[copy] = ~ERROR_CHECK[copy][step_r];
    assign alarm_miss[copy] = check & (alarm_code[copy] ^ expect_code[copy]);
    assign name_miss[copy]   = check & ((name[copy] != NAME_EXPECT[copy][step_r]) |
        (minor[copy] != '0));
  end

  // Both probes must follow the expected fence state in every gate step
  assign gate_open = OPEN_STEP[step_r];
  assign gate_miss = o_gate_test & (gate_open ? ~(i_gate_probe[0] & i_gate_probe[1])
                                              : (i_gate_probe[0] | i_gate_probe[1]));

  // Every bank must give the verdict of its pair
  assign check_miss = busy_r & CHECK_VERDICT_STEP[step_r] &
      (i_check_diff != {TCM_BANKS{CHECK_DIFFER_STEP[step_r]}});
  assign miss = alarm_miss[0] | alarm_miss[1] | name_miss[0] | name_miss[1] | gate_miss | check_miss;

  always_comb begin
    fail_nxt   = fail_r | miss;
    failed_nxt = failed_r;
    if (test_start) begin
      fail_nxt = 1'b0;
    end
    if (test_done) begin
      failed_nxt = fail_r;
    end else if (test_abort && fail_r) begin
      failed_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r   <= 1'b0;
      failed_r <= 1'b0;
    end else begin
      fail_r   <= fail_nxt;
      failed_r <= failed_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_test_busy    = busy_r;
  assign o_test_done    = test_done;
  assign o_test_pass    = test_done & ~fail_r;
  assign o_test_failed  = failed_r;
  assign o_gate_test    = busy_r & (step_r >= GATE_FIRST) & (step_r <= CHECK_LAST);
  assign o_src_alarm[0] = src_mask ? TR_OK : o_alarm[0];
  assign o_src_alarm[1] = src_mask ? TR_OK : o_alarm[1];
  assign o_src_test     = '{t: ~failed_r, f: 1'b0};

  // Names made by test loads, or still in the pipeline after an abort, do
  // not reach the sequencer
  for (genvar copy = 0; copy < 2; copy++) begin : g_minor
    assign o_minor[copy] = (check | (flush_r != '0)) ? '0 : minor[copy];
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_fence
    assign o_fence_reopen[copy]   = busy_r & REOPEN_STEP[copy][step_r];
    assign o_fence_failstop[copy] = busy_r & FAILSTOP_STEP[copy][step_r];
  end

  assign o_fence_close    = busy_r & CLOSE_STEP[step_r];
  assign o_fence_failstop_test = busy_r & (FAILSTOP_STEP[0][step_r] | FAILSTOP_STEP[1][step_r]);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic live;

  assign live = ~busy_r | (step_r >= LIVE_FIRST);

  if (!TRIPLE) begin : g_pair_check
    logic       live_equal;
    logic       live_differ;
    logic       running_q;
    logic [3:0] root_bits;
    logic [3:0] root_bits_q;
    logic [3:0] alarm_bits;

    assign live_equal  = live & (i_a == i_b);
    assign live_differ = live & (i_a != i_b);
    assign root_bits   = {root[1], root[0]};
    assign alarm_bits  = {alarm_r[1], alarm_r[0]};

    always_ff @(posedge i_clk) begin
      running_q   <= i_rst_n;
      root_bits_q <= root_bits;
    end

    a_alarm_registered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) running_q |-> alarm_bits == root_bits_q);

    a_equal_is_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_equal |-> ##CMP_LAT (alarm_r[0].t != alarm_r[0].f) && (alarm_r[1].t != alarm_r[1].f));

    a_differ_is_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_differ |-> ##CMP_LAT (alarm_r[0].t == alarm_r[0].f) && (alarm_r[1].t == alarm_r[1].f));
  end else begin : g_triple_check
    logic live_triple_equal;

    assign live_triple_equal = live & (i_a == i_b) & (i_b == i_c);

    a_triple_equal_passes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_triple_equal |-> ##CMP_LAT (alarm_r[0] == TR_OK) && (alarm_r[1] == TR_OK)
        && minor[0] == '0 && minor[1] == '0);

    for (genvar copy = 0; copy < 2; copy++) begin : g_copy
      a_minor_one_hot :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(minor[copy]));

      a_minor_passes :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          minor[copy] != '0 |-> alarm_r[copy] == TR_OK);

      a_minor_names_own :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          minor[copy] != '0 |-> (minor[copy] & name[copy]) == minor[copy]);
    end
  end

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_test_done |=> !o_test_done);

  a_masked_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> o_src_alarm[0].t && !o_src_alarm[0].f && o_src_alarm[1].t && !o_src_alarm[1].f);

  a_masked_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_abort |=> src_mask [* CMP_LAT]);

  a_abort_no_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      test_abort && !fail_r |-> !o_test_done ##1 !busy_r && $stable(
      failed_r
  ));

  a_abort_keeps_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      test_abort && fail_r |-> !o_test_done ##1 !busy_r && failed_r);

  a_check_pairs_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_check_test |-> $past(
      busy_r
  ) && $past(
      step_r
  ) < LIVE_FIRST);

  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r <= DONE_STEP);
`endif

endmodule
