// ============================================================================
// hwd_cbuf_ni.sv  Non-idempotent access path and replay slot
// ============================================================================

module hwd_cbuf_ni
  import hwd_pkg::*;
  import hwd_cbuf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ingress FIFO heads marked non-idempotent
    input  logic    i_aw_valid,
    input  fwd_ax_t i_aw,
    output logic    o_aw_pop,
    input  logic    i_w_valid,
    input  fwd_w_t  i_w,
    output logic    o_w_pop,
    output logic    o_w_own,
    input  logic    i_ar_valid,
    input  fwd_ax_t i_ar,
    output logic    o_ar_pop,
    output logic    o_slot_valid,
    output logic    o_slot_wait,

    // Epoch control
    input logic i_commit,
    input logic i_discard,
    input logic i_drain,

    // System port, shared with the release engine and the read path
    input  logic                i_port_idle,
    output logic                o_port_own,
    output logic                o_aw_valid,
    output axi_ax_t             o_aw,
    input  logic                i_aw_ready,
    output logic                o_w_valid,
    output axi_w_t              o_w,
    input  logic                i_w_ready,
    input  logic                i_b_valid,
    input  axi_b_t              i_b,
    input  logic                i_read_sent,
    input  logic    [WIN_W-1:0] i_read_win,
    input  logic                i_r_valid,
    input  axi_r_t              i_r,

    // Responses toward the channel
    output logic   o_b_valid,
    output axi_b_t o_b,
    input  logic   i_b_ready,
    input  logic   i_b_free,
    output logic   o_b_hold,
    output logic   o_r_valid,
    output axi_r_t o_r,
    input  logic   i_r_ready,
    input  logic   i_r_free,
    output logic   o_r_hold,

    input logic [1:0] i_admit,
    input logic       i_failstop,

    output logic o_busy,
    output logic o_ce,
    output logic o_ue,
    output logic o_port_err,
    output logic o_replay
);

  localparam int SLOT_BEATS = AXI_MAX_BEATS;
  localparam int IDX_W = $clog2(SLOT_BEATS);
  localparam int ENTRY_W = AXI_DATA_W + ECC_CHECK_W + AXI_STRB_W;
  localparam int OUTQ = 4;
  localparam int OUTQ_CNT_W = $clog2(OUTQ + 1);
  localparam logic [OUTQ_CNT_W-1:0] OUTQ_FULL = OUTQ_CNT_W'(OUTQ);

  typedef enum logic [2:0] {
    S_IDLE,
    S_COLLECT,
    S_CHECK,
    S_SEND,
    S_WAIT,
    S_ANSWER
  } ni_state_e;

  // ==========================================================================
  // Slot and access state
  // ==========================================================================
  ni_state_e                  state_r;
  logic                       write_r;
  logic                       repeat_r;
  logic                       answer_r;
  logic                       mismatch_r;
  logic        [AXI_ID_W-1:0] req_id_r;
  logic        [   IDX_W-1:0] req_len_r;
  logic                       slot_valid_r;
  logic                       slot_keep_r;
  logic                       slot_write_r;
  desc_code_t                 slot_code_r;
  logic        [         1:0] slot_resp_r;
  logic        [   IDX_W-1:0] in_idx_r;
  logic                       out_r;

  logic                       aw_take;
  logic                       ar_take;
  logic                       w_take;
  logic                       w_last;
  logic                       r_take;
  logic                       r_last;
  logic                       b_take;
  logic                       issue;
  logic                       read_track;
  logic        [   WIN_W-1:0] read_win_r;
  logic                       ax_diff;
  logic                       stream_done;

  // ==========================================================================
  // Slot descriptor
  // ==========================================================================
  // The slot keeps its AW or AR in the descriptor code of the buffer, with
  // the derived range fields and ring place at zero.
  axi_ax_t                    slot_in_ax;
  logic                       slot_in_par;
  desc_range_t                slot_in_range;
  desc_attr_t                 slot_in_attr;
  desc_code_t                 slot_in_code;
  desc_range_t                slot_range;
  desc_attr_t                 slot_attr;
  axi_ax_t                    slot_ax;
  logic                       slot_par;
  logic                       slot_single;
  logic                       slot_double;

  assign slot_in_ax  = aw_take ? i_aw.ax : i_ar.ax;
  assign slot_in_par = aw_take ? i_aw.par : i_ar.par;

  always_comb begin
    slot_in_range.page   = slot_in_ax.addr[AXI_ADDR_W-1:PAGE_W];
    slot_in_range.offset = slot_in_ax.addr[PAGE_W-1:0];
    slot_in_range.first  = '0;
    slot_in_range.last   = '0;
    slot_in_attr.pad     = '0;
    slot_in_attr.par     = slot_in_par;
    slot_in_attr.ring    = '0;
    slot_in_attr.id      = slot_in_ax.id;
    slot_in_attr.len     = slot_in_ax.len;
    slot_in_attr.size    = slot_in_ax.size;
    slot_in_attr.burst   = slot_in_ax.burst;
    slot_in_attr.lock    = slot_in_ax.lock;
    slot_in_attr.cache   = slot_in_ax.cache;
    slot_in_attr.prot    = slot_in_ax.prot;
    slot_in_attr.qos     = slot_in_ax.qos;
  end

  assign slot_in_code.poison = 1'b0;
  assign slot_in_code.range  = slot_in_range;
  assign slot_in_code.attr   = slot_in_attr;

  hwd_secded_enc #(
      .ADDR_W(1)
  ) u_slot_range_enc (
      .i_data (slot_in_range),
      .i_addr (1'b0),
      .o_check(slot_in_code.range_check)
  );

  hwd_secded_enc #(
      .ADDR_W(1)
  ) u_slot_attr_enc (
      .i_data (slot_in_attr),
      .i_addr (1'b0),
      .o_check(slot_in_code.attr_check)
  );

  hwd_cbuf_desc_dec u_slot_desc_dec (
      .i_code  (slot_code_r),
      .o_range (slot_range),
      .o_attr  (slot_attr),
      .o_single(slot_single),
      .o_double(slot_double)
  );

  assign slot_ax = desc_ax(slot_range, slot_attr);
  assign slot_par = slot_attr.par;

  // ==========================================================================
  // Access intake
  // ==========================================================================
  assign aw_take = (state_r == S_IDLE) && i_aw_valid && !i_drain && !i_discard;
  assign ar_take = (state_r == S_IDLE) && i_ar_valid && !i_aw_valid && !i_drain && !i_discard;

  // A first read goes out through the read path in a merge window of its
  // own, and this unit only copies its R beats into the slot.
  assign read_track = (state_r == S_IDLE) && i_read_sent && !aw_take && !slot_valid_r;
  assign o_aw_pop = aw_take;
  assign o_ar_pop = ar_take;

  assign o_w_own = ((state_r == S_COLLECT) && write_r) || aw_take;
  assign w_take = (state_r == S_COLLECT) && i_w_valid && !i_discard;
  assign w_last = w_take && i_w.w.last;
  assign o_w_pop = w_take;

  // A repeated access is compared with the slot descriptor here, and the
  // verdict is used from the next cycle on.
  always_comb begin
    if (aw_take) ax_diff = !slot_write_r || (i_aw.ax != slot_ax) || slot_double;
    else ax_diff = slot_write_r || (i_ar.ax != slot_ax) || slot_double;
  end

  // ==========================================================================
  // Slot RAM
  // ==========================================================================
  // A write keeps its beats (data, check bits, strobes); a read keeps its R
  // beats with the response in the strobe field.
  logic                     ram_wen;
  logic   [      IDX_W-1:0] ram_waddr;
  logic   [    ENTRY_W-1:0] ram_wdata;
  logic                     ram_ren;
  logic   [      IDX_W-1:0] ram_raddr;
  logic   [    ENTRY_W-1:0] ram_rdata;
  logic   [ECC_CHECK_W-1:0] r_check;
  logic   [ AXI_STRB_W-1:0] r_fold;
  logic   [ AXI_STRB_W-1:0] ram_fold;

  // R beats are copied from a register, because the check-bit encoder does
  // not fit behind the input delay of the system port.
  logic                     r_valid_r;
  axi_r_t                   r_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_valid_r <= 1'b0;
    else r_valid_r <= i_r_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid) r_beat_r <= i_r;
  end

  // A read beat keeps its response in the strobe field, and every beat
  // folds that field into its check bits.
  assign r_fold = AXI_STRB_W'(r_beat_r.resp);

  hwd_secded_enc #(
      .ADDR_W(AXI_STRB_W)
  ) u_r_enc (
      .i_data (r_beat_r.data),
      .i_addr (r_fold),
      .o_check(r_check)
  );

  assign r_take = r_valid_r && out_r && !write_r && (r_beat_r.id[WIN_W-1:0] == read_win_r);
  assign r_last = r_take && r_beat_r.last;
  assign ram_wen = (w_take && !repeat_r) || r_take;
  assign ram_waddr = in_idx_r;
  assign ram_wdata = r_take ? {r_fold, r_check, r_beat_r.data}
                            : {i_w.w.strb, i_w.check, i_w.w.data};

  logic             cmp_ren;
  logic             stream_ren;
  logic [IDX_W-1:0] stream_idx_r;

  assign cmp_ren   = w_take && repeat_r;
  assign ram_ren   = cmp_ren || stream_ren;
  assign ram_raddr = cmp_ren ? in_idx_r : stream_idx_r;

  hwd_ram_1r1w #(
      .DEPTH(SLOT_BEATS),
      .WIDTH(ENTRY_W)
  ) u_slot_ram (
      .i_clk  (i_clk),
      .i_wen  (ram_wen),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_ren  (ram_ren),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  logic [AXI_DATA_W-1:0] ram_fixed;
  logic                  ram_single;
  logic                  ram_double;

  assign ram_fold = ram_rdata[ENTRY_W-1-:AXI_STRB_W];

  hwd_secded_dec #(
      .ADDR_W(AXI_STRB_W)
  ) u_slot_dec (
      .i_data  (ram_rdata[AXI_DATA_W-1:0]),
      .i_check (ram_rdata[AXI_DATA_W+:ECC_CHECK_W]),
      .i_addr  (ram_fold),
      .o_data  (ram_fixed),
      .o_single(ram_single),
      .o_double(ram_double)
  );

  // ==========================================================================
  // Repeated write compare
  // ==========================================================================
  // Beats are compared after correction, so a single error in the slot is
  // corrected rather than taken for a difference. A repeated beat past the
  // stored length has nothing to compare and differs by definition.
  logic                  cmp_valid_r;
  logic                  cmp_beyond_r;
  logic [AXI_DATA_W-1:0] cmp_data_r;
  logic [AXI_STRB_W-1:0] cmp_strb_r;
  logic                  beat_diff_r;
  logic                  ax_diff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
      beat_diff_r <= 1'b0;
      ax_diff_r   <= 1'b0;
    end else begin
      cmp_valid_r <= cmp_ren;
      beat_diff_r <= cmp_valid_r && (cmp_beyond_r || (ram_fixed != cmp_data_r)
                                     || (ram_fold != cmp_strb_r));
      ax_diff_r <= (aw_take || ar_take) && slot_valid_r && ax_diff;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_ren) begin
      cmp_beyond_r <= in_idx_r > slot_ax.len[IDX_W-1:0];
      cmp_data_r   <= i_w.w.data;
      cmp_strb_r   <= i_w.w.strb;
    end
  end

  assign o_replay = ax_diff_r || beat_diff_r;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  logic stream_last;

  assign issue = (state_r == S_SEND) && i_port_idle && i_admit[0] && i_admit[1] && !i_failstop
               && !i_discard;
  assign b_take = i_b_valid && out_r && write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      write_r      <= 1'b0;
      repeat_r     <= 1'b0;
      answer_r     <= 1'b0;
      mismatch_r   <= 1'b0;
      slot_valid_r <= 1'b0;
      slot_keep_r  <= 1'b0;
      slot_write_r <= 1'b0;
      in_idx_r     <= '0;
      out_r        <= 1'b0;
    end else begin
      if (ax_diff_r || beat_diff_r) mismatch_r <= 1'b1;
      if (w_take || r_take) in_idx_r <= in_idx_r + 1'b1;

      case (state_r)
        S_IDLE: begin
          if (aw_take || ar_take) begin
            write_r    <= aw_take;
            repeat_r   <= slot_valid_r;
            answer_r   <= 1'b1;
            mismatch_r <= 1'b0;
            in_idx_r   <= '0;
            state_r    <= aw_take ? S_COLLECT : S_CHECK;
            if (!slot_valid_r) slot_write_r <= 1'b1;
          end else if (read_track) begin
            write_r      <= 1'b0;
            repeat_r     <= 1'b0;
            answer_r     <= 1'b0;
            mismatch_r   <= 1'b0;
            in_idx_r     <= '0;
            slot_write_r <= 1'b0;
            out_r        <= 1'b1;
            state_r      <= S_WAIT;
          end
        end
        S_COLLECT: begin
          if (w_last) state_r <= repeat_r ? S_CHECK : S_SEND;
        end
        // Let the last compare reach mismatch_r before the answer.
        S_CHECK: begin
          if (!cmp_valid_r && !beat_diff_r && !ax_diff_r) state_r <= S_ANSWER;
        end
        S_SEND: begin
          if (issue) begin
            state_r <= S_WAIT;
            out_r   <= 1'b1;
          end
        end
        S_WAIT: begin
          if (b_take || r_last) begin
            out_r        <= 1'b0;
            slot_valid_r <= 1'b1;
            state_r      <= answer_r && !i_discard ? S_ANSWER : S_IDLE;
          end
        end
        S_ANSWER: begin
          if ((write_r && o_b_valid && i_b_ready) || (!write_r && stream_done)) state_r <= S_IDLE;
        end
        default: state_r <= S_IDLE;
      endcase

      // The system answer of a sent access is kept whatever the recovery
      // does, so that the repeated access can be answered from the slot.
      if (i_discard) begin
        answer_r <= 1'b0;
        if (state_r != S_WAIT) state_r <= S_IDLE;
      end

      // The sequencer closes the epoch again before it admits the repeated
      // access, so the slot outlives the first commit after a recovery and
      // is given up at the commit after the repeat.
      if (i_discard && (slot_valid_r || state_r == S_WAIT)) slot_keep_r <= 1'b1;
      else if (aw_take || ar_take) slot_keep_r <= 1'b0;
      if (i_commit && !slot_keep_r) slot_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((aw_take && !slot_valid_r) || read_track) slot_code_r <= slot_in_code;
    if (read_track) read_win_r <= i_read_win;
    if (aw_take) begin
      req_id_r  <= i_aw.ax.id;
      req_len_r <= i_aw.ax.len[IDX_W-1:0];
    end else if (ar_take) begin
      req_id_r  <= i_ar.ax.id;
      req_len_r <= i_ar.ax.len[IDX_W-1:0];
    end
    if (b_take) slot_resp_r <= i_b.resp;
  end

  // ==========================================================================
  // Address issue
  // ==========================================================================
  logic    aw_valid_r;
  logic    ax_bad_r;
  axi_ax_t aw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      ax_bad_r   <= 1'b0;
    end else begin
      if (issue) aw_valid_r <= 1'b1;
      else if (i_aw_ready) aw_valid_r <= 1'b0;
      if (issue) ax_bad_r <= ((^slot_ax) != slot_par) || slot_double;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) aw_r <= slot_ax;
  end

  assign o_aw_valid   = aw_valid_r;
  assign o_aw         = aw_r;
  assign o_slot_valid = slot_valid_r;
  assign o_slot_wait  = slot_keep_r;
  assign o_port_own   = out_r && write_r;

  // ==========================================================================
  // Beat stream
  // ==========================================================================
  // The same stream sends a write's beats to the system and a read's beats
  // to the channel, one a cycle, through a four-entry output queue. A
  // repeated read is answered with its own length, and its beats past the
  // stored length are marked so that they leave as SLVERR without a check.
  logic                  stream_active_r;
  logic                  read_valid_r;
  logic                  read_last_r;
  logic                  read_beyond_r;
  logic                  answer_started_r;
  logic [OUTQ_CNT_W-1:0] outq_count;
  logic                  outq_pop;
  logic                  outq_valid;
  logic [   ENTRY_W+1:0] outq_head;
  logic                  head_beyond;
  logic [     IDX_W-1:0] stream_len;
  logic                  stream_start;
  logic                  answer_start;
  logic                  stream_flush;

  // A write still going to the system is not flushed by a recovery.
  assign stream_flush = i_discard && (state_r != S_WAIT);
  assign answer_start = (state_r == S_ANSWER) && !write_r && i_r_free && !answer_started_r;
  assign stream_start = issue || answer_start;
  assign stream_len   = write_r ? slot_ax.len[IDX_W-1:0] : req_len_r;
  assign stream_last  = (stream_idx_r == stream_len);
  assign stream_ren   = stream_active_r && ((outq_count + OUTQ_CNT_W'(read_valid_r)) < OUTQ_FULL);
  assign stream_done  = answer_started_r && !stream_active_r && !read_valid_r && !outq_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_active_r  <= 1'b0;
      read_valid_r     <= 1'b0;
      read_last_r      <= 1'b0;
      read_beyond_r    <= 1'b0;
      stream_idx_r     <= '0;
      answer_started_r <= 1'b0;
    end else begin
      read_valid_r  <= stream_ren && !stream_flush;
      read_last_r   <= stream_ren && stream_last;
      read_beyond_r <= stream_ren && (stream_idx_r > slot_ax.len[IDX_W-1:0]);
      if (stream_start) begin
        stream_active_r <= 1'b1;
        stream_idx_r    <= '0;
      end else if (stream_ren) begin
        stream_idx_r <= stream_idx_r + 1'b1;
        if (stream_last) stream_active_r <= 1'b0;
      end
      if (stream_flush) stream_active_r <= 1'b0;
      if (state_r != S_ANSWER) answer_started_r <= 1'b0;
      else if (answer_start) answer_started_r <= 1'b1;
    end
  end

  hwd_cbuf_fifo #(
      .WIDTH(ENTRY_W + 2),
      .DEPTH(OUTQ)
  ) u_outq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !stream_flush),
      .i_push (read_valid_r),
      .i_data ({read_beyond_r, read_last_r, ram_rdata}),
      .i_pop  (outq_pop),
      .o_valid(outq_valid),
      .o_data (outq_head),
      .o_count(outq_count)
  );

  // Head check and output
  logic [AXI_DATA_W-1:0] head_fixed;
  logic                  head_single;
  logic                  head_double;

  hwd_secded_dec #(
      .ADDR_W(AXI_STRB_W)
  ) u_head_dec (
      .i_data  (outq_head[AXI_DATA_W-1:0]),
      .i_check (outq_head[AXI_DATA_W+:ECC_CHECK_W]),
      .i_addr  (outq_head[ENTRY_W-1-:AXI_STRB_W]),
      .o_data  (head_fixed),
      .o_single(head_single),
      .o_double(head_double)
  );

  assign outq_pop = outq_valid && (write_r ? i_w_ready : i_r_ready);
  assign head_beyond = outq_head[ENTRY_W+1];

  // A beat that fails its check, or any beat of a burst whose descriptor
  // failed its parity or is uncorrectable, leaves with zero strobes.
  // Fail-stop zeroes the strobes from the next beat on. A beat already
  // presented keeps its payload until its handshake.
  logic strobe_cut_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) strobe_cut_r <= 1'b0;
    else strobe_cut_r <= i_failstop && (strobe_cut_r || !o_w_valid || i_w_ready);
  end

  assign o_w_valid = outq_valid && write_r;
  assign o_w.data = head_fixed;
  assign o_w.strb = (head_double || ax_bad_r || strobe_cut_r) ? '0 : outq_head[ENTRY_W-1-:AXI_STRB_W];
  assign o_w.last = outq_head[ENTRY_W];

  // A read beat that fails its check, or answers a repeat that differs,
  // leaves as SLVERR with zero data.
  assign o_r_valid = outq_valid && !write_r;
  assign o_r.id = req_id_r;
  assign o_r.data = (head_double || head_beyond || mismatch_r) ? '0 : head_fixed;
  assign o_r.resp = (head_double || head_beyond || mismatch_r) ? AXI_RESP_SLVERR
                                                               : outq_head[AXI_DATA_W+ECC_CHECK_W+:2];
  assign o_r.last = outq_head[ENTRY_W];

  // ==========================================================================
  // B toward the channel
  // ==========================================================================
  logic b_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_valid_r <= 1'b0;
    else if (i_discard) b_valid_r <= 1'b0;
    else if (state_r == S_ANSWER && write_r && !b_valid_r && i_b_free) b_valid_r <= 1'b1;
    else if (i_b_ready) b_valid_r <= 1'b0;
  end

  assign o_b_valid = b_valid_r;
  assign o_b = '{id: req_id_r, resp: mismatch_r ? AXI_RESP_SLVERR : slot_resp_r};

  // Younger responses wait until this access has been answered, which keeps
  // AXI per-ID order against the early B and the merged R. The hold starts
  // the cycle after the access is taken, because nothing younger can have a
  // response ready before that.
  assign o_b_hold = write_r && (state_r != S_IDLE) && answer_r;
  assign o_r_hold = !write_r && (state_r != S_IDLE) && answer_r;

  // ==========================================================================
  // Status and faults
  // ==========================================================================
  assign o_busy = out_r;
  logic desc_use;

  // The slot descriptor is checked when a repeat is compared with it and
  // when its access is sent.
  assign desc_use = ((aw_take || ar_take) && slot_valid_r) || issue;

  assign o_ce = (outq_pop && head_single && !head_beyond)
              || (cmp_valid_r && ram_single && !cmp_beyond_r) || (desc_use && slot_single);
  assign o_ue = (outq_pop && !write_r && head_double && !head_beyond)
              || (cmp_valid_r && ram_double && !cmp_beyond_r) || (desc_use && slot_double);
  assign o_port_err = (outq_pop && write_r && head_double)
                    || (aw_valid_r && i_aw_ready && ax_bad_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_b_valid && !i_b_ready && !i_discard |=> o_b_valid && $stable(
      o_b
  ));
  a_read_repeat_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_take |-> slot_valid_r);
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(aw_take && ar_take));
  a_sys_answer_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid && o_port_own |-> state_r == S_WAIT);
  a_aw_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_valid |-> i_aw.ni);
  a_ar_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ar_valid |-> i_ar.ni);
  a_beyond_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outq_valid && write_r |-> !head_beyond);
  a_write_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_last && !repeat_r |-> in_idx_r == slot_ax.len[IDX_W-1:0]);
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> i_b.id == slot_ax.id);
  a_no_commit_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !out_r);
`endif

endmodule
