// ============================================================================
// tb_rsq.sv  Directed testbench of the 3-core sequencer
// ============================================================================

`timescale 1ps / 1ps

module tb_rsq;

  import hwd_pkg::*;

  localparam int FAULT_W = 3;
  localparam int CLEAR_W = 8;
  localparam int STAT_W = 32;
  localparam int HALF_PS = 1176;

  // Forward-recovery state path with three cores
  localparam rsq_state_e RESYNC_PATH[15] = '{
      ST_RUN,
      ST_HALT,
      ST_QUIESCE,
      ST_TEST,
      ST_REOPEN,
      ST_CAPTURE,
      ST_COMMIT,
      ST_RESET,
      ST_HALT,
      ST_RESTORE,
      ST_QUIESCE,
      ST_TEST,
      ST_REOPEN,
      ST_RESUME,
      ST_RUN
  };

  // Rollback path after a no majority
  localparam rsq_state_e ROLLBACK_PATH[7] = '{
      ST_FLUSH,
      ST_HALT,
      ST_RESTORE,
      ST_QUIESCE,
      ST_TEST,
      ST_REOPEN,
      ST_RESUME
  };

  // --------------------------------------------------------------------------
  // Clock and design under test
  // --------------------------------------------------------------------------
  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;

  logic [         31:0] epoch_timer = 32'hFFFF_0000;
  logic [         15:0] selftest_period = 16'hFFFF;
  logic [  FAULT_W-1:0] fault_limit = 3'd4;
  logic [  CLEAR_W-1:0] clear_epochs = 8'd100;
  logic                 sw_close = 1'b0;
  logic                 recover_req = 1'b0;
  logic                 failstop = 1'b0;
  logic                 split_req = 1'b0;
  logic                 ckpt_stop = 1'b0;
  logic [MAX_CORES-1:0] minor                       [              2];

  logic                 halted;
  logic                 quiet;
  logic                 cap_done;
  logic                 cap_fail;
  logic                 rest_done;
  logic                 replay_done;
  logic                 test_done;

  logic                 halt_req;
  logic                 resume;
  logic                 core_rst_n;
  logic                 save_req;
  logic                 quiesce;
  logic                 irq_holdoff;
  logic                 flag_clear;
  logic                 ni_allow;
  logic [   SKEW_W-1:0] skew;
  logic                 test_start;
  logic                 test_active;
  logic                 reopen                      [              2];
  logic                 cap_start;
  logic                 commit;
  logic                 cap_abort;
  logic                 rest_start;
  logic                 discard;
  logic                 drain;
  logic                 replay;
  logic                 split;
  logic                 half_swap;
  logic                 save_src;
  tr_t                  src_rsq;
  tr_t                  src_drain;
  tr_t                  failstop_req;
  logic [  FAULT_W-1:0] fault_count;
  logic [   STAT_W-1:0] epoch_count;
  logic [   STAT_W-1:0] stall_cycles;
  logic [   STAT_W-1:0] close_count                 [NUM_CLOSE_CAUSE];
  logic [   STAT_W-1:0] selftest_count;
  logic [   STAT_W-1:0] recovery_count;
  logic [          3:0] state;
  logic [MAX_CORES-1:0] mask_cmp                    [              2];
  logic [MAX_CORES-1:0] mask;
  logic [MAX_CORES-1:0] core_hold;
  tr_t                  src_minor                   [      MAX_CORES];
  tr_t                  src_retire                  [      MAX_CORES];
  logic [  FAULT_W-1:0] fwd_count                   [      MAX_CORES];
  logic [   STAT_W-1:0] resync_count;

  initial begin
    forever begin
      #(HALF_PS);
      clk = ~clk;
    end
  end

  initial begin
    minor[0] = '0;
    minor[1] = '0;
  end

  hwd_rsq #(
      .CORES(3)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_epoch_timer    (epoch_timer),
      .i_selftest_period(selftest_period),
      .i_fault_limit    (fault_limit),
      .i_clear_epochs   (clear_epochs),
      .i_skew_cfg       ('0),
      .i_sw_close       (sw_close),
      .i_cbuf_hw        (1'b0),
      .i_undo_hw        (1'b0),
      .i_ni_pending     (1'b0),
      .i_halted         (halted),
      .i_quiet          (quiet),
      .i_cap_done       (cap_done),
      .i_cap_fail       (cap_fail),
      .i_rest_done      (rest_done),
      .i_replay_done    (replay_done),
      .i_drained        (1'b1),
      .i_release_idle   (1'b1),
      .i_slot_wait      (1'b0),
      .i_test_done      (test_done),
      .i_test_pass      (1'b1),
      .i_recover_req    (recover_req),
      .i_failstop       (failstop),
      .i_ckpt_stop      (ckpt_stop),
      .i_minor          (minor),
      .i_selftest_req   (1'b0),
      .i_split_req      (split_req),
      .i_split_src      (1'b0),
      .i_idle           (1'b1),
      .o_halt_req       (halt_req),
      .o_resume         (resume),
      .o_core_rst_n     (core_rst_n),
      .o_save_req       (save_req),
      .o_quiesce        (quiesce),
      .o_irq_holdoff    (irq_holdoff),
      .o_flag_clear     (flag_clear),
      .o_ni_allow       (ni_allow),
      .o_skew           (skew),
      .o_test_start     (test_start),
      .o_test_active    (test_active),
      .o_reopen         (reopen),
      .o_cap_start      (cap_start),
      .o_commit         (commit),
      .o_abort          (cap_abort),
      .o_rest_start     (rest_start),
      .o_discard        (discard),
      .o_drain          (drain),
      .o_replay         (replay),
      .o_split          (split),
      .o_half_swap      (half_swap),
      .o_save_src       (save_src),
      .o_src_rsq        (src_rsq),
      .o_src_drain      (src_drain),
      .o_failstop_req   (failstop_req),
      .o_fault_count    (fault_count),
      .o_epoch_count    (epoch_count),
      .o_stall_cycles   (stall_cycles),
      .o_close_count    (close_count),
      .o_selftest_count (selftest_count),
      .o_recovery_count (recovery_count),
      .o_state          (state),
      .o_mask_cmp       (mask_cmp),
      .o_mask           (mask),
      .o_core_hold      (core_hold),
      .o_src_minor      (src_minor),
      .o_src_retire     (src_retire),
      .o_fwd_count      (fwd_count),
      .o_resync_count   (resync_count)
  );

  // --------------------------------------------------------------------------
  // Neighbour models
  // --------------------------------------------------------------------------
  // Halted and quiet follow their requests after a few cycles, and each
  // started step reports done a fixed time after its start pulse.
  logic [3:0] halt_line;
  logic [2:0] quiet_line;
  int         cap_wait;
  int         rest_wait;
  int         test_wait;
  int         replay_wait;
  int         failing_captures = 0;

  // Captures that the test asks to fail end with a capture fault
  always @(posedge clk) begin
    if (rst_n && cap_fail) failing_captures <= failing_captures - 1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halt_line   <= '0;
      quiet_line  <= '0;
      cap_wait    <= 0;
      rest_wait   <= 0;
      test_wait   <= 0;
      replay_wait <= 0;
    end else begin
      halt_line   <= {halt_line[2:0], halt_req};
      quiet_line  <= {quiet_line[1:0], quiesce};
      cap_wait    <= cap_start ? 12 : (cap_wait > 0 ? cap_wait - 1 : 0);
      rest_wait   <= rest_start ? 12 : (rest_wait > 0 ? rest_wait - 1 : 0);
      test_wait   <= test_start ? 9 : (test_wait > 0 ? test_wait - 1 : 0);
      replay_wait <= replay ? 6 : (replay_wait > 0 ? replay_wait - 1 : 0);
    end
  end

  assign halted      = &halt_line;
  assign quiet       = &quiet_line;
  assign cap_done    = (cap_wait == 1) && (failing_captures == 0);
  assign cap_fail    = (cap_wait == 1) && (failing_captures != 0);
  assign rest_done   = (rest_wait == 1);
  assign test_done   = (test_wait == 1);
  assign replay_done = (replay_wait == 1);

  // --------------------------------------------------------------------------
  // Checking
  // --------------------------------------------------------------------------
  int errors = 0;

  task automatic fail(string message);
    errors++;
    $display("FAIL %s", message);
    $fatal(1, "tb_rsq: %s", message);
  endtask

  task automatic expect_equal(string what, longint unsigned seen, longint unsigned wanted);
    if (seen != wanted) fail($sformatf("%s: %0d, expected %0d", what, seen, wanted));
  endtask

  // Event counts and the state path, recorded while record is set
  bit         record = 1'b0;
  rsq_state_e path          [$];
  int         commits;
  int         discards;
  int         replays;
  int         cap_starts;
  int         rest_starts;
  int         resumes;
  int         aborts;
  int         rsq_raised;

  always @(posedge clk) begin
    if (record && rst_n) begin
      if (path.size() == 0 || path[$] != rsq_state_e'(state)) path.push_back(rsq_state_e'(state));
      commits += int'(commit);
      discards += int'(discard);
      replays += int'(replay);
      cap_starts += int'(cap_start);
      rest_starts += int'(rest_start);
      resumes += int'(resume);
      aborts += int'(cap_abort);
      rsq_raised += int'(src_rsq != TR_OK);
    end
  end

  task automatic start_record();
    path.delete();
    commits     = 0;
    discards    = 0;
    replays     = 0;
    cap_starts  = 0;
    rest_starts = 0;
    resumes     = 0;
    aborts      = 0;
    rsq_raised  = 0;
    record      = 1'b1;
  endtask

  function automatic string path_text();
    string text = "";
    foreach (path[step]) text = {text, " ", path[step].name()};
    return text;
  endfunction

  task automatic expect_path(string what, rsq_state_e wanted[$]);
    bit same = (path.size() == wanted.size());
    if (same) begin
      foreach (wanted[step]) same &= (path[step] == wanted[step]);
    end
    if (!same) fail({what, " state path:", path_text()});
  endtask

  // A minority of one core, named by both comparator copies for one cycle
  task automatic name_minor(int core);
    @(negedge clk);
    minor[0] = MAX_CORES'(1 << core);
    minor[1] = MAX_CORES'(1 << core);
    @(negedge clk);
    minor[0] = '0;
    minor[1] = '0;
  endtask

  task automatic wait_state(rsq_state_e wanted, int limit = 2000);
    for (int cycle = 0; cycle < limit; cycle++) begin
      if (rsq_state_e'(state) == wanted) return;
      @(posedge clk);
    end
    fail($sformatf("state %s not reached", wanted.name()));
  endtask

  // Running, with no sequence under way for a few cycles
  task automatic wait_running();
    int steady = 0;
    for (int cycle = 0; cycle < 4000; cycle++) begin
      @(posedge clk);
      steady = (rsq_state_e'(state) == ST_RUN) ? steady + 1 : 0;
      if (steady == 20) return;
    end
    fail("sequencer not running");
  endtask

  task automatic block_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait_running();
  endtask

  task automatic software_close();
    @(negedge clk);
    sw_close = 1'b1;
    @(negedge clk);
    sw_close = 1'b0;
    wait_state(ST_COMMIT);
    wait_running();
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // A minority of core 1 runs one forward recovery, with no rollback
  task automatic test_forward();
    rsq_state_e wanted[$];
    logic [STAT_W-1:0] epochs;
    logic [STAT_W-1:0] closes[NUM_CLOSE_CAUSE];
    block_reset();
    epochs = epoch_count;
    closes = close_count;
    start_record();
    name_minor(1);
    expect_equal("mask after the verdict", mask, 3'b010);
    expect_equal("copy 0 comparator mask", mask_cmp[0], 3'b010);
    expect_equal("copy 1 comparator mask", mask_cmp[1], 3'b010);
    expect_equal("MINOR1 raised", src_minor[1] != TR_OK, 1);
    expect_equal("MINOR0 raised", src_minor[0] != TR_OK, 0);
    expect_equal("count of core 1", fwd_count[1], 1);
    expect_equal("RESYNC_COUNT", resync_count, 1);
    expect_equal("core hold", core_hold, 0);

    // Core 1 stays masked up to the resume
    while (!resume) begin
      @(posedge clk);
      if (!resume && mask != 3'b010) fail("mask dropped before the resume");
    end
    wait_running();
    record = 1'b0;
    foreach (RESYNC_PATH[step]) wanted.push_back(RESYNC_PATH[step]);
    expect_path("forward recovery", wanted);
    expect_equal("commits", commits, 1);
    expect_equal("capture starts", cap_starts, 1);
    expect_equal("restore starts", rest_starts, 1);
    expect_equal("discards", discards, 0);
    expect_equal("replays", replays, 0);
    expect_equal("aborts", aborts, 0);
    expect_equal("resumes", resumes, 1);
    expect_equal("RSQ raised", rsq_raised, 0);
    expect_equal("mask after the resume", mask, 0);
    expect_equal("count after the resume", fwd_count[1], 1);
    expect_equal("EPOCH_COUNT", epoch_count, epochs + 1);
    foreach (closes[cause]) begin
      expect_equal($sformatf("CLOSE_COUNT %0d", cause), close_count[cause], closes[cause]);
    end
    expect_equal("fault count", fault_count, 0);

    // The same core masked again is ignored during the recovery
    start_record();
    name_minor(2);
    wait_state(ST_CAPTURE);
    name_minor(2);
    wait_running();
    record = 1'b0;
    expect_equal("repeat minority ignored, count", fwd_count[2], 1);
    expect_equal("repeat minority ignored, RESYNC_COUNT", resync_count, 2);
    expect_equal("repeat minority ignored, discards", discards, 0);
  endtask

  // Counts up to FAIL_COUNT, then retirement with no sequence
  task automatic test_retire();
    fault_limit = 3'd3;
    block_reset();
    for (int round = 1; round < 3; round++) begin
      name_minor(2);
      wait_running();
      expect_equal($sformatf("count after recovery %0d", round), fwd_count[2], round);
    end
    start_record();
    name_minor(2);
    expect_equal("core hold after the limit", core_hold, 3'b100);
    expect_equal("RETIRE2 raised", src_retire[2] != TR_OK, 1);
    expect_equal("count shows the limit", fwd_count[2], 3);
    expect_equal("RESYNC_COUNT without a sequence", resync_count, 2);
    expect_equal("channel mask holds the retired core", mask, 3'b100);
    expect_equal("comparator masks", mask_cmp[0] | mask_cmp[1], 3'b100);
    repeat (50) @(posedge clk);
    record = 1'b0;
    expect_equal("no sequence for a retirement", path.size(), 1);

    // A difference in the pair is a no majority and rolls back
    start_record();
    name_minor(0);
    wait_running();
    record = 1'b0;
    expect_equal("rollback discards", discards, 1);
    expect_equal("count of core 0 after a no majority", fwd_count[0], 0);
    expect_equal("retired core kept", core_hold, 3'b100);
    expect_equal("RETIRE2 kept", src_retire[2] != TR_OK, 1);
    expect_equal("fault count", fault_count, 1);

    // A software close keeps the retirement
    software_close();
    expect_equal("retired core kept after a close", core_hold, 3'b100);

    // Only a block reset clears it
    block_reset();
    expect_equal("retirement after reset", core_hold, 0);
    expect_equal("count after reset", fwd_count[2], 0);
    fault_limit = 3'd4;
  endtask

  // CLEAR_EPOCHS commits after the start clear the count, the forward
  // recovery's own commit not included
  task automatic test_clear();
    clear_epochs = 8'd2;
    block_reset();
    name_minor(0);
    wait_running();
    expect_equal("count after the recovery", fwd_count[0], 1);
    software_close();
    expect_equal("count after one close", fwd_count[0], 1);
    software_close();
    expect_equal("count after two closes", fwd_count[0], 0);
    clear_epochs = 8'd100;
  endtask

  // A recover request during each half of a forward recovery rolls back
  task automatic test_no_majority();
    rsq_state_e wanted[$];
    foreach (ROLLBACK_PATH[step]) wanted.push_back(ROLLBACK_PATH[step]);
    wanted.push_back(ST_RUN);

    for (int half = 0; half < 2; half++) begin
      block_reset();
      name_minor(half);
      if (half == 0) begin
        wait_state(ST_CAPTURE);
      end else begin
        wait_state(ST_RESTORE);
      end
      repeat (3) @(posedge clk);
      @(negedge clk);
      recover_req = 1'b1;
      @(negedge clk);
      recover_req = 1'b0;
      start_record();
      expect_equal($sformatf("mask cleared, half %0d", half), mask, 0);
      wait_running();
      record = 1'b0;
      expect_path($sformatf("rollback in half %0d", half), wanted);
      expect_equal($sformatf("discards, half %0d", half), discards, 1);
      expect_equal($sformatf("aborts, half %0d", half), aborts, 1);
      expect_equal($sformatf("commits, half %0d", half), commits, 0);
      expect_equal($sformatf("count kept, half %0d", half), fwd_count[half], 1);
      expect_equal($sformatf("mask after the rollback, half %0d", half), mask, 0);
    end
  endtask

  // Copies that take different names are caught by the copy compare
  task automatic test_copies();
    int raised = 0;
    block_reset();
    @(negedge clk);
    minor[0] = 3'b001;
    minor[1] = 3'b000;
    @(negedge clk);
    minor[0] = '0;
    for (int cycle = 0; cycle < 4; cycle++) begin
      @(posedge clk);
      raised += int'(src_rsq != TR_OK);
    end
    expect_equal("RSQ within 4 cycles of the copy difference", raised > 0, 1);
    expect_equal("either copy masks", mask, 3'b001);
    expect_equal("copy 0 comparator mask", mask_cmp[0], 3'b001);
    expect_equal("copy 1 comparator mask", mask_cmp[1], 3'b000);
  endtask

  // A retirement taken by one copy alone holds the core out, and the copy
  // compare reports the difference
  task automatic test_retire_copy();
    fault_limit = 3'd3;
    for (int copy = 0; copy < 2; copy++) begin
      int raised = 0;
      block_reset();
      for (int round = 1; round < 3; round++) begin
        name_minor(2);
        wait_running();
      end

      @(negedge clk);
      minor[copy] = 3'b100;
      @(negedge clk);
      minor[copy] = '0;
      for (int cycle = 0; cycle < 4; cycle++) begin
        @(posedge clk);
        raised += int'(src_rsq != TR_OK);
      end
      expect_equal($sformatf("core hold, copy %0d alone", copy), core_hold, 3'b100);
      expect_equal($sformatf("channel mask, copy %0d alone", copy), mask, 3'b100);
      expect_equal($sformatf("RETIRE2 raised, copy %0d alone", copy), src_retire[2] != TR_OK, 1);
      expect_equal($sformatf("RSQ raised, copy %0d alone", copy), raised > 0, 1);
    end
    block_reset();
    fault_limit = 3'd4;
  endtask

  // A minority during a close makes it the first half of the forward
  // recovery, and one during the restore of a start is a no majority
  task automatic test_collide();
    rsq_state_e wanted[$];
    logic [STAT_W-1:0] software_closes;
    block_reset();
    software_closes = close_count[CLOSE_SW];
    start_record();
    @(negedge clk);
    sw_close = 1'b1;
    @(negedge clk);
    sw_close = 1'b0;
    wait_state(ST_QUIESCE);
    name_minor(0);
    wait_running();
    record = 1'b0;
    foreach (RESYNC_PATH[step]) wanted.push_back(RESYNC_PATH[step]);
    expect_path("close taken over", wanted);
    expect_equal("commits", commits, 1);
    expect_equal("software closes", close_count[CLOSE_SW], software_closes + 1);
    expect_equal("RESYNC_COUNT", resync_count, 1);
    expect_equal("count of core 0", fwd_count[0], 1);
    expect_equal("discards", discards, 0);
    expect_equal("mask after the resume", mask, 0);

    // Start after block reset, minority in its restore
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    start_record();
    wait_state(ST_RESTORE);
    name_minor(2);
    wait_running();
    record = 1'b0;
    expect_equal("discards after a minority in the start", discards, 1);
    expect_equal("count of core 2", fwd_count[2], 0);
    expect_equal("RESYNC_COUNT", resync_count, 0);
    expect_equal("mask", mask, 0);
    expect_equal("MINOR2 not raised", src_minor[2] != TR_OK, 0);
  endtask

  // A capture fault at a close rolls back to the older checkpoint
  task automatic test_capture_close();
    logic [STAT_W-1:0] recoveries;
    block_reset();
    recoveries = recovery_count;
    start_record();
    failing_captures = 1;
    @(negedge clk);
    sw_close = 1'b1;
    @(negedge clk);
    sw_close = 1'b0;
    wait_state(ST_FLUSH);
    wait_running();
    record = 1'b0;
    expect_equal("commits", commits, 0);
    expect_equal("aborts", aborts, 1);
    expect_equal("discards", discards, 1);
    expect_equal("restore starts", rest_starts, 1);
    expect_equal("RECOVERY_COUNT", recovery_count, recoveries + 1);
    expect_equal("fault count", fault_count, 1);
    expect_equal("fail-stop request", failstop_req != TR_OK, 0);
  endtask

  // Lock exit, then a lock entry whose first captures fail
  task automatic exit_to_split();
    @(negedge clk);
    split_req = 1'b1;
    wait_state(ST_SPLIT);
    repeat (20) @(posedge clk);
  endtask

  task automatic test_capture_entry();
    block_reset();
    exit_to_split();
    start_record();
    failing_captures = 1;
    @(negedge clk);
    split_req = 1'b0;
    wait_running();
    record = 1'b0;
    expect_equal("one fault, capture starts", cap_starts, 2);
    expect_equal("one fault, commits", commits, 1);
    expect_equal("one fault, fail-stop request", failstop_req != TR_OK, 0);
    expect_equal("one fault, split", split, 0);

    exit_to_split();
    start_record();
    failing_captures = 2;
    @(negedge clk);
    split_req = 1'b0;
    wait_state(ST_FAILSTOP);
    repeat (20) @(posedge clk);
    record = 1'b0;
    expect_equal("two faults, capture starts", cap_starts, 2);
    expect_equal("two faults, commits", commits, 0);
    expect_equal("two faults, resumes", resumes, 0);
    expect_equal("two faults, fail-stop request", failstop_req != TR_OK, 1);
  endtask

  // A failed restore stops the sequencer with no resume
  task automatic test_ckpt_stop();
    block_reset();
    start_record();
    @(negedge clk);
    recover_req = 1'b1;
    @(negedge clk);
    recover_req = 1'b0;
    wait_state(ST_RESTORE);
    @(negedge clk);
    ckpt_stop = 1'b1;
    repeat (200) @(posedge clk);
    record = 1'b0;
    expect_equal("state", state, ST_FAILSTOP);
    expect_equal("resumes", resumes, 0);
    expect_equal("fail-stop request", failstop_req != TR_OK, 1);
    expect_equal("core resets", core_rst_n, 0);
  endtask

  // A minority during a lock exit, before its commit, joins the exit
  task automatic test_exit_minor();
    rsq_state_e wanted[$];
    block_reset();
    start_record();
    @(negedge clk);
    split_req = 1'b1;
    wait_state(ST_QUIESCE);
    name_minor(2);
    expect_equal("mask after the verdict", mask, 3'b100);
    wait_state(ST_SPLIT);
    repeat (20) @(posedge clk);
    record = 1'b0;
    wanted = '{
        ST_RUN,
        ST_HALT,
        ST_QUIESCE,
        ST_TEST,
        ST_REOPEN,
        ST_CAPTURE,
        ST_COMMIT,
        ST_RESET,
        ST_HALT,
        ST_RESTORE,
        ST_QUIESCE,
        ST_TEST,
        ST_REOPEN,
        ST_RELEASE,
        ST_SPLIT
    };
    expect_path("lock exit with a forward recovery", wanted);
    expect_equal("commits", commits, 1);
    expect_equal("restore starts", rest_starts, 1);
    expect_equal("discards", discards, 0);
    expect_equal("resumes", resumes, 1);
    expect_equal("mask", mask, 0);
    expect_equal("split", split, 1);
    expect_equal("RESYNC_COUNT", resync_count, 1);
    expect_equal("fail-stop request", failstop_req != TR_OK, 0);

    // After the commit of the exit a minority is a no majority
    split_req = 1'b0;
    wait_running();
    @(negedge clk);
    split_req = 1'b1;
    wait_state(ST_RELEASE);
    name_minor(1);
    repeat (20) @(posedge clk);
    expect_equal("late minority, state", state, ST_FAILSTOP);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "forward";

    case (test_name)
      "forward":       test_forward();
      "retire":        test_retire();
      "clear":         test_clear();
      "no_majority":   test_no_majority();
      "copies":        test_copies();
      "retire_copy":   test_retire_copy();
      "collide":       test_collide();
      "capture_close": test_capture_close();
      "capture_entry": test_capture_entry();
      "ckpt_stop":     test_ckpt_stop();
      "exit_minor":    test_exit_minor();
      default:         fail({"unknown test ", test_name});
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("PASS");
    end
    $finish;
  end

  initial begin
    #(100ms);
    fail("timeout");
  end

endmodule
