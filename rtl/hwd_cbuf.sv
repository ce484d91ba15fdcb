// ============================================================================
// hwd_cbuf.sv  Epoch commit buffer
// ============================================================================

module hwd_cbuf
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

    // Compared ingress
    input  logic    i_aw_valid,
    input  fwd_ax_t i_aw,
    input  logic    i_w_valid,
    input  fwd_w_t  i_w,
    input  logic    i_ar_valid,
    input  fwd_ax_t i_ar,
    input  logic    i_fwd_differ,
    output logic    o_aw_credit,
    output logic    o_w_credit,
    output logic    o_ar_credit,
    output logic    o_aw_hold,

    // Responses to the channel
    output logic   o_b_valid,
    output axi_b_t o_b,
    input  logic   i_b_ready,
    output logic   o_r_valid,
    output axi_r_t o_r,
    input  logic   i_r_ready,

    // Epoch control
    input  logic i_commit,
    input  logic i_discard,
    input  logic i_drain,
    output logic o_drained,
    output logic o_hw_close,
    output logic o_release_idle,
    output logic o_empty,
    output logic o_ni_busy,
    output logic o_ni_wait,

    input logic [6:0] i_hw_bursts,
    input logic [9:0] i_hw_beats,

    // System port
    output axi_req_t o_sys,
    input  axi_rsp_t i_sys,

    input logic [1:0] i_admit,
    input logic       i_failstop,

    output tr_t o_src_ce,
    output tr_t o_src_ue,
    output tr_t o_src_port,
    output tr_t o_src_werr,
    output tr_t o_src_replay
);

  localparam int AR_SLOTS = CBUF_AR_CREDITS;
  localparam int OWED_W = $clog2(CBUF_W_CREDITS + 2);
  localparam logic [DESC_PTR_W-1:0] LATER_MAX = '1;
  localparam logic [3:0] AW_LIMIT = 4'(CBUF_AW_CREDITS);
  localparam logic [4:0] W_LIMIT = 5'(CBUF_W_CREDITS);
  localparam logic [3:0] AR_LIMIT = 4'(CBUF_AR_CREDITS);

  // ==========================================================================
  // Ingress FIFOs
  // ==========================================================================
  logic          aw_valid;
  fwd_ax_t       aw_head;
  logic          aw_pop;
  logic          w_valid;
  fwd_w_t        w_head;
  logic          w_pop;
  logic          ar_valid;
  logic          ar_pop;
  logic          write_aw_pop;
  logic          write_w_pop;
  logic          read_ar_pop;
  logic          flush_r;
  logic    [3:0] aw_count;
  logic    [4:0] w_count;
  logic    [3:0] ar_count;
  logic          flush_ar;
  logic          read_credit;
  logic          ni_aw_pop;
  logic          ni_w_pop;
  logic          ni_w_own;
  logic          ni_ar_pop;
  fwd_ax_t       ar_head;

  hwd_cbuf_fifo #(
      .WIDTH($bits(fwd_ax_t)),
      .DEPTH(CBUF_AW_CREDITS)
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_aw_valid),
      .i_data (i_aw),
      .i_pop  (aw_pop),
      .o_valid(aw_valid),
      .o_data (aw_head),
      .o_count(aw_count)
  );

  hwd_cbuf_fifo #(
      .WIDTH($bits(fwd_w_t)),
      .DEPTH(CBUF_W_CREDITS)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_w_valid),
      .i_data (i_w),
      .i_pop  (w_pop),
      .o_valid(w_valid),
      .o_data (w_head),
      .o_count(w_count)
  );

  // Read ordering
  // Each queued read counts down the write beats that arrived before it and
  // then counts the buffered bursts stored after it, which its overlap
  // check skips. Both counts stop at their ends, so a read that waits
  // behind a stalled AR stays ripe however many beats follow it.
  logic [  AR_SLOTS-1:0] ar_in_hot_r;
  logic [  AR_SLOTS-1:0] ar_out_hot_r;
  logic [    OWED_W-1:0] owed_r       [AR_SLOTS];
  logic [DESC_PTR_W-1:0] later_r      [AR_SLOTS];
  logic [    OWED_W-1:0] owed_in;
  logic                  later_store;
  logic [    OWED_W-1:0] ar_owed;
  logic [DESC_PTR_W-1:0] ar_later;
  logic                  ar_ripe;

  assign owed_in     = w_count + OWED_W'(i_w_valid) - OWED_W'(w_pop);
  assign later_store = write_w_pop && w_head.w.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_in_hot_r  <= AR_SLOTS'(1'b1);
      ar_out_hot_r <= AR_SLOTS'(1'b1);
      for (int e = 0; e < AR_SLOTS; e++) begin
        owed_r[e]  <= '0;
        later_r[e] <= '0;
      end
    end else begin
      if (i_ar_valid) ar_in_hot_r <= {ar_in_hot_r[AR_SLOTS-2:0], ar_in_hot_r[AR_SLOTS-1]};
      if (ar_pop) ar_out_hot_r <= {ar_out_hot_r[AR_SLOTS-2:0], ar_out_hot_r[AR_SLOTS-1]};
      for (int e = 0; e < AR_SLOTS; e++) begin
        if (i_ar_valid && ar_in_hot_r[e]) begin
          owed_r[e]  <= owed_in;
          later_r[e] <= '0;
        end else if (owed_r[e] != '0) begin
          owed_r[e] <= owed_r[e] - OWED_W'(w_pop);
        end else if (later_store && later_r[e] != LATER_MAX) begin
          later_r[e] <= later_r[e] + 1'b1;
        end
      end
    end
  end

  hwd_cbuf_fifo #(
      .WIDTH($bits(fwd_ax_t)),
      .DEPTH(CBUF_AR_CREDITS)
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ar_valid),
      .i_data (i_ar),
      .i_pop  (ar_pop),
      .o_valid(ar_valid),
      .o_data (ar_head),
      .o_count(ar_count)
  );

  always_comb begin
    ar_owed  = '0;
    ar_later = '0;
    for (int e = 0; e < AR_SLOTS; e++) begin
      if (ar_out_hot_r[e]) begin
        ar_owed |= owed_r[e];
        ar_later |= later_r[e];
      end
    end
  end

  assign ar_ripe = ar_valid && (ar_owed == '0);

  // ==========================================================================
  // Discard flush
  // ==========================================================================
  // Transfers of the discarded epoch still queued are dropped one a cycle,
  // each returning its credit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flush_r <= 1'b0;
    else if (i_discard) flush_r <= 1'b1;
    else if (!aw_valid && !w_valid && !ar_valid) flush_r <= 1'b0;
  end

  assign flush_ar = flush_r && ar_valid && !read_credit;
  assign aw_pop = write_aw_pop || ni_aw_pop || (flush_r && aw_valid);
  assign w_pop = write_w_pop || ni_w_pop || (flush_r && w_valid);
  assign ar_pop = read_ar_pop || ni_ar_pop || flush_ar;

  assign o_aw_credit = aw_pop;
  assign o_w_credit = w_pop;
  assign o_ar_credit = read_credit || ni_ar_pop || flush_ar;

  // ==========================================================================
  // Beat ring
  // ==========================================================================
  logic              ring_wen;
  logic [BEAT_W-1:0] ring_waddr;
  logic [RING_W-1:0] ring_wdata;
  logic [RING_W-1:0] ring_rdata;
  logic              merge_req;
  logic [BEAT_W-1:0] merge_raddr;
  logic              release_req;
  logic [BEAT_W-1:0] release_raddr;
  logic              release_gnt;

  // The merge engine has the read port first because reads wait on it.
  assign release_gnt = release_req && !merge_req;

  // The read address fans out to every macro of the ring, so it is taken
  // from a register. Ring data arrive two cycles after the request.
  logic              ring_ren_r;
  logic [BEAT_W-1:0] ring_raddr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ring_ren_r <= 1'b0;
    else ring_ren_r <= merge_req || release_gnt;
  end

  always_ff @(posedge i_clk) begin
    if (merge_req) ring_raddr_r <= merge_raddr;
    else if (release_gnt) ring_raddr_r <= release_raddr;
  end

  hwd_ram_1r1w #(
      .DEPTH(BEATS),
      .WIDTH(RING_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_wen  (ring_wen),
      .i_waddr(ring_waddr),
      .i_wdata(ring_wdata),
      .i_ren  (ring_ren_r),
      .i_raddr(ring_raddr_r),
      .o_rdata(ring_rdata)
  );

  // ==========================================================================
  // Descriptors and write ingress
  // ==========================================================================
  desc_code_t                  desc               [BURSTS];
  logic       [    BURSTS-1:0] desc_stored;
  logic       [    BURSTS-1:0] desc_head_mask;
  logic       [    BURSTS-1:0] pinned;
  logic                        free_block;
  logic                        cand_valid;
  logic       [   BURST_W-1:0] cand_desc;
  logic       [    BURSTS-1:0] cand_hot;
  logic                        cand_take;
  logic                        ack_valid;
  logic       [   BURST_W-1:0] ack_desc;
  logic                        commit_err;
  logic                        write_release_idle;
  logic       [DESC_PTR_W-1:0] desc_head_ptr;
  logic       [DESC_PTR_W-1:0] desc_fill_ptr;
  logic                        write_b_valid;
  axi_b_t                      write_b;
  logic                        ni_b_hold;
  logic                        write_ce;
  logic                        write_ue;

  hwd_cbuf_write #(
      .BURSTS(BURSTS),
      .BEATS (BEATS)
  ) u_write (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_aw_valid    (aw_valid && !flush_r && !aw_head.ni),
      .i_aw          (aw_head),
      .o_aw_pop      (write_aw_pop),
      .i_w_valid     (w_valid && !flush_r && !ni_w_own),
      .i_w           (w_head),
      .o_w_pop       (write_w_pop),
      .i_commit      (i_commit),
      .i_discard     (i_discard),
      .i_failstop    (i_failstop),
      .i_hw_bursts   (i_hw_bursts),
      .i_hw_beats    (i_hw_beats),
      .o_hw_close    (o_hw_close),
      .o_aw_hold     (o_aw_hold),
      .o_ring_wen    (ring_wen),
      .o_ring_waddr  (ring_waddr),
      .o_ring_wdata  (ring_wdata),
      .o_b_valid     (write_b_valid),
      .o_b           (write_b),
      .i_b_ready     (i_b_ready),
      .i_b_hold      (ni_b_hold),
      .o_cand_valid  (cand_valid),
      .o_cand_desc   (cand_desc),
      .o_cand_hot    (cand_hot),
      .i_cand_take   (cand_take),
      .i_ack_valid   (ack_valid),
      .i_ack_desc    (ack_desc),
      .i_pinned      (pinned),
      .i_free_block  (free_block),
      .o_desc        (desc),
      .o_desc_stored (desc_stored),
      .o_head_mask   (desc_head_mask),
      .o_head_ptr    (desc_head_ptr),
      .o_fill_ptr    (desc_fill_ptr),
      .o_empty       (o_empty),
      .o_release_idle(write_release_idle),
      .o_commit_err  (commit_err),
      .o_ce          (write_ce),
      .o_ue          (write_ue)
  );

  // ==========================================================================
  // Release engine
  // ==========================================================================
  logic    release_werr;
  logic    release_port;
  logic    release_ce;
  logic    release_ue;
  logic    release_idle;
  logic    release_aw_valid;
  axi_ax_t release_aw;
  logic    release_w_valid;
  axi_w_t  release_w;
  logic    ni_port_own;

  hwd_cbuf_release #(
      .BURSTS(BURSTS),
      .BEATS (BEATS)
  ) u_release (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cand_valid(cand_valid),
      .i_cand_desc (cand_desc),
      .i_cand_hot  (cand_hot),
      .o_cand_take (cand_take),
      .i_desc      (desc),
      .o_ring_req  (release_req),
      .o_ring_raddr(release_raddr),
      .i_ring_gnt  (release_gnt),
      .i_ring_rdata(ring_rdata),
      .o_aw_valid  (release_aw_valid),
      .o_aw        (release_aw),
      .i_aw_ready  (i_sys.aw_ready),
      .o_w_valid   (release_w_valid),
      .o_w         (release_w),
      .i_w_ready   (i_sys.w_ready),
      .i_b_valid   (i_sys.b_valid && !ni_port_own),
      .i_b         (i_sys.b),
      .o_ack_valid (ack_valid),
      .o_ack_desc  (ack_desc),
      .i_admit     (i_admit),
      .i_failstop  (i_failstop),
      .i_block     (ni_port_own),
      .o_werr      (release_werr),
      .o_port_err  (release_port),
      .o_ce        (release_ce),
      .o_ue        (release_ue),
      .o_idle      (release_idle)
  );

  assign o_sys.b_ready  = 1'b1;
  assign o_release_idle = write_release_idle && release_idle;

  // ==========================================================================
  // Reads
  // ==========================================================================
  logic    read_ce;
  logic    read_ue;
  logic    read_port;
  logic    read_drained;
  logic    read_r_valid;
  axi_r_t  read_r;
  logic    ni_r_hold;
  logic    ni_slot_valid;
  logic    ni_read_sent;
  logic    [WIN_W-1:0] ni_read_win;
  axi_ax_t read_ar;

  hwd_cbuf_read #(
      .BURSTS(BURSTS),
      .BEATS (BEATS)
  ) u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ar_valid   (ar_ripe && !flush_r && !(ar_head.ni && ni_slot_valid)),
      .i_ar         (ar_head),
      .i_ar_later   (ar_later),
      .i_head_ptr   (desc_head_ptr),
      .i_fill_ptr   (desc_fill_ptr),
      .o_ar_pop     (read_ar_pop),
      .o_ar_credit  (read_credit),
      .i_desc       (desc),
      .i_desc_stored(desc_stored),
      .i_head_mask  (desc_head_mask),
      .o_pinned     (pinned),
      .o_free_block (free_block),
      .o_ring_req   (merge_req),
      .o_ring_raddr (merge_raddr),
      .i_ring_rdata (ring_rdata),
      .o_ar_valid   (o_sys.ar_valid),
      .o_ar         (read_ar),
      .i_ar_ready   (i_sys.ar_ready),
      .i_r_valid    (i_sys.r_valid),
      .i_r          (i_sys.r),
      .o_r_valid    (read_r_valid),
      .o_r          (read_r),
      .i_r_ready    (i_r_ready),
      .i_r_hold     (ni_r_hold),
      .o_ni_sent    (ni_read_sent),
      .o_ni_win     (ni_read_win),
      .i_discard    (i_discard),
      .i_drain      (i_drain),
      .i_admit      (i_admit),
      .i_failstop   (i_failstop),
      .o_drained    (read_drained),
      .o_ce         (read_ce),
      .o_ue         (read_ue),
      .o_port_err   (read_port)
  );

  assign o_sys.r_ready = 1'b1;

  // ==========================================================================
  // Non-idempotent path
  // ==========================================================================
  logic    ni_aw_valid;
  axi_ax_t ni_aw;
  logic    ni_w_valid;
  axi_w_t  ni_w;
  logic    ni_b_valid;
  axi_b_t  ni_b;
  logic    ni_r_valid;
  axi_r_t  ni_r;
  logic    ni_busy;
  logic    ni_ce;
  logic    ni_ue;
  logic    ni_port;
  logic    ni_replay;

  hwd_cbuf_ni u_ni (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_aw_valid  (aw_valid && !flush_r && aw_head.ni),
      .i_aw        (aw_head),
      .o_aw_pop    (ni_aw_pop),
      .i_w_valid   (w_valid && !flush_r),
      .i_w         (w_head),
      .o_w_pop     (ni_w_pop),
      .o_w_own     (ni_w_own),
      .i_ar_valid  (ar_ripe && !flush_r && ar_head.ni && ni_slot_valid && !read_credit),
      .i_ar        (ar_head),
      .o_ar_pop    (ni_ar_pop),
      .o_slot_valid(ni_slot_valid),
      .o_slot_wait (o_ni_wait),
      .i_commit    (i_commit),
      .i_discard   (i_discard),
      .i_drain     (i_drain),
      .i_port_idle (release_idle),
      .o_port_own  (ni_port_own),
      .o_aw_valid  (ni_aw_valid),
      .o_aw        (ni_aw),
      .i_aw_ready  (i_sys.aw_ready),
      .o_w_valid   (ni_w_valid),
      .o_w         (ni_w),
      .i_w_ready   (i_sys.w_ready),
      .i_b_valid   (i_sys.b_valid && ni_port_own),
      .i_b         (i_sys.b),
      .i_read_sent (ni_read_sent),
      .i_read_win  (ni_read_win),
      .i_r_valid   (i_sys.r_valid),
      .i_r         (i_sys.r),
      .o_b_valid   (ni_b_valid),
      .o_b         (ni_b),
      .i_b_ready   (i_b_ready),
      .i_b_free    (!write_b_valid),
      .o_b_hold    (ni_b_hold),
      .o_r_valid   (ni_r_valid),
      .o_r         (ni_r),
      .i_r_ready   (i_r_ready),
      .i_r_free    (!read_r_valid),
      .o_r_hold    (ni_r_hold),
      .i_admit     (i_admit),
      .i_failstop  (i_failstop),
      .o_busy      (ni_busy),
      .o_ce        (ni_ce),
      .o_ue        (ni_ue),
      .o_port_err  (ni_port),
      .o_replay    (ni_replay)
  );

  // Lock mode gives no exclusive support. Exclusive accesses leave as
  // normal ones after their parity checks, so the system answers OKAY to
  // the read and a buffered write is performed as the core was told.
  function automatic axi_ax_t normal_access(input axi_ax_t ax);
    axi_ax_t normal;
    normal      = ax;
    normal.lock = 1'b0;
    return normal;
  endfunction

  // Port and response muxes
  // The two sides never drive together: the path that does not own a
  // channel holds its valid low.
  assign o_sys.aw_valid = ni_port_own ? ni_aw_valid : release_aw_valid;
  assign o_sys.aw       = normal_access(ni_port_own ? ni_aw : release_aw);
  assign o_sys.w_valid  = ni_port_own ? ni_w_valid : release_w_valid;
  assign o_sys.w        = ni_port_own ? ni_w : release_w;
  assign o_sys.ar       = normal_access(read_ar);

  assign o_b_valid      = ni_b_valid || write_b_valid;
  assign o_b            = ni_b_valid ? ni_b : write_b;
  assign o_r_valid      = ni_r_valid || read_r_valid;
  assign o_r            = ni_r_valid ? ni_r : read_r;

  assign o_ni_busy      = ni_busy;
  assign o_drained      = read_drained && !ni_busy;

  // ==========================================================================
  // Fault sources
  // ==========================================================================
  logic ce_r;
  logic ue_r;
  logic port_r;
  logic werr_r;
  logic replay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_r <= 1'b0;
      ue_r <= 1'b0;
      port_r <= 1'b0;
      werr_r <= 1'b0;
      replay_r <= 1'b0;
    end else begin
      ce_r <= write_ce || release_ce || read_ce || ni_ce;
      ue_r <= write_ue || release_ue || read_ue || ni_ue || i_fwd_differ;
      port_r <= release_port || read_port || ni_port;
      werr_r <= release_werr;
      replay_r <= ni_replay;
    end
  end

  assign o_src_ce     = '{t: ~ce_r, f: 1'b0};
  assign o_src_ue     = '{t: ~ue_r, f: 1'b0};
  assign o_src_port   = '{t: ~port_r, f: 1'b0};
  assign o_src_werr   = '{t: ~werr_r, f: 1'b0};
  assign o_src_replay = '{t: ~replay_r, f: 1'b0};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_b_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ni_b_valid && write_b_valid));
  a_one_r_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ni_r_valid && read_r_valid));
  a_write_port_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ni_port_own |-> !release_aw_valid && !release_w_valid);
  a_commit_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_err);
  a_ingress_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_count <= AW_LIMIT && w_count <= W_LIMIT && ar_count <= AR_LIMIT);
  a_commit_discard_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit && i_discard));
  a_sys_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sys.aw_valid && !i_sys.aw_ready |=> o_sys.aw_valid && $stable(
      o_sys.aw
  ));
  a_sys_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sys.w_valid && !i_sys.w_ready |=> o_sys.w_valid && $stable(
      o_sys.w
  ));
  a_sys_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sys.ar_valid && !i_sys.ar_ready |=> o_sys.ar_valid && $stable(
      o_sys.ar
  ));
  a_sys_normal_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_sys.aw.lock && !o_sys.ar.lock);
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_b_valid && !i_b_ready && !i_discard |=> o_b_valid && $stable(
      o_b
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_r_valid && !i_r_ready && !i_discard |=> o_r_valid && $stable(
      o_r
  ));
  a_ar_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_in_hot_r == AR_SLOTS'(({ar_out_hot_r, ar_out_hot_r} << ar_count) >> AR_SLOTS));
  a_ar_owed_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_valid |-> ar_owed <= w_count);
`endif

endmodule
