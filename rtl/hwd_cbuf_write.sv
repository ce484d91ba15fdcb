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
    input logic i_failstop,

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
    output logic [ BURSTS-1:0] o_cand_hot,
    input  logic               i_cand_take,

    // System B for a released burst
    input logic               i_ack_valid,
    input logic [BURST_W-1:0] i_ack_desc,

    // Reads pin bursts they still have to copy
    input logic [BURSTS-1:0] i_pinned,
    input logic              i_free_block,

    // Descriptor table
    output desc_code_t                  o_desc       [BURSTS],
    output logic       [    BURSTS-1:0] o_desc_stored,
    output logic       [    BURSTS-1:0] o_head_mask,
    output logic       [DESC_PTR_W-1:0] o_head_ptr,
    output logic       [DESC_PTR_W-1:0] o_fill_ptr,

    output logic o_empty,
    output logic o_release_idle,
    output logic o_commit_err,
    output logic o_ce,
    output logic o_ue
);

  // ==========================================================================
  // Pointers
  // ==========================================================================
  // Descriptors are used as a ring in arrival order:
  //   head <= send <= rel <= fill <= tail
  // head is the oldest burst not freed, send the next to release, rel the
  // first unreleased, fill the burst taking W beats. The head mask marks the
  // slots at or past the head and follows every free, so the merge finds its
  // oldest burst without decoding the pointer.
  logic       [DESC_PTR_W-1:0] head_r;
  logic       [    BURSTS-1:0] head_mask_r;
  logic       [DESC_PTR_W-1:0] send_r;
  logic       [    BURSTS-1:0] send_hot_r;
  logic       [DESC_PTR_W-1:0] rel_r;
  logic       [DESC_PTR_W-1:0] fill_r;
  logic       [DESC_PTR_W-1:0] tail_r;
  logic       [DESC_PTR_W-1:0] bptr_r;
  logic       [BEAT_PTR_W-1:0] beat_head_r;
  logic       [BEAT_PTR_W-1:0] beat_tail_r;
  logic       [BEAT_PTR_W-1:0] beat_fill_r;
  logic       [BEAT_PTR_W-1:0] beat_rel_r;

  desc_code_t                  desc_r      [BURSTS];
  logic       [    BURSTS-1:0] stored_r;
  logic       [    BURSTS-1:0] acked_r;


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
  // Descriptor coding
  // ==========================================================================
  // Core 1's AW parity is stored in the attribute word and checked again in
  // the AW output register of the release.
  geom_t       alloc_geom;
  desc_range_t alloc_range;
  desc_attr_t  alloc_attr;
  desc_code_t  alloc_code;

  assign alloc_geom = '{
          start: i_aw.ax.addr[PAGE_W-1:0],
          len: i_aw.ax.len,
          size: i_aw.ax.size,
          burst: i_aw.ax.burst
      };

  always_comb begin
    alloc_range.page            = i_aw.ax.addr[AXI_ADDR_W-1:PAGE_W];
    alloc_range.offset          = i_aw.ax.addr[PAGE_W-1:0];
    alloc_range.first           = burst_first(alloc_geom);
    alloc_range.last            = burst_last(alloc_geom);
    alloc_attr.pad              = '0;
    alloc_attr.par              = i_aw.par;
    alloc_attr.ring             = '0;
    alloc_attr.ring[BEAT_W-1:0] = beat_tail_r[BEAT_W-1:0];
    alloc_attr.id               = i_aw.ax.id;
    alloc_attr.len              = i_aw.ax.len;
    alloc_attr.size             = i_aw.ax.size;
    alloc_attr.burst            = i_aw.ax.burst;
    alloc_attr.lock             = i_aw.ax.lock;
    alloc_attr.cache            = i_aw.ax.cache;
    alloc_attr.prot             = i_aw.ax.prot;
    alloc_attr.qos              = i_aw.ax.qos;
  end

  assign alloc_code.poison = 1'b0;
  assign alloc_code.range  = alloc_range;
  assign alloc_code.attr   = alloc_attr;

  hwd_secded_enc #(
      .ADDR_W(1)
  ) u_range_enc (
      .i_data (alloc_range),
      .i_addr (1'b0),
      .o_check(alloc_code.range_check)
  );

  hwd_secded_enc #(
      .ADDR_W(1)
  ) u_attr_enc (
      .i_data (alloc_attr),
      .i_addr (1'b0),
      .o_check(alloc_code.attr_check)
  );

  // ==========================================================================
  // Code check against core 1
  // ==========================================================================
  // Every check column has odd weight, so the check bits of both words have
  // the parity of the encoded bits. With core 1's parity among them, that is
  // the parity of the derived fields unless the encoder saw an AW other than
  // core 1's. The test runs in the cycle after the descriptor is taken,
  // before its last beat can be stored.
  logic                     check_valid_r;
  logic [      BURST_W-1:0] check_desc_r;
  logic [2*ECC_CHECK_W-1:0] check_bits_r;
  logic                     check_derived_r;
  logic                     check_fail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_valid_r <= 1'b0;
    else check_valid_r <= alloc;
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      check_desc_r    <= tail_r[BURST_W-1:0];
      check_bits_r    <= {alloc_code.range_check, alloc_code.attr_check};
      check_derived_r <= ^{alloc_range.first, alloc_range.last, alloc_attr.ring};
    end
  end

  assign check_fail = check_valid_r && ((^check_bits_r) != check_derived_r);

  // Descriptor at the B pointer, both words, and the attribute word of the
  // head, of which the free takes the length
  /* verilator lint_off UNUSEDSIGNAL */
  desc_code_t               b_code;
  desc_range_t              b_range;
  desc_attr_t               b_attr;
  axi_ax_t                  b_ax;
  logic                     b_single;
  logic                     b_double;
  desc_code_t               head_code;
  desc_attr_t               head_fixed;
  desc_attr_t               head_attr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     head_single;
  logic                     head_double;

  // The B pointer also runs as a one-hot copy, which selects its descriptor
  // through one AND-OR level ahead of the decoder.
  logic        [BURSTS-1:0] bptr_hot_r;

  always_comb begin
    b_code = '0;
    for (int d = 0; d < BURSTS; d++) begin
      if (bptr_hot_r[d]) b_code |= desc_r[d];
    end
  end

  // The head mask gives the head slot as one hot bit at its lower edge.
  logic [BURSTS-1:0] head_hot;

  assign head_hot = head_mask_r & ~(head_mask_r << 1);

  always_comb begin
    head_code = '0;
    for (int d = 0; d < BURSTS; d++) begin
      if (head_hot[d]) head_code |= desc_r[d];
    end
  end

  hwd_cbuf_desc_dec u_b_dec (
      .i_code  (b_code),
      .o_range (b_range),
      .o_attr  (b_attr),
      .o_single(b_single),
      .o_double(b_double)
  );

  assign b_ax = desc_ax(b_range, b_attr);

  hwd_secded_dec #(
      .ADDR_W(1)
  ) u_head_dec (
      .i_data  (head_code.attr),
      .i_check (head_code.attr_check),
      .i_addr  (1'b0),
      .o_data  (head_fixed),
      .o_single(head_single),
      .o_double(head_double)
  );

  // Poisoned words are used as stored
  assign head_attr = head_code.poison ? head_code.attr : head_fixed;

  // ==========================================================================
  // Early B
  // ==========================================================================
  // B leaves in arrival order over all IDs, which keeps AXI per-ID order
  // without a per-ID search. An unbuffered write holds every younger B until
  // its own B has been given.
  logic   b_valid_r;
  axi_b_t b_r;
  logic   b_next;
  logic   b_bad;
  logic   b_wait_done;
  logic   b_free;
  logic   b_load;

  assign b_next = (bptr_r != fill_r) && !i_discard;
  assign b_bad  = b_double;
  assign b_free = b_next && (!b_valid_r || i_b_ready) && !i_b_hold;
  assign b_load = b_free && (!b_bad || b_wait_done);

  // Failed descriptor wait
  // A descriptor that failed its check or decodes as uncorrectable gets no
  // early B. Its B waits B_WAIT_CYCLES from CBUF_UE, long enough for a
  // fail-stop to stop the block and for a recovery to discard the epoch.
  // Only a log, interrupt or NMI reaction lets it go, as SLVERR under the
  // stored ID, so that the core is not left waiting at the next close.
  localparam int B_WAIT_CYCLES = 32;
  localparam int B_WAIT_W = $clog2(B_WAIT_CYCLES + 1);
  localparam logic [B_WAIT_W-1:0] B_WAIT_LAST = B_WAIT_W'(B_WAIT_CYCLES);

  logic [B_WAIT_W-1:0] b_wait_r;
  logic [B_WAIT_W-1:0] b_wait_good;
  logic [B_WAIT_W-1:0] b_wait_bad;
  logic [B_WAIT_W-1:0] b_wait_nxt;
  logic                b_wait_start;

  assign b_wait_start = b_next && b_bad && (b_wait_r == '0);
  assign b_wait_done  = (b_wait_r == B_WAIT_LAST) && !i_failstop;

  // Both outcomes are formed before the decode settles, so the late
  // uncorrectable flag only picks one of them.
  always_comb begin
    b_wait_good = b_wait_r;
    if (i_discard || b_free) b_wait_good = '0;

    b_wait_bad = b_wait_r;
    if (i_discard || (b_free && b_wait_done)) b_wait_bad = '0;
    else if (b_next && (b_wait_r != B_WAIT_LAST)) b_wait_bad = b_wait_r + 1'b1;

    b_wait_nxt = b_bad ? b_wait_bad : b_wait_good;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_wait_r <= '0;
    else b_wait_r <= b_wait_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_r       <= '0;
    end else begin
      if (i_discard) b_valid_r <= 1'b0;
      else if (b_load) b_valid_r <= 1'b1;
      else if (i_b_ready) b_valid_r <= 1'b0;

      // The B register is loaded whenever it is free, so the late
      // uncorrectable flag selects the response but does not gate the load.
      if (b_free && b_bad) b_r <= '{id: b_code.attr.id, resp: AXI_RESP_SLVERR};
      else if (b_free) b_r <= '{id: b_ax.id, resp: AXI_RESP_OKAY};
    end
  end

  assign o_b_valid = b_valid_r;
  assign o_b = b_r;

  // ==========================================================================
  // Free in order
  // ==========================================================================
  logic free;
  logic [BEAT_PTR_W-1:0] head_beats;

  assign head_beats = BEAT_PTR_W'(head_attr.len) + 1'b1;
  assign free = (head_r != send_r) && ((acked_r & ~i_pinned & head_hot) != '0) && !i_free_block;

  // ==========================================================================
  // Pointer updates
  // ==========================================================================
  logic [BURSTS-1:0] discard_mask;
  logic [BURSTS-1:0] stored_nxt;

  always_comb begin
    for (int d = 0; d < BURSTS; d++) begin
      discard_mask[d] = {1'b0, BURST_W'(unsigned'(d)) - rel_r[BURST_W-1:0]} < (tail_r - rel_r);
    end
  end

  // Stored flags
  // A free can fall in the cycle of a discard. Both clears are applied, so
  // the freed slot does not come back as stored before its next burst has
  // been checked.
  always_comb begin
    stored_nxt = stored_r;
    if (beat_take && i_w.w.last) stored_nxt[fill_r[BURST_W-1:0]] = 1'b1;
    if (free) stored_nxt[head_r[BURST_W-1:0]] = 1'b0;
    if (i_discard && !i_commit) stored_nxt = stored_nxt & ~discard_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      head_mask_r <= '1;
      send_r      <= '0;
      send_hot_r  <= BURSTS'(1'b1);
      rel_r       <= '0;
      fill_r      <= '0;
      tail_r      <= '0;
      bptr_r      <= '0;
      bptr_hot_r  <= BURSTS'(1'b1);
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
      stored_r <= stored_nxt;
      if (beat_take) begin
        beat_fill_r <= beat_fill_r + 1'b1;
        if (i_w.w.last) fill_r <= fill_r + 1'b1;
      end
      if (b_load) begin
        bptr_r     <= bptr_r + 1'b1;
        bptr_hot_r <= {bptr_hot_r[BURSTS-2:0], bptr_hot_r[BURSTS-1]};
      end
      if (i_cand_take) begin
        send_r     <= send_r + 1'b1;
        send_hot_r <= {send_hot_r[BURSTS-2:0], send_hot_r[BURSTS-1]};
      end
      if (i_ack_valid) acked_r[i_ack_desc] <= 1'b1;
      if (free) begin
        head_r <= head_r + 1'b1;
        if (&head_r[BURST_W-1:0]) head_mask_r <= '1;
        else head_mask_r[head_r[BURST_W-1:0]] <= 1'b0;
        beat_head_r <= beat_head_r + head_beats;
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
        bptr_hot_r  <= BURSTS'(1'b1) << rel_r[BURST_W-1:0];
        beat_tail_r <= beat_rel_r;
        beat_fill_r <= beat_rel_r;
      end
    end
  end

  // Descriptor payload is not reset
  always_ff @(posedge i_clk) begin
    if (check_fail) desc_r[check_desc_r].poison <= 1'b1;
    if (alloc) desc_r[tail_r[BURST_W-1:0]] <= alloc_code;
  end

  // ==========================================================================
  // High water
  // ==========================================================================
  // A mark of 0 acts as a mark of 1, so a burst always enters the empty
  // buffer and a close then frees it.
  logic hw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hw_r <= 1'b0;
    else
      hw_r <= (bursts_used != '0)
            && ((32'(bursts_used) >= 32'(i_hw_bursts)) || (32'(beats_used) >= 32'(i_hw_beats)));
  end

  assign o_hw_close = hw_r;
  assign o_aw_hold = hw_r;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_cand_valid = (send_r != rel_r) && stored_r[send_r[BURST_W-1:0]];
  assign o_cand_desc = send_r[BURST_W-1:0];
  assign o_cand_hot = send_hot_r;
  assign o_desc = desc_r;
  assign o_desc_stored = stored_r;
  assign o_head_mask = head_mask_r;
  assign o_head_ptr = head_r;
  assign o_fill_ptr = fill_r;
  assign o_empty = (head_r == tail_r);
  assign o_release_idle = (head_r == rel_r);

  // A commit must find every burst of the epoch complete.
  assign o_commit_err = i_commit && ((fill_r != tail_r) || i_aw_valid);

  assign o_ce = (b_load && b_single && !b_bad) || (free && head_single && !head_code.poison);
  assign o_ue = b_wait_start || (free && (head_double || head_code.poison)) || check_fail;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_head_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_mask_r == ~((BURSTS'(1'b1) << head_r[BURST_W-1:0]) - BURSTS'(1'b1)));
  a_send_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_hot_r == (BURSTS'(1'b1) << send_r[BURST_W-1:0]));
  a_bptr_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bptr_hot_r == (BURSTS'(1'b1) << bptr_r[BURST_W-1:0]));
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
  a_checked_before_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_valid_r |-> !stored_r[check_desc_r]);
  a_checked_before_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_load |-> !(check_valid_r && check_desc_r == bptr_r[BURST_W-1:0]));
  a_no_okay_when_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_load && b_bad |-> b_wait_r == B_WAIT_LAST && !i_failstop);
  a_bad_b_slverr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_load && b_bad |=> o_b_valid && o_b.resp == AXI_RESP_SLVERR);
  a_last_on_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_take && i_w.w.last |->
      (beat_fill_r[BEAT_W-1:0] - desc_r[fill_r[BURST_W-1:0]].attr.ring[BEAT_W-1:0])
        == BEAT_W'(desc_r[fill_r[BURST_W-1:0]].attr.len));
`endif

endmodule
