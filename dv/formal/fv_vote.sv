// ============================================================================
// fv_vote.sv  Voting, verdict and admission properties, 3 cores
// ============================================================================

module fv_vote
  import hwd_pkg::*;
#(
    // One core free and the other two equal, or any three vectors
    parameter bit TWO_FREE = 1'b0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [CMP_W-1:0] i_core0,
    input logic [CMP_W-1:0] i_core1,
    input logic [CMP_W-1:0] i_core2,
    input logic [      1:0] i_free_core,
    input logic             i_mask_take [2],
    input logic             i_mask_clear[2],
    input logic             i_reopen    [2],
    input logic             i_failstop  [2],
    input logic             i_recover
);

  localparam int VOTE_W = 3;

  // ==========================================================================
  // Voting stage, comparator and fence
  // ==========================================================================
  logic [CMP_W-1:0] voted;

  hwd_chan_vote #(
      .WIDTH(CMP_W)
  ) u_vote (
      .i_a(i_core0),
      .i_b(i_core1),
      .i_c(i_core2),
      .o_z(voted)
  );

  logic [VOTE_W-1:0] mask_r     [2];
  logic [VOTE_W-1:0] minor      [2];
  logic              test_busy;
  tr_t               alarm      [2];
  logic              test_failed;
  logic              gate_test;
  logic              gate_probe [2];
  logic              test_reopen[2];
  logic              test_stop  [2];
  logic              test_close;
  logic              test_stop_any;
  logic              fence_reopen[2];
  logic              fence_stop  [2];
  logic              fence_close;
  logic              fence_open  [2];
  logic              admit       [2];
  logic        [1:0] failsafe;

  // The self-test is held off. It closes the fence by design and runs only
  // while the cores are quiesced, which fence.sby and the unit tests cover.
  hwd_cmp #(
      .CORES(3)
  ) u_cmp (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_a                  (i_core0),
      .i_b                  (i_core1),
      .i_c                  (i_core2),
      .i_mask               (mask_r),
      .o_minor              (minor),
      .i_test_start         (1'b0),
      .i_test_abort         (1'b0),
      .o_test_busy          (test_busy),
      .o_test_done          (),
      .o_test_pass          (),
      .o_alarm              (alarm),
      .o_src_alarm          (),
      .o_src_test           (),
      .o_test_failed        (test_failed),
      .o_gate_test          (gate_test),
      .i_gate_probe         (gate_probe),
      .o_fence_reopen       (test_reopen),
      .o_fence_failstop     (test_stop),
      .o_fence_close        (test_close),
      .o_fence_failstop_test(test_stop_any),
      .o_check_test         (),
      .o_check_a            (),
      .o_check_b            (),
      .i_check_diff         ('0)
  );

  // Fence terms joined as in the top level
  for (genvar copy = 0; copy < 2; copy++) begin : g_terms
    assign fence_reopen[copy] = i_reopen[copy] | test_reopen[copy];
    assign fence_stop[copy]   = i_failstop[copy] | test_stop[copy];
  end

  assign fence_close = i_recover | test_close;

  hwd_fence u_fence (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alarm        (alarm),
      .i_reopen       (fence_reopen),
      .i_failstop     (fence_stop),
      .i_close        (fence_close),
      .i_recover      (i_recover),
      .i_test_active  (1'b0),
      .i_test_failstop(test_stop_any),
      .i_test_failed  (test_failed),
      .i_test_busy    (test_busy),
      .i_gate_test    (gate_test),
      .o_open         (fence_open),
      .o_admit        (admit),
      .o_gate_probe   (gate_probe),
      .o_failsafe     (failsafe),
      .o_src_fence    ()
  );

  // ==========================================================================
  // Sequencer mask model
  // ==========================================================================
  // A copy sets aside only a core that its own comparator copy has named,
  // and only while it holds no other, as hwd_rsq_seq_core does. It may clear
  // the mask at any cycle, which covers the end of a forward recovery and a
  // rollback.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r[0] <= '0;
      mask_r[1] <= '0;
    end else begin
      for (int copy = 0; copy < 2; copy++) begin
        if (i_mask_clear[copy]) begin
          mask_r[copy] <= '0;
        end else if (i_mask_take[copy] && mask_r[copy] == '0) begin
          mask_r[copy] <= minor[copy];
        end
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic [VOTE_W-1:0] free_bit;

  assign free_bit = VOTE_W'(1) << i_free_core;

`ifdef FORMAL
  // One reset cycle at the start of every trace
  logic started_r = 1'b0;

  always @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always @(*) begin
    assume (i_rst_n == started_r);
  end

  // One core free for the whole trace, and the other two equal. The fence
  // gets no close, recover or fail-stop, because only the vote may close it.
  logic [1:0] free_core_r;

  always @(posedge i_clk) begin
    free_core_r <= i_free_core;
  end

  always @(*) begin
    if (!TWO_FREE) begin
      assume (i_free_core < 2'd3);
      assume (i_free_core != 2'd0 || i_core1 == i_core2);
      assume (i_free_core != 2'd1 || i_core0 == i_core2);
      assume (i_free_core != 2'd2 || i_core0 == i_core1);
      assume (!i_recover && !i_failstop[0] && !i_failstop[1]);
      if (started_r) assume (i_free_core == free_core_r);
    end
  end
`endif

  // ==========================================================================
  // History
  // ==========================================================================
  // Facts about the vectors of cycle t, read with the verdict at t+3
  logic              admitted;
  logic              value_ok;
  logic              pair_ok;
  logic [VOTE_W-1:0] others_equal;
  logic [VOTE_W-1:0] set_aside;

  assign admitted = admit[0] && admit[1];
  assign value_ok = TWO_FREE || (i_free_core == 2'd0 ? voted == i_core1 : voted == i_core0);
  assign pair_ok = (voted == i_core0 && voted == i_core1) || (voted == i_core0 && voted == i_core2) ||
      (voted == i_core1 && voted == i_core2);
  assign others_equal = {i_core0 == i_core1, i_core0 == i_core2, i_core1 == i_core2};
  assign set_aside = mask_r[0] | mask_r[1];

  logic [       CMP_LAT-1:0] value_ok_r;
  logic [       CMP_LAT-1:0] pair_ok_r;
  logic [        VOTE_W-1:0] others_equal_r[CMP_LAT-1];
  logic                      aside_ok_r;
  logic [               1:0] open_r;
  logic                      run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_ok_r <= '1;
      pair_ok_r  <= '1;
      for (int stage = 0; stage < CMP_LAT - 1; stage++) begin
        others_equal_r[stage] <= '1;
      end
      aside_ok_r <= 1'b1;
      open_r     <= '0;
      run_r      <= 1'b0;
    end else begin
      value_ok_r        <= {value_ok_r[CMP_LAT-2:0], value_ok};
      pair_ok_r         <= {pair_ok_r[CMP_LAT-2:0], pair_ok};
      others_equal_r[0] <= others_equal;
      for (int stage = 1; stage < CMP_LAT - 1; stage++) begin
        others_equal_r[stage] <= others_equal_r[stage-1];
      end
      aside_ok_r <= (set_aside & ~others_equal_r[CMP_LAT-2]) == '0;
      open_r     <= {fence_open[1], fence_open[0]};
      run_r      <= 1'b1;
    end
  end

  // ==========================================================================
  // Invariants that make the proofs inductive
  // ==========================================================================
  h_test_idle :
  assert property (@(posedge i_clk)
      !i_rst_n || (!u_cmp.busy_r && u_cmp.flush_r == '0 && !u_cmp.failed_r));

  // No test load is in the verdict pipeline, so the stage reads the mask
  h_vote_live :
  assert property (@(posedge i_clk)
      !i_rst_n || (!u_cmp.g_triple.ctl_reg[0].test && !u_cmp.g_triple.ctl_reg[1].test &&
                   !u_cmp.g_triple.ctl_vote[0].test && !u_cmp.g_triple.ctl_vote[1].test &&
                   !u_cmp.g_triple.ctl_reg[0].flip && !u_cmp.g_triple.ctl_reg[1].flip &&
                   !u_cmp.g_triple.ctl_vote[0].flip && !u_cmp.g_triple.ctl_vote[1].flip));

  h_fence_copies :
  assert property (@(posedge i_clk) !i_rst_n || (u_fence.open0_r == !u_fence.shut1_r));

  h_fence_stop :
  assert property (@(posedge i_clk) !i_rst_n || (u_fence.failstop0_r == !u_fence.running1_r));

  h_mask_single :
  assert property (@(posedge i_clk)
      !i_rst_n || (((mask_r[0] & (mask_r[0] - 1'b1)) == '0) && ((mask_r[1] & (mask_r[1] - 1'b1)) == '0)));

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  // Two cores must agree on the whole vector of cycle t, and on the two
  // that are not set aside, for anything of t to be admitted at t+3
  p_pair_admit :
  assert property (@(posedge i_clk) !i_rst_n || !admitted || pair_ok_r[CMP_LAT-1]);

  p_aside_admit :
  assert property (@(posedge i_clk) !i_rst_n || !admitted || aside_ok_r);

  if (!TWO_FREE) begin : g_one_free
    h_fence_running :
    assert property (@(posedge i_clk)
        !i_rst_n || (!u_fence.failstop0_r && u_fence.running1_r && !u_fence.recover_stop_r[0] &&
                     !u_fence.recover_stop_r[1]));

    // The common value of the other two cores is what is admitted
    p_value_admit :
    assert property (@(posedge i_clk) !i_rst_n || !admitted || value_ok_r[CMP_LAT-1]);

    // Only the free core is ever named, so no mask holds another
    p_minor_free :
    assert property (@(posedge i_clk)
        !i_rst_n || (((minor[0] | minor[1] | mask_r[0] | mask_r[1]) & ~free_bit) == '0));

    // Alarms stay code and an open fence copy stays open and admits
    p_alarm_code :
    assert property (@(posedge i_clk) !i_rst_n || (alarm[0] == TR_OK && alarm[1] == TR_OK));

    p_open_kept :
    assert property (@(posedge i_clk)
        !i_rst_n || ((!open_r[0] || fence_open[0]) && (!open_r[1] || fence_open[1])));

    p_admit_open :
    assert property (@(posedge i_clk)
        !i_rst_n || (admit[0] == fence_open[0] && admit[1] == fence_open[1]));

    // Each pin toggles in every cycle after its copy was open
    logic [1:0] failsafe_r;

    always_ff @(posedge i_clk) begin
      failsafe_r <= failsafe;
    end

    p_pins_toggle :
    assert property (@(posedge i_clk)
        !i_rst_n || !run_r || ((open_r & ~(failsafe ^ failsafe_r)) == '0));
  end

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================
  // The antecedents read the sampled reset as well, because disable iff sees
  // the release in the cycle that still loads the reset values.
`ifndef FORMAL
  default clocking @(posedge i_clk);
  endclocking

  a_pair_admit :
  assert property (disable iff (!i_rst_n) i_rst_n && !pair_ok |-> ##CMP_LAT !admitted);

  for (genvar core = 0; core < VOTE_W; core++) begin : g_aside
    a_aside_admit :
    assert property (disable iff (!i_rst_n)
        i_rst_n && !others_equal[core] ##(CMP_LAT - 1) set_aside[core] |=> !admitted);
  end

  if (!TWO_FREE) begin : g_one_free_check
    a_value_admit :
    assert property (disable iff (!i_rst_n) i_rst_n && !value_ok |-> ##CMP_LAT !admitted);

    for (genvar copy = 0; copy < 2; copy++) begin : g_copy
      a_minor_free :
      assert property (disable iff (!i_rst_n) ((minor[copy] | mask_r[copy]) & ~free_bit) == '0);

      a_alarm_code :
      assert property (disable iff (!i_rst_n) alarm[copy] == TR_OK);

      a_open_kept :
      assert property (disable iff (!i_rst_n) fence_open[copy] |=> fence_open[copy]);

      a_admit_open :
      assert property (disable iff (!i_rst_n) admit[copy] == fence_open[copy]);

      a_pins_toggle :
      assert property (disable iff (!i_rst_n) fence_open[copy] |=> failsafe[copy] != $past(
          failsafe[copy]
      ));
    end
  end
`endif

endmodule
