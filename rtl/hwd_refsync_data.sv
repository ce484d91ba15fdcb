// ============================================================================
// hwd_refsync_data.sv  Four-phase handshake synchronizer for a data word
// ============================================================================

module hwd_refsync_data #(
    parameter int WIDTH = 1
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic [WIDTH-1:0] i_src_data,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic             o_src_synced,
    output logic [WIDTH-1:0] o_dst_data,
    output logic             o_dst_valid
);

  localparam logic [1:0] SYNC_DONE = 2'd2;

  // --------------------------------------------------------------------------
  // Source side
  // --------------------------------------------------------------------------
  logic             src_live_r;
  logic             ack_r;
  logic             req_r;
  logic             req_nxt;
  logic [WIDTH-1:0] hold_r;
  logic             hold_load;
  logic             ack_sync;
  logic [      1:0] done_r;
  logic [      1:0] done_nxt;

  // The word is sent again as soon as the previous transfer completes, so the
  // destination follows every change and refills itself after its own reset.
  assign hold_load = !req_r && !ack_sync;

  always_comb begin
    req_nxt = req_r;
    if (hold_load) begin
      req_nxt = 1'b1;
    end else if (req_r && ack_sync) begin
      req_nxt = 1'b0;
    end
  end

  // Acknowledged transfers since reset
  // The first acknowledge after a source reset can belong to a transfer from
  // before it, so only the second proves that the destination holds a word
  // captured after the reset.
  always_comb begin
    done_nxt = done_r;
    if (req_r && ack_sync && (done_r != SYNC_DONE)) begin
      done_nxt = done_r + 1'b1;
    end
  end

  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_live_r <= 1'b0;
      req_r      <= 1'b0;
      done_r     <= '0;
    end else begin
      src_live_r <= 1'b1;
      req_r      <= req_nxt;
      done_r     <= done_nxt;
    end
  end

  assign o_src_synced = done_r == SYNC_DONE;

  // The holding register has no reset, so it stays stable while the source
  // is in reset and the destination may still be sampling it.
  always_ff @(posedge i_src_clk) begin
    if (hold_load) begin
      hold_r <= i_src_data;
    end
  end

  hwd_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (ack_r),
      .o_q    (ack_sync)
  );

  // --------------------------------------------------------------------------
  // Destination side
  // --------------------------------------------------------------------------
  logic             ack_nxt;
  logic             req_sync;
  logic             src_live_sync;
  logic             take;
  logic [WIDTH-1:0] data_r;
  logic             loaded_r;
  logic             loaded_nxt;

  hwd_sync #(
      .WIDTH(2)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    ({src_live_r, req_r}),
      .o_q    ({src_live_sync, req_sync})
  );

  assign take = req_sync && !ack_r;

  always_comb begin
    ack_nxt = ack_r;
    if (take) begin
      ack_nxt = 1'b1;
    end else if (!req_sync && ack_r) begin
      ack_nxt = 1'b0;
    end

    loaded_nxt = loaded_r;
    if (!src_live_sync) begin
      loaded_nxt = 1'b0;
    end else if (take) begin
      loaded_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      ack_r    <= 1'b0;
      loaded_r <= 1'b0;
      data_r   <= '0;
    end else begin
      ack_r    <= ack_nxt;
      loaded_r <= loaded_nxt;
      if (take) begin
        data_r <= hold_r;
      end
    end
  end

  assign o_dst_data  = data_r;
  assign o_dst_valid = loaded_r;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_hold_stable :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
    req_r && !ack_sync |=> req_r && $stable(
      hold_r
  ));

  a_synced_stays :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) o_src_synced |=> o_src_synced);

  a_req_waits_ack_low :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) !req_r && ack_sync |=> !req_r);

  a_ack_waits_req_low :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) ack_r && req_sync |=> ack_r);

  a_ack_waits_req_high :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) !ack_r && !req_sync |=> !ack_r);
`endif

endmodule
