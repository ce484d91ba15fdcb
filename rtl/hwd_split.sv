// ============================================================================
// hwd_split.sv  Split-lock system port routing and gating
// ============================================================================

module hwd_split
  import hwd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Mode and fail-stop
    input logic i_split,
    input logic i_failstop,
    input logic i_failstop_next,
    input logic i_core_rst_n[NUM_CORES],

    // Commit buffer, lock mode
    input  axi_req_t i_cbuf_req,
    output axi_rsp_t o_cbuf_rsp,

    // Channel, split mode
    input  axi_req_t i_split_req[NUM_CORES],
    output axi_rsp_t o_split_rsp[NUM_CORES],

    // System ports
    output axi_req_t o_sys_req[NUM_CORES],
    input  axi_rsp_t i_sys_rsp[NUM_CORES],

    // Output stages empty
    output logic o_idle
);

  localparam int AX_W = $bits(axi_ax_t);
  localparam int W_W = $bits(axi_w_t);
  localparam int B_W = $bits(axi_b_t);
  localparam int R_W = $bits(axi_r_t);

  // One entry per write burst whose AW is admitted and whose last W beat is
  // not, which the core's outstanding writes fill at most
  localparam int OWED_BURSTS = AXI_MAX_WRITES;
  localparam int OWED_PTR_W = $clog2(OWED_BURSTS);
  localparam int OWED_CNT_W = OWED_PTR_W + 1;
  localparam logic [OWED_CNT_W-1:0] OWED_FULL = OWED_CNT_W'(OWED_BURSTS);

  logic stop;

  assign stop = i_failstop || i_failstop_next;

  // ==========================================================================
  // Split-mode ports
  // ==========================================================================
  axi_req_t slice_req[NUM_CORES];
  axi_rsp_t slice_rsp[NUM_CORES];
  logic     port_idle[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_port
    axi_req_t            req;
    axi_rsp_t            sys_rsp;
    logic     [AX_W-1:0] aw_out;
    logic     [ W_W-1:0] w_out;
    logic     [AX_W-1:0] ar_out;
    logic     [ B_W-1:0] b_out;
    logic     [ R_W-1:0] r_out;
    logic                aw_out_valid;
    logic                w_out_valid;
    logic                ar_out_valid;
    logic                b_out_valid;
    logic                r_out_valid;

    assign req     = i_split_req[c];
    assign sys_rsp = i_split ? i_sys_rsp[c] : '0;

    // ------------------------------------------------------------------------
    // Write bursts owed W beats
    // ------------------------------------------------------------------------
    // A W beat is admitted only for a burst whose AW is admitted, so that on
    // fail-stop every AW that leaves can be completed from the queued lengths.
    // The W beat may still reach the system first, as AXI4 expects of a
    // manager that does not wait for AWREADY.
    logic [ AXI_LEN_W-1:0] owed_len_r   [OWED_BURSTS];
    logic [OWED_PTR_W-1:0] owed_head_r;
    logic [OWED_PTR_W-1:0] owed_tail_r;
    logic [OWED_CNT_W-1:0] owed_count_r;
    logic [ AXI_LEN_W-1:0] beat_r;

    logic                  owed;
    logic                  aw_room;
    logic [ AXI_LEN_W-1:0] head_len;

    assign owed     = (owed_count_r != '0);
    assign aw_room  = (owed_count_r != OWED_FULL);
    assign head_len = owed_len_r[owed_head_r];

    // ------------------------------------------------------------------------
    // Admission
    // ------------------------------------------------------------------------
    // Fail-stop admits nothing from the core. A started burst is completed
    // with generated beats of zero strobes, and responses are taken from the
    // system and dropped because no core will take them.
    // Admission already stops in the cycle before fail-stop, because a request
    // taken then would reach the system port in the first fail-stop cycle.
    logic   aw_in_valid;
    logic   aw_slice_ready;
    logic   aw_take;
    logic   w_in_valid;
    axi_w_t w_in;
    logic   w_slice_ready;
    logic   w_take;
    logic   ar_in_valid;
    logic   ar_slice_ready;
    logic   ar_take;
    logic   b_slice_ready;
    logic   r_slice_ready;

    assign aw_in_valid = req.aw_valid && !stop && aw_room;
    assign aw_take     = aw_in_valid && aw_slice_ready;

    always_comb begin
      if (i_failstop) begin
        w_in_valid = owed;
        w_in       = '{data: '0, strb: '0, last: (beat_r == head_len)};
      end else begin
        w_in_valid = req.w_valid && owed && !i_failstop_next;
        w_in       = req.w;
      end
    end

    assign w_take      = w_in_valid && w_slice_ready;

    assign ar_in_valid = req.ar_valid && !stop;
    assign ar_take     = ar_in_valid && ar_slice_ready;

    // ------------------------------------------------------------------------
    // Owed burst queue
    // ------------------------------------------------------------------------
    logic owed_push;
    logic owed_pop;

    assign owed_push = aw_take;
    assign owed_pop  = w_take && w_in.last;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        owed_head_r  <= '0;
        owed_tail_r  <= '0;
        owed_count_r <= '0;
        beat_r       <= '0;
      end else begin
        if (owed_push) begin
          owed_tail_r <= owed_tail_r + 1'b1;
        end
        if (owed_pop) begin
          owed_head_r <= owed_head_r + 1'b1;
        end
        owed_count_r <= owed_count_r + OWED_CNT_W'(owed_push) - OWED_CNT_W'(owed_pop);
        if (w_take) begin
          beat_r <= w_in.last ? '0 : beat_r + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (owed_push) begin
        owed_len_r[owed_tail_r] <= req.aw.len;
      end
    end

    // ------------------------------------------------------------------------
    // Register slices
    // ------------------------------------------------------------------------
    // An AR waiting in the second entry of its slice when fail-stop starts
    // is dropped, because nothing new may leave. An AW there still leaves,
    // because W beats of its burst can have gone ahead of it. The B and R
    // slices empty while their core is in reset, because a core in reset
    // must see no response valid.
    hwd_split_slice #(
        .WIDTH(AX_W)
    ) u_aw (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_drop_skid(1'b0),
        .i_flush    (1'b0),
        .i_valid    (aw_in_valid),
        .i_data     (req.aw),
        .o_ready    (aw_slice_ready),
        .o_valid    (aw_out_valid),
        .o_data     (aw_out),
        .i_ready    (sys_rsp.aw_ready)
    );

    hwd_split_slice #(
        .WIDTH(W_W)
    ) u_w (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_drop_skid(1'b0),
        .i_flush    (1'b0),
        .i_valid    (w_in_valid),
        .i_data     (w_in),
        .o_ready    (w_slice_ready),
        .o_valid    (w_out_valid),
        .o_data     (w_out),
        .i_ready    (sys_rsp.w_ready)
    );

    hwd_split_slice #(
        .WIDTH(AX_W)
    ) u_ar (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_drop_skid(i_failstop),
        .i_flush    (1'b0),
        .i_valid    (ar_in_valid),
        .i_data     (req.ar),
        .o_ready    (ar_slice_ready),
        .o_valid    (ar_out_valid),
        .o_data     (ar_out),
        .i_ready    (sys_rsp.ar_ready)
    );

    hwd_split_slice #(
        .WIDTH(B_W)
    ) u_b (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_drop_skid(1'b0),
        .i_flush    (!i_core_rst_n[c]),
        .i_valid    (sys_rsp.b_valid && !i_failstop),
        .i_data     (sys_rsp.b),
        .o_ready    (b_slice_ready),
        .o_valid    (b_out_valid),
        .o_data     (b_out),
        .i_ready    (req.b_ready)
    );

    hwd_split_slice #(
        .WIDTH(R_W)
    ) u_r (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_drop_skid(1'b0),
        .i_flush    (!i_core_rst_n[c]),
        .i_valid    (sys_rsp.r_valid && !i_failstop),
        .i_data     (sys_rsp.r),
        .o_ready    (r_slice_ready),
        .o_valid    (r_out_valid),
        .o_data     (r_out),
        .i_ready    (req.r_ready)
    );

    // ------------------------------------------------------------------------
    // Strobe cut at fail-stop
    // ------------------------------------------------------------------------
    // Only the beat presented in the first fail-stop cycle keeps its strobes,
    // up to its handshake. A beat already taken into the second slice entry
    // leaves with zero strobes like the generated ones.
    logic   strobe_cut_r;
    axi_w_t w_port;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        strobe_cut_r <= 1'b0;
      end else begin
        strobe_cut_r <= i_failstop && (strobe_cut_r || !w_out_valid || sys_rsp.w_ready);
      end
    end

    always_comb begin
      w_port = axi_w_t'(w_out);
      if (strobe_cut_r) begin
        w_port.strb = '0;
      end
    end

    // ------------------------------------------------------------------------
    // Port signals
    // ------------------------------------------------------------------------
    always_comb begin
      slice_req[c]          = '0;
      slice_req[c].aw       = axi_ax_t'(aw_out);
      slice_req[c].aw_valid = aw_out_valid;
      slice_req[c].w        = w_port;
      slice_req[c].w_valid  = w_out_valid;
      slice_req[c].b_ready  = b_slice_ready || i_failstop;
      slice_req[c].ar       = axi_ax_t'(ar_out);
      slice_req[c].ar_valid = ar_out_valid;
      slice_req[c].r_ready  = r_slice_ready || i_failstop;
    end

    always_comb begin
      slice_rsp[c]          = '0;
      slice_rsp[c].aw_ready = aw_slice_ready && !stop && aw_room;
      slice_rsp[c].w_ready  = w_slice_ready && !stop && owed;
      slice_rsp[c].b        = axi_b_t'(b_out);
      slice_rsp[c].b_valid  = b_out_valid && i_core_rst_n[c];
      slice_rsp[c].ar_ready = ar_slice_ready && !stop;
      slice_rsp[c].r        = axi_r_t'(r_out);
      slice_rsp[c].r_valid  = r_out_valid && i_core_rst_n[c];
    end

    assign port_idle[c] = !owed && !aw_out_valid && !w_out_valid && !ar_out_valid &&
        !b_out_valid && !r_out_valid && aw_slice_ready && w_slice_ready && ar_slice_ready &&
        b_slice_ready && r_slice_ready;
  end

  // ==========================================================================
  // Routing
  // ==========================================================================
  // The mode changes only while every port is idle, so the select is static
  // around each handshake.
  // The commit buffer keeps BREADY and RREADY high, so both are held low
  // here until the first cycle after reset, when no port may take a transfer.
  logic running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  always_comb begin
    o_sys_req[0] = i_split ? slice_req[0] : i_cbuf_req;
    o_sys_req[1] = i_split ? slice_req[1] : '0;
    o_cbuf_rsp   = i_split ? '0 : i_sys_rsp[0];
    for (int port = 0; port < NUM_CORES; port++) begin
      o_sys_req[port].b_ready = o_sys_req[port].b_ready & running_r;
      o_sys_req[port].r_ready = o_sys_req[port].r_ready & running_r;
    end
    o_cbuf_rsp.b_valid = o_cbuf_rsp.b_valid & running_r;
    o_cbuf_rsp.r_valid = o_cbuf_rsp.r_valid & running_r;
  end
  assign o_split_rsp[0] = slice_rsp[0];
  assign o_split_rsp[1] = slice_rsp[1];

  assign o_idle         = port_idle[0] && port_idle[1];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Fail-stop cycles with the request readies high that empty a port: the
  // two beats of the W slice and a full owed queue of 16-beat bursts
  localparam int FAILSTOP_DRAIN = 2 + OWED_BURSTS * AXI_MAX_BEATS;

  logic cbuf_valid;
  logic split_valid;

  assign cbuf_valid = i_cbuf_req.aw_valid || i_cbuf_req.w_valid || i_cbuf_req.ar_valid;
  assign split_valid = i_split_req[0].aw_valid || i_split_req[0].w_valid ||
      i_split_req[0].ar_valid || i_split_req[1].aw_valid || i_split_req[1].w_valid ||
      i_split_req[1].ar_valid;

  a_switch_idle :
  assert property (disable iff (!i_rst_n) !$stable(i_split) |-> o_idle && !cbuf_valid);

  a_entry_no_request :
  assert property (disable iff (!i_rst_n) $fell(i_split) |-> !$past(split_valid));

  a_cbuf_quiet_in_split :
  assert property (disable iff (!i_rst_n) i_split |-> !cbuf_valid);

  a_port1_quiet_in_lock :
  assert property (
      !i_split |-> !(o_sys_req[1].aw_valid || o_sys_req[1].w_valid || o_sys_req[1].ar_valid ||
                     o_sys_req[1].b_ready || o_sys_req[1].r_ready));

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_port_check
    a_aw_held :
    assert property (disable iff (!i_rst_n || !i_split)
        o_sys_req[c].aw_valid && !i_sys_rsp[c].aw_ready |=>
        o_sys_req[c].aw_valid && $stable(
        g_port[c].aw_out
    ));

    a_w_held :
    assert property (disable iff (!i_rst_n || !i_split)
        o_sys_req[c].w_valid && !i_sys_rsp[c].w_ready |=>
        o_sys_req[c].w_valid && $stable(
        g_port[c].w_out
    ));

    a_ar_held :
    assert property (disable iff (!i_rst_n || !i_split)
        o_sys_req[c].ar_valid && !i_sys_rsp[c].ar_ready |=>
        o_sys_req[c].ar_valid && $stable(
        g_port[c].ar_out
    ));

    a_failstop_admits_nothing :
    assert property (disable iff (!i_rst_n)
        stop |-> !g_port[c].aw_take && !g_port[c].ar_take &&
        !(i_split_req[c].w_valid && o_split_rsp[c].w_ready));

    a_failstop_no_new_address :
    assert property (disable iff (!i_rst_n) i_failstop |-> !$rose(
        g_port[c].aw_out_valid
    ) && !$rose(
        g_port[c].ar_out_valid
    ));

    a_failstop_zero_strobes :
    assert property (disable iff (!i_rst_n)
        i_failstop && g_port[c].w_take |-> g_port[c].w_in.strb == '0);

    // The stalled W beat is written out here, because Verilator takes the
    // history of a net declared in this loop from another instance of it.
    a_failstop_strobes_cut :
    assert property (disable iff (!i_rst_n)
        i_failstop && !(o_sys_req[c].w_valid && !i_sys_rsp[c].w_ready) |=>
        !o_sys_req[c].w_valid || o_sys_req[c].w.strb == '0);

    a_failstop_no_second_read :
    assert property (disable iff (!i_rst_n || !i_split)
        i_failstop && o_sys_req[c].ar_valid && i_sys_rsp[c].ar_ready |=> !o_sys_req[c].ar_valid);

    a_no_response_in_reset :
    assert property (disable iff (!i_rst_n)
        !i_core_rst_n[c] |-> !o_split_rsp[c].b_valid && !o_split_rsp[c].r_valid);

    a_w_after_aw :
    assert property (disable iff (!i_rst_n) g_port[c].w_take |-> g_port[c].owed);

    a_owed_no_overflow :
    assert property (disable iff (!i_rst_n)
        g_port[c].owed_push |-> g_port[c].aw_room || g_port[c].owed_pop);

    a_w_last_at_length :
    assert property (disable iff (!i_rst_n)
        g_port[c].w_take |-> g_port[c].w_in.last == (g_port[c].beat_r == g_port[c].head_len));

    // Write bursts owed at the system port, and the drain after fail-stop
    logic [AXI_LEN_W-1:0] burst_len_q   [16];
    logic [          3:0] burst_head_q;
    logic [          4:0] burst_count_q;
    logic [AXI_LEN_W-1:0] burst_sent_q;
    logic [          2:0] aw_pending_q;
    int                   drain_q;
    logic                 aw_admit;
    logic                 aw_leave;
    logic                 w_leave;
    logic                 burst_end;

    assign aw_admit  = i_split_req[c].aw_valid && o_split_rsp[c].aw_ready;
    assign aw_leave  = i_split && o_sys_req[c].aw_valid && i_sys_rsp[c].aw_ready;
    assign w_leave   = i_split && o_sys_req[c].w_valid && i_sys_rsp[c].w_ready;
    assign burst_end = (burst_sent_q == burst_len_q[burst_head_q]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        burst_head_q  <= '0;
        burst_count_q <= '0;
        burst_sent_q  <= '0;
        aw_pending_q  <= '0;
        drain_q       <= 0;
      end else begin
        if (aw_admit) begin
          burst_len_q[burst_head_q+burst_count_q[3:0]] <= i_split_req[c].aw.len;
        end
        if (w_leave) begin
          burst_sent_q <= burst_end ? '0 : burst_sent_q + 1'b1;
          burst_head_q <= burst_head_q + 4'(burst_end);
        end
        burst_count_q <= burst_count_q + 5'(aw_admit) - 5'(w_leave && burst_end);
        aw_pending_q  <= aw_pending_q + 3'(aw_admit) - 3'(aw_leave);
        if (i_failstop && i_sys_rsp[c].aw_ready && i_sys_rsp[c].w_ready &&
            i_sys_rsp[c].ar_ready && drain_q < FAILSTOP_DRAIN) begin
          drain_q <= drain_q + 1;
        end
      end
    end

    a_w_owed :
    assert property (disable iff (!i_rst_n) w_leave |-> burst_count_q != '0);

    a_w_last :
    assert property (disable iff (!i_rst_n) w_leave |-> o_sys_req[c].w.last == burst_end);

    a_aw_owed :
    assert property (disable iff (!i_rst_n) aw_leave |-> aw_pending_q != '0);

    a_failstop_drain :
    assert property (disable iff (!i_rst_n)
        i_failstop && drain_q == FAILSTOP_DRAIN |-> burst_count_q == '0 && aw_pending_q == '0 &&
        !(i_split && (o_sys_req[c].aw_valid || o_sys_req[c].w_valid || o_sys_req[c].ar_valid)));

    a_owed_queue :
    assert property (disable iff (!i_rst_n)
        g_port[c].owed_count_r <= OWED_FULL &&
        g_port[c].owed_tail_r == g_port[c].owed_head_r + OWED_PTR_W'(g_port[c].owed_count_r) &&
        (g_port[c].owed || g_port[c].beat_r == '0) &&
        (!g_port[c].owed || g_port[c].beat_r <= g_port[c].head_len));

    a_idle_in_lock :
    assert property (disable iff (!i_rst_n) !i_split |-> port_idle[c]);
  end
`endif

endmodule
