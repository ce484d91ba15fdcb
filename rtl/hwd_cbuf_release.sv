// ============================================================================
// hwd_cbuf_release.sv  Release engine and system write port
// ============================================================================

module hwd_cbuf_release
  import hwd_pkg::*;
  import hwd_cbuf_pkg::*;
#(
    parameter  int BURSTS  = CBUF_BURSTS,
    parameter  int BEATS   = CBUF_BEATS,
    localparam int BURST_W = $clog2(BURSTS),
    localparam int BEAT_W  = $clog2(BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Oldest released burst
    input  logic               i_cand_valid,
    input  logic [BURST_W-1:0] i_cand_desc,
    input  logic [ BURSTS-1:0] i_cand_hot,
    output logic               o_cand_take,

    // Descriptor table
    input desc_code_t i_desc[BURSTS],

    // Beat ring read port, shared with the merge engine
    output logic              o_ring_req,
    output logic [BEAT_W-1:0] o_ring_raddr,
    input  logic              i_ring_gnt,
    input  logic [RING_W-1:0] i_ring_rdata,

    // System write channels
    output logic    o_aw_valid,
    output axi_ax_t o_aw,
    input  logic    i_aw_ready,
    output logic    o_w_valid,
    output axi_w_t  o_w,
    input  logic    i_w_ready,
    input  logic    i_b_valid,
    input  axi_b_t  i_b,

    // Burst acknowledged by the system
    output logic               o_ack_valid,
    output logic [BURST_W-1:0] o_ack_desc,

    input logic [1:0] i_admit,
    input logic       i_failstop,
    input logic       i_block,

    output logic o_werr,
    output logic o_port_err,
    output logic o_ce,
    output logic o_ue,
    output logic o_idle
);

  localparam int SLOTS = AXI_MAX_WRITES;
  localparam int SLOT_IDX_W = $clog2(SLOTS);
  localparam int SKID = 4;
  localparam int SKID_CNT_W = $clog2(SKID + 1);
  localparam logic [SKID_CNT_W-1:0] SKID_FULL = SKID_CNT_W'(SKID);

  // ==========================================================================
  // Candidate register
  // ==========================================================================
  logic                  cand_valid_r;
  logic    [BURST_W-1:0] cand_desc_r;
  axi_ax_t               cand_ax_r;
  logic                  cand_bad_r;
  logic                  cand_par_r;
  logic    [ BEAT_W-1:0] cand_ring_r;
  offset_t               cand_first_r;
  offset_t               cand_last_r;
  logic                  issue;
  logic                  cand_load;

  assign cand_load   = i_cand_valid && (!cand_valid_r || issue);
  assign o_cand_take = cand_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cand_valid_r <= 1'b0;
    else if (cand_load) cand_valid_r <= 1'b1;
    else if (issue) cand_valid_r <= 1'b0;
  end

  // A descriptor that fails its check still goes out, because the core has
  // its B already. Every beat of it leaves with zero strobes.
  desc_range_t cand_range;
  desc_attr_t  cand_attr;
  logic        cand_single;
  logic        cand_double;

  // The candidate is selected by the one-hot copy of its pointer.
  desc_code_t  cand_code;

  always_comb begin
    cand_code = '0;
    for (int d = 0; d < BURSTS; d++) begin
      if (i_cand_hot[d]) cand_code |= i_desc[d];
    end
  end

  hwd_cbuf_desc_dec u_cand_dec (
      .i_code  (cand_code),
      .o_range (cand_range),
      .o_attr  (cand_attr),
      .o_single(cand_single),
      .o_double(cand_double)
  );

  always_ff @(posedge i_clk) begin
    if (cand_load) begin
      cand_desc_r  <= i_cand_desc;
      cand_ax_r    <= desc_ax(cand_range, cand_attr);
      cand_bad_r   <= cand_double;
      cand_par_r   <= cand_attr.par;
      cand_ring_r  <= cand_attr.ring[BEAT_W-1:0];
      cand_first_r <= cand_range.first;
      cand_last_r  <= cand_range.last;
    end
  end

  // ==========================================================================
  // Outstanding writes
  // ==========================================================================
  logic    [     SLOTS-1:0] slot_valid_r;
  logic    [  AXI_ID_W-1:0] slot_id_r    [SLOTS];
  logic    [PAGE_NUM_W-1:0] slot_page_r  [SLOTS];
  offset_t                  slot_first_r [SLOTS];
  offset_t                  slot_last_r  [SLOTS];
  logic    [   BURST_W-1:0] slot_desc_r  [SLOTS];
  logic    [     SLOTS-1:0] older_r      [SLOTS];

  // A burst that overlaps an older one still waiting for its B under another
  // ID waits, because the interconnect may complete the two in either order.
  logic    [     SLOTS-1:0] hazard;
  logic    [SLOT_IDX_W-1:0] free_slot;
  logic                     slot_free;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      hazard[s] = slot_valid_r[s] && (slot_id_r[s] != cand_ax_r.id)
                && (slot_page_r[s] == cand_ax_r.addr[AXI_ADDR_W-1:PAGE_W])
                && (slot_first_r[s] <= cand_last_r) && (cand_first_r <= slot_last_r[s]);
    end
    slot_free = 1'b0;
    free_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!slot_valid_r[s] && !slot_free) begin
        slot_free = 1'b1;
        free_slot = SLOT_IDX_W'(unsigned'(s));
      end
    end
  end

  // ==========================================================================
  // Address issue
  // ==========================================================================
  logic    aw_valid_r;
  axi_ax_t aw_r;
  logic    aw_par_r;
  logic    aw_bad_r;
  logic    wq_full;
  logic    cand_par_fail;

  assign issue = cand_valid_r && slot_free && (hazard == '0) && i_admit[0] && i_admit[1]
               && !i_failstop && !i_block && (!aw_valid_r || i_aw_ready) && !wq_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (issue) begin
      aw_valid_r <= 1'b1;
    end else if (i_aw_ready) begin
      aw_valid_r <= 1'b0;
    end
  end

  // The AW keeps core 1's parity from the descriptor to the output register,
  // where it is tested as the address leaves. The same test on the candidate
  // register clears the strobes of a burst whose decoded AW differs from
  // core 1's.
  assign cand_par_fail = (^cand_ax_r) != cand_par_r;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_r     <= cand_ax_r;
      aw_par_r <= cand_par_r;
      aw_bad_r <= cand_bad_r;
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw       = aw_r;

  // ==========================================================================
  // System B
  // ==========================================================================
  logic [     SLOTS-1:0] b_match;
  logic [SLOT_IDX_W-1:0] b_slot;
  logic                  b_hit;

  always_comb begin
    b_hit  = 1'b0;
    b_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      b_match[s] = slot_valid_r[s] && (slot_id_r[s] == i_b.id);
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (b_match[s] && ((b_match & older_r[s]) == '0)) begin
        b_hit  = 1'b1;
        b_slot = SLOT_IDX_W'(unsigned'(s));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      for (int s = 0; s < SLOTS; s++) older_r[s] <= '0;
    end else begin
      if (i_b_valid && b_hit) begin
        slot_valid_r[b_slot] <= 1'b0;
        for (int s = 0; s < SLOTS; s++) older_r[s][b_slot] <= 1'b0;
      end
      if (issue) begin
        slot_valid_r[free_slot] <= 1'b1;
        older_r[free_slot] <= slot_valid_r & ~((i_b_valid && b_hit) ? SLOTS'(1) << b_slot : '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      slot_id_r[free_slot]    <= cand_ax_r.id;
      slot_page_r[free_slot]  <= cand_ax_r.addr[AXI_ADDR_W-1:PAGE_W];
      slot_first_r[free_slot] <= cand_first_r;
      slot_last_r[free_slot]  <= cand_last_r;
      slot_desc_r[free_slot]  <= cand_desc_r;
    end
  end

  assign o_ack_valid = i_b_valid && b_hit;
  assign o_ack_desc  = slot_desc_r[b_slot];
  assign o_werr      = i_b_valid && b_hit && i_b.resp[1];

  // ==========================================================================
  // Write beat queue
  // ==========================================================================
  localparam int WQ_W = 1 + BEAT_W + AXI_LEN_W;
  localparam logic [$clog2(SLOTS+1)-1:0] WQ_FULL = ($clog2(SLOTS + 1))'(SLOTS);

  logic                       wq_valid;
  logic [           WQ_W-1:0] wq_head;
  logic [$clog2(SLOTS+1)-1:0] wq_count;
  logic                       wq_pop;

  hwd_cbuf_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(SLOTS)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (issue),
      .i_data ({cand_bad_r || cand_par_fail, cand_ring_r, cand_ax_r.len}),
      .i_pop  (wq_pop),
      .o_valid(wq_valid),
      .o_data (wq_head),
      .o_count(wq_count)
  );

  assign wq_full = (wq_count == WQ_FULL);

  // ==========================================================================
  // Beat reads
  // ==========================================================================
  logic                  burst_active_r;
  logic [    BEAT_W-1:0] read_addr_r;
  logic                  read_bad_r;
  logic                  burst_bad_r;
  logic [ AXI_LEN_W-1:0] beats_left_r;
  logic                  read_valid_r;
  logic                  read_last_r;
  logic                  data_valid_r;
  logic                  data_last_r;
  logic                  data_bad_r;
  logic [SKID_CNT_W-1:0] skid_count;
  logic                  skid_room;
  logic                  read_fire;

  // Beats in the two ring read stages count against the skid room.
  assign skid_room    = (skid_count + SKID_CNT_W'(read_valid_r) + SKID_CNT_W'(data_valid_r))
                      < SKID_FULL;
  assign o_ring_req = burst_active_r && skid_room;
  assign o_ring_raddr = read_addr_r;
  assign read_fire = o_ring_req && i_ring_gnt;
  assign wq_pop = wq_valid && (!burst_active_r || (read_fire && beats_left_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_active_r <= 1'b0;
      read_valid_r   <= 1'b0;
      read_last_r    <= 1'b0;
      data_valid_r   <= 1'b0;
      data_last_r    <= 1'b0;
      data_bad_r     <= 1'b0;
      read_addr_r    <= '0;
      beats_left_r   <= '0;
      read_bad_r     <= 1'b0;
      burst_bad_r    <= 1'b0;
    end else begin
      read_valid_r <= read_fire;
      read_last_r  <= read_fire && (beats_left_r == '0);
      read_bad_r   <= burst_bad_r;
      data_valid_r <= read_valid_r;
      data_last_r  <= read_last_r;
      data_bad_r   <= read_bad_r;
      if (wq_pop) begin
        burst_active_r <= 1'b1;
        {burst_bad_r, read_addr_r, beats_left_r} <= wq_head;
      end else if (read_fire) begin
        read_addr_r  <= read_addr_r + 1'b1;
        beats_left_r <= beats_left_r - 1'b1;
        if (beats_left_r == '0) burst_active_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Port stage
  // ==========================================================================
  // The FIFO head is the port's output register. Its check bits are tested
  // there, and a beat that fails leaves with zero strobes.
  logic [RING_W+1:0] skid_head;
  logic              skid_valid;
  logic              skid_pop;

  hwd_cbuf_fifo #(
      .WIDTH(RING_W + 2),
      .DEPTH(SKID)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (data_valid_r),
      .i_data ({data_bad_r, data_last_r, i_ring_rdata}),
      .i_pop  (skid_pop),
      .o_valid(skid_valid),
      .o_data (skid_head),
      .o_count(skid_count)
  );

  logic [ AXI_DATA_W-1:0] port_data;
  logic [ AXI_STRB_W-1:0] port_strb;
  logic [ECC_CHECK_W-1:0] port_check;
  logic [ AXI_DATA_W-1:0] port_fixed;
  logic                   port_single;
  logic                   port_double;

  assign {port_check, port_strb, port_data} = skid_head[RING_W-1:0];

  hwd_secded_dec #(
      .ADDR_W(AXI_STRB_W)
  ) u_port_dec (
      .i_data  (port_data),
      .i_check (port_check),
      .i_addr  (port_strb),
      .o_data  (port_fixed),
      .o_single(port_single),
      .o_double(port_double)
  );

  // Fail-stop zeroes the strobes from the next beat on. A beat already
  // presented keeps its payload until its handshake.
  logic strobe_cut_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) strobe_cut_r <= 1'b0;
    else strobe_cut_r <= i_failstop && (strobe_cut_r || !skid_valid || i_w_ready);
  end

  assign skid_pop = skid_valid && i_w_ready;
  assign o_w_valid = skid_valid;
  assign o_w.data = port_fixed;
  assign o_w.strb = (port_double || skid_head[RING_W+1] || strobe_cut_r) ? '0 : port_strb;
  assign o_w.last = skid_head[RING_W];

  assign o_port_err = (skid_pop && port_double)
                    || (aw_valid_r && i_aw_ready && (aw_bad_r || ((^aw_r) != aw_par_r)));
  assign o_ce = (skid_pop && port_single) || (cand_load && cand_single);
  assign o_ue = cand_load && cand_double;

  assign o_idle = !cand_valid_r && (slot_valid_r == '0) && !wq_valid && !burst_active_r
                && !skid_valid && !read_valid_r && !data_valid_r && !aw_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_cand_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cand_valid |-> i_cand_hot == (BURSTS'(1'b1) << i_cand_desc));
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
  a_cand_padding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cand_load && !cand_double |-> cand_attr.pad == '0);
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> b_hit);
  a_no_overlap_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> hazard == '0);
  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> slot_free);
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_valid_r |-> skid_count < SKID_FULL || skid_pop);
`endif

endmodule
