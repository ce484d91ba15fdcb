// ============================================================================
// hwd_fence.sv  Duplicated fence gate and fail-safe pins
// ============================================================================

module hwd_fence
  import hwd_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  tr_t        i_alarm      [2],
    input  logic       i_reopen     [2],
    input  logic       i_failstop   [2],
    input  logic       i_close,
    input  logic       i_test_active,
    input  logic       i_gate_test,
    output logic       o_open       [2],
    output logic       o_admit      [2],
    output logic       o_gate_probe [2],
    output logic [1:0] o_failsafe,
    output tr_t        o_src_fence
);

  // --------------------------------------------------------------------------
  // Close and reopen conditions
  // --------------------------------------------------------------------------
  logic alarm_error;
  logic failstop_r;
  logic failstop;
  logic reopen;
  logic close;

  assign alarm_error = (i_alarm[0].t == i_alarm[0].f) | (i_alarm[1].t == i_alarm[1].f);
  assign failstop    = i_failstop[0] | i_failstop[1] | failstop_r;
  assign reopen      = i_reopen[0] & i_reopen[1];
  assign close       = alarm_error | failstop | i_close;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failstop_r <= 1'b0;
    end else begin
      failstop_r <= failstop;
    end
  end

  // --------------------------------------------------------------------------
  // Fence state copies
  // --------------------------------------------------------------------------
  // Copy 1 stores the closed state. Both registers are kept, and so are the
  // pin and disagreement registers, because synthesis proves the copies equal
  // and would otherwise join them and drop the disagreement check.
  (* keep *)
  logic open0_r;
  logic open0_nxt;
  (* keep *)
  logic shut1_r;
  logic shut1_nxt;

  assign open0_nxt = ~close & (reopen | open0_r);
  assign shut1_nxt = close | (~reopen & shut1_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open0_r <= 1'b0;
      shut1_r <= 1'b1;
    end else begin
      open0_r <= open0_nxt;
      shut1_r <= shut1_nxt;
    end
  end

  assign o_open[0] = open0_r;
  assign o_open[1] = ~shut1_r;

  // --------------------------------------------------------------------------
  // Gating stages
  // --------------------------------------------------------------------------
  // Admission and the gate probe read the o_open nets, so a gate stuck open
  // shows at the probe during the self-test.
  for (genvar copy = 0; copy < 2; copy++) begin : g_gate
    assign o_admit[copy]      = o_open[copy] & ~alarm_error & ~failstop;
    assign o_gate_probe[copy] = i_gate_test & o_admit[copy];
  end

  // --------------------------------------------------------------------------
  // Copy disagreement
  // --------------------------------------------------------------------------
  logic differ;
  (* keep *)
  logic differ_r;
  (* keep *)
  logic fence_fault_r;

  assign differ = o_open[0] ^ o_open[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      differ_r      <= 1'b0;
      fence_fault_r <= 1'b0;
    end else begin
      differ_r      <= differ;
      fence_fault_r <= differ & differ_r;
    end
  end

  assign o_src_fence = '{t: ~fence_fault_r, f: 1'b0};

  // --------------------------------------------------------------------------
  // Fail-safe pins
  // --------------------------------------------------------------------------
  // A copy closed inside the self-test window keeps its pin running until it
  // is reopened, because the test closes the fence on every run and the pins
  // would otherwise read as failed at every self-test. A real closure or
  // fail-stop ends that hold.
  logic       copy_open    [2];
  (* keep *)
  logic       test_hold_r  [2];
  logic       test_hold_nxt[2];
  logic       pin_run      [2];
  (* keep *)
  logic [1:0] pin_r;
  logic [1:0] pin_nxt;

  assign copy_open[0] = open0_r;
  assign copy_open[1] = ~shut1_r;

  for (genvar copy = 0; copy < 2; copy++) begin : g_pin
    always_comb begin
      test_hold_nxt[copy] = test_hold_r[copy];
      if (failstop || (close && !i_test_active) || reopen) begin
        test_hold_nxt[copy] = 1'b0;
      end else if (close && copy_open[copy]) begin
        test_hold_nxt[copy] = 1'b1;
      end
    end

    assign pin_run[copy] = (copy_open[copy] | test_hold_r[copy]) & ~failstop;
    assign pin_nxt[copy] = pin_r[copy] ^ pin_run[copy];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_hold_r[0] <= 1'b0;
      test_hold_r[1] <= 1'b0;
      pin_r          <= 2'b10;
    end else begin
      test_hold_r[0] <= test_hold_nxt[0];
      test_hold_r[1] <= test_hold_nxt[1];
      pin_r          <= pin_nxt;
    end
  end

  assign o_failsafe = pin_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_close_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close |=> !open0_r && shut1_r);

  a_reopen_only_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !open0_r && open0_nxt |-> reopen && !alarm_error && !failstop);

  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open0_r == !shut1_r);

  a_failstop_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failstop |=> failstop && !open0_r);

  a_pins_stop_on_failstop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failstop_r |=> $stable(pin_r));

  a_pins_antiphase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pin_r[0] != pin_r[1]);
`endif

endmodule
