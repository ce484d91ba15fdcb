// ============================================================================
// fv_cbuf.sv  Commit buffer release properties
// ============================================================================

module fv_cbuf
  import hwd_pkg::*;
#(
    // Beats and bursts a trace may bring in
    parameter int BEATS  = 6,
    parameter int BURSTS = 4,
    // Cycles from commit until every committed beat has left
    parameter int RELEASE_MAX = 24
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_aw_valid,
    input fwd_ax_t  i_aw,
    input logic     i_w_valid,
    input fwd_w_t   i_w,
    input logic     i_b_ready,
    input logic     i_r_ready,
    input logic     i_commit,
    input logic     i_discard,
    input logic     i_sys_aw_ready,
    input logic     i_sys_w_ready,
    input logic     i_sys_ar_ready,
    input logic     i_sys_b_valid
);

  localparam int BEAT_IDX_W = $clog2(BEATS + 1);
  localparam int BURST_IDX_W = $clog2(BURSTS + 1);
  localparam int AGE_W = 6;

  typedef enum logic [1:0] {
    HELD      = 2'd0,
    COMMITTED = 2'd1,
    DISCARDED = 2'd2
  } entry_e;

  // ==========================================================================
  // Commit buffer
  // ==========================================================================
  logic     aw_credit;
  logic     w_credit;
  logic     ar_credit;
  logic     aw_hold;
  logic     b_valid;
  axi_b_t   b;
  logic     r_valid;
  axi_r_t   r;
  logic     drained;
  logic     hw_close;
  logic     release_idle;
  logic     empty;
  logic     ni_busy;
  axi_req_t sys_req;
  axi_rsp_t sys_rsp;
  tr_t      src_ce;
  tr_t      src_ue;
  tr_t      src_port;
  tr_t      src_werr;
  tr_t      src_replay;

  hwd_cbuf #(
      .BURSTS(4),
      .BEATS (16)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_aw_valid    (i_aw_valid),
      .i_aw          (i_aw),
      .i_w_valid     (i_w_valid),
      .i_w           (i_w),
      .i_ar_valid    (1'b0),
      .i_ar          ('0),
      .o_aw_credit   (aw_credit),
      .o_w_credit    (w_credit),
      .o_ar_credit   (ar_credit),
      .o_aw_hold     (aw_hold),
      .o_b_valid     (b_valid),
      .o_b           (b),
      .i_b_ready     (i_b_ready),
      .o_r_valid     (r_valid),
      .o_r           (r),
      .i_r_ready     (i_r_ready),
      .i_commit      (i_commit),
      .i_discard     (i_discard),
      .i_drain       (1'b0),
      .o_drained     (drained),
      .o_hw_close    (hw_close),
      .o_release_idle(release_idle),
      .o_empty       (empty),
      .o_ni_busy     (ni_busy),
      .i_hw_bursts   (7'd56),
      .i_hw_beats    (10'd384),
      .o_sys         (sys_req),
      .i_sys         (sys_rsp),
      .i_admit       (2'b11),
      .i_failstop    (1'b0),
      .o_src_ce      (src_ce),
      .o_src_ue      (src_ue),
      .o_src_port    (src_port),
      .o_src_werr    (src_werr),
      .o_src_replay  (src_replay)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
`ifdef FORMAL
  logic started_r = 1'b0;

  always @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always @(*) begin
    assume (i_rst_n == started_r);
  end
`endif

  // ==========================================================================
  // Ingress as the channel forwards it
  // ==========================================================================
  // Each burst of one or two 8-byte beats arrives whole before the next
  // address, with the parity and check bits of an admitted transfer.
  logic [ECC_CHECK_W-1:0] w_check;

  hwd_secded_enc #(
      .ADDR_W(1)
  ) u_check (
      .i_data (i_w.w.data),
      .i_addr (1'b0),
      .o_check(w_check)
  );

  logic [4:0] aw_credits_r;
  logic [4:0] w_credits_r;
  logic [1:0] beats_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_credits_r <= 5'(CBUF_AW_CREDITS);
      w_credits_r  <= 5'(CBUF_W_CREDITS);
      beats_owed_r <= '0;
    end else begin
      aw_credits_r <= aw_credits_r + 5'(aw_credit) - 5'(i_aw_valid);
      w_credits_r  <= w_credits_r + 5'(w_credit) - 5'(i_w_valid);
      if (i_discard) begin
        beats_owed_r <= '0;
      end else if (i_aw_valid) begin
        beats_owed_r <= 2'(i_aw.ax.len) + 2'd1;
      end else if (i_w_valid) begin
        beats_owed_r <= beats_owed_r - 2'd1;
      end
    end
  end

  always @(*) begin
    if (i_rst_n) begin
      assume (!i_aw_valid || (aw_credits_r != '0 && beats_owed_r == '0));
      assume (!i_w_valid || (w_credits_r != '0 && beats_owed_r != '0));
      assume (!i_aw_valid || (i_aw.ax.len <= 8'd1 && i_aw.ax.size == 3'd3 &&
                              i_aw.ax.burst == AXI_BURST_INCR && i_aw.ax.addr[2:0] == '0 &&
                              i_aw.ax.addr[11:3] != '1 && !i_aw.ax.lock && !i_aw.ni &&
                              i_aw.par == ^i_aw.ax));
      assume (!i_w_valid || (i_w.w.last == (beats_owed_r == 2'd1) && i_w.check == w_check));

      // The epoch closes with every burst whole and queued transfers stored,
      // and the fence is closed around a discard
      assume (!i_commit || (beats_owed_r == '0 && !i_aw_valid && !i_w_valid &&
                            !u_dut.aw_valid && !u_dut.w_valid && !i_discard));
      assume (!i_discard || (!i_aw_valid && !i_w_valid));
      assume (!u_dut.flush_r || (!i_aw_valid && !i_w_valid));
    end
  end

  // ==========================================================================
  // System subordinate
  // ==========================================================================
  // Readies come within two cycles. B answers writes whose address and last
  // beat were both taken, oldest first, within two cycles.
  logic                   sys_aw_fire;
  logic                   sys_w_fire;
  logic [BURST_IDX_W-1:0] aw_taken_r;
  logic [BURST_IDX_W-1:0] last_taken_r;
  logic [BURST_IDX_W-1:0] b_given_r;
  logic [BURSTS-1:0][AXI_ID_W-1:0] b_id_r;
  logic [            1:0] aw_stall_r;
  logic [            1:0] w_stall_r;
  logic [            1:0] b_stall_r;
  logic [BURST_IDX_W-1:0] done_count;
  logic                   b_pending;

  assign sys_aw_fire = sys_req.aw_valid && i_sys_aw_ready;
  assign sys_w_fire  = sys_req.w_valid && i_sys_w_ready;
  assign done_count  = (aw_taken_r < last_taken_r) ? aw_taken_r : last_taken_r;
  assign b_pending   = done_count != b_given_r;

  always_comb begin
    sys_rsp          = '0;
    sys_rsp.aw_ready = i_sys_aw_ready;
    sys_rsp.w_ready  = i_sys_w_ready;
    sys_rsp.ar_ready = i_sys_ar_ready;
    sys_rsp.b_valid  = i_sys_b_valid && b_pending;
    sys_rsp.b.id     = b_id_r[b_given_r[BURST_IDX_W-2:0]];
    sys_rsp.b.resp   = AXI_RESP_OKAY;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_taken_r   <= '0;
      last_taken_r <= '0;
      b_given_r    <= '0;
      aw_stall_r   <= '0;
      w_stall_r    <= '0;
      b_stall_r    <= '0;
    end else begin
      if (sys_aw_fire) begin
        b_id_r[aw_taken_r[BURST_IDX_W-2:0]] <= sys_req.aw.id;
        aw_taken_r <= aw_taken_r + 1'b1;
      end
      if (sys_w_fire && sys_req.w.last) begin
        last_taken_r <= last_taken_r + 1'b1;
      end
      if (sys_rsp.b_valid) begin
        b_given_r <= b_given_r + 1'b1;
      end
      aw_stall_r <= (sys_req.aw_valid && !i_sys_aw_ready) ? aw_stall_r + 1'b1 : '0;
      w_stall_r  <= (sys_req.w_valid && !i_sys_w_ready) ? w_stall_r + 1'b1 : '0;
      b_stall_r  <= (b_pending && !sys_rsp.b_valid) ? b_stall_r + 1'b1 : '0;
    end
  end

  always @(*) begin
    if (i_rst_n) begin
      assume (aw_stall_r < 2'd2 || i_sys_aw_ready);
      assume (w_stall_r < 2'd2 || i_sys_w_ready);
      assume (b_stall_r < 2'd2 || i_sys_b_valid);
    end
  end

  // ==========================================================================
  // Reference queues
  // ==========================================================================
  // Every ingress beat and address in arrival order, with its epoch state
  logic   [BEATS-1:0][AXI_DATA_W-1:0] beat_data_r;
  logic   [BEATS-1:0][AXI_STRB_W-1:0] beat_strb_r;
  logic   [BEATS-1:0]                 beat_last_r;
  entry_e [BEATS-1:0]                 beat_state_r;
  logic   [BEAT_IDX_W-1:0] beats_in_r;
  logic   [BEAT_IDX_W-1:0] beats_out_r;

  axi_ax_t [BURSTS-1:0]     burst_ax_r;
  entry_e  [BURSTS-1:0]     burst_state_r;
  logic   [BURST_IDX_W-1:0] bursts_in_r;
  logic   [BURST_IDX_W-1:0] bursts_out_r;

  logic   [      AGE_W-1:0] commit_age_r;

  always @(*) begin
    if (i_rst_n) begin
      assume (!i_w_valid || beats_in_r < BEAT_IDX_W'(BEATS));
      assume (!i_aw_valid || bursts_in_r < BURST_IDX_W'(BURSTS));
    end
  end

  // The next beat and address expected on the system port skip the
  // discarded ones
  logic [BEAT_IDX_W-1:0] beat_next;
  logic                  beat_due;
  logic [BURST_IDX_W-1:0] burst_next;
  logic                   burst_due;

  always_comb begin
    beat_next = beats_in_r;
    for (int i = BEATS - 1; i >= 0; i--) begin
      if (BEAT_IDX_W'(i) >= beats_out_r && BEAT_IDX_W'(i) < beats_in_r &&
          beat_state_r[i] != DISCARDED) begin
        beat_next = BEAT_IDX_W'(i);
      end
    end
    beat_due = (beat_next < beats_in_r) && (beat_state_r[beat_next] == COMMITTED);

    burst_next = bursts_in_r;
    for (int i = BURSTS - 1; i >= 0; i--) begin
      if (BURST_IDX_W'(i) >= bursts_out_r && BURST_IDX_W'(i) < bursts_in_r &&
          burst_state_r[i] != DISCARDED) begin
        burst_next = BURST_IDX_W'(i);
      end
    end
    burst_due = (burst_next < bursts_in_r) && (burst_state_r[burst_next] == COMMITTED);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_in_r   <= '0;
      beats_out_r  <= '0;
      bursts_in_r  <= '0;
      bursts_out_r <= '0;
      commit_age_r <= '0;
      for (int i = 0; i < BEATS; i++) begin
        beat_state_r[i] <= HELD;
      end
      for (int i = 0; i < BURSTS; i++) begin
        burst_state_r[i] <= HELD;
      end
    end else begin
      if (i_w_valid) begin
        beat_data_r[beats_in_r]  <= i_w.w.data;
        beat_strb_r[beats_in_r]  <= i_w.w.strb;
        beat_last_r[beats_in_r]  <= i_w.w.last;
        beat_state_r[beats_in_r] <= HELD;
        beats_in_r               <= beats_in_r + 1'b1;
      end
      if (i_aw_valid) begin
        burst_ax_r[bursts_in_r]    <= i_aw.ax;
        burst_state_r[bursts_in_r] <= HELD;
        bursts_in_r                <= bursts_in_r + 1'b1;
      end

      for (int i = 0; i < BEATS; i++) begin
        if (BEAT_IDX_W'(i) < beats_in_r && beat_state_r[i] == HELD) begin
          if (i_commit) beat_state_r[i] <= COMMITTED;
          if (i_discard) beat_state_r[i] <= DISCARDED;
        end
      end
      for (int i = 0; i < BURSTS; i++) begin
        if (BURST_IDX_W'(i) < bursts_in_r && burst_state_r[i] == HELD) begin
          if (i_commit) burst_state_r[i] <= COMMITTED;
          if (i_discard) burst_state_r[i] <= DISCARDED;
        end
      end

      if (sys_w_fire) begin
        beats_out_r <= beat_next + 1'b1;
      end
      if (sys_aw_fire) begin
        bursts_out_r <= burst_next + 1'b1;
      end

      // Cycles since the oldest commit that still has a beat to send
      if (!beat_due && !burst_due) begin
        commit_age_r <= '0;
      end else if (commit_age_r != '1) begin
        commit_age_r <= commit_age_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  // A beat leaves only as the next committed ingress beat, whole and in order
  p_w_committed :
  assert property (@(posedge i_clk) !i_rst_n || !sys_w_fire || beat_due);

  p_w_data :
  assert property (@(posedge i_clk)
      !i_rst_n || !sys_w_fire || !beat_due ||
      (sys_req.w.data == beat_data_r[beat_next] && sys_req.w.strb == beat_strb_r[beat_next] &&
       sys_req.w.last == beat_last_r[beat_next]));

  // An address leaves only as the next committed ingress address, unchanged
  p_aw_committed :
  assert property (@(posedge i_clk) !i_rst_n || !sys_aw_fire || burst_due);

  p_aw_data :
  assert property (@(posedge i_clk)
      !i_rst_n || !sys_aw_fire || !burst_due || sys_req.aw == burst_ax_r[burst_next]);

  // Committed beats and addresses all leave within the bound
  p_release_bound :
  assert property (@(posedge i_clk) !i_rst_n || commit_age_r <= AGE_W'(RELEASE_MAX));

  // ==========================================================================
  // Covers
  // ==========================================================================
  c_two_released :
  cover property (@(posedge i_clk) i_rst_n && beats_out_r >= BEAT_IDX_W'(2));

  c_discard_then_release :
  cover property (@(posedge i_clk)
      i_rst_n && sys_w_fire && beat_next != beats_out_r);

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================
`ifndef FORMAL
  default clocking @(posedge i_clk);
  endclocking

  a_w_committed :
  assert property (disable iff (!i_rst_n) sys_w_fire |-> beat_due);

  a_w_data :
  assert property (disable iff (!i_rst_n) sys_w_fire && beat_due |->
                   sys_req.w.data == beat_data_r[beat_next] &&
                   sys_req.w.strb == beat_strb_r[beat_next] &&
                   sys_req.w.last == beat_last_r[beat_next]);

  a_aw_committed :
  assert property (disable iff (!i_rst_n) sys_aw_fire |-> burst_due);

  a_aw_data :
  assert property (disable iff (!i_rst_n) sys_aw_fire && burst_due |->
                   sys_req.aw == burst_ax_r[burst_next]);

  a_release_bound :
  assert property (disable iff (!i_rst_n) beat_due || burst_due |->
                   ##[0:RELEASE_MAX] !beat_due && !burst_due);
`endif

endmodule
