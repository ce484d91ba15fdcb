// ============================================================================
// fv_cop.sv  Coprocessor buffer transfer properties
// ============================================================================

module fv_cop #(
    parameter int WIDTH = 2
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_flush,
    input logic             i_take_allow,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_give_allow,
    input logic             i_ready,
    // Payload value that is followed through the buffer
    input logic [WIDTH-1:0] i_symbol
);

  // ==========================================================================
  // Buffer
  // ==========================================================================
  logic             ready;
  logic             valid;
  logic [WIDTH-1:0] data;

  hwd_cop_buf #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_take_allow(i_take_allow),
      .i_valid     (i_valid),
      .i_data      (i_data),
      .o_ready     (ready),
      .i_give_allow(i_give_allow),
      .o_valid     (valid),
      .o_data      (data),
      .i_ready     (i_ready)
  );

  // ==========================================================================
  // Reset and symbol
  // ==========================================================================
  // One reset cycle at the start of every trace, and reset free after it
`ifdef FORMAL
  logic started_r = 1'b0;

  always @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always @(*) begin
    if (!started_r) assume (!i_rst_n);
  end

  always @(posedge i_clk) begin
    if (started_r) assume (i_symbol == $past(i_symbol));
  end
`endif

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Entries held, counted from the handshakes at the two sides
  logic       push;
  logic       pop;
  logic       clear;
  logic [1:0] count_r;

  assign push  = i_valid && ready;
  assign pop   = valid && i_ready;
  assign clear = !i_rst_n || i_flush;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + 2'(push) - 2'(pop);
    end
  end

  // The symbol enters at most once between resets. Its place is the number
  // of entries still ahead of it.
  logic       symbol_in;
  logic       entered_r;
  logic       inside_r;
  logic       queued_r;
  logic [1:0] ahead_r;

  assign symbol_in = push && (i_data == i_symbol);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entered_r <= 1'b0;
    end else if (symbol_in) begin
      entered_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear) begin
      inside_r <= 1'b0;
      queued_r <= 1'b0;
      ahead_r  <= '0;
    end else if (symbol_in) begin
      inside_r <= 1'b1;
      queued_r <= count_r != 2'(pop);
      ahead_r  <= count_r - 2'(pop);
    end else if (inside_r && pop) begin
      if (ahead_r == '0) inside_r <= 1'b0;
      else ahead_r <= ahead_r - 1'b1;
    end
  end

`ifdef FORMAL
  always @(*) begin
    if (i_rst_n) assume (!(entered_r && symbol_in));
  end
`endif

  // History for the properties that span two cycles
  logic             cleared_r;
  logic             waiting_r;
  logic             passed_r;
  logic [WIDTH-1:0] data_r;

  always_ff @(posedge i_clk) begin
    cleared_r <= clear;
    waiting_r <= !clear && valid && !i_ready;
    passed_r  <= !clear && push && pop;
    data_r    <= data;
  end

  // ==========================================================================
  // Proved properties
  // ==========================================================================
  // Nothing is taken while the input side is closed or the buffer is full
  p_take_closed :
  assert property (@(posedge i_clk) !i_rst_n || !ready || i_take_allow);

  p_take_full :
  assert property (@(posedge i_clk) !i_rst_n || !ready || count_r != 2'd2);

  // No entry is shown while the output side is closed, apart from one shown
  // before it closed, and nothing is given from an empty buffer
  p_give_closed :
  assert property (@(posedge i_clk) !i_rst_n || !valid || i_give_allow || waiting_r);

  p_give_held :
  assert property (@(posedge i_clk) !i_rst_n || !valid || count_r != '0);

  // The symbol leaves exactly when every older entry has left
  p_order :
  assert property (@(posedge i_clk)
      !i_rst_n || !pop || ((inside_r && ahead_r == '0) == (data == i_symbol)));

  // Each open side passes a transfer in every cycle that it can
  p_ready_room :
  assert property (@(posedge i_clk) !i_rst_n || !i_take_allow || count_r == 2'd2 || ready);

  p_valid_held :
  assert property (@(posedge i_clk) !i_rst_n || !i_give_allow || count_r == '0 || valid);

  p_pass :
  assert property (@(posedge i_clk)
      !i_rst_n || !passed_r || !i_take_allow || !i_give_allow || (ready && valid));

  // A presented entry stays until its handshake
  p_hold :
  assert property (@(posedge i_clk)
      !i_rst_n || !waiting_r || i_flush || (valid && data == data_r));

  p_zero :
  assert property (@(posedge i_clk) !i_rst_n || valid || data == '0);

  p_empty :
  assert property (@(posedge i_clk) !i_rst_n || !cleared_r || (!valid && ready == i_take_allow));

  // ==========================================================================
  // Covers
  // ==========================================================================
  logic full_r;

  always_ff @(posedge i_clk) begin
    full_r <= !clear && count_r == 2'd2 && pop;
  end

  c_full :
  cover property (@(posedge i_clk) i_rst_n && i_take_allow && count_r == 2'd2);

  c_back_to_back :
  cover property (@(posedge i_clk) i_rst_n && passed_r && push && pop);

  c_full_pass :
  cover property (@(posedge i_clk) i_rst_n && full_r && push && pop);

  c_symbol_behind :
  cover property (@(posedge i_clk) i_rst_n && pop && inside_r && ahead_r == '0 && queued_r);

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================
`ifndef FORMAL
  default clocking @(posedge i_clk);
  endclocking

  a_take_closed :
  assert property (disable iff (!i_rst_n) ready |-> i_take_allow);

  a_take_full :
  assert property (disable iff (!i_rst_n) ready |-> count_r != 2'd2);

  a_give_closed :
  assert property (disable iff (!i_rst_n) valid |-> i_give_allow || waiting_r);

  a_give_held :
  assert property (disable iff (!i_rst_n) valid |-> count_r != '0);

  a_order :
  assert property (disable iff (!i_rst_n)
                   pop |-> (inside_r && ahead_r == '0) == (data == i_symbol));

  a_ready_room :
  assert property (disable iff (!i_rst_n) i_take_allow && count_r != 2'd2 |-> ready);

  a_valid_held :
  assert property (disable iff (!i_rst_n) i_give_allow && count_r != '0 |-> valid);

  a_pass :
  assert property (disable iff (!i_rst_n)
                   !i_flush && push && pop |=> !i_take_allow || !i_give_allow || (ready && valid));

  a_hold :
  assert property (disable iff (!i_rst_n)
                   !i_flush && valid && !i_ready |=> i_flush || (valid && data == data_r));

  a_zero :
  assert property (disable iff (!i_rst_n) !valid |-> data == '0);

  a_empty :
  assert property (!i_rst_n || i_flush |=> !i_rst_n || (!valid && ready == i_take_allow));
`endif

endmodule
