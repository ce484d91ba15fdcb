// ============================================================================
// hwd_cop_buf.sv  Two-entry buffer with registered valid and ready
// ============================================================================

module hwd_cop_buf #(
    parameter int WIDTH = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Input side
    input  logic             i_take_allow,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_ready,

    // Output side
    input  logic             i_give_allow,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready
);

  localparam int DEPTH = 2;
  localparam int COUNT_W = 2;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  // The valid and ready are flops of their own, loaded from the next count,
  // so neither side sees a path from the other side's handshake.
  logic               push;
  logic               pop;
  logic               head_r;
  logic               tail_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               valid_r;
  logic               ready_r;
  logic               shown_r;

  // Closing the output side stops the next entry, never one already shown.
  // Only a reset or flush takes a shown entry back.
  assign o_ready = ready_r & i_take_allow;
  assign o_valid = valid_r & (i_give_allow | (shown_r & i_rst_n & !i_flush));
  assign push    = i_valid & o_ready;
  assign pop     = o_valid & i_ready;

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r  <= 1'b0;
      tail_r  <= 1'b0;
      count_r <= '0;
      valid_r <= 1'b0;
      ready_r <= 1'b1;
      shown_r <= 1'b0;
    end else begin
      head_r  <= head_r ^ pop;
      tail_r  <= tail_r ^ push;
      count_r <= count_nxt;
      valid_r <= count_nxt != '0;
      ready_r <= count_nxt != FULL;
      shown_r <= o_valid & !i_ready;
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================
  logic [WIDTH-1:0] entry_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[tail_r] <= i_data;
    end
  end

  // The payload is 0 while the valid is low
  assign o_data = entry_r[head_r] & {WIDTH{o_valid}};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Reference queue for the order check
  logic [  WIDTH-1:0] model_r       [DEPTH];
  logic [COUNT_W-1:0] model_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      model_count_r <= '0;
    end else begin
      if (pop) begin
        model_r[0] <= model_r[1];
      end
      if (push) begin
        model_r[int'(model_count_r)-int'(pop)] <= i_data;
      end
      model_count_r <= count_nxt;
    end
  end

  a_flags_follow_count :
  assert property (disable iff (!i_rst_n) valid_r == (count_r != '0) && ready_r == (count_r != FULL));

  a_no_overflow :
  assert property (disable iff (!i_rst_n) push |-> count_r != FULL);

  a_no_underflow :
  assert property (disable iff (!i_rst_n) pop |-> count_r != '0);

  a_count_in_range :
  assert property (disable iff (!i_rst_n) count_r <= FULL);

  a_order_kept :
  assert property (disable iff (!i_rst_n) o_valid |-> o_data == model_r[0]);

  a_valid_held :
  assert property (disable iff (!i_rst_n)
      o_valid && !i_ready && !i_flush ##1 !i_flush |-> o_valid && $stable(
      o_data
  ));

  a_empty_after_flush :
  assert property ((!i_rst_n || i_flush) |=> count_r == '0 && !valid_r);

  a_nothing_taken_when_closed :
  assert property (!i_take_allow |-> !o_ready);

  a_nothing_shown_when_closed :
  assert property (!i_give_allow && !shown_r |-> !o_valid);

  a_payload_zero_when_idle :
  assert property (!o_valid |-> o_data == '0);
`endif

endmodule
