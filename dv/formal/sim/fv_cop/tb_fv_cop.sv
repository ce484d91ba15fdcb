// ============================================================================
// tb_fv_cop.sv  Random traffic for the coprocessor buffer wrapper
// ============================================================================

module tb_fv_cop;

  localparam int CYCLES = 200000;
  localparam int PERIOD = 500;
  localparam int WIDTH = 4;

  logic             clk;
  logic             rst_n;
  logic             flush;
  logic             take_allow;
  logic             valid;
  logic [WIDTH-1:0] data;
  logic             give_allow;
  logic             ready;
  logic [WIDTH-1:0] symbol;

  fv_cop #(
      .WIDTH(WIDTH)
  ) u_fv (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_flush     (flush),
      .i_take_allow(take_allow),
      .i_valid     (valid),
      .i_data      (data),
      .i_give_allow(give_allow),
      .i_ready     (ready),
      .i_symbol    (symbol)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Random sides
  // --------------------------------------------------------------------------
  // Each period draws its own odds, so that some periods stream at full
  // rate and others stall or close a side for long stretches.
  int unsigned             valid_odds;
  int unsigned             ready_odds;
  int unsigned             close_odds;
  logic        [WIDTH-1:0] data_pick;
  logic                    symbol_pick;
  int unsigned             cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_allow <= 1'b1;
      give_allow <= 1'b1;
    end else begin
      // Closes last a few cycles
      if ($urandom_range(99) < close_odds) take_allow <= !take_allow;
      if ($urandom_range(99) < close_odds) give_allow <= !give_allow;
    end
    valid       <= $urandom_range(99) < valid_odds;
    ready       <= $urandom_range(99) < ready_odds;
    flush       <= $urandom_range(499) == 0;
    data_pick   <= WIDTH'($urandom());
    symbol_pick <= $urandom_range(7) == 0;
  end

  // The symbol is sent once per period, every other value any number of times
  always_comb begin
    data = data_pick;
    if (u_fv.entered_r || !symbol_pick) begin
      if (data == symbol) data = symbol + 1'b1;
    end else begin
      data = symbol;
    end
  end

  // --------------------------------------------------------------------------
  // Run with a block reset every period
  // --------------------------------------------------------------------------
  int unsigned passed = 0;
  int unsigned back_to_back = 0;
  int unsigned full = 0;
  int unsigned symbols = 0;

  always @(posedge clk) begin
    if (rst_n && u_fv.pop) passed++;
    if (rst_n && u_fv.passed_r && u_fv.push && u_fv.pop) back_to_back++;
    if (rst_n && u_fv.count_r == 2'd2 && take_allow) full++;
    if (rst_n && u_fv.pop && u_fv.data == symbol) symbols++;
  end

  initial begin
    rst_n = 1'b0;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % PERIOD == 0) begin
        rst_n      <= 1'b0;
        symbol     <= WIDTH'($urandom());
        valid_odds <= $urandom_range(100, 20);
        ready_odds <= $urandom_range(100, 20);
        close_odds <= $urandom_range(20);
      end else if (cycle % PERIOD == 2) begin
        rst_n <= 1'b1;
      end
    end

    $display("tb_fv_cop: %0d cycles, %0d transfers passed, %0d back to back, %0d full, %0d symbols",
             CYCLES, passed, back_to_back, full, symbols);
    if (back_to_back == 0 || full == 0 || symbols == 0) begin
      $display("FAIL: a case of the buffer was not reached");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
