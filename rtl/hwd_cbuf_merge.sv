// ============================================================================
// hwd_cbuf_merge.sv  Merge engine and held bytes of the read windows
// ============================================================================

module hwd_cbuf_merge
  import hwd_pkg::*;
  import hwd_cbuf_pkg::*;
#(
    parameter  int BURSTS  = CBUF_BURSTS,
    parameter  int BEATS   = CBUF_BEATS,
    localparam int BURST_W = $clog2(BURSTS),
    localparam int BEAT_W  = $clog2(BEATS),
    localparam int WINS    = CBUF_WINDOWS,
    localparam int WSLOTS  = 16,
    localparam int WADDR_W = WIN_W + SLOT_W,
    localparam int HELD_W  = AXI_DATA_W + ECC_CHECK_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Window taken by a new read
    input logic             i_alloc,
    input logic [WIN_W-1:0] i_alloc_win,

    // Overlap check result
    input logic                     i_check_valid,
    input logic    [     WIN_W-1:0] i_check_win,
    input logic    [    BURSTS-1:0] i_overlap,
    input logic    [PAGE_NUM_W-1:0] i_win_page   [WINS],
    input offset_t                  i_win_first  [WINS],
    input offset_t                  i_win_last   [WINS],

    // Descriptor table
    input desc_code_t              i_desc     [BURSTS],
    input logic       [BURSTS-1:0] i_head_mask,

    // Beat ring read port, granted whenever requested
    output logic              o_ring_req,
    output logic [BEAT_W-1:0] o_ring_raddr,
    input  logic [RING_W-1:0] i_ring_rdata,

    // Held bytes toward the return stage, which has the read port first
    input  logic                  i_out_ren,
    input  logic [   WADDR_W-1:0] i_out_addr,
    output logic [AXI_DATA_W-1:0] o_held_data,
    output logic                  o_held_single,
    output logic                  o_held_double,

    // Window state
    output logic [BURSTS-1:0]      o_pinned,
    output logic [  WINS-1:0]      o_win_merge,
    output logic [WSLOTS-1:0][7:0] o_mask     [WINS],

    input logic i_discard,
    input logic i_drain,

    output logic o_ce,
    output logic o_ue
);

  localparam logic [WIN_W:0] ALL_WINS = (WIN_W + 1)'(WINS);

  logic [  WINS-1:0]      win_merge_r;
  logic [WSLOTS-1:0][7:0] mask_r      [WINS];
  logic [BURSTS-1:0]      pin_r       [WINS];

  // ==========================================================================
  // Merge queue
  // ==========================================================================
  logic                   mq_valid;
  logic [ WIN_W-1:0]      mq_head;
  logic                   mq_pop;
  logic                   mq_push;
  logic [   WIN_W:0]      mq_count;

  assign mq_push = i_check_valid && (i_overlap != '0) && !i_discard;

  hwd_cbuf_fifo #(
      .WIDTH(WIN_W),
      .DEPTH(WINS)
  ) u_mq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_discard),
      .i_push (mq_push),
      .i_data (i_check_win),
      .i_pop  (mq_pop),
      .o_valid(mq_valid),
      .o_data (mq_head),
      .o_count(mq_count)
  );

  // ==========================================================================
  // Merge engine
  // ==========================================================================
  // Bursts are copied oldest first, so the youngest held bytes win. The
  // oldest pin is found, its descriptor fetched and then decoded, each in a
  // cycle of its own, to keep the 64-way search and the 64-way multiplexer
  // apart from the decoder.
  typedef enum logic [2:0] {
    M_IDLE,
    M_PICK,
    M_FETCH,
    M_SELECT,
    M_BEATS
  } merge_state_e;

  merge_state_e                  merge_state_r;
  logic         [     WIN_W-1:0] merge_win_r;
  logic         [   BURST_W-1:0] merge_desc_r;
  logic         [ AXI_LEN_W-1:0] merge_len_r;
  logic         [           2:0] merge_size_r;
  logic         [           1:0] merge_burst_r;
  logic         [    BEAT_W-1:0] merge_ring_r;
  offset_t                       merge_addr_r;
  logic         [ AXI_LEN_W-1:0] merge_beat_r;
  logic         [    BURSTS-1:0] merge_pins;
  logic         [   BURST_W-1:0] oldest_pin;
  logic         [    BURSTS-1:0] oldest_hot;
  logic         [   BURST_W-1:0] pick_desc_r;
  logic         [    BURSTS-1:0] pick_hot_r;
  desc_code_t                    pick_code_r;
  logic         [PAGE_NUM_W-1:0] win_page_r;
  offset_t                       win_first_r;
  offset_t                       win_last_r;
  logic                          merge_in_range;
  logic                          merge_issue;
  logic                          merge_step;
  logic                          held_busy;
  logic                          merge_done;

  // Pins of the window in merge
  // A one-hot copy of the window number selects the pins, because the
  // binary select fans out to every pin bit ahead of the oldest-pin search.
  logic         [      WINS-1:0] merge_win_hot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) merge_win_hot_r <= '0;
    else if (mq_pop) merge_win_hot_r <= WINS'(1'b1) << mq_head;
  end

  always_comb begin
    merge_pins = '0;
    for (int w = 0; w < WINS; w++) begin
      if (merge_win_hot_r[w]) merge_pins |= pin_r[w];
    end
  end

  // Oldest pinned burst, counted from the descriptor head
  // The lowest set bit is found through a prefix OR of log2(BURSTS) levels,
  // because a bit-serial search misses the clock at 64 descriptors.
  function automatic logic [BURSTS-1:0] lowest_hot(input logic [BURSTS-1:0] bits);
    logic [BURSTS-1:0] seen;
    seen = bits;
    for (int span = 1; span < BURSTS; span = span * 2) begin
      seen = seen | (seen << span);
    end
    return bits & ~(seen << 1);
  endfunction

  always_comb begin
    logic [BURSTS-1:0] ahead_pins;
    logic [BURSTS-1:0] ahead_hot;
    logic [BURSTS-1:0] wrapped_hot;
    ahead_pins  = merge_pins & i_head_mask;
    ahead_hot   = lowest_hot(ahead_pins);
    wrapped_hot = lowest_hot(merge_pins);
    oldest_hot  = (ahead_pins != '0) ? ahead_hot : wrapped_hot;
    oldest_pin  = '0;
    for (int d = 0; d < BURSTS; d++) begin
      if (oldest_hot[d]) oldest_pin |= BURST_W'(unsigned'(d));
    end
  end

  // Descriptor of the picked burst
  desc_code_t pick_code;

  always_comb begin
    pick_code = '0;
    for (int d = 0; d < BURSTS; d++) begin
      if (pick_hot_r[d]) pick_code |= i_desc[d];
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge_state_r == M_PICK) begin
      pick_desc_r <= oldest_pin;
      pick_hot_r  <= oldest_hot;
    end
    if (merge_state_r == M_FETCH) pick_code_r <= pick_code;
  end

  assign merge_in_range = (merge_addr_r[PAGE_W-1:3] >= win_first_r[PAGE_W-1:3])
                        && (merge_addr_r[PAGE_W-1:3] <= win_last_r[PAGE_W-1:3]);
  assign merge_step = (merge_state_r == M_BEATS) && !(merge_in_range && held_busy);
  assign merge_issue = merge_step && merge_in_range;
  assign mq_pop = (merge_state_r == M_IDLE) && mq_valid && !i_discard;

  // A burst pinned only for a syndrome in its range word is checked again
  // after correction. It is unpinned without a copy if it misses the read,
  // and so is a descriptor with an uncorrectable word.
  desc_range_t select_range;
  /* verilator lint_off UNUSEDSIGNAL */
  desc_attr_t  select_attr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        select_single;
  logic        select_double;
  logic        select_valid;
  logic        select_hit;
  logic        select_skip;

  hwd_cbuf_desc_dec u_select_dec (
      .i_code  (pick_code_r),
      .o_range (select_range),
      .o_attr  (select_attr),
      .o_single(select_single),
      .o_double(select_double)
  );

  // A pin released by a drain since the pick is not merged.
  assign select_valid = (merge_state_r == M_SELECT) && ((merge_pins & pick_hot_r) != '0);
  assign select_hit   = (select_range.page == win_page_r)
                      && (select_range.first <= win_last_r)
                      && (win_first_r <= select_range.last);
  assign select_skip = select_valid && (select_double || !select_hit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_discard) begin
      merge_state_r <= M_IDLE;
    end else begin
      case (merge_state_r)
        M_IDLE:   if (mq_pop) merge_state_r <= M_PICK;
        M_PICK: begin
          if (merge_pins != '0) merge_state_r <= M_FETCH;
          else if (merge_done) merge_state_r <= M_IDLE;
        end
        M_FETCH:  merge_state_r <= M_SELECT;
        M_SELECT: merge_state_r <= (select_valid && !select_skip) ? M_BEATS : M_PICK;
        M_BEATS:  if (merge_step && merge_beat_r == merge_len_r) merge_state_r <= M_PICK;
        default:  merge_state_r <= M_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (mq_pop) begin
      merge_win_r <= mq_head;
      win_page_r  <= i_win_page[mq_head];
      win_first_r <= i_win_first[mq_head];
      win_last_r  <= i_win_last[mq_head];
    end
    if (merge_state_r == M_SELECT) begin
      merge_desc_r  <= pick_desc_r;
      merge_len_r   <= select_attr.len;
      merge_size_r  <= select_attr.size;
      merge_burst_r <= select_attr.burst;
      merge_ring_r  <= select_attr.ring[BEAT_W-1:0];
      merge_addr_r  <= select_range.offset;
      merge_beat_r  <= '0;
    end else if (merge_step) begin
      merge_addr_r <= next_beat(
          '{start: merge_addr_r, len: merge_len_r, size: merge_size_r, burst: merge_burst_r}
      );
      merge_beat_r <= merge_beat_r + 1'b1;
    end
  end

  // The ring port is held for every cycle of a burst's beats, stalled or
  // not, so that the release grant does not wait on the held RAM stall. A
  // request with no issue behind it reads a beat that nothing takes.
  assign o_ring_req   = merge_state_r == M_BEATS;
  assign o_ring_raddr = merge_ring_r + BEAT_W'(merge_beat_r);

  // ==========================================================================
  // Merge write
  // ==========================================================================
  // The ring answers two cycles after the request and the held RAM one. The
  // held word is kept until the corrected ring beat has been registered, and
  // both meet in m3. The merged word is registered before the held RAM
  // write, so the RAM read misses the words of the four cycles before m3,
  // and those are taken from the bypass registers. The source of every byte
  // is chosen in m2 to keep the address compares off the write path.
  localparam int BYPASSES = 4;

  logic [ AXI_DATA_W-1:0] ring_data;
  logic [ AXI_STRB_W-1:0] ring_strb;
  logic [ECC_CHECK_W-1:0] ring_check;
  logic                   m1_valid_r;
  logic [    WADDR_W-1:0] m1_addr_r;
  logic                   m2_valid_r;
  logic [    WADDR_W-1:0] m2_addr_r;
  logic [ AXI_DATA_W-1:0] m2_held_r;
  logic                   m2_single_r;
  logic                   m2_double_r;
  logic                   m3_valid_r;
  logic [    WADDR_W-1:0] m3_addr_r;
  logic [ AXI_DATA_W-1:0] m3_held_r;
  logic                   m3_held_used_r;
  logic                   m3_single_r;
  logic                   m3_double_r;
  logic [            7:0] m3_mask_r;
  logic [ AXI_DATA_W-1:0] m3_ring_r;
  logic                   m3_ring_single_r;
  logic                   m3_ring_double_r;
  logic [ AXI_STRB_W-1:0] m3_take_ring_r;
  logic [ AXI_STRB_W-1:0] m3_take_held_r;
  logic [ AXI_STRB_W-1:0] m3_take_bypass_r [BYPASSES];
  logic                   bypass_valid_r   [BYPASSES];
  logic [    WADDR_W-1:0] bypass_addr_r    [BYPASSES];
  logic [ AXI_DATA_W-1:0] bypass_data_r    [BYPASSES];
  logic [ECC_CHECK_W-1:0] write_check_r;
  logic [    WADDR_W-1:0] merge_slot;
  logic [     HELD_W-1:0] held_rdata;
  logic [ AXI_DATA_W-1:0] held_fixed;
  logic                   held_single;
  logic                   held_double;

  assign merge_slot = {merge_win_r, merge_addr_r[SLOT_W+2:3]};
  assign merge_done = !m1_valid_r && !m2_valid_r && !m3_valid_r && !bypass_valid_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_valid_r <= 1'b0;
      m2_valid_r <= 1'b0;
      m3_valid_r <= 1'b0;
    end else begin
      m1_valid_r <= merge_issue && !i_discard;
      m2_valid_r <= m1_valid_r && !i_discard;
      m3_valid_r <= m2_valid_r && !i_discard;
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge_issue) m1_addr_r <= merge_slot;
    if (m1_valid_r) begin
      m2_addr_r   <= m1_addr_r;
      m2_held_r   <= held_fixed;
      m2_single_r <= held_single;
      m2_double_r <= held_double;
    end
  end

  hwd_secded_dec #(
      .ADDR_W(1)
  ) u_held_dec (
      .i_data  (held_rdata[AXI_DATA_W-1:0]),
      .i_check (held_rdata[HELD_W-1:AXI_DATA_W]),
      .i_addr  (1'b0),
      .o_data  (held_fixed),
      .o_single(held_single),
      .o_double(held_double)
  );

  // Ring beat decode
  logic [AXI_DATA_W-1:0] ring_fixed;
  logic                  ring_single;
  logic                  ring_double;

  assign {ring_check, ring_strb, ring_data} = i_ring_rdata;

  hwd_secded_dec #(
      .ADDR_W(AXI_STRB_W)
  ) u_ring_dec (
      .i_data  (ring_data),
      .i_check (ring_check),
      .i_addr  (ring_strb),
      .o_data  (ring_fixed),
      .o_single(ring_single),
      .o_double(ring_double)
  );

  // Byte sources
  // A beat that fails its check, strobes included, merges no byte. Lanes
  // never written in this window read as zero, so stale RAM content neither
  // reaches the merge nor raises a check error.
  logic [AXI_STRB_W-1:0] merge_strb;
  logic [  BYPASSES-1:0] bypass_hit;
  logic [AXI_STRB_W-1:0] mask_next;
  logic [AXI_STRB_W-1:0] take_held;
  logic [AXI_STRB_W-1:0] take_bypass[BYPASSES];

  assign merge_strb = ring_double ? '0 : ring_strb;

  always_comb begin
    logic [BYPASSES-1:0] younger;
    bypass_hit[0] = m3_valid_r && (m3_addr_r == m2_addr_r);
    for (int k = 1; k < BYPASSES; k++) begin
      bypass_hit[k] = bypass_valid_r[k-1] && (bypass_addr_r[k-1] == m2_addr_r);
    end
    if (bypass_hit[0]) mask_next = m3_mask_r | m3_take_ring_r;
    else mask_next = mask_r[m2_addr_r[WADDR_W-1:SLOT_W]][m2_addr_r[SLOT_W-1:0]];
    younger = '0;
    for (int k = 0; k < BYPASSES; k++) begin
      take_bypass[k] = (bypass_hit[k] && !younger[k]) ? ~merge_strb : '0;
      if (k + 1 < BYPASSES) younger[k+1] = younger[k] || bypass_hit[k];
    end
    take_held = (bypass_hit == '0) ? (mask_next & ~merge_strb) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (m2_valid_r) begin
      m3_addr_r        <= m2_addr_r;
      m3_held_r        <= m2_held_r;
      m3_held_used_r   <= (mask_next != '0) && (bypass_hit == '0);
      m3_single_r      <= m2_single_r;
      m3_double_r      <= m2_double_r;
      m3_mask_r        <= mask_next;
      m3_ring_r        <= ring_fixed;
      m3_ring_single_r <= ring_single;
      m3_ring_double_r <= ring_double;
      m3_take_ring_r   <= merge_strb;
      m3_take_held_r   <= take_held;
      m3_take_bypass_r <= take_bypass;
    end
  end

  // Merge
  logic [ AXI_DATA_W-1:0] held_new;
  logic [ECC_CHECK_W-1:0] held_new_check;
  logic                   held_used;

  assign held_used = m3_valid_r && m3_held_used_r;

  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      held_new[8*b+:8] = ({8{m3_take_ring_r[b]}} & m3_ring_r[8*b+:8])
                       | ({8{m3_take_held_r[b]}} & m3_held_r[8*b+:8]);
      for (int k = 0; k < BYPASSES; k++) begin
        held_new[8*b+:8] |= {8{m3_take_bypass_r[k][b]}} & bypass_data_r[k][8*b+:8];
      end
    end
  end

  hwd_secded_enc #(
      .ADDR_W(1)
  ) u_held_enc (
      .i_data (held_new),
      .i_addr (1'b0),
      .o_check(held_new_check)
  );

  // Bypass registers
  // The first one is also the held RAM write register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < BYPASSES; k++) bypass_valid_r[k] <= 1'b0;
    end else begin
      bypass_valid_r[0] <= m3_valid_r;
      for (int k = 1; k < BYPASSES; k++) bypass_valid_r[k] <= bypass_valid_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (m3_valid_r) begin
      bypass_addr_r[0] <= m3_addr_r;
      bypass_data_r[0] <= held_new;
      write_check_r    <= held_new_check;
    end
    for (int k = 1; k < BYPASSES; k++) begin
      if (bypass_valid_r[k-1]) begin
        bypass_addr_r[k] <= bypass_addr_r[k-1];
        bypass_data_r[k] <= bypass_data_r[k-1];
      end
    end
  end

  // ==========================================================================
  // Held RAM
  // ==========================================================================
  logic               held_ren;
  logic [WADDR_W-1:0] held_raddr;

  assign held_busy  = i_out_ren;
  assign held_ren   = i_out_ren || merge_issue;
  assign held_raddr = i_out_ren ? i_out_addr : merge_slot;

  hwd_ram_1r1w #(
      .DEPTH(WINS * WSLOTS),
      .WIDTH(HELD_W)
  ) u_held_ram (
      .i_clk  (i_clk),
      .i_wen  (bypass_valid_r[0]),
      .i_waddr(bypass_addr_r[0]),
      .i_wdata({write_check_r, bypass_data_r[0]}),
      .i_ren  (held_ren),
      .i_raddr(held_raddr),
      .o_rdata(held_rdata)
  );

  assign o_held_data   = held_fixed;
  assign o_held_single = held_single;
  assign o_held_double = held_double;

  // ==========================================================================
  // Window merge state
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_merge_r <= '0;
      for (int w = 0; w < WINS; w++) begin
        pin_r[w]  <= '0;
        mask_r[w] <= '0;
      end
    end else begin
      if (i_alloc) begin
        win_merge_r[i_alloc_win] <= 1'b0;
        mask_r[i_alloc_win]      <= '0;
      end
      if (i_check_valid && !i_discard) begin
        pin_r[i_check_win]       <= i_overlap;
        win_merge_r[i_check_win] <= i_overlap != '0;
      end
      if (merge_state_r == M_PICK && merge_pins == '0 && merge_done)
        win_merge_r[merge_win_r] <= 1'b0;
      if (merge_step && merge_beat_r == merge_len_r) pin_r[merge_win_r][merge_desc_r] <= 1'b0;
      if (select_skip) pin_r[merge_win_r][pick_desc_r] <= 1'b0;
      if (m3_valid_r)
        mask_r[m3_addr_r[WADDR_W-1:SLOT_W]][m3_addr_r[SLOT_W-1:0]] <= m3_mask_r | m3_take_ring_r;

      // Recovery drops every read in flight and releases every pin.
      if (i_discard || i_drain) begin
        for (int w = 0; w < WINS; w++) begin
          pin_r[w] <= '0;
        end
        win_merge_r <= '0;
      end
    end
  end

  always_comb begin
    o_pinned = '0;
    for (int w = 0; w < WINS; w++) o_pinned |= pin_r[w];
  end

  assign o_win_merge = win_merge_r;
  assign o_mask = mask_r;
  assign o_ce        = (m3_valid_r && m3_ring_single_r) || (held_used && m3_single_r)
                     || (select_valid && select_single);
  assign o_ue        = (m3_valid_r && m3_ring_double_r) || (held_used && m3_double_r)
                     || (select_valid && select_double);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_merge_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mq_count <= ALL_WINS);
  a_merge_win_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merge_state_r != M_IDLE |-> merge_win_hot_r == (WINS'(1'b1) << merge_win_r));
  a_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_state_r == M_FETCH |-> $onehot(
      pick_hot_r
  ));
  a_held_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(merge_issue && i_out_ren));

  // Every merged byte has one source
  logic [AXI_STRB_W-1:0] take_any;
  logic                  take_clash;

  always_comb begin
    take_clash = |(m3_take_ring_r & m3_take_held_r);
    take_any   = m3_take_ring_r | m3_take_held_r;
    for (int k = 0; k < BYPASSES; k++) begin
      take_clash |= |(take_any & m3_take_bypass_r[k]);
      take_any |= m3_take_bypass_r[k];
    end
  end

  a_one_byte_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m3_valid_r |-> !take_clash);
`endif

endmodule
