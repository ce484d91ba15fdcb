// ============================================================================
// tb_fv_vote.sv  Random core vectors for the voting property wrappers
// ============================================================================

module tb_fv_vote;
  import hwd_pkg::*;

  localparam int CYCLES = 20000;
  localparam int RESET_EVERY = 4000;

  logic             clk;
  logic             rst_n;
  logic [CMP_W-1:0] common;
  logic [      1:0] free_core;
  logic [CMP_W-1:0] one_core  [3];
  logic [CMP_W-1:0] two_core  [3];
  logic             one_take  [2];
  logic             one_clear [2];
  logic             one_reopen[2];
  logic             two_take  [2];
  logic             two_clear [2];
  logic             two_reopen[2];
  logic             two_stop  [2];
  logic             two_recover;
  logic             late;

  // ==========================================================================
  // Wrappers
  // ==========================================================================
  fv_vote #(
      .TWO_FREE(1'b0)
  ) u_one (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_core0     (one_core[0]),
      .i_core1     (one_core[1]),
      .i_core2     (one_core[2]),
      .i_free_core (free_core),
      .i_mask_take (one_take),
      .i_mask_clear(one_clear),
      .i_reopen    (one_reopen),
      .i_failstop  ('{1'b0, 1'b0}),
      .i_recover   (1'b0)
  );

  fv_vote #(
      .TWO_FREE(1'b1)
  ) u_two (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_core0     (two_core[0]),
      .i_core1     (two_core[1]),
      .i_core2     (two_core[2]),
      .i_free_core (2'd0),
      .i_mask_take (two_take),
      .i_mask_clear(two_clear),
      .i_reopen    (two_reopen),
      .i_failstop  (two_stop),
      .i_recover   (two_recover)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Admissions with a core set aside, and with one core differing
  int unsigned aside_admitted;
  int unsigned minority_admitted;

  always_ff @(posedge clk) begin
    if (rst_n && u_two.admitted && u_two.set_aside != '0) begin
      aside_admitted <= aside_admitted + 1;
    end
    if (rst_n && u_one.admitted && u_one.others_equal != '1) begin
      minority_admitted <= minority_admitted + 1;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic logic [CMP_W-1:0] random_vector();
    logic [CMP_W-1:0] vector;
    for (int word = 0; word < CMP_W; word += 32) begin
      vector[word+:32] = $urandom();
    end
    return vector;
  endfunction

  function automatic logic [CMP_W-1:0] one_flip();
    logic [CMP_W-1:0] flip;
    flip = '0;
    flip[$urandom_range(CMP_W-1)] = 1'b1;
    return flip;
  endfunction

  // Flips in two cores are mostly different bits, and now and then the same
  // bit, which forms a wrong majority that the two cores agree on
  task automatic drive_two();
    logic [CMP_W-1:0] flip;
    int               pick;
    int               other;
    for (int core = 0; core < 3; core++) two_core[core] <= common;
    pick  = $urandom_range(2);
    other = (pick + 1 + $urandom_range(1)) % 3;
    flip  = one_flip();
    case ($urandom_range(19))
      0, 1, 2: two_core[pick] <= common ^ flip;
      3: begin
        two_core[pick]  <= common ^ flip;
        two_core[other] <= common ^ one_flip();
      end
      4: begin
        two_core[pick]  <= common ^ flip;
        two_core[other] <= common ^ flip;
      end
      5: begin
        for (int core = 0; core < 3; core++) two_core[core] <= random_vector();
      end
      default: ;
    endcase
  endtask

  initial begin
    rst_n       = 1'b0;
    common      = '0;
    free_core   = 2'd0;
    one_core    = '{default: '0};
    two_core    = '{default: '0};
    one_take    = '{1'b0, 1'b0};
    one_clear   = '{1'b0, 1'b0};
    one_reopen  = '{1'b0, 1'b0};
    two_take    = '{1'b0, 1'b0};
    two_clear   = '{1'b0, 1'b0};
    two_reopen  = '{1'b0, 1'b0};
    two_stop    = '{1'b0, 1'b0};
    two_recover = 1'b0;
    late        = 1'b0;
    aside_admitted    = 0;
    minority_admitted = 0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // Block reset, with a new free core
      if (cycle % RESET_EVERY == 0) begin
        rst_n     <= 1'b0;
        free_core <= 2'($urandom_range(2));
        two_stop  <= '{1'b0, 1'b0};
      end else if (cycle % RESET_EVERY == 2) begin
        rst_n <= 1'b1;
      end

      common = random_vector();

      // Fail-stops only late in each reset period, as they close the fence
      // for the rest of it
      late = cycle % RESET_EVERY > RESET_EVERY - 1000;

      // One free core, equal to the others most of the time
      for (int core = 0; core < 3; core++) one_core[core] <= common;
      case ($urandom_range(9))
        0: one_core[free_core] <= common ^ one_flip();
        1: one_core[free_core] <= random_vector();
        default: ;
      endcase
      drive_two();

      for (int copy = 0; copy < 2; copy++) begin
        one_take[copy]   <= $urandom_range(3) == 0;
        one_clear[copy]  <= $urandom_range(49) == 0;
        one_reopen[copy] <= $urandom_range(3) != 0;
        two_take[copy]   <= $urandom_range(3) == 0;
        two_clear[copy]  <= $urandom_range(49) == 0;
        two_reopen[copy] <= $urandom_range(3) != 0;
        two_stop[copy]   <= two_stop[copy] || (late && $urandom_range(299) == 0);
      end
      two_recover <= $urandom_range(199) == 0;
    end

    $display("tb_fv_vote: %0d cycles done, %0d admitted with a core set aside, %0d with a minority",
             CYCLES, aside_admitted, minority_admitted);
    if (aside_admitted == 0 || minority_admitted == 0) $error("tb_fv_vote: a case was not reached");
    else $display("PASS");
    $finish;
  end

endmodule
