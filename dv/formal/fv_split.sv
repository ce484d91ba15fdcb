// ============================================================================
// fv_split.sv  Split port fail-stop and write burst properties
// ============================================================================

module fv_split
  import hwd_pkg::*;
#(
    parameter int DRAIN = 2 + AXI_MAX_WRITES * AXI_MAX_BEATS
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_split,
    input logic     i_failstop,
    input logic     i_failstop_next,
    input logic     i_core_rst_n   [NUM_CORES],
    input axi_req_t i_cbuf_req,
    input axi_req_t i_split_req    [NUM_CORES],
    input axi_rsp_t i_sys_rsp      [NUM_CORES]
);

  localparam int BEAT_W = $clog2(AXI_MAX_BEATS);
  localparam int SLOTS = 16;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int DRAIN_W = $clog2(DRAIN + 1);
  localparam int OWED_BURSTS = AXI_MAX_WRITES;

  // ==========================================================================
  // Split unit
  // ==========================================================================
  axi_rsp_t cbuf_rsp;
  axi_rsp_t split_rsp[NUM_CORES];
  axi_req_t sys_req  [NUM_CORES];
  logic     idle;

  hwd_split u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_split        (i_split),
      .i_failstop     (i_failstop),
      .i_failstop_next(i_failstop_next),
      .i_core_rst_n   (i_core_rst_n),
      .i_cbuf_req     (i_cbuf_req),
      .o_cbuf_rsp     (cbuf_rsp),
      .i_split_req    (i_split_req),
      .o_split_rsp    (split_rsp),
      .o_sys_req      (sys_req),
      .i_sys_rsp      (i_sys_rsp),
      .o_idle         (idle)
  );

  // ==========================================================================
  // History
  // ==========================================================================
  logic cbuf_valid;
  logic split_valid;
  logic stop;
  logic live_r;
  logic split_r;
  logic split_valid_r;
  logic failstop_due_r;
  logic failstop_r;

  assign cbuf_valid = i_cbuf_req.aw_valid || i_cbuf_req.w_valid || i_cbuf_req.ar_valid;
  assign split_valid = i_split_req[0].aw_valid || i_split_req[0].w_valid ||
      i_split_req[0].ar_valid || i_split_req[1].aw_valid || i_split_req[1].w_valid ||
      i_split_req[1].ar_valid;
  assign stop = i_failstop || i_failstop_next;

  always_ff @(posedge i_clk) begin
    live_r         <= i_rst_n;
    split_r        <= i_split;
    split_valid_r  <= split_valid;
    failstop_due_r <= i_rst_n && i_failstop_next;
    failstop_r     <= i_rst_n && i_failstop;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
`ifdef FORMAL
  // One reset cycle at the start of every trace
  logic started_r = 1'b0;

  always @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always @(*) begin
    assume (i_rst_n == started_r);
  end

  // The fault unit raises fail-stop one cycle after its next flag and holds
  // it until block reset. The sequencer leaves reset in lock mode and
  // changes mode only while both ports are idle and the channel is quiet.
  always @(*) begin
    if (i_rst_n) begin
      assume (i_failstop == failstop_due_r);
      assume (!i_failstop || i_failstop_next);
      assume (live_r || !i_split);
      assume (!live_r || i_split == split_r || (idle && !cbuf_valid));
      assume (!live_r || !(split_r && !i_split) || !split_valid_r);
      assume (!i_split || !cbuf_valid);
    end
  end

  // The channel drives the split requests only in split mode
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_quiet
    always @(*) begin
      assume (i_split || i_split_req[c] == '0);
    end
  end
`endif

  // Fail-stop stays set once seen
  h_failstop_held :
  assert property (@(posedge i_clk) !i_rst_n || !failstop_r || i_failstop);

  // ==========================================================================
  // Per-port model and properties
  // ==========================================================================
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_port
    axi_req_t core_req;
    axi_rsp_t core_rsp;
    axi_req_t port_req;
    axi_rsp_t port_rsp;

    assign core_req = i_split_req[c];
    assign core_rsp = split_rsp[c];
    assign port_req = sys_req[c];
    assign port_rsp = i_sys_rsp[c];

    // ------------------------------------------------------------------------
    // Handshakes
    // ------------------------------------------------------------------------
    logic aw_admit;
    logic w_admit;
    logic aw_leave;
    logic w_leave;
    logic ar_leave;
    logic readies;

    assign aw_admit = core_req.aw_valid && core_rsp.aw_ready;
    assign w_admit  = core_req.w_valid && core_rsp.w_ready;
    assign aw_leave = i_split && port_req.aw_valid && port_rsp.aw_ready;
    assign w_leave  = i_split && port_req.w_valid && port_rsp.w_ready;
    assign ar_leave = i_split && port_req.ar_valid && port_rsp.ar_ready;
    assign readies  = port_rsp.aw_ready && port_rsp.w_ready && port_rsp.ar_ready;

    // ------------------------------------------------------------------------
    // Burst model
    // ------------------------------------------------------------------------
    // Every admitted AW adds its length to the queue. The system side pops a
    // burst at its last beat and the core side walks the same queue.
    logic [  SLOTS-1:0][BEAT_W-1:0] len_r;
    logic [ SLOT_W-1:0]             head_r;
    logic [   SLOT_W:0]             count_r;
    logic [ BEAT_W-1:0]             sent_r;
    logic [ SLOT_W-1:0]             core_head_r;
    logic [ BEAT_W-1:0]             core_beat_r;
    logic [        2:0]             aw_pending_r;
    logic [DRAIN_W-1:0]             drain_r;

    logic [ SLOT_W-1:0]             tail;
    logic [ BEAT_W-1:0]             head_len;
    logic [ BEAT_W-1:0]             core_len;
    logic                           sent_last;
    logic                           core_last;

    assign tail      = head_r + SLOT_W'(count_r);
    assign head_len  = len_r[head_r];
    assign core_len  = len_r[core_head_r];
    assign sent_last = (sent_r == head_len);
    assign core_last = (core_beat_r == core_len);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r       <= '0;
        count_r      <= '0;
        sent_r       <= '0;
        core_head_r  <= '0;
        core_beat_r  <= '0;
        aw_pending_r <= '0;
        drain_r      <= '0;
      end else begin
        if (aw_admit) begin
          len_r[tail] <= BEAT_W'(core_req.aw.len);
        end
        if (w_leave) begin
          sent_r <= sent_last ? '0 : sent_r + 1'b1;
          if (sent_last) begin
            head_r <= head_r + 1'b1;
          end
        end
        count_r <= count_r + (SLOT_W + 1)'(aw_admit) - (SLOT_W + 1)'(w_leave && sent_last);
        if (w_admit) begin
          core_beat_r <= core_last ? '0 : core_beat_r + 1'b1;
          if (core_last) begin
            core_head_r <= core_head_r + 1'b1;
          end
        end
        aw_pending_r <= aw_pending_r + 3'(aw_admit) - 3'(aw_leave);
        if (i_failstop && readies && drain_r != DRAIN_W'(DRAIN)) begin
          drain_r <= drain_r + 1'b1;
        end
      end
    end

    // ------------------------------------------------------------------------
    // History of the port
    // ------------------------------------------------------------------------
    logic aw_out_r;
    logic ar_out_r;
    logic cut_due_r;
    logic read_stop_r;

    always_ff @(posedge i_clk) begin
      aw_out_r    <= u_dut.g_port[c].aw_out_valid;
      ar_out_r    <= u_dut.g_port[c].ar_out_valid;
      cut_due_r   <= i_rst_n && i_failstop &&
          !(port_req.w_valid && !port_rsp.w_ready);
      read_stop_r <= i_rst_n && i_split && i_failstop && ar_leave;
    end

    // ------------------------------------------------------------------------
    // Core and system rules
    // ------------------------------------------------------------------------
    // The cores' valids are left free, because a core is reset in fail-stop
    // and at lock entry and then drops a request without its handshake.
`ifdef FORMAL
    logic b_wait_r;
    logic r_wait_r;

    always_ff @(posedge i_clk) begin
      b_wait_r <= i_rst_n && port_rsp.b_valid && !port_req.b_ready;
      r_wait_r <= i_rst_n && port_rsp.r_valid && !port_req.r_ready;
    end

    always @(*) begin
      if (i_rst_n) begin
        assume (!aw_admit || core_req.aw.len < AXI_LEN_W'(AXI_MAX_BEATS));
        assume (!w_admit || core_req.w.last == core_last);
        assume (!b_wait_r || port_rsp.b_valid);
        assume (!r_wait_r || port_rsp.r_valid);
      end
    end

    // The commit buffer cuts its own strobes at fail-stop in lock mode
    if (c == 0) begin : g_cbuf
      always @(*) begin
        if (i_rst_n && !i_split && cut_due_r) begin
          assume (!i_cbuf_req.w_valid || i_cbuf_req.w.strb == '0);
        end
      end
    end
`endif

    // ------------------------------------------------------------------------
    // Fail-stop rules of the split unit
    // ------------------------------------------------------------------------
    p_failstop_admits_nothing :
    assert property (@(posedge i_clk)
        !i_rst_n || !stop ||
        (!u_dut.g_port[c].aw_take && !u_dut.g_port[c].ar_take && !w_admit));

    p_failstop_no_new_address :
    assert property (@(posedge i_clk)
        !i_rst_n || !i_failstop ||
        (!(u_dut.g_port[c].aw_out_valid && !aw_out_r) &&
         !(u_dut.g_port[c].ar_out_valid && !ar_out_r)));

    p_failstop_zero_strobes :
    assert property (@(posedge i_clk)
        !i_rst_n || !(i_failstop && u_dut.g_port[c].w_take) || u_dut.g_port[c].w_in.strb == '0);

    p_failstop_strobes_cut :
    assert property (@(posedge i_clk)
        !i_rst_n || !cut_due_r || !port_req.w_valid || port_req.w.strb == '0);

    p_failstop_no_second_read :
    assert property (@(posedge i_clk) !i_rst_n || !i_split || !read_stop_r || !port_req.ar_valid);

    // ------------------------------------------------------------------------
    // Owed bursts of the split unit
    // ------------------------------------------------------------------------
    p_w_after_aw :
    assert property (@(posedge i_clk) !i_rst_n || !u_dut.g_port[c].w_take || u_dut.g_port[c].owed);

    p_owed_no_overflow :
    assert property (@(posedge i_clk)
        !i_rst_n || !u_dut.g_port[c].owed_push || u_dut.g_port[c].aw_room ||
        u_dut.g_port[c].owed_pop);

    p_w_last_at_length :
    assert property (@(posedge i_clk)
        !i_rst_n || !u_dut.g_port[c].w_take ||
        (u_dut.g_port[c].w_in.last == (u_dut.g_port[c].beat_r == u_dut.g_port[c].head_len)));

    // ------------------------------------------------------------------------
    // Write bursts at the system port
    // ------------------------------------------------------------------------
    // A beat leaves only for an admitted burst, in AW order, with WLAST
    // exactly at the burst length. An AW leaves only once per admission.
    p_w_owed :
    assert property (@(posedge i_clk) !i_rst_n || !w_leave || count_r != '0);

    p_w_last :
    assert property (@(posedge i_clk) !i_rst_n || !w_leave || port_req.w.last == sent_last);

    p_aw_owed :
    assert property (@(posedge i_clk) !i_rst_n || !aw_leave || aw_pending_r != '0);

    // In fail-stop, DRAIN cycles with the three request readies high empty
    // the port of every admitted AW and every owed beat
    p_drain :
    assert property (@(posedge i_clk)
        !i_rst_n || !i_failstop || drain_r != DRAIN_W'(DRAIN) ||
        (count_r == '0 && aw_pending_r == '0 &&
         (!i_split || !(port_req.aw_valid || port_req.w_valid || port_req.ar_valid))));

    // ------------------------------------------------------------------------
    // Invariants that make the proof inductive
    // ------------------------------------------------------------------------
    // The beats in the W slice continue the model's stream from its head
    // burst, and the split unit's owed queue continues it after them.
    logic                          w_out;
    logic                          w_skid;
    axi_w_t                        out_beat;
    axi_w_t                        skid_beat;
    logic   [OWED_BURSTS-1:0][7:0] owed_len;
    logic   [            2:0]      owed_head;
    logic   [            3:0]      owed_count;
    logic   [  AXI_LEN_W-1:0]      owed_beat;

    assign w_out      = u_dut.g_port[c].u_w.out_valid_r;
    assign w_skid     = u_dut.g_port[c].u_w.skid_valid_r;
    assign out_beat   = axi_w_t'(u_dut.g_port[c].u_w.out_data_r);
    assign skid_beat  = axi_w_t'(u_dut.g_port[c].u_w.skid_data_r);
    assign owed_head  = u_dut.g_port[c].owed_head_r;
    assign owed_count = u_dut.g_port[c].owed_count_r;
    assign owed_beat  = u_dut.g_port[c].beat_r;

    for (genvar i = 0; i < OWED_BURSTS; i++) begin : g_owed
      assign owed_len[i] = u_dut.g_port[c].owed_len_r[i];
    end

    // Stream positions after the presented beat, the skid beat and both
    logic              last0;
    logic              last1;
    logic [SLOT_W-1:0] burst1;
    logic [SLOT_W-1:0] burst2;
    logic [SLOT_W-1:0] burst_n;
    logic [BEAT_W-1:0] beat1;
    logic [BEAT_W-1:0] beat2;
    logic [BEAT_W-1:0] beat_n;
    logic [SLOT_W-1:0] popped;

    assign last0   = sent_last;
    assign burst1  = head_r + SLOT_W'(last0);
    assign beat1   = last0 ? '0 : sent_r + 1'b1;
    assign last1   = (beat1 == len_r[burst1]);
    assign burst2  = burst1 + SLOT_W'(last1);
    assign beat2   = last1 ? '0 : beat1 + 1'b1;
    assign burst_n = w_skid ? burst2 : w_out ? burst1 : head_r;
    assign beat_n  = w_skid ? beat2 : w_out ? beat1 : sent_r;
    assign popped  = burst_n - head_r;

    // Cycles with the readies high that the W path still needs in fail-stop.
    // Every owed burst counts for a full 16 beats, so that the figure falls
    // with every such cycle without a sum over the queue.
    logic       queue_match;
    logic [7:0] cost_w;
    logic [1:0] cost_aw;
    logic [1:0] cost_ar;

    always_comb begin
      queue_match = 1'b1;
      for (int i = 0; i < OWED_BURSTS; i++) begin
        if (4'(i) < owed_count) begin
          queue_match = queue_match &&
              owed_len[3'(owed_head + 3'(i))] == 8'(len_r[SLOT_W'(burst_n + SLOT_W'(i))]);
        end
      end
    end

    assign cost_w = 8'(w_out) + 8'(w_skid) + 8'(owed_count) * 8'(AXI_MAX_BEATS) - owed_beat +
        8'(!w_out && owed_count != '0);
    assign cost_aw = 2'(u_dut.g_port[c].u_aw.out_valid_r) + 2'(u_dut.g_port[c].u_aw.skid_valid_r);
    assign cost_ar = 2'(u_dut.g_port[c].u_ar.out_valid_r) + 2'(u_dut.g_port[c].u_ar.skid_valid_r);

    h_slices :
    assert property (@(posedge i_clk)
        !i_rst_n ||
        ((!u_dut.g_port[c].u_aw.skid_valid_r || u_dut.g_port[c].u_aw.out_valid_r) &&
         (!w_skid || w_out) &&
         (!u_dut.g_port[c].u_ar.skid_valid_r || u_dut.g_port[c].u_ar.out_valid_r) &&
         (!u_dut.g_port[c].u_b.skid_valid_r || u_dut.g_port[c].u_b.out_valid_r) &&
         (!u_dut.g_port[c].u_r.skid_valid_r || u_dut.g_port[c].u_r.out_valid_r)));

    h_owed :
    assert property (@(posedge i_clk)
        !i_rst_n ||
        (owed_count <= 4'(OWED_BURSTS) &&
         u_dut.g_port[c].owed_tail_r == owed_head + 3'(owed_count) &&
         (owed_count != '0 || owed_beat == '0) &&
         (owed_count == '0 || owed_beat <= owed_len[owed_head])));

    h_model :
    assert property (@(posedge i_clk)
        !i_rst_n ||
        ((count_r != '0 || sent_r == '0) && (count_r == '0 || sent_r <= head_len) &&
         aw_pending_r == 3'(cost_aw)));

    h_stream :
    assert property (@(posedge i_clk)
        !i_rst_n ||
        (count_r == 5'(owed_count) + 5'(popped) && owed_beat == 8'(beat_n) && queue_match &&
         (!w_out || out_beat.last == last0) && (!w_skid || skid_beat.last == last1)));

    h_core :
    assert property (@(posedge i_clk)
        !i_rst_n || failstop_r || (core_head_r == burst_n && core_beat_r == beat_n));

    h_lock :
    assert property (@(posedge i_clk) !i_rst_n || i_split || (u_dut.port_idle[c] && count_r == '0));

    h_drain :
    assert property (@(posedge i_clk)
        !i_rst_n ||
        (i_failstop ?
             (9'(drain_r) + 9'(cost_w) <= 9'(DRAIN) && 9'(drain_r) + 9'(cost_aw) <= 9'(DRAIN) &&
              9'(drain_r) + 9'(cost_ar) <= 9'(DRAIN)) :
             (drain_r == '0 && 9'(cost_w) <= 9'(DRAIN))));

    // ------------------------------------------------------------------------
    // Covers
    // ------------------------------------------------------------------------
    // A beat with strobes waits in the W skid entry when fail-stop starts
    // and then leaves with zero strobes and its own data.
    logic                  skid_held_r;
    logic [AXI_DATA_W-1:0] skid_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        skid_held_r <= 1'b0;
      end else if (i_failstop && !failstop_r && w_skid && skid_beat.strb != '0) begin
        skid_held_r <= 1'b1;
        skid_data_r <= skid_beat.data;
      end
    end

    c_skid_cut :
    cover property (@(posedge i_clk)
        i_rst_n && skid_held_r && w_leave && port_req.w.strb == '0 &&
        port_req.w.data == skid_data_r && port_req.w.data != '0);

    c_ar_dropped :
    cover property (@(posedge i_clk)
        i_rst_n && i_failstop && !failstop_r && u_dut.g_port[c].u_ar.skid_valid_r);

    c_generated :
    cover property (@(posedge i_clk)
        i_rst_n && i_failstop && u_dut.g_port[c].w_take && u_dut.g_port[c].w_in.last &&
        u_dut.g_port[c].beat_r != '0);
  end

endmodule
