// ============================================================================
// hwd_cbuf_write.sv  Burst descriptors, beat ring writes and early B
// ============================================================================

module hwd_cbuf_write
  import hwd_pkg::*;
  import hwd_cbuf_pkg::*;
#(
    parameter  int BURSTS     = CBUF_BURSTS,
    parameter  int BEATS      = CBUF_BEATS,
    localparam int BURST_W    = $clog2(BURSTS),
    localparam int BEAT_W     = $clog2(BEATS),
    localparam int DESC_PTR_W = BURST_W + 1,
    localparam int BEAT_PTR_W = BEAT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ingress FIFO heads
    input  logic    i_aw_valid,
    input  fwd_ax_t i_aw,
    output logic    o_aw_pop,
    input  logic    i_w_valid,
    input  fwd_w_t  i_w,
    output logic    o_w_pop,

    // Epoch control
    input logic i_commit,
    input logic i_discard,

    // High water
    input  logic [6:0] i_hw_bursts,
    input  logic [9:0] i_hw_beats,
    output logic       o_hw_close,
    output logic       o_aw_hold,

    // Beat ring write port
    output logic              o_ring_wen,
    output logic [BEAT_W-1:0] o_ring_waddr,
    output logic [RING_W-1:0] o_ring_wdata,

    // B toward the channel
    output logic   o_b_valid,
    output axi_b_t o_b,
    input  logic   i_b_ready,
    input  logic   i_b_hold,

    // Release candidate, oldest released burst not yet sent
    output logic               o_cand_valid,
    output logic [BURST_W-1:0] o_cand_desc,
    input  logic               i_cand_take,

    // System B for a released burst
    input logic               i_ack_valid,
    input logic [BURST_W-1:0] i_ack_desc,

    // Reads pin bursts they still have to copy
    input logic [BURSTS-1:0] i_pinned,
    input logic              i_free_block,

    // Descriptor table
    output axi_ax_t                  o_desc_ax    [BURSTS],
    output logic    [    BURSTS-1:0] o_desc_par,
    output logic    [    BEAT_W-1:0] o_desc_ring  [BURSTS],
    output offset_t                  o_desc_first [BURSTS],
    output offset_t                  o_desc_last  [BURSTS],
    output logic    [    BURSTS-1:0] o_desc_stored,
    output logic    [   BURST_W-1:0] o_head,
    output logic    [DESC_PTR_W-1:0] o_head_ptr,
    output logic    [DESC_PTR_W-1:0] o_fill_ptr,

    output logic o_empty,
    output logic o_release_idle,
    output logic o_commit_err
);

  // ==========================================================================
  // Pointers
  // ==========================================================================
  // Descriptors are used as a ring in arrival order:
  //   head <= send <= rel <= fill <= tail
  // head is the oldest burst not freed, send the next to release, rel the
  // first unreleased, fill the burst taking W beats.
  logic    [DESC_PTR_W-1:0] head_r;
  logic    [DESC_PTR_W-1:0] send_r;
  logic    [DESC_PTR_W-1:0] rel_r;
  logic    [DESC_PTR_W-1:0] fill_r;
  logic    [DESC_PTR_W-1:0] tail_r;
  logic    [DESC_PTR_W-1:0] bptr_r;
  logic    [BEAT_PTR_W-1:0] beat_head_r;
  logic    [BEAT_PTR_W-1:0] beat_tail_r;
  logic    [BEAT_PTR_W-1:0] beat_fill_r;
  logic    [BEAT_PTR_W-1:0] beat_rel_r;

  axi_ax_t                  desc_ax_r   [BURSTS];
  logic    [    BURSTS-1:0] desc_par_r;
  logic    [    BEAT_W-1:0] desc_ring_r [BURSTS];
  offset_t                  desc_first_r[BURSTS];
  offset_t                  desc_last_r [BURSTS];
  logic    [    BURSTS-1:0] stored_r;
  logic    [    BURSTS-1:0] acked_r;


  localparam logic [DESC_PTR_W-1:0] ALL_BURSTS = DESC_PTR_W'(BURSTS);
  localparam logic [BEAT_PTR_W-1:0] ALL_BEATS = BEAT_PTR_W'(BEATS);

  logic [DESC_PTR_W-1:0] bursts_used;
  logic [BEAT_PTR_W-1:0] beats_used;
  logic [BEAT_PTR_W-1:0] aw_beats;

  assign bursts_used = tail_r - head_r;
  assign beats_used  = beat_tail_r - beat_head_r;
  assign aw_beats    = BEAT_PTR_W'(i_aw.ax.len) + 1'b1;

  // ==========================================================================
  // Write address
  // ==========================================================================
  // The high-water marks leave room for every accepted write, so an address
  // at the FIFO head normally finds its descriptor at once.
  logic aw_room;
  logic alloc;

  assign aw_room = (bursts_used < ALL_BURSTS) && (beats_used + aw_beats <= ALL_BEATS);
  assign alloc = i_aw_valid && aw_room && !i_discard;
  assign o_aw_pop = alloc;


  // ==========================================================================
  // Write beats
  // ==========================================================================
  // Beats of consecutive bursts take consecutive ring places, so the ring
  // address is a running pointer and the burst ends on the W last flag.
  logic beat_take;

  assign beat_take = i_w_valid && (fill_r != tail_r) && !i_discard;
  assign o_w_pop = beat_take;

  assign o_ring_wen = beat_take;
  assign o_ring_waddr = beat_fill_r[BEAT_W-1:0];
  assign o_ring_wdata = {i_w.check, i_w.w.strb, i_w.w.data};

  // ==========================================================================
  // Early B
  // ==========================================================================
  // B leaves in arrival order over all IDs, which keeps AXI per-ID order
  // without a per-ID search. An unbuffered write holds every younger B until
  // its own B has been given.
  logic   b_valid_r;
  axi_b_t b_r;
  logic   b_load;

  assign b_load = (bptr_r != fill_r) && (!b_valid_r || i_b_ready) && !i_discard && !i_b_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_r       <= '0;
    end else if (i_discard) begin
      b_valid_r <= 1'b0;
    end else if (b_load) begin
      b_valid_r <= 1'b1;
      b_r       <= '{id: desc_ax_r[bptr_r[BURST_W-1:0]].id, resp: AXI_RESP_OKAY};
    end else if (i_b_ready) begin
      b_valid_r <= 1'b0;
    end
  end

  assign o_b_valid = b_valid_r;
  assign o_b = b_r;

  // ==========================================================================
  // Free in order
  // ==========================================================================
  logic free;
  logic [BEAT_PTR_W-1:0] head_beats;

  assign head_beats = BEAT_PTR_W'(desc_ax_r[head_r[BURST_W-1:0]].len) + 1'b1;
  assign free = (head_r != send_r) && acked_r[head_r[BURST_W-1:0]] && !i_pinned[head_r[BURST_W-1:0]]
              && !i_free_block;

  // ==========================================================================
  // Pointer updates
  // ==========================================================================
  logic [BURSTS-1:0] discard_mask;

  always_comb begin
    for (int d = 0; d < BURSTS; d++) begin
      discard_mask[d] = {1'b0, BURST_W'(unsigned'(d)) - rel_r[BURST_W-1:0]} < (tail_r - rel_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      send_r      <= '0;
      rel_r       <= '0;
      fill_r      <= '0;
      tail_r      <= '0;
      bptr_r      <= '0;
      beat_head_r <= '0;
      beat_tail_r <= '0;
      beat_fill_r <= '0;
      beat_rel_r  <= '0;
      stored_r    <= '0;
      acked_r     <= '0;
    end else begin
      if (alloc) begin
        tail_r      <= tail_r + 1'b1;
        beat_tail_r <= beat_tail_r + aw_beats;
      end
      if (beat_take) begin
        beat_fill_r <= beat_fill_r + 1'b1;
        if (i_w.w.last) begin
          fill_r <= fill_r + 1'b1;
          stored_r[fill_r[BURST_W-1:0]] <= 1'b1;
        end
      end
      if (b_load) bptr_r <= bptr_r + 1'b1;
      if (i_cand_take) send_r <= send_r + 1'b1;
      if (i_ack_valid) acked_r[i_ack_desc] <= 1'b1;
      if (free) begin
        head_r <= head_r + 1'b1;
        beat_head_r <= beat_head_r + head_beats;
        stored_r[head_r[BURST_W-1:0]] <= 1'b0;
        acked_r[head_r[BURST_W-1:0]] <= 1'b0;
      end

      // The open epoch is the young end of the ring.
      if (i_commit) begin
        rel_r      <= tail_r;
        beat_rel_r <= beat_tail_r;
      end else if (i_discard) begin
        tail_r      <= rel_r;
        fill_r      <= rel_r;
        bptr_r      <= rel_r;
        beat_tail_r <= beat_rel_r;
        beat_fill_r <= beat_rel_r;
        stored_r    <= stored_r & ~discard_mask;
      end
    end
  end

  // Descriptor payload is not reset
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      desc_ax_r[tail_r[BURST_W-1:0]] <= i_aw.ax;
      desc_par_r[tail_r[BURST_W-1:0]] <= i_aw.par;
      desc_ring_r[tail_r[BURST_W-1:0]] <= beat_tail_r[BEAT_W-1:0];
      desc_first_r[tail_r[BURST_W-1:0]] <= burst_first(
          '{
              start: i_aw.ax.addr[PAGE_W-1:0],
              len: i_aw.ax.len,
              size: i_aw.ax.size,
              burst: i_aw.ax.burst
          }
      );
      desc_last_r[tail_r[BURST_W-1:0]] <= burst_last(
          '{
              start: i_aw.ax.addr[PAGE_W-1:0],
              len: i_aw.ax.len,
              size: i_aw.ax.size,
              burst: i_aw.ax.burst
          }
      );
    end
  end

  // ==========================================================================
  // High water
  // ==========================================================================
  logic hw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hw_r <= 1'b0;
    else hw_r <= (32'(bursts_used) >= 32'(i_hw_bursts)) || (32'(beats_used) >= 32'(i_hw_beats));
  end

  assign o_hw_close     = hw_r;
  assign o_aw_hold      = hw_r;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_cand_valid   = (send_r != rel_r) && stored_r[send_r[BURST_W-1:0]];
  assign o_cand_desc    = send_r[BURST_W-1:0];
  assign o_desc_ax      = desc_ax_r;
  assign o_desc_par     = desc_par_r;
  assign o_desc_ring    = desc_ring_r;
  assign o_desc_first   = desc_first_r;
  assign o_desc_last    = desc_last_r;
  assign o_desc_stored  = stored_r;
  assign o_head         = head_r[BURST_W-1:0];
  assign o_head_ptr     = head_r;
  assign o_fill_ptr     = fill_r;
  assign o_empty        = (head_r == tail_r);
  assign o_release_idle = (head_r == rel_r);

  // A commit must find every burst of the epoch complete.
  assign o_commit_err   = i_commit && ((fill_r != tail_r) || i_aw_valid);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_buffered_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_valid |-> !i_aw.ni);
  a_ptr_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (send_r - head_r) <= (rel_r - head_r) && (rel_r - head_r) <= (fill_r - head_r)
    && (fill_r - head_r) <= (tail_r - head_r) && (tail_r - head_r) <= ALL_BURSTS);
  a_beats_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beats_used <= ALL_BEATS);
  a_no_release_before_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cand_take |-> o_cand_valid);
  a_free_only_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free |-> acked_r[head_r[BURST_W-1:0]] && !i_pinned[head_r[BURST_W-1:0]]);
  a_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_valid |-> !acked_r[i_ack_desc]);
  a_commit_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_commit_err);
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_b_valid && !i_b_ready && !i_discard |=> o_b_valid && $stable(
      o_b
  ));
  a_last_on_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_take && i_w.w.last |->
      (beat_fill_r[BEAT_W-1:0] - desc_ring_r[fill_r[BURST_W-1:0]])
        == BEAT_W'(desc_ax_r[fill_r[BURST_W-1:0]].len));
`endif

endmodule
