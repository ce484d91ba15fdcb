// ============================================================================
// hwd_chan_stage.sv  Forward pipeline from compare stage to consumers
// ============================================================================

module hwd_chan_stage
  import hwd_pkg::*;
#(
    parameter int CORES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Staged core 0 transfers and core 1's copies, both at t+S
    input logic                     i_aw_fire,
    input axi_ax_t                  i_aw,
    input axi_ax_t                  i_aw_copy,
    input logic                     i_aw_ni,
    input logic                     i_w_fire,
    input axi_w_t                   i_w,
    input logic    [AXI_DATA_W-1:0] i_w_copy,
    input logic    [AXI_STRB_W-1:0] i_strb_copy,
    input logic                     i_ar_fire,
    input axi_ax_t                  i_ar,
    input axi_ax_t                  i_ar_copy,
    input logic                     i_ar_ni,
    input logic                     i_save_fire,
    input logic    [          63:0] i_save_data,
    input logic                     i_save_last,
    input logic    [          63:0] i_save_copy,
    input logic                     i_save_last_copy,
    input logic                     i_halted,

    // Control fields of both system majorities, with three cores
    input fwd_ctrl_t i_ctrl,
    input fwd_ctrl_t i_ctrl_copy,

    // Verdict
    input logic i_admit[NUM_CORES],
    input logic i_fence_open,

    // Forwarded transfers at t+S+CMP_LAT
    output logic      o_aw_valid,
    output fwd_ax_t   o_aw,
    output logic      o_w_valid,
    output fwd_w_t    o_w,
    output logic      o_ar_valid,
    output fwd_ax_t   o_ar,
    output logic      o_save_valid,
    output fwd_save_t o_save,
    output logic      o_aw_drop,
    output logic      o_w_drop,
    output logic      o_ar_drop,
    output logic      o_halted,
    output logic      o_ctrl_differ
);

  // The three stages below match the comparator's input, tree and alarm
  // registers one for one.
  if (CMP_LAT != 3) begin : g_latency_mismatch
    $error("hwd_chan_stage: CMP_LAT must be 3");
  end

  // ==========================================================================
  // Compare input stage
  // ==========================================================================
  // Core 1's copies are registered here, in step with the comparator input
  // registers, and the check bits are formed from them in the next stage.
  logic                     s1_aw_valid_r;
  axi_ax_t                  s1_aw_r;
  axi_ax_t                  s1_aw_copy_r;
  logic                     s1_aw_ni_r;
  logic                     s1_w_valid_r;
  axi_w_t                   s1_w_r;
  logic    [AXI_DATA_W-1:0] s1_w_copy_r;
  logic    [AXI_STRB_W-1:0] s1_strb_copy_r;
  logic                     s1_ar_valid_r;
  axi_ax_t                  s1_ar_r;
  axi_ax_t                  s1_ar_copy_r;
  logic                     s1_ar_ni_r;
  logic                     s1_save_valid_r;
  logic    [          63:0] s1_save_data_r;
  logic                     s1_save_last_r;
  logic    [          63:0] s1_save_copy_r;
  logic                     s1_save_last_copy_r;
  logic                     s1_halted_r;
  logic    [          63:0] s1_save_data_nxt;
  logic    [          63:0] s1_save_copy_nxt;

  assign s1_save_data_nxt = i_save_fire ? i_save_data : s1_save_data_r;
  assign s1_save_copy_nxt = i_save_fire ? i_save_copy : s1_save_copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_aw_valid_r   <= 1'b0;
      s1_w_valid_r    <= 1'b0;
      s1_ar_valid_r   <= 1'b0;
      s1_save_valid_r <= 1'b0;
      s1_halted_r     <= 1'b0;
    end else begin
      s1_aw_valid_r   <= i_aw_fire;
      s1_w_valid_r    <= i_w_fire;
      s1_ar_valid_r   <= i_ar_fire;
      s1_save_valid_r <= i_save_fire;
      s1_halted_r     <= i_halted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_aw_fire) begin
      s1_aw_r      <= i_aw;
      s1_aw_copy_r <= i_aw_copy;
      s1_aw_ni_r   <= i_aw_ni;
    end
    if (i_w_fire) begin
      s1_w_r         <= i_w;
      s1_w_copy_r    <= i_w_copy;
      s1_strb_copy_r <= i_strb_copy;
    end
    if (i_ar_fire) begin
      s1_ar_r      <= i_ar;
      s1_ar_copy_r <= i_ar_copy;
      s1_ar_ni_r   <= i_ar_ni;
    end
    if (i_save_fire) begin
      s1_save_last_r <= i_save_last;
      s1_save_last_copy_r <= i_save_last_copy;
    end
    s1_save_data_r <= s1_save_data_nxt;
    s1_save_copy_r <= s1_save_copy_nxt;
  end

  // ==========================================================================
  // Majority compare
  // ==========================================================================
  // The valids and readies of the forwarded transfers have no check bits, so
  // with three cores the control fields of the two system majorities are
  // registered side by side and compared in every cycle, whether or not a
  // transfer fires. The payloads of both majorities are compared in the
  // cycle after they are captured, because a payload bit that differs only
  // in the second majority would be corrected towards the wrong value at the
  // port. A difference of either kind is reported one cycle later as an
  // uncorrectable ingress word, well before the epoch of a held write closes.
  if (CORES == 3) begin : g_ctrl_check
    fwd_ctrl_t ctrl_r;
    fwd_ctrl_t ctrl_copy_r;
    logic      ctrl_differ_r;
    logic      aw_differ;
    logic      w_differ;
    logic      ar_differ;
    logic      save_copy_differ;
    logic      data_differ_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ctrl_r        <= '0;
        ctrl_copy_r   <= '0;
        ctrl_differ_r <= 1'b0;
      end else begin
        ctrl_r        <= i_ctrl;
        ctrl_copy_r   <= i_ctrl_copy;
        ctrl_differ_r <= ctrl_r != ctrl_copy_r;
      end
    end

    // Payloads
    assign aw_differ = s1_aw_valid_r & (s1_aw_r != s1_aw_copy_r);
    assign w_differ = s1_w_valid_r & (s1_w_r.data != s1_w_copy_r || s1_w_r.strb != s1_strb_copy_r);
    assign ar_differ = s1_ar_valid_r & (s1_ar_r != s1_ar_copy_r);
    assign save_copy_differ = s1_save_valid_r &
        (s1_save_data_r != s1_save_copy_r || s1_save_last_r != s1_save_last_copy_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        data_differ_r <= 1'b0;
      end else begin
        data_differ_r <= aw_differ | w_differ | ar_differ | save_copy_differ;
      end
    end

    assign o_ctrl_differ = ctrl_differ_r | data_differ_r;
  end else begin : g_ctrl_pair
    assign o_ctrl_differ = 1'b0;
  end

  // ==========================================================================
  // Check bit stage
  // ==========================================================================
  logic [ECC_CHECK_W-1:0] w_check;
  logic [ECC_CHECK_W-1:0] save_check;
  logic [ECC_CHECK_W-1:0] save_copy_check;
  logic [ECC_CHECK_W-1:0] save_own_check;
  logic                   save_differ;

  // Core 1's strobes are folded into the W check bits, so a strobe that
  // differs at a decoder reads as an uncorrectable beat.
  hwd_secded_enc #(
      .ADDR_W(AXI_STRB_W)
  ) u_w_enc (
      .i_data (s1_w_copy_r),
      .i_addr (s1_strb_copy_r),
      .o_check(w_check)
  );

  // The last flag is folded in as address bit 0, so a word restored with
  // the wrong last flag decodes as uncorrectable.
  hwd_secded_enc #(
      .ADDR_W(1)
  ) u_save_enc (
      .i_data (s1_save_copy_r),
      .i_addr (s1_save_last_copy_r),
      .o_check(save_copy_check)
  );

  hwd_secded_enc #(
      .ADDR_W(1)
  ) u_save_own_enc (
      .i_data (s1_save_data_r),
      .i_addr (s1_save_last_r),
      .o_check(save_own_check)
  );

  // A word whose two paths give different check bits would be corrected
  // towards one of them at the restore. It is stored uncorrectable instead,
  // with two of its own check bits inverted, which gives an even syndrome.
  assign save_differ = save_copy_check != save_own_check;
  assign save_check  = save_differ ? save_own_check ^ ECC_CHECK_W'(2'b11) : save_copy_check;

  logic      s2_aw_valid_r;
  fwd_ax_t   s2_aw_r;
  logic      s2_w_valid_r;
  fwd_w_t    s2_w_r;
  logic      s2_ar_valid_r;
  fwd_ax_t   s2_ar_r;
  logic      s2_save_valid_r;
  fwd_save_t s2_save_r;
  logic      s2_halted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_aw_valid_r   <= 1'b0;
      s2_w_valid_r    <= 1'b0;
      s2_ar_valid_r   <= 1'b0;
      s2_save_valid_r <= 1'b0;
      s2_halted_r     <= 1'b0;
    end else begin
      s2_aw_valid_r   <= s1_aw_valid_r;
      s2_w_valid_r    <= s1_w_valid_r;
      s2_ar_valid_r   <= s1_ar_valid_r;
      s2_save_valid_r <= s1_save_valid_r;
      s2_halted_r     <= s1_halted_r;
    end
  end

  // Even parity and check bits from core 1's copy
  always_ff @(posedge i_clk) begin
    if (s1_aw_valid_r) begin
      s2_aw_r <= '{ax: s1_aw_r, par: ^s1_aw_copy_r, ni: s1_aw_ni_r};
    end
    if (s1_w_valid_r) begin
      s2_w_r <= '{w: s1_w_r, check: w_check};
    end
    if (s1_ar_valid_r) begin
      s2_ar_r <= '{ax: s1_ar_r, par: ^s1_ar_copy_r, ni: s1_ar_ni_r};
    end
    if (s1_save_valid_r) begin
      s2_save_r <= '{data: s1_save_data_r, check: save_check, last: s1_save_last_r};
    end
  end

  // ==========================================================================
  // Verdict stage
  // ==========================================================================
  logic      s3_aw_valid_r;
  fwd_ax_t   s3_aw_r;
  logic      s3_w_valid_r;
  fwd_w_t    s3_w_r;
  logic      s3_ar_valid_r;
  fwd_ax_t   s3_ar_r;
  logic      s3_save_valid_r;
  fwd_save_t s3_save_r;
  logic      s3_halted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_aw_valid_r   <= 1'b0;
      s3_w_valid_r    <= 1'b0;
      s3_ar_valid_r   <= 1'b0;
      s3_save_valid_r <= 1'b0;
      s3_halted_r     <= 1'b0;
    end else begin
      s3_aw_valid_r   <= s2_aw_valid_r;
      s3_w_valid_r    <= s2_w_valid_r;
      s3_ar_valid_r   <= s2_ar_valid_r;
      s3_save_valid_r <= s2_save_valid_r;
      s3_halted_r     <= s2_halted_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_aw_valid_r) begin
      s3_aw_r <= s2_aw_r;
    end
    if (s2_w_valid_r) begin
      s3_w_r <= s2_w_r;
    end
    if (s2_ar_valid_r) begin
      s3_ar_r <= s2_ar_r;
    end
    if (s2_save_valid_r) begin
      s3_save_r <= s2_save_r;
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================
  // A transfer that is not admitted is dropped here, and its credit goes back
  // to the channel's own counter.
  logic admitted;

  assign admitted     = i_admit[0] & i_admit[1];

  assign o_aw_valid   = s3_aw_valid_r & admitted;
  assign o_aw         = s3_aw_r;
  assign o_w_valid    = s3_w_valid_r & admitted;
  assign o_w          = s3_w_r;
  assign o_ar_valid   = s3_ar_valid_r & admitted;
  assign o_ar         = s3_ar_r;
  assign o_save_valid = s3_save_valid_r & admitted;
  assign o_save       = s3_save_r;

  // Start-up and recovery wait for halted while the fence is still closed, so
  // the halted bit is gated by admission only while the fence is open.
  assign o_halted     = s3_halted_r & (admitted | !i_fence_open);

  assign o_aw_drop    = s3_aw_valid_r & !admitted;
  assign o_w_drop     = s3_w_valid_r & !admitted;
  assign o_ar_drop    = s3_ar_valid_r & !admitted;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_fwd_admitted :
  assert property (disable iff (!i_rst_n) o_aw_valid || o_w_valid || o_ar_valid || o_save_valid |->
                   i_admit[0] && i_admit[1]);

  a_aw_latency :
  assert property (disable iff (!i_rst_n) o_aw_valid |-> $past(i_aw_fire, CMP_LAT));

  a_w_latency :
  assert property (disable iff (!i_rst_n) o_w_valid |-> $past(i_w_fire, CMP_LAT));

  a_ar_latency :
  assert property (disable iff (!i_rst_n) o_ar_valid |-> $past(i_ar_fire, CMP_LAT));

  a_save_latency :
  assert property (disable iff (!i_rst_n) o_save_valid |-> $past(i_save_fire, CMP_LAT));

  a_aw_payload :
  assert property (disable iff (!i_rst_n) o_aw_valid |-> o_aw.ax == $past(i_aw, CMP_LAT));

  a_w_payload :
  assert property (disable iff (!i_rst_n) o_w_valid |-> o_w.w == $past(i_w, CMP_LAT));

  a_save_check_from_copy :
  assert property (disable iff (!i_rst_n) s1_save_valid_r && !save_differ |=>
                   s2_save_r.check == $past(
      save_copy_check
  ));

  a_save_differ_marked :
  assert property (disable iff (!i_rst_n) s1_save_valid_r && save_differ |=>
                   s2_save_r.check != $past(
      save_copy_check
  ) && s2_save_r.check != $past(
      save_own_check
  ));
`endif

endmodule
