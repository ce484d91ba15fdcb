// ============================================================================
// fv_cbuf.sv  Commit buffer release properties
// ============================================================================

module fv_cbuf
  import hwd_pkg::*;
#(
    // Cycles the oldest committed beat or address may wait
    parameter int RELEASE_MAX = 16,
    parameter int BURSTS      = 4,
    parameter int BEATS       = 16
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
    input logic     i_sys_b_valid,
    // Choose this ingress beat or address as the tracked one
    input logic     i_track_w,
    input logic     i_track_aw
);

  localparam int COUNT_W = 6;
  localparam int AGE_W = 6;
  localparam int SLOTS = AXI_MAX_WRITES;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SENT_W = SLOT_W + 2;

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
      .BURSTS(BURSTS),
      .BEATS (BEATS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_aw_valid    (i_aw_valid),
      .i_aw          (i_aw),
      .i_w_valid     (i_w_valid),
      .i_w           (i_w),
      .i_ar_valid    (1'b0),
      .i_ar          ('0),
      .i_fwd_differ  (1'b0),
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
      .o_ni_wait     (),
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
  localparam logic [4:0] AW_CREDITS_ALL = 5'(CBUF_AW_CREDITS);
  localparam logic [4:0] W_CREDITS_ALL = 5'(CBUF_W_CREDITS);

  logic [ECC_CHECK_W-1:0] w_check;

  hwd_secded_enc #(
      .ADDR_W(AXI_STRB_W)
  ) u_check (
      .i_data (i_w.w.data),
      .i_addr (i_w.w.strb),
      .o_check(w_check)
  );

  logic [4:0] aw_credits_r;
  logic [4:0] w_credits_r;
  logic [1:0] beats_owed_r;
  logic       queues_empty;
  logic       flushing_r;

  // The ingress queues hold exactly the transfers whose credits are out.
  assign queues_empty = (aw_credits_r == AW_CREDITS_ALL) && (w_credits_r == W_CREDITS_ALL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_credits_r <= AW_CREDITS_ALL;
      w_credits_r  <= W_CREDITS_ALL;
      beats_owed_r <= '0;
      flushing_r   <= 1'b0;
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
      if (i_discard) begin
        flushing_r <= 1'b1;
      end else if (queues_empty) begin
        flushing_r <= 1'b0;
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

      // The epoch closes with every burst whole and the ingress queues
      // empty. The fence is closed around a discard and while the queues
      // are flushed.
      assume (!i_commit || (beats_owed_r == '0 && !i_aw_valid && !i_w_valid && queues_empty &&
                            !i_discard));
      assume (!i_discard || (!i_aw_valid && !i_w_valid));
      assume (!flushing_r || (!i_aw_valid && !i_w_valid));
    end
  end

  // ==========================================================================
  // Read and non-idempotent paths at rest
  // ==========================================================================
  // Without reads or non-idempotent writes these paths never act on the
  // write path. The idle task checks it, and the other tasks cut the two
  // paths out and assume it.
  logic side_idle;

  assign side_idle = (u_dut.pinned == '0) && !u_dut.free_block && !u_dut.merge_req &&
      !u_dut.read_ar_pop && !u_dut.read_credit && !u_dut.ni_aw_pop && !u_dut.ni_w_pop &&
      !u_dut.ni_w_own && !u_dut.ni_ar_pop && !u_dut.ni_slot_valid && !u_dut.ni_port_own &&
      !u_dut.ni_aw_valid && !u_dut.ni_w_valid && !u_dut.ni_b_hold;

`ifdef FV_SIDE_CUT
  always @(*) begin
    if (i_rst_n) assume (side_idle);
  end
`endif

  // ==========================================================================
  // System subordinate
  // ==========================================================================
  // Readies come within two cycles. B answers writes whose address and last
  // beat were both taken, oldest first, within two cycles.
  logic                            sys_aw_fire;
  logic                            sys_w_fire;
  logic [SENT_W-1:0]               aw_taken_r;
  logic [SENT_W-1:0]               last_taken_r;
  logic [SENT_W-1:0]               b_given_r;
  logic [SLOTS-1:0][AXI_ID_W-1:0]  b_id_r;
  logic [       1:0]               aw_stall_r;
  logic [       1:0]               w_stall_r;
  logic [       1:0]               b_stall_r;
  logic                            b_pending;

  assign sys_aw_fire = sys_req.aw_valid && i_sys_aw_ready;
  assign sys_w_fire  = sys_req.w_valid && i_sys_w_ready;
  assign b_pending   = (aw_taken_r != b_given_r) && (last_taken_r != b_given_r);

  always_comb begin
    sys_rsp          = '0;
    sys_rsp.aw_ready = i_sys_aw_ready;
    sys_rsp.w_ready  = i_sys_w_ready;
    sys_rsp.ar_ready = i_sys_ar_ready;
    sys_rsp.b_valid  = i_sys_b_valid && b_pending;
    sys_rsp.b.id     = b_id_r[b_given_r[SLOT_W-1:0]];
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
        b_id_r[aw_taken_r[SLOT_W-1:0]] <= sys_req.aw.id;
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
  // Reference counts
  // ==========================================================================
  // Beats and addresses wait in arrival order, the committed ones ahead of
  // those held in the open epoch. A discard drops the held ones.
  logic [COUNT_W-1:0] w_held_r;
  logic [COUNT_W-1:0] w_committed_r;
  logic [COUNT_W-1:0] aw_held_r;
  logic [COUNT_W-1:0] aw_committed_r;
  logic               w_out;
  logic               aw_out;

  assign w_out  = sys_w_fire && (w_committed_r != '0);
  assign aw_out = sys_aw_fire && (aw_committed_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_held_r       <= '0;
      w_committed_r  <= '0;
      aw_held_r      <= '0;
      aw_committed_r <= '0;
    end else begin
      w_held_r       <= (i_commit || i_discard) ? '0 : w_held_r + COUNT_W'(i_w_valid);
      aw_held_r      <= (i_commit || i_discard) ? '0 : aw_held_r + COUNT_W'(i_aw_valid);
      w_committed_r  <= w_committed_r - COUNT_W'(w_out) + (i_commit ? w_held_r : '0);
      aw_committed_r <= aw_committed_r - COUNT_W'(aw_out) + (i_commit ? aw_held_r : '0);
    end
  end

  // Cycles that the oldest committed beat and address have waited
  logic [AGE_W-1:0] w_wait_r;
  logic [AGE_W-1:0] aw_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_wait_r  <= '0;
      aw_wait_r <= '0;
    end else begin
      if (w_committed_r == '0 || sys_w_fire) begin
        w_wait_r <= '0;
      end else if (w_wait_r != '1) begin
        w_wait_r <= w_wait_r + 1'b1;
      end
      if (aw_committed_r == '0 || sys_aw_fire) begin
        aw_wait_r <= '0;
      end else if (aw_wait_r != '1) begin
        aw_wait_r <= aw_wait_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Tracked beat
  // ==========================================================================
  // One ingress beat, chosen freely, is followed to the system port. The
  // count of transfers still ahead of it gives its place in the order.
  logic               track_w_valid_r;
  logic               track_w_committed_r;
  logic [COUNT_W-1:0] track_w_ahead_r;
  axi_w_t             track_w_r;
  logic               track_w_pick;
  logic               track_w_out;

  assign track_w_pick = i_track_w && i_w_valid && !track_w_valid_r;
  assign track_w_out  = track_w_valid_r && sys_w_fire && (track_w_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_w_valid_r     <= 1'b0;
      track_w_committed_r <= 1'b0;
      track_w_ahead_r     <= '0;
    end else if (track_w_pick) begin
      track_w_valid_r     <= 1'b1;
      track_w_committed_r <= 1'b0;
      track_w_ahead_r     <= w_held_r + w_committed_r - COUNT_W'(w_out);
    end else if (track_w_valid_r) begin
      if (track_w_out || (i_discard && !track_w_committed_r)) begin
        track_w_valid_r     <= 1'b0;
        track_w_committed_r <= 1'b0;
      end else if (i_commit) begin
        track_w_committed_r <= 1'b1;
      end
      if (sys_w_fire && track_w_ahead_r != '0) begin
        track_w_ahead_r <= track_w_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_w_pick) track_w_r <= i_w.w;
  end

  // ==========================================================================
  // Tracked address
  // ==========================================================================
  logic               track_aw_valid_r;
  logic               track_aw_committed_r;
  logic [COUNT_W-1:0] track_aw_ahead_r;
  axi_ax_t            track_aw_r;
  logic               track_aw_pick;
  logic               track_aw_out;

  assign track_aw_pick = i_track_aw && i_aw_valid && !track_aw_valid_r;
  assign track_aw_out  = track_aw_valid_r && sys_aw_fire && (track_aw_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_aw_valid_r     <= 1'b0;
      track_aw_committed_r <= 1'b0;
      track_aw_ahead_r     <= '0;
    end else if (track_aw_pick) begin
      track_aw_valid_r     <= 1'b1;
      track_aw_committed_r <= 1'b0;
      track_aw_ahead_r     <= aw_held_r + aw_committed_r - COUNT_W'(aw_out);
    end else if (track_aw_valid_r) begin
      if (track_aw_out || (i_discard && !track_aw_committed_r)) begin
        track_aw_valid_r     <= 1'b0;
        track_aw_committed_r <= 1'b0;
      end else if (i_commit) begin
        track_aw_committed_r <= 1'b1;
      end
      if (sys_aw_fire && track_aw_ahead_r != '0) begin
        track_aw_ahead_r <= track_aw_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_aw_pick) track_aw_r <= i_aw.ax;
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================
  // The order properties are inductive only with the reference counts tied
  // to the buffer's queues and pointers. Bursts are counted between the
  // descriptor pointers and beats through the lengths of those bursts.
  localparam int BURST_W = $clog2(BURSTS);
  localparam int DESC_PTR_W = BURST_W + 1;
  localparam int BEAT_PTR_W = $clog2(BEATS) + 1;
  localparam int SUM_W = 8;
  localparam int AW_DEPTH = CBUF_AW_CREDITS;
  localparam int W_DEPTH = CBUF_W_CREDITS;
  localparam int WQ_DEPTH = AXI_MAX_WRITES;
  localparam int SKID_DEPTH = 4;
  localparam int WQ_W = 1 + $clog2(BEATS) + AXI_LEN_W;
  localparam int BURSTS_PENDING = BURSTS + AW_DEPTH;

  logic [DESC_PTR_W-1:0] head;
  logic [DESC_PTR_W-1:0] send;
  logic [DESC_PTR_W-1:0] rel;
  logic [DESC_PTR_W-1:0] fill;
  logic [DESC_PTR_W-1:0] tail;
  logic [BEAT_PTR_W-1:0] beat_head;
  logic [BEAT_PTR_W-1:0] beat_rel;
  logic [BEAT_PTR_W-1:0] beat_fill;
  logic [BEAT_PTR_W-1:0] beat_tail;
  logic [           3:0] aw_count;
  logic [           4:0] w_count;
  logic [           3:0] wq_count;
  logic [           2:0] skid_count;
  logic                  flush;

  assign head       = u_dut.u_write.head_r;
  assign send       = u_dut.u_write.send_r;
  assign rel        = u_dut.u_write.rel_r;
  assign fill       = u_dut.u_write.fill_r;
  assign tail       = u_dut.u_write.tail_r;
  assign beat_head  = u_dut.u_write.beat_head_r;
  assign beat_rel   = u_dut.u_write.beat_rel_r;
  assign beat_fill  = u_dut.u_write.beat_fill_r;
  assign beat_tail  = u_dut.u_write.beat_tail_r;
  assign aw_count   = u_dut.u_aw_fifo.count_r;
  assign w_count    = u_dut.u_w_fifo.count_r;
  assign wq_count   = u_dut.u_release.u_wq.count_r;
  assign skid_count = u_dut.u_release.u_skid.count_r;
  assign flush      = u_dut.flush_r;

  // Beats of the descriptors in each part of the ring
  logic [SUM_W-1:0] desc_beats_out;
  logic [SUM_W-1:0] desc_beats_committed;
  logic [SUM_W-1:0] desc_beats_held;
  logic [SUM_W-1:0] desc_beats_open;
  logic [SUM_W-1:0] fill_beats;

  always_comb begin
    logic [DESC_PTR_W-1:0] place;
    logic [SUM_W-1:0]      beats;
    desc_beats_out       = '0;
    desc_beats_committed = '0;
    desc_beats_held      = '0;
    desc_beats_open      = '0;
    fill_beats           = '0;
    for (int d = 0; d < BURSTS; d++) begin
      beats = SUM_W'(u_dut.u_write.desc_r[d].attr.len) + 1'b1;
      place = {1'b0, BURST_W'(unsigned'(d)) - head[BURST_W-1:0]};
      if (place < (send - head)) desc_beats_out = desc_beats_out + beats;
      place = {1'b0, BURST_W'(unsigned'(d)) - send[BURST_W-1:0]};
      if (place < (rel - send)) desc_beats_committed = desc_beats_committed + beats;
      place = {1'b0, BURST_W'(unsigned'(d)) - rel[BURST_W-1:0]};
      if (place < (tail - rel)) desc_beats_held = desc_beats_held + beats;
      place = {1'b0, BURST_W'(unsigned'(d)) - fill[BURST_W-1:0]};
      if (place < (tail - fill)) desc_beats_open = desc_beats_open + beats;
      if (fill != tail && BURST_W'(unsigned'(d)) == fill[BURST_W-1:0]) fill_beats = beats;
    end
  end

  // Beats of the queued addresses, of the bursts issued but not read, and
  // of the burst being read
  logic [SUM_W-1:0] aw_queue_beats;
  logic [SUM_W-1:0] wq_beats;
  logic [SUM_W-1:0] read_beats;
  logic [SUM_W-1:0] cand_beats;

  always_comb begin
    fwd_ax_t aw_entry;
    aw_queue_beats = '0;
    wq_beats       = '0;
    for (int k = 0; k < AW_DEPTH; k++) begin
      if (4'(k) < aw_count) begin
        aw_entry = u_dut.u_aw_fifo.mem_r[3'(u_dut.u_aw_fifo.rd_ptr_r + 3'(k))];
        aw_queue_beats = aw_queue_beats + SUM_W'(aw_entry.ax.len) + 1'b1;
      end
    end
    for (int k = 0; k < WQ_DEPTH; k++) begin
      if (4'(k) < wq_count) begin
        wq_beats = wq_beats + SUM_W'(u_dut.u_release.u_wq.mem_r[3'(
            u_dut.u_release.u_wq.rd_ptr_r + 3'(k))][AXI_LEN_W-1:0]) + 1'b1;
      end
    end
  end

  assign cand_beats = u_dut.u_release.cand_valid_r ?
      SUM_W'(u_dut.u_release.cand_ax_r.len) + 1'b1 : '0;
  assign read_beats = u_dut.u_release.burst_active_r ?
      SUM_W'(u_dut.u_release.beats_left_r) + 1'b1 : '0;

  // Beats of the filling burst already in the ring, and the last flags that
  // the queued beats must carry. A burst ends at each running sum of the
  // open and queued burst lengths.
  logic [SUM_W-1:0]                   fill_stored;
  logic [BURSTS_PENDING-1:0][SUM_W-1:0] burst_end;
  logic [BURSTS_PENDING-1:0]          burst_end_valid;
  logic [W_DEPTH-1:0]                 w_last_ok;
  logic [BURSTS_PENDING-1:0]          owed_ok;

  assign fill_stored = desc_beats_open - SUM_W'(BEAT_PTR_W'(beat_tail - beat_fill));

  always_comb begin
    logic [DESC_PTR_W-1:0] place;
    logic [SUM_W-1:0]      sum;
    logic [SUM_W-1:0]      position;
    logic                  last;
    fwd_ax_t               aw_entry;
    fwd_w_t                w_entry;
    sum             = '0;
    burst_end       = '0;
    burst_end_valid = '0;
    for (int k = 0; k < BURSTS; k++) begin
      place = fill + DESC_PTR_W'(k);
      if (DESC_PTR_W'(k) < (tail - fill)) begin
        sum = sum + SUM_W'(u_dut.u_write.desc_r[place[BURST_W-1:0]].attr.len) + 1'b1;
        burst_end[k]       = sum;
        burst_end_valid[k] = 1'b1;
      end
    end
    for (int k = 0; k < AW_DEPTH; k++) begin
      if (4'(k) < aw_count) begin
        aw_entry = u_dut.u_aw_fifo.mem_r[3'(u_dut.u_aw_fifo.rd_ptr_r + 3'(k))];
        sum = sum + SUM_W'(aw_entry.ax.len) + 1'b1;
        burst_end[BURSTS+k]       = sum;
        burst_end_valid[BURSTS+k] = 1'b1;
      end
    end
    // The beats still owed at the ingress all belong to the youngest burst
    for (int k = 0; k < BURSTS_PENDING; k++) begin
      owed_ok[k] = !burst_end_valid[k] || (burst_end[k] <= fill_stored + SUM_W'(w_count)) ||
          (burst_end[k] == fill_stored + SUM_W'(w_count) + SUM_W'(beats_owed_r));
    end
    for (int j = 0; j < W_DEPTH; j++) begin
      position = fill_stored + SUM_W'(j) + 1'b1;
      last     = 1'b0;
      for (int k = 0; k < BURSTS_PENDING; k++) begin
        if (burst_end_valid[k] && burst_end[k] == position) last = 1'b1;
      end
      w_entry = u_dut.u_w_fifo.mem_r[4'(u_dut.u_w_fifo.rd_ptr_r + 4'(j))];
      w_last_ok[j] = (5'(j) >= w_count) || (w_entry.w.last == last);
    end
  end

  // Every burst held anywhere has one or two beats
  localparam int LEN_CHECKS = BURSTS + AW_DEPTH + WQ_DEPTH + 2;

  logic [LEN_CHECKS-1:0] len_ok;

  always_comb begin
    logic [DESC_PTR_W-1:0] place;
    fwd_ax_t               aw_entry;
    logic [WQ_W-1:0]       wq_entry;
    for (int d = 0; d < BURSTS; d++) begin
      place     = {1'b0, BURST_W'(unsigned'(d)) - head[BURST_W-1:0]};
      len_ok[d] = (place >= (tail - head)) || (u_dut.u_write.desc_r[d].attr.len <= 8'd1);
    end
    for (int k = 0; k < AW_DEPTH; k++) begin
      aw_entry = u_dut.u_aw_fifo.mem_r[3'(u_dut.u_aw_fifo.rd_ptr_r + 3'(k))];
      len_ok[BURSTS+k] = (4'(k) >= aw_count) || (aw_entry.ax.len <= 8'd1);
    end
    for (int k = 0; k < WQ_DEPTH; k++) begin
      wq_entry = u_dut.u_release.u_wq.mem_r[3'(u_dut.u_release.u_wq.rd_ptr_r + 3'(k))];
      len_ok[BURSTS+AW_DEPTH+k] = (4'(k) >= wq_count) || (wq_entry[AXI_LEN_W-1:0] <= 8'd1);
    end
    len_ok[LEN_CHECKS-2] = !u_dut.u_release.cand_valid_r || (u_dut.u_release.cand_ax_r.len <= 8'd1);
    len_ok[LEN_CHECKS-1] = !u_dut.u_release.burst_active_r ||
        (u_dut.u_release.beats_left_r <= 8'd1);
  end

  // One-hot copies of the pointers that select a queue head or a descriptor
  logic hot_ok;

  assign hot_ok =
      (u_dut.u_aw_fifo.rd_hot_r == (AW_DEPTH'(1'b1) << u_dut.u_aw_fifo.rd_ptr_r)) &&
      (u_dut.u_w_fifo.rd_hot_r == (W_DEPTH'(1'b1) << u_dut.u_w_fifo.rd_ptr_r)) &&
      (u_dut.u_ar_fifo.rd_hot_r == (CBUF_AR_CREDITS'(1'b1) << u_dut.u_ar_fifo.rd_ptr_r)) &&
      (u_dut.u_release.u_wq.rd_hot_r == (WQ_DEPTH'(1'b1) << u_dut.u_release.u_wq.rd_ptr_r)) &&
      (u_dut.u_release.u_skid.rd_hot_r ==
       (SKID_DEPTH'(1'b1) << u_dut.u_release.u_skid.rd_ptr_r)) &&
      (u_dut.u_write.bptr_hot_r == (BURSTS'(1'b1) << u_dut.u_write.bptr_r[BURST_W-1:0])) &&
      (u_dut.u_write.send_hot_r == (BURSTS'(1'b1) << send[BURST_W-1:0])) &&
      (u_dut.u_write.head_mask_r ==
       ~((BURSTS'(1'b1) << head[BURST_W-1:0]) - BURSTS'(1'b1)));

  logic queues_ok;
  logic flush_ok;
  logic pointers_ok;
  logic held_ok;
  logic committed_ok;
  logic filling_ok;

  assign queues_ok = (aw_credits_r == AW_CREDITS_ALL - 5'(aw_count)) &&
      (w_credits_r == W_CREDITS_ALL - w_count) && (aw_count <= 4'(AW_DEPTH)) &&
      (w_count <= 5'(W_DEPTH)) && (wq_count <= 4'(WQ_DEPTH)) &&
      (u_dut.u_aw_fifo.wr_ptr_r == 3'(u_dut.u_aw_fifo.rd_ptr_r + 3'(aw_count))) &&
      (u_dut.u_w_fifo.wr_ptr_r == 4'(u_dut.u_w_fifo.rd_ptr_r + 4'(w_count))) &&
      (u_dut.u_release.u_wq.wr_ptr_r == 3'(u_dut.u_release.u_wq.rd_ptr_r + 3'(wq_count))) &&
      (4'(skid_count) + 4'(u_dut.u_release.read_valid_r) + 4'(u_dut.u_release.data_valid_r)
       <= 4'(SKID_DEPTH)) && (len_ok == '1) && (u_dut.u_ar_fifo.count_r == '0) && hot_ok;

  assign flush_ok = (flush == flushing_r) &&
      (!flush || (tail == rel && fill == rel && beat_tail == beat_rel && beat_fill == beat_rel &&
                  aw_held_r == '0 && w_held_r == '0 && beats_owed_r == '0));

  assign pointers_ok = ((send - head) <= (rel - head)) && ((rel - head) <= (fill - head)) &&
      ((fill - head) <= (tail - head)) && ((tail - head) <= DESC_PTR_W'(BURSTS)) &&
      ((beat_rel - beat_head) <= (beat_fill - beat_head)) &&
      ((beat_fill - beat_head) <= (beat_tail - beat_head)) &&
      ((beat_tail - beat_head) <= BEAT_PTR_W'(BEATS)) &&
      (SUM_W'(BEAT_PTR_W'(beat_rel - beat_head)) == desc_beats_out + desc_beats_committed) &&
      (SUM_W'(BEAT_PTR_W'(beat_tail - beat_rel)) == desc_beats_held);

  assign held_ok = flush ||
      ((aw_held_r == COUNT_W'(aw_count) + COUNT_W'(DESC_PTR_W'(tail - rel))) &&
       (w_held_r == COUNT_W'(BEAT_PTR_W'(beat_fill - beat_rel)) + COUNT_W'(w_count)));

  assign committed_ok =
      (aw_committed_r == COUNT_W'(DESC_PTR_W'(rel - send)) +
       COUNT_W'(u_dut.u_release.cand_valid_r) + COUNT_W'(u_dut.u_release.aw_valid_r)) &&
      (SUM_W'(w_committed_r) == desc_beats_committed + cand_beats + wq_beats + read_beats +
       SUM_W'(u_dut.u_release.read_valid_r) + SUM_W'(u_dut.u_release.data_valid_r) +
       SUM_W'(skid_count));

  assign filling_ok = flush ||
      ((aw_queue_beats + SUM_W'(BEAT_PTR_W'(beat_tail - beat_fill)) ==
        SUM_W'(w_count) + SUM_W'(beats_owed_r)) &&
       (fill == tail ? beat_fill == beat_tail : fill_stored < fill_beats) &&
       (w_last_ok == '1) && (owed_ok == '1));

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  h_side_idle :
  assert property (@(posedge i_clk) !i_rst_n || side_idle);

  // A beat or address leaves only while a committed one waits
  p_w_committed :
  assert property (@(posedge i_clk) !i_rst_n || !sys_w_fire || w_committed_r != '0);

  p_aw_committed :
  assert property (@(posedge i_clk) !i_rst_n || !sys_aw_fire || aw_committed_r != '0);

  // The tracked beat and address leave in their place, unchanged
  p_w_data :
  assert property (@(posedge i_clk)
      !i_rst_n || !track_w_out || (track_w_committed_r && sys_req.w == track_w_r));

  p_aw_data :
  assert property (@(posedge i_clk)
      !i_rst_n || !track_aw_out || (track_aw_committed_r && sys_req.aw == track_aw_r));

  // The oldest committed beat and address leave within the bound
  p_release_bound :
  assert property (@(posedge i_clk)
      !i_rst_n || (w_wait_r <= AGE_W'(RELEASE_MAX) && aw_wait_r <= AGE_W'(RELEASE_MAX)));

  // Invariants for the induction
  h_queues :
  assert property (@(posedge i_clk) !i_rst_n || queues_ok);

  h_flush :
  assert property (@(posedge i_clk) !i_rst_n || flush_ok);

  h_pointers :
  assert property (@(posedge i_clk) !i_rst_n || pointers_ok);

  h_held :
  assert property (@(posedge i_clk) !i_rst_n || held_ok);

  h_committed :
  assert property (@(posedge i_clk) !i_rst_n || committed_ok);

  h_filling :
  assert property (@(posedge i_clk) !i_rst_n || filling_ok);

  // ==========================================================================
  // Covers
  // ==========================================================================
  logic discarded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) discarded_r <= 1'b0;
    else if (i_discard) discarded_r <= 1'b1;
  end

  c_w_tracked :
  cover property (@(posedge i_clk) i_rst_n && track_w_out && track_w_r.last);

  c_aw_tracked :
  cover property (@(posedge i_clk) i_rst_n && track_aw_out);

  c_discard_then_release :
  cover property (@(posedge i_clk) i_rst_n && track_w_out && discarded_r);

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================
`ifndef FORMAL
  default clocking @(posedge i_clk);
  endclocking

  a_side_idle :
  assert property (disable iff (!i_rst_n) side_idle);

  a_w_committed :
  assert property (disable iff (!i_rst_n) sys_w_fire |-> w_committed_r != '0);

  a_aw_committed :
  assert property (disable iff (!i_rst_n) sys_aw_fire |-> aw_committed_r != '0);

  a_w_data :
  assert property (disable iff (!i_rst_n)
                   track_w_out |-> track_w_committed_r && sys_req.w == track_w_r);

  a_aw_data :
  assert property (disable iff (!i_rst_n)
                   track_aw_out |-> track_aw_committed_r && sys_req.aw == track_aw_r);

  a_queues :
  assert property (disable iff (!i_rst_n) queues_ok);

  a_flush :
  assert property (disable iff (!i_rst_n) flush_ok);

  a_pointers :
  assert property (disable iff (!i_rst_n) pointers_ok);

  a_held :
  assert property (disable iff (!i_rst_n) held_ok);

  a_committed :
  assert property (disable iff (!i_rst_n) committed_ok);

  a_filling :
  assert property (disable iff (!i_rst_n) filling_ok);

  a_w_release_bound :
  assert property (disable iff (!i_rst_n) w_committed_r != '0 |-> ##[0:RELEASE_MAX] sys_w_fire);

  a_aw_release_bound :
  assert property (disable iff (!i_rst_n) aw_committed_r != '0 |-> ##[0:RELEASE_MAX] sys_aw_fire);
`endif

endmodule
