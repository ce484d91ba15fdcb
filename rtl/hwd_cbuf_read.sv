// ============================================================================
// hwd_cbuf_read.sv  Overlap check, merge windows and ordered R return
// ============================================================================

module hwd_cbuf_read
  import hwd_pkg::*;
  import hwd_cbuf_pkg::*;
#(
    parameter  int BURSTS     = CBUF_BURSTS,
    parameter  int BEATS      = CBUF_BEATS,
    localparam int BURST_W    = $clog2(BURSTS),
    localparam int BEAT_W     = $clog2(BEATS),
    localparam int DESC_PTR_W = BURST_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read address FIFO head, eligible once older write beats are stored
    input  logic    i_ar_valid,
    input  fwd_ax_t i_ar,
    input  logic [DESC_PTR_W-1:0] i_ar_later,
    input  logic [DESC_PTR_W-1:0] i_head_ptr,
    input  logic [DESC_PTR_W-1:0] i_fill_ptr,
    output logic    o_ar_pop,
    output logic    o_ar_credit,

    // Descriptor table
    input desc_code_t              i_desc       [BURSTS],
    input logic       [BURSTS-1:0] i_desc_stored,
    input logic       [BURSTS-1:0] i_head_mask,

    output logic [BURSTS-1:0] o_pinned,
    output logic              o_free_block,

    // Beat ring read port, granted whenever requested
    output logic              o_ring_req,
    output logic [BEAT_W-1:0] o_ring_raddr,
    input  logic [RING_W-1:0] i_ring_rdata,

    // System read channels
    output logic    o_ar_valid,
    output axi_ax_t o_ar,
    input  logic    i_ar_ready,
    input  logic    i_r_valid,
    input  axi_r_t  i_r,

    // R toward the channel
    output logic   o_r_valid,
    output axi_r_t o_r,
    input  logic   i_r_ready,
    input  logic   i_r_hold,

    // Non-idempotent read sent, and its window
    output logic             o_ni_sent,
    output logic [WIN_W-1:0] o_ni_win,

    input  logic       i_discard,
    input  logic       i_drain,
    input  logic [1:0] i_admit,
    input  logic       i_failstop,
    output logic       o_drained,

    output logic o_ce,
    output logic o_ue,
    output logic o_port_err
);

  localparam int WINS = CBUF_WINDOWS;
  localparam int WPTR_W = WIN_W + 1;
  localparam int WSLOTS = 16;
  localparam int WADDR_W = WIN_W + SLOT_W;
  localparam int OUTQ = 4;
  localparam int AX_W = $bits(axi_ax_t);
  localparam int OUTQ_CNT_W = $clog2(OUTQ + 1);
  localparam logic [WPTR_W-1:0] ALL_WINS = WPTR_W'(WINS);
  localparam logic [OUTQ_CNT_W-1:0] OUTQ_FULL = OUTQ_CNT_W'(OUTQ);
  localparam logic [BEAT_CNT_W:0] WIN_BEATS = (BEAT_CNT_W + 1)'(WSLOTS);

  // ==========================================================================
  // Windows
  // ==========================================================================
  logic    [  WPTR_W-1:0] win_head_r;
  logic    [  WPTR_W-1:0] win_tail_r;
  logic    [   WIN_W-1:0] alloc_win;
  logic    [   WIN_W-1:0] out_win;

  axi_ax_t                win_ax_r      [WINS];
  offset_t                win_first_r   [WINS];
  offset_t                win_last_r    [WINS];
  logic    [    WINS-1:0] win_done_r;
  logic    [    WINS-1:0] win_checked_r;
  logic    [    WINS-1:0] win_drop_r;
  logic    [BEAT_CNT_W:0] win_beats_r   [WINS];

  assign alloc_win = win_tail_r[WIN_W-1:0];
  assign out_win   = win_head_r[WIN_W-1:0];

  // ==========================================================================
  // Address stage
  // ==========================================================================
  // Every read goes to the system at once under its window number as ID, so
  // returning data lands in its own window whatever the order.
  logic    ar_valid_r;
  axi_ax_t ar_r;
  logic    ar_par_r;
  logic    win_room;
  logic    accept;

  assign win_room = (win_tail_r - win_head_r) < ALL_WINS;
  assign accept = i_ar_valid && win_room && (!ar_valid_r || i_ar_ready)
                && i_admit[0] && i_admit[1] && !i_failstop && !i_discard && !i_drain;
  assign o_ar_pop = accept;
  assign o_ni_sent = accept && i_ar.ni;
  assign o_ni_win = alloc_win;


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ar_valid_r <= 1'b0;
    else if (accept) ar_valid_r <= 1'b1;
    else if (i_ar_ready) ar_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      ar_r     <= i_ar.ax;
      ar_par_r <= i_ar.par;
    end
  end

  logic [WIN_W-1:0] ar_win_r;

  always_ff @(posedge i_clk) begin
    if (accept) ar_win_r <= alloc_win;
  end

  always_comb begin
    o_ar    = ar_r;
    o_ar.id = AXI_ID_W'(ar_win_r);
  end

  assign o_ar_valid = ar_valid_r;

  // ==========================================================================
  // Overlap check
  // ==========================================================================
  // Stage 1 compares the read against every stored burst. Freeing waits for
  // the compare, so a burst cannot leave between the compare and its pin.
  logic                     s1_valid_r;
  logic    [     WIN_W-1:0] s1_win_r;
  logic    [PAGE_NUM_W-1:0] s1_page_r;
  offset_t                  s1_first_r;
  offset_t                  s1_last_r;
  logic    [DESC_PTR_W-1:0] s1_head_r;
  logic    [    BURSTS-1:0] s1_older_r;
  logic                     s1_empty_r;
  logic    [DESC_PTR_W-1:0] limit;
  logic    [    BURSTS-1:0] older;
  logic                     head_moved;
  logic    [    BURSTS-1:0] overlap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= accept;
  end

  // Bursts older than the read, decoded from the pointers a cycle early
  assign limit = i_fill_ptr - i_ar_later;

  always_comb begin
    for (int d = 0; d < BURSTS; d++) begin
      older[d] = {1'b0, BURST_W'(unsigned'(d)) - i_head_ptr[BURST_W-1:0]} < (limit - i_head_ptr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_win_r <= alloc_win;
      s1_head_r <= i_head_ptr;
      s1_older_r <= older;
      s1_empty_r <= limit == i_head_ptr;
      s1_page_r <= i_ar.ax.addr[AXI_ADDR_W-1:PAGE_W];
      s1_first_r <= burst_first(
          '{
              start: i_ar.ax.addr[PAGE_W-1:0],
              len: i_ar.ax.len,
              size: i_ar.ax.size,
              burst: i_ar.ax.burst
          }
      );
      s1_last_r <= burst_last(
          '{
              start: i_ar.ax.addr[PAGE_W-1:0],
              len: i_ar.ax.len,
              size: i_ar.ax.size,
              burst: i_ar.ax.burst
          }
      );
    end
  end

  // A range word that shows a syndrome, or a poisoned descriptor, is taken
  // as overlapping, so a flipped bit can never hide a held burst. The merge
  // engine corrects the descriptor before it copies any byte.
  logic [BURSTS-1:0] range_suspect;

  for (genvar d = 0; d < BURSTS; d++) begin : g_range_check
    logic [ECC_CHECK_W-1:0] expected;

    hwd_secded_enc #(
        .ADDR_W(1)
    ) u_range_enc (
        .i_data (i_desc[d].range),
        .i_addr (1'b0),
        .o_check(expected)
    );

    assign range_suspect[d] = (expected != i_desc[d].range_check) || i_desc[d].poison;
  end

  // The head can advance once between the decode and the compare. The burst
  // it frees is no longer stored, and every other burst keeps its place
  // except when the limit sat at the old head, where the window wraps to
  // every burst just as the pointer compare did.
  assign head_moved = s1_head_r != i_head_ptr;

  always_comb begin
    for (int d = 0; d < BURSTS; d++) begin
      overlap[d] = i_desc_stored[d]
                 && (s1_older_r[d] || (head_moved && s1_empty_r))
                 && (range_suspect[d]
                     || ((i_desc[d].range.page == s1_page_r)
                         && (i_desc[d].range.first <= s1_last_r)
                         && (s1_first_r <= i_desc[d].range.last)));
    end
  end

  assign o_free_block = s1_valid_r;

  // ==========================================================================
  // Merge engine
  // ==========================================================================
  logic                       out_held_ren;
  logic [   WADDR_W-1:0]      out_held_addr;
  logic [AXI_DATA_W-1:0]      held_fixed;
  logic                       held_single;
  logic                       held_double;
  logic [      WINS-1:0]      win_merge;
  logic [    WSLOTS-1:0][7:0] mask          [WINS];
  logic                       merge_ce;
  logic                       merge_ue;

  logic [PAGE_NUM_W-1:0]      win_page      [WINS];

  always_comb begin
    for (int w = 0; w < WINS; w++) win_page[w] = win_ax_r[w].addr[AXI_ADDR_W-1:PAGE_W];
  end

  hwd_cbuf_merge #(
      .BURSTS(BURSTS),
      .BEATS (BEATS)
  ) u_merge (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc      (accept),
      .i_alloc_win  (alloc_win),
      .i_check_valid(s1_valid_r),
      .i_check_win  (s1_win_r),
      .i_overlap    (overlap),
      .i_win_page   (win_page),
      .i_win_first  (win_first_r),
      .i_win_last   (win_last_r),
      .i_desc       (i_desc),
      .i_head_mask  (i_head_mask),
      .o_ring_req   (o_ring_req),
      .o_ring_raddr (o_ring_raddr),
      .i_ring_rdata (i_ring_rdata),
      .i_out_ren    (out_held_ren),
      .i_out_addr   (out_held_addr),
      .o_held_data  (held_fixed),
      .o_held_single(held_single),
      .o_held_double(held_double),
      .o_pinned     (o_pinned),
      .o_win_merge  (win_merge),
      .o_mask       (mask),
      .i_discard    (i_discard),
      .i_drain      (i_drain),
      .o_ce         (merge_ce),
      .o_ue         (merge_ue)
  );

  // ==========================================================================
  // System data RAM
  // ==========================================================================
  // Held bytes and system data are kept apart and merged on the way out, so
  // neither writer needs the other's read port.
  logic [      WIN_W-1:0] sys_win;
  logic [ECC_CHECK_W-1:0] sys_check;
  logic                   data_ren;
  logic [    WADDR_W-1:0] data_raddr;
  logic [    WDATA_W-1:0] data_rdata;

  assign sys_win = i_r.id[WIN_W-1:0];

  // The response is folded into the check bits of its beat.
  hwd_secded_enc #(
      .ADDR_W(2)
  ) u_sys_enc (
      .i_data (i_r.data),
      .i_addr (i_r.resp),
      .o_check(sys_check)
  );

  hwd_ram_1r1w #(
      .DEPTH(WINS * WSLOTS),
      .WIDTH(WDATA_W)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_wen  (i_r_valid),
      .i_waddr({sys_win, win_beats_r[sys_win][BEAT_CNT_W-1:0]}),
      .i_wdata({i_r.resp, sys_check, i_r.data}),
      .i_ren  (data_ren),
      .i_raddr(data_raddr),
      .o_rdata(data_rdata)
  );

  // ==========================================================================
  // Return stage
  // ==========================================================================
  logic                          out_ready;
  logic                          out_fresh_r;
  offset_t                       out_addr_r;
  offset_t                       out_addr;
  logic    [ AXI_LEN_W-1:0]      out_beat_r;
  logic                          out_issue;
  logic                          out_last;
  logic                          out_retire;
  logic    [OUTQ_CNT_W-1:0]      outq_count;
  logic                          o1_valid_r;
  logic                          o1_last_r;
  logic                          o1_held_r;
  logic    [           7:0]      o1_mask_r;
  logic    [  AXI_ID_W-1:0]      o1_id_r;
  logic    [           7:0]      out_mask;

  // Head window state
  // A one-hot copy of the head window selects its state, because the return
  // decision feeds the held RAM arbitration of the merge in the same cycle.
  logic    [      WINS-1:0]      win_head_hot_r;
  logic    [      AX_W-1:0]      out_ax_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  axi_ax_t                       out_ax;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [    WSLOTS-1:0][7:0] out_win_mask;
  logic                          out_checked;
  logic                          out_merge;
  logic                          out_drop;
  logic                          out_done;
  logic    [  BEAT_CNT_W:0]      out_beats;

  always_comb begin
    out_ax_bits  = '0;
    out_win_mask = '0;
    out_checked  = 1'b0;
    out_merge    = 1'b0;
    out_drop     = 1'b0;
    out_done     = 1'b0;
    out_beats    = '0;
    for (int w = 0; w < WINS; w++) begin
      if (win_head_hot_r[w]) begin
        out_ax_bits |= AX_W'(win_ax_r[w]);
        out_win_mask |= mask[w];
        out_checked |= win_checked_r[w];
        out_merge |= win_merge[w];
        out_drop |= win_drop_r[w];
        out_done |= win_done_r[w];
        out_beats |= win_beats_r[w];
      end
    end
    out_ax = axi_ax_t'(out_ax_bits);
  end

  assign out_addr = out_fresh_r ? out_ax.addr[PAGE_W-1:0] : out_addr_r;
  assign out_mask = out_win_mask[out_addr[SLOT_W+2:3]];
  assign out_ready = (win_head_r != win_tail_r) && out_checked && !out_merge;
  assign out_last = (out_beat_r == out_ax.len);

  // Dropped windows retire once the system has answered them.
  assign out_retire = out_ready && out_drop && out_done;
  assign out_issue = out_ready && !out_drop && !i_r_hold
                   && (out_beat_r < AXI_LEN_W'(out_beats))
                   && ((outq_count + OUTQ_CNT_W'(o1_valid_r)) < OUTQ_FULL);

  assign data_ren = out_issue;
  assign data_raddr = {out_win, out_beat_r[BEAT_CNT_W-1:0]};
  assign out_held_ren = out_issue && (out_mask != '0);
  assign out_held_addr = {out_win, out_addr[SLOT_W+2:3]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_fresh_r <= 1'b1;
      out_beat_r  <= '0;
      o1_valid_r  <= 1'b0;
    end else begin
      o1_valid_r <= out_issue && !i_discard;
      if (out_retire || (out_issue && out_last)) begin
        out_fresh_r <= 1'b1;
        out_beat_r  <= '0;
      end else if (out_issue) begin
        out_fresh_r <= 1'b0;
        out_beat_r <= out_beat_r + 1'b1;
        out_addr_r <= next_beat(
            '{start: out_addr, len: out_ax.len, size: out_ax.size, burst: out_ax.burst}
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_issue) begin
      o1_last_r <= out_last;
      o1_held_r <= out_mask != '0;
      o1_mask_r <= out_mask;
      o1_id_r   <= out_ax.id;
    end
  end

  logic   [AXI_DATA_W-1:0] sys_fixed;
  logic                    sys_single;
  logic                    sys_double;
  axi_r_t                  o1_beat;

  hwd_secded_dec #(
      .ADDR_W(2)
  ) u_sys_dec (
      .i_data  (data_rdata[AXI_DATA_W-1:0]),
      .i_check (data_rdata[AXI_DATA_W+ECC_CHECK_W-1:AXI_DATA_W]),
      .i_addr  (data_rdata[WDATA_W-1-:2]),
      .o_data  (sys_fixed),
      .o_single(sys_single),
      .o_double(sys_double)
  );

  always_comb begin
    o1_beat.id   = o1_id_r;
    o1_beat.resp = data_rdata[WDATA_W-1-:2];
    o1_beat.last = o1_last_r;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      o1_beat.data[8*b+:8] = o1_mask_r[b] ? held_fixed[8*b+:8] : sys_fixed[8*b+:8];
    end
  end

  logic outq_valid;
  logic [$bits(axi_r_t)-1:0] outq_head;

  hwd_cbuf_fifo #(
      .WIDTH($bits(axi_r_t)),
      .DEPTH(OUTQ)
  ) u_outq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_discard),
      .i_push (o1_valid_r),
      .i_data (o1_beat),
      .i_pop  (outq_valid && i_r_ready),
      .o_valid(outq_valid),
      .o_data (outq_head),
      .o_count(outq_count)
  );

  assign o_r_valid = outq_valid;
  assign o_r       = outq_head;

  // ==========================================================================
  // Window state
  // ==========================================================================
  logic win_free;

  assign win_free    = out_retire || (out_issue && out_last);
  assign o_ar_credit = win_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_head_r    <= '0;
      win_head_hot_r <= WINS'(1'b1);
      win_tail_r    <= '0;
      win_done_r    <= '0;
      win_checked_r <= '0;
      win_drop_r    <= '0;
      for (int w = 0; w < WINS; w++) win_beats_r[w] <= '0;
    end else begin
      if (accept) begin
        win_tail_r               <= win_tail_r + 1'b1;
        win_done_r[alloc_win]    <= 1'b0;
        win_checked_r[alloc_win] <= 1'b0;
        win_drop_r[alloc_win]    <= 1'b0;
        win_beats_r[alloc_win]   <= '0;
      end
      if (s1_valid_r) win_checked_r[s1_win_r] <= 1'b1;
      if (i_r_valid) begin
        win_beats_r[sys_win] <= win_beats_r[sys_win] + 1'b1;
        if (i_r.last) win_done_r[sys_win] <= 1'b1;
      end
      if (win_free) begin
        win_head_r     <= win_head_r + 1'b1;
        win_head_hot_r <= {win_head_hot_r[WINS-2:0], win_head_hot_r[WINS-1]};
      end

      // Recovery drops every read in flight.
      if (i_discard || i_drain) begin
        win_checked_r <= '1;
        win_drop_r    <= '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) win_ax_r[alloc_win] <= i_ar.ax;
    if (accept)
      win_first_r[alloc_win] <= burst_first(
          '{
              start: i_ar.ax.addr[PAGE_W-1:0],
              len: i_ar.ax.len,
              size: i_ar.ax.size,
              burst: i_ar.ax.burst
          }
      );
    if (accept)
      win_last_r[alloc_win] <= burst_last(
          '{
              start: i_ar.ax.addr[PAGE_W-1:0],
              len: i_ar.ax.len,
              size: i_ar.ax.size,
              burst: i_ar.ax.burst
          }
      );
  end

  // ==========================================================================
  // Faults and status
  // ==========================================================================
  logic [WINS-1:0] waiting;

  always_comb begin
    for (int w = 0; w < WINS; w++) begin
      waiting[w] = ({1'b0, WIN_W'(unsigned'(w)) - out_win} < (win_tail_r - win_head_r)) && !win_done_r[w];
    end
  end

  assign o_drained  = (waiting == '0);
  assign o_ce       = merge_ce || (o1_valid_r && (sys_single || (o1_held_r && held_single)));
  assign o_ue       = merge_ue || (o1_valid_r && (sys_double || (o1_held_r && held_double)));
  assign o_port_err = ar_valid_r && i_ar_ready && ((^ar_r) != ar_par_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_r_valid && !i_r_ready && !i_discard |=> o_r_valid && $stable(
      o_r
  ));
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> !win_done_r[sys_win] && (win_tail_r != win_head_r));
  a_r_window_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> win_beats_r[sys_win] < WIN_BEATS);
  a_pins_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pinned & ~i_desc_stored) == '0);
  a_head_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    win_head_hot_r == (WINS'(1'b1) << out_win));
  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (win_tail_r - win_head_r) <= ALL_WINS);
`endif

endmodule
