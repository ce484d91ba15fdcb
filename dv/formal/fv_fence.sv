// ============================================================================
// fv_fence.sv  Staging, comparator and fence latency properties
// ============================================================================

module fv_fence
  import hwd_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [CMP_W-1:0] i_core0,
    input logic [CMP_W-1:0] i_core1,
    input logic             i_test_start,
    input logic             i_test_abort,
    input logic             i_test_active,
    input logic             i_reopen  [2],
    input logic             i_failstop[2],
    input logic             i_close
);

  localparam logic [SKEW_W-1:0] SKEW = SKEW_W'(1);
  localparam int LATENCY = 1 + CMP_LAT;

  // ==========================================================================
  // Staging, comparator and fence
  // ==========================================================================
  logic [CMP_W-1:0] cmp_a;
  logic             test_busy;
  logic             test_done;
  logic             test_pass;
  tr_t              alarm      [2];
  tr_t              src_alarm  [2];
  tr_t              src_test;
  logic             gate_test;
  logic             gate_probe [2];
  logic             test_failed;
  logic             test_reopen  [2];
  logic             test_stop    [2];
  logic             test_close;
  logic             test_stop_any;
  logic             fence_reopen [2];
  logic             fence_stop   [2];
  logic             fence_close;
  logic             fence_open [2];
  logic             admit      [2];
  logic       [1:0] failsafe;
  tr_t              src_fence;

  hwd_chan_skew #(
      .WIDTH(CMP_W)
  ) u_skew (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_skew (SKEW),
      .i_data (i_core0),
      .o_data (cmp_a)
  );

  // TCM check-bit compares with the block's register stages, all healthy
  logic                   check_test;
  logic [ECC_CHECK_W-1:0] check_a;
  logic [ECC_CHECK_W-1:0] check_b;
  logic [  TCM_BANKS-1:0] check_diff;
  logic                   bank_test_r;
  logic [ECC_CHECK_W-1:0] bank_a_r;
  logic [ECC_CHECK_W-1:0] bank_b_r;

  hwd_cmp u_cmp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_a         (cmp_a),
      .i_b         (i_core1),
      .i_c         ('0),
      .i_mask      ('{default: '0}),
      .o_minor     (),
      .i_test_start(i_test_start),
      .i_test_abort(i_test_abort),
      .o_test_busy (test_busy),
      .o_test_done (test_done),
      .o_test_pass (test_pass),
      .o_alarm     (alarm),
      .o_src_alarm (src_alarm),
      .o_src_test  (src_test),
      .o_test_failed        (test_failed),
      .o_gate_test (gate_test),
      .i_gate_probe(gate_probe),
      .o_fence_reopen       (test_reopen),
      .o_fence_failstop     (test_stop),
      .o_fence_close        (test_close),
      .o_fence_failstop_test(test_stop_any),
      .o_check_test         (check_test),
      .o_check_a            (check_a),
      .o_check_b            (check_b),
      .i_check_diff         (check_diff)
  );

  always_ff @(posedge i_clk) begin
    bank_test_r <= check_test;
    bank_a_r    <= check_a;
    bank_b_r    <= check_b;
    check_diff  <= {TCM_BANKS{bank_test_r && bank_a_r != bank_b_r}};
  end

  // Self-test terms join the free ones as in the top level
  for (genvar copy = 0; copy < 2; copy++) begin : g_terms
    assign fence_reopen[copy] = i_reopen[copy] | test_reopen[copy];
    assign fence_stop[copy]   = i_failstop[copy] | test_stop[copy];
  end

  assign fence_close = i_close | test_close;

  hwd_fence u_fence (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alarm      (alarm),
      .i_reopen       (fence_reopen),
      .i_failstop     (fence_stop),
      .i_close        (fence_close),
      .i_test_active  (i_test_active),
      .i_test_failstop(test_stop_any),
      .i_test_failed  (test_failed),
      .i_gate_test  (gate_test),
      .o_open       (fence_open),
      .o_admit      (admit),
      .o_gate_probe (gate_probe),
      .o_failsafe   (failsafe),
      .o_src_fence  (src_fence)
  );

  // ==========================================================================
  // Reset and history
  // ==========================================================================
  // One reset cycle at the start of every trace
`ifdef FORMAL
  logic started_r = 1'b0;

  always @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always @(*) begin
    assume (i_rst_n == started_r);
  end

  // Fail-stop inputs come from sticky registers in the fault unit
  logic [1:0] failstop_prev_r = 2'b00;

  always @(posedge i_clk) begin
    failstop_prev_r <= i_rst_n ? {i_failstop[1], i_failstop[0]} : 2'b00;
  end

  always @(*) begin
    if (i_rst_n) assume ((failstop_prev_r & ~{i_failstop[1], i_failstop[0]}) == 2'b00);
  end
`endif

  // A mismatch counts where the comparator reads live vectors. Core 0's
  // output of cycle t meets core 1's output of cycle t+1 there.
  logic [CMP_W-1:0] core0_r;
  logic             live_r;
  logic             input_mismatch;
  logic             core_mismatch;

  assign input_mismatch = !test_busy && (cmp_a != i_core1);
  assign core_mismatch  = live_r && !test_busy && (core0_r != i_core1);

  logic [LATENCY-1:0] input_hist_r;
  logic [LATENCY-1:0] core_hist_r;
  logic               alarm_code;
  logic               failstop_in;
  logic               failstop_any;
  logic               failstop_seen_r;
  logic               failstop_kept_r;
  logic [1:0]         open_r;
  logic [1:0]         open_now;
  logic               reopen_ok;
  logic               reopen_ok_r;

  assign alarm_code  = (alarm[0].t != alarm[0].f) && (alarm[1].t != alarm[1].f);
  assign failstop_in  = i_failstop[0] || i_failstop[1];
  assign failstop_any = fence_stop[0] || fence_stop[1];
  assign open_now     = {fence_open[1], fence_open[0]};
  assign reopen_ok    = fence_reopen[0] && fence_reopen[1] && alarm_code && !failstop_any &&
      !failstop_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core0_r         <= '0;
      live_r          <= 1'b0;
      input_hist_r    <= '0;
      core_hist_r     <= '0;
      failstop_seen_r <= 1'b0;
      failstop_kept_r <= 1'b0;
      open_r          <= '0;
      reopen_ok_r     <= 1'b0;
    end else begin
      core0_r         <= i_core0;
      live_r          <= 1'b1;
      input_hist_r    <= {input_hist_r[LATENCY-2:0], input_mismatch};
      core_hist_r     <= {core_hist_r[LATENCY-2:0], core_mismatch};
      failstop_seen_r <= failstop_seen_r || failstop_in;
      failstop_kept_r <= failstop_kept_r || (failstop_in && !test_stop_any);
      open_r          <= open_now;
      reopen_ok_r     <= reopen_ok;
    end
  end

  // ==========================================================================
  // Invariants that make the proof inductive
  // ==========================================================================
  h_copies_agree :
  assert property (@(posedge i_clk) !i_rst_n || (u_fence.open0_r == !u_fence.shut1_r));

  // The fence does not latch a fail-stop in a self-test fail-stop step. The
  // input is held, so it is latched one cycle later.
  h_failstop_kept :
  assert property (@(posedge i_clk)
      !i_rst_n || (failstop_kept_r == u_fence.failstop0_r && failstop_kept_r == !u_fence.running1_r));

  h_failstop_held :
  assert property (@(posedge i_clk) !i_rst_n || !failstop_seen_r || failstop_in);

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  // Alarm and admission CMP_LAT cycles after a mismatch at the inputs
  p_input_alarm :
  assert property (@(posedge i_clk)
      !i_rst_n || !input_hist_r[CMP_LAT-1] ||
      (alarm[0].t == alarm[0].f && alarm[1].t == alarm[1].f));

  p_input_admit :
  assert property (@(posedge i_clk)
      !i_rst_n || !input_hist_r[CMP_LAT-1] || (!admit[0] && !admit[1]));

  // Fence closed one cycle later, and for skew 1 the same from core 0
  p_input_closed :
  assert property (@(posedge i_clk)
      !i_rst_n || !input_hist_r[CMP_LAT] || (!fence_open[0] && !fence_open[1]));

  p_core_admit :
  assert property (@(posedge i_clk)
      !i_rst_n || !core_hist_r[CMP_LAT-1] || (!admit[0] && !admit[1]));

  // A copy opens only on both reopens, with both alarms code and no fail-stop
  p_reopen_only :
  assert property (@(posedge i_clk)
      !i_rst_n || !(fence_open[0] && !open_r[0]) || reopen_ok_r);

  p_reopen_only1 :
  assert property (@(posedge i_clk)
      !i_rst_n || !(fence_open[1] && !open_r[1]) || reopen_ok_r);

  // Fail-stop shuts both copies for good
  p_failstop_shut :
  assert property (@(posedge i_clk)
      !i_rst_n || !(failstop_seen_r || failstop_in) || (!admit[0] && !admit[1]));

  p_failstop_closed :
  assert property (@(posedge i_clk)
      !i_rst_n || !failstop_seen_r || (!fence_open[0] && !fence_open[1]));

  // Admission needs an open copy and code on both alarms
  p_admit_code :
  assert property (@(posedge i_clk)
      !i_rst_n || !(admit[0] || admit[1]) ||
      (alarm_code && (admit[0] == fence_open[0]) && (admit[1] == fence_open[1])));

  // ==========================================================================
  // Covers
  // ==========================================================================
  c_reopen :
  cover property (@(posedge i_clk) i_rst_n && fence_open[0] && !open_r[0]);

  c_close_after_open :
  cover property (@(posedge i_clk) i_rst_n && open_r[0] && input_hist_r[CMP_LAT]);

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================
`ifndef FORMAL
  default clocking @(posedge i_clk);
  endclocking

  a_input_alarm :
  assert property (disable iff (!i_rst_n) input_mismatch |-> ##CMP_LAT
                   alarm[0].t == alarm[0].f && alarm[1].t == alarm[1].f);

  a_input_admit :
  assert property (disable iff (!i_rst_n) input_mismatch |-> ##CMP_LAT !admit[0] && !admit[1]);

  a_input_closed :
  assert property (disable iff (!i_rst_n) input_mismatch |-> ##(CMP_LAT + 1)
                   !fence_open[0] && !fence_open[1]);

  a_core_admit :
  assert property (disable iff (!i_rst_n) live_r && !test_busy && i_core1 != $past(i_core0)
                   |-> ##CMP_LAT !admit[0] && !admit[1]);

  a_reopen_only :
  assert property (disable iff (!i_rst_n) $rose(open_now[0]) || $rose(open_now[1]) |->
                   $past(reopen_ok));

  a_failstop_shut :
  assert property (disable iff (!i_rst_n) failstop_in || failstop_seen_r |-> !admit[0] && !admit[1]);

  a_failstop_closed :
  assert property (disable iff (!i_rst_n) failstop_seen_r |-> !fence_open[0] && !fence_open[1]);

  a_admit_code :
  assert property (disable iff (!i_rst_n) admit[0] || admit[1] |->
                   alarm_code && admit[0] == fence_open[0] && admit[1] == fence_open[1]);
`endif

endmodule
