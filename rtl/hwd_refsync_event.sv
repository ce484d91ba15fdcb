// ============================================================================
// hwd_refsync_event.sv  Four-phase handshake synchronizer for event pulses
// ============================================================================

module hwd_refsync_event #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic [WIDTH-1:0] i_src_event,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic [WIDTH-1:0] o_dst_event
);

  localparam int SETTLE_W = $clog2(STAGES + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_DONE = SETTLE_W'(STAGES);

  // --------------------------------------------------------------------------
  // Source side
  // --------------------------------------------------------------------------
  logic             src_live_r;
  logic             ack_r;
  logic             req_r;
  logic             req_nxt;
  logic [WIDTH-1:0] pending_r;
  logic [WIDTH-1:0] pending_nxt;
  logic [WIDTH-1:0] hold_r;
  logic [WIDTH-1:0] events;
  logic             send;
  logic             ack_sync;

  // Events that arrive while a transfer is in flight are merged into one.
  assign events = pending_r | i_src_event;
  assign send   = !req_r && !ack_sync && (|events);

  always_comb begin
    req_nxt     = req_r;
    pending_nxt = events;
    if (send) begin
      req_nxt     = 1'b1;
      pending_nxt = '0;
    end else if (req_r && ack_sync) begin
      req_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_live_r <= 1'b0;
      req_r      <= 1'b0;
      pending_r  <= '0;
    end else begin
      src_live_r <= 1'b1;
      req_r      <= req_nxt;
      pending_r  <= pending_nxt;
    end
  end

  // No reset, so the word stays stable while the destination may sample it
  always_ff @(posedge i_src_clk) begin
    if (send) begin
      hold_r <= events;
    end
  end

  hwd_sync #(
      .WIDTH (1),
      .STAGES(STAGES)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (ack_r),
      .o_q    (ack_sync)
  );

  // --------------------------------------------------------------------------
  // Destination side
  // --------------------------------------------------------------------------
  logic                ack_nxt;
  logic                req_sync;
  logic                src_live_sync;
  logic [SETTLE_W-1:0] settle_r;
  logic                settled;
  logic                armed_r;
  logic                take;
  logic [   WIDTH-1:0] event_r;

  hwd_sync #(
      .WIDTH (2),
      .STAGES(STAGES)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    ({src_live_r, req_r}),
      .o_q    ({src_live_sync, req_sync})
  );

  // A request already high when the destination leaves reset belongs to
  // events from before that reset. It is acknowledged but not delivered, to
  // avoid a repeated kick.
  assign settled = settle_r == SETTLE_DONE;
  assign take    = settled && req_sync && !ack_r;

  always_comb begin
    ack_nxt = ack_r;
    if (take) begin
      ack_nxt = 1'b1;
    end else if (!req_sync && ack_r) begin
      ack_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      settle_r <= '0;
      armed_r  <= 1'b0;
      ack_r    <= 1'b0;
      event_r  <= '0;
    end else begin
      if (!settled) begin
        settle_r <= settle_r + 1'b1;
      end
      if (settled && !req_sync) begin
        armed_r <= 1'b1;
      end
      ack_r   <= ack_nxt;
      event_r <= (take && armed_r && src_live_sync) ? hold_r : '0;
    end
  end

  assign o_dst_event = event_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_hold_stable :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
    req_r && !ack_sync |=> req_r && $stable(
      hold_r
  ));

  a_req_waits_ack_low :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) !req_r && ack_sync |=> !req_r);

  a_no_event_lost :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
    |i_src_event |=> |pending_r || (req_r && !$past(
      req_r
  )));

  a_ack_waits_req_low :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) ack_r && req_sync |=> ack_r);

  a_ack_waits_req_high :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) !ack_r && !req_sync |=> !ack_r);
`endif

endmodule
