// ============================================================================
// tb_fv_rsq_tmr.sv  Random inputs for the 3-core sequencer wrapper
// ============================================================================

module tb_fv_rsq_tmr;
  import hwd_pkg::*;

  localparam int CYCLES = 100000;
  localparam int RESET_EVERY = 10000;

  logic                 clk;
  logic                 rst_n;
  logic [          2:0] fault_limit;
  logic [         18:0] level;
  logic [MAX_CORES-1:0] minor;

  // Every input but the limit, the verdict and idle is a random level. The
  // capture asserts that the block is idle.
  fv_rsq_tmr u_fv (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_epoch_timer    (8'd60),
      .i_selftest_period(8'd40),
      .i_fault_limit    (fault_limit),
      .i_clear_epochs   (8'd2),
      .i_sw_close       (level[0]),
      .i_cbuf_hw        (level[1]),
      .i_undo_hw        (level[2]),
      .i_ni_pending     (level[3]),
      .i_halted         (level[4]),
      .i_quiet          (level[5]),
      .i_cap_done       (level[6]),
      .i_rest_done      (level[7]),
      .i_replay_done    (level[8]),
      .i_drained        (level[9]),
      .i_release_idle   (level[10]),
      .i_slot_wait      (level[11]),
      .i_test_done      (level[12]),
      .i_test_pass      (level[13]),
      .i_recover_req    (level[14]),
      .i_failstop       (level[15]),
      .i_minor          (minor),
      .i_selftest_req   (level[16]),
      .i_split_req      (level[17]),
      .i_split_src      (level[18]),
      .i_idle           (1'b1)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n       = 1'b0;
    fault_limit = 3'd4;
    level       = '0;
    minor       = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % RESET_EVERY == 0) begin
        rst_n       <= 1'b0;
        fault_limit <= 3'($urandom_range(7));
      end else if (cycle % RESET_EVERY == 3) begin
        rst_n <= 1'b1;
      end

      // Answers often, triggers now and then, faults rarely
      level[13:0] <= 14'($urandom()) | 14'($urandom()) | 14'b11_0111_1111_0000;
      level[0]    <= $urandom_range(199) == 0;
      level[1]    <= $urandom_range(499) == 0;
      level[2]    <= $urandom_range(499) == 0;
      level[3]    <= $urandom_range(999) == 0;
      level[13]   <= $urandom_range(99) != 0;
      level[14]   <= $urandom_range(999) == 0;
      level[15]   <= $urandom_range(29999) == 0;
      level[16]   <= $urandom_range(999) == 0;
      level[17]   <= $urandom_range(4999) == 0;
      level[18]   <= $urandom_range(1) == 0;

      // Mostly one core named, now and then two
      case ($urandom_range(299))
        0, 1, 2: minor <= MAX_CORES'(1) << $urandom_range(MAX_CORES - 1);
        3: minor <= MAX_CORES'($urandom_range(7));
        default: minor <= '0;
      endcase
    end

    $display("tb_fv_rsq_tmr: %0d cycles done", CYCLES);
    $display("PASS");
    $finish;
  end

endmodule
