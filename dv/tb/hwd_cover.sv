// ============================================================================
// hwd_cover.sv  Test plan cover points bound into the design
// ============================================================================

// ----------------------------------------------------------------------------
// Subsystem events
// ----------------------------------------------------------------------------
module hwd_cover
  import hwd_pkg::*;
  import hwd_tr_tree_pkg::*;
#(
    parameter int STATE_W = 4
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic   [STATE_W-1:0] i_seq_state,
    input logic   [ SKEW_W-1:0] i_skew,
    input logic                 i_split,
    input logic                 i_half_swap,
    input logic                 i_discard,
    input logic                 i_resume,
    input logic                 i_failstop,
    input logic                 i_ni_pending,
    input logic                 i_cbuf_hw_close,
    input logic   [       31:0] i_close_count   [NUM_CLOSE_CAUSE],
    input logic   [       31:0] i_selftest_count,
    input tr_t                  i_cmp_alarm     [              2],
    input logic   [NUM_SRC-1:0] i_status,
    input react_e               i_react         [        NUM_SRC],
    input logic                 i_irq,
    input logic                 i_nmi
);

  // Sequencer state codes
  localparam logic [STATE_W-1:0] ST_FLUSH = STATE_W'(1);
  localparam logic [STATE_W-1:0] ST_CAPTURE = STATE_W'(7);

  // --------------------------------------------------------------------------
  // Event decode
  // --------------------------------------------------------------------------
  logic                              mismatch;
  logic                              mismatch_r;
  logic                              mismatch_start;
  logic                              failstop_r;
  logic                              failstop_start;
  logic                              recovering_r;
  logic [  NUM_SRC-1:0]              status_r;
  logic [  NUM_SRC-1:0]              status_rise;
  logic [         31:0]              close_count_r    [NUM_CLOSE_CAUSE];
  logic [         31:0]              selftest_count_r;
  logic [NUM_REACT-1:0]              react_seen;
  logic [NUM_REACT-1:0][NUM_SRC-1:0] react_mask;

  assign mismatch = (i_cmp_alarm[0].t == i_cmp_alarm[0].f) || (i_cmp_alarm[1].t == i_cmp_alarm[1].f);
  assign mismatch_start = mismatch && !mismatch_r;
  assign failstop_start = i_failstop && !failstop_r;
  assign status_rise = i_status & ~status_r;

  // Codes above fail-stop are taken as fail-stop, as the fault unit does
  always_comb begin
    react_mask = '0;
    for (int source = 0; source < NUM_SRC; source++) begin
      if (int'(i_react[source]) >= int'(REACT_FAILSTOP)) begin
        react_mask[REACT_FAILSTOP][source] = 1'b1;
      end else begin
        react_mask[int'(i_react[source])][source] = 1'b1;
      end
    end
    for (int react = 0; react < NUM_REACT; react++) begin
      react_seen[react] = |(status_rise & react_mask[react]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mismatch_r       <= 1'b0;
      failstop_r       <= 1'b0;
      recovering_r     <= 1'b0;
      status_r         <= '0;
      selftest_count_r <= '0;
      for (int cause = 0; cause < NUM_CLOSE_CAUSE; cause++) begin
        close_count_r[cause] <= '0;
      end
    end else begin
      mismatch_r       <= mismatch;
      failstop_r       <= i_failstop;
      status_r         <= i_status;
      selftest_count_r <= i_selftest_count;
      for (int cause = 0; cause < NUM_CLOSE_CAUSE; cause++) begin
        close_count_r[cause] <= i_close_count[cause];
      end
      if (i_discard) begin
        recovering_r <= 1'b1;
      end else if (i_resume || i_failstop) begin
        recovering_r <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Epoch close causes
  // --------------------------------------------------------------------------
  for (genvar cause = 0; cause < NUM_CLOSE_CAUSE; cause++) begin : g_close
    c_close :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close_count[cause] != close_count_r[cause]);
  end

  // --------------------------------------------------------------------------
  // Reactions
  // --------------------------------------------------------------------------
  for (genvar react = 0; react < NUM_REACT; react++) begin : g_react
    c_react :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) react_seen[react]);
  end

  c_irq_raised :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_irq));

  c_nmi_raised :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_nmi) && !i_failstop);

  // --------------------------------------------------------------------------
  // Campaign events at each skew
  // --------------------------------------------------------------------------
  for (genvar skew = 0; skew <= MAX_SKEW; skew++) begin : g_skew
    c_mismatch :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      mismatch_start && (i_skew == SKEW_W'(skew)));

    c_recovery :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_discard && (i_skew == SKEW_W'(skew)));

    c_failstop :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
      failstop_start && (i_skew == SKEW_W'(skew)));
  end

  // --------------------------------------------------------------------------
  // Faults during a checkpoint
  // --------------------------------------------------------------------------
  c_mismatch_in_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    mismatch_start && (i_seq_state == ST_CAPTURE));

  // A request during the flush joins the recovery it follows, so only an
  // alarm that starts after the flush counts as a second fault.
  c_second_mismatch_in_recovery :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    recovering_r && mismatch_start && (i_seq_state != ST_FLUSH));

  // --------------------------------------------------------------------------
  // Self-test
  // --------------------------------------------------------------------------
  c_selftest_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_selftest_count != selftest_count_r);

  // Fail-stop can overtake the failed-test state, so the fault status is
  // watched instead.
  c_selftest_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    status_rise[SRC_SELFTEST] || status_rise[SRC_FENCE]);

  // --------------------------------------------------------------------------
  // Device access at high water
  // --------------------------------------------------------------------------
  c_ni_at_high_water :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ni_pending && i_cbuf_hw_close);

  // --------------------------------------------------------------------------
  // Mode changes
  // --------------------------------------------------------------------------
  c_lock_exit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_split));

  c_lock_entry_core0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_split) && !i_half_swap);

  c_lock_entry_core1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_split) && i_half_swap);

  c_fault_in_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_split && failstop_start);

endmodule

// ----------------------------------------------------------------------------
// Merge windows in use
// ----------------------------------------------------------------------------
module hwd_cover_windows #(
    parameter int PTR_W   = 4,
    parameter int WINDOWS = 8
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [PTR_W-1:0] i_head,
    input logic [PTR_W-1:0] i_tail
);

  logic [PTR_W-1:0] busy;

  assign busy = i_tail - i_head;

  for (genvar count = 0; count <= WINDOWS; count++) begin : g_busy
    c_windows_busy :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) busy == PTR_W'(count));
  end

endmodule

// ----------------------------------------------------------------------------
// Coprocessor port events, from the ports alone
// ----------------------------------------------------------------------------
module hwd_cover_cop (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_c0_rst_n,
    input logic i_c0_halt_req,
    input logic i_c0_valid,
    input logic i_c0_ready,
    input logic i_c0_rvalid,
    input logic i_c0_rready,
    input logic i_cp0_valid,
    input logic i_cp0_ready,
    input logic i_cp0_rvalid,
    input logic i_cp0_rready,
    input logic i_cp1_valid,
    input logic i_cp1_ready,
    input logic i_test_busy,
    input logic i_nmi
);

  // Requests of core 0 from handshake to result handshake
  logic [3:0] owed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_c0_rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + 4'(i_c0_valid && i_c0_ready) - 4'(i_c0_rvalid && i_c0_rready);
    end
  end

  c_cop_owed_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owed == 4'd8);

  c_cop_lost_at_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owed != 4'd0 && !i_c0_rst_n);

  c_cop_request_at_halt :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_c0_valid && !i_c0_ready && i_c0_halt_req);

  c_cop_request_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cp0_valid && !i_cp0_ready);

  c_cop_result_backpressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cp0_rvalid && !i_cp0_rready);

  c_cop_core_result_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_c0_rvalid && !i_c0_rready);

  c_cop_core1_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cp1_valid && i_cp1_ready);

  c_cop_owed_in_selftest :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owed != 4'd0 && i_test_busy);

  c_cop_presented_at_nmi :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cp0_valid && i_nmi);

endmodule

// ----------------------------------------------------------------------------
// Binds
// ----------------------------------------------------------------------------
bind hwd_dcls hwd_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_seq_state     (seq_state),
    .i_skew          (skew),
    .i_split         (split),
    .i_half_swap     (half_swap),
    .i_discard       (seq_discard),
    .i_resume        (seq_resume),
    .i_failstop      (failstop_any),
    .i_ni_pending    (ni_pending),
    .i_cbuf_hw_close (cbuf_hw_close),
    .i_close_count   (close_count),
    .i_selftest_count(selftest_count),
    .i_cmp_alarm     (src_cmp_alarm),
    .i_status        (fcu_status),
    .i_react         (react),
    .i_irq           (o_irq),
    .i_nmi           (o_nmi)
);

bind hwd_cbuf_read hwd_cover_windows #(
    .PTR_W  (WPTR_W),
    .WINDOWS(WINS)
) u_cover_windows (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_head (win_head_r),
    .i_tail (win_tail_r)
);

bind hwd_dcls hwd_cover_cop u_cover_cop (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_c0_rst_n   (o_c0_rst_n),
    .i_c0_halt_req(o_c0_halt_req),
    .i_c0_valid   (i_c0_cop_valid),
    .i_c0_ready   (o_c0_cop_ready),
    .i_c0_rvalid  (o_c0_cop_rvalid),
    .i_c0_rready  (i_c0_cop_rready),
    .i_cp0_valid  (o_cp0_valid),
    .i_cp0_ready  (i_cp0_ready),
    .i_cp0_rvalid (i_cp0_rvalid),
    .i_cp0_rready (o_cp0_rready),
    .i_cp1_valid  (o_cp1_valid),
    .i_cp1_ready  (i_cp1_ready),
    .i_test_busy  (cmp_test_busy),
    .i_nmi        (o_nmi)
);
