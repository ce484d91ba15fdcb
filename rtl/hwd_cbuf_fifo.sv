// ============================================================================
// hwd_cbuf_fifo.sv  Flop FIFO for the commit buffer ingress
// ============================================================================

module hwd_cbuf_fifo #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 8,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [DEPTH-1:0] rd_hot_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] count_r;

  function automatic logic [PTR_W-1:0] step(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      rd_hot_r <= DEPTH'(1'b1);
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) wr_ptr_r <= step(wr_ptr_r);
      if (i_pop) begin
        rd_ptr_r <= step(rd_ptr_r);
        rd_hot_r <= {rd_hot_r[DEPTH-2:0], rd_hot_r[DEPTH-1]};
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // Payload is not reset
  always_ff @(posedge i_clk) begin
    if (i_push) mem_r[wr_ptr_r] <= i_data;
  end

  // Head read
  // The head is selected by a one-hot copy of the read pointer, so the wide
  // payload sees one AND-OR level instead of a binary multiplexer tree.
  always_comb begin
    o_data = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (rd_hot_r[e]) o_data |= mem_r[e];
    end
  end

  assign o_valid = (count_r != '0);
  assign o_count = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && !i_pop |-> count_r < FULL);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_read_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_hot_r == (DEPTH'(1'b1) << rd_ptr_r));
`endif

endmodule
