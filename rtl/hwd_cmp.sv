// ============================================================================
// hwd_cmp.sv  Duplicated output comparator with two-phase self-test
// ============================================================================

module hwd_cmp
  import hwd_pkg::*;
  import hwd_tr_tree_pkg::*;
#(
    parameter  int CORES  = 2,
    localparam int VOTE_W = 3
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [      CMP_W-1:0] i_a,
    input  logic [      CMP_W-1:0] i_b,
    input  logic [      CMP_W-1:0] i_c,
    input  logic [     VOTE_W-1:0] i_mask               [2],
    output logic [     VOTE_W-1:0] o_minor              [2],
    input  logic                   i_test_start,
    input  logic                   i_test_abort,
    output logic                   o_test_busy,
    output logic                   o_test_done,
    output logic                   o_test_pass,
    output tr_t                    o_alarm              [2],
    output tr_t                    o_src_alarm          [2],
    output tr_t                    o_src_test,
    output logic                   o_test_failed,
    output logic                   o_gate_test,
    input  logic                   i_gate_probe         [2],
    output logic                   o_fence_reopen       [2],
    output logic                   o_fence_failstop     [2],
    output logic                   o_fence_close,
    output logic                   o_fence_failstop_test,
    // TCM check-bit compare of every bank
    output logic                   o_check_test,
    output logic [ECC_CHECK_W-1:0] o_check_a,
    output logic [ECC_CHECK_W-1:0] o_check_b,
    input  logic [  TCM_BANKS-1:0] i_check_diff
);

  // --------------------------------------------------------------------------
  // Tree and self-test schedule
  // --------------------------------------------------------------------------
  // 591 leaves make ten levels of cells. The register after level five
  // leaves five cell levels behind the input register and five ahead of the
  // alarm register.
  localparam int TREE_PIPE_LEVEL = 5;

  // Three cores change the loads from step 13 on and add verdict steps,
  // and the fence steps move into the longer test
  localparam bit TRIPLE = (CORES == 3);
  localparam int TRIPLE_STEPS = 38;
  localparam int TRIPLE_SPAN = 2 ** $clog2(TRIPLE_STEPS);
  localparam int STEPS = TRIPLE ? TRIPLE_STEPS : 24;
  localparam int STEP_W = $clog2(STEPS);
  localparam int STEP_SPAN = 2 ** STEP_W;
  localparam logic [STEP_W-1:0] FIRST_STEP = '0;
  localparam logic [STEP_W-1:0] LIVE_FIRST = STEP_W'(STEPS - 4);
  localparam logic [STEP_W-1:0] CHECK_FIRST = STEP_W'(CMP_LAT);
  localparam logic [STEP_W-1:0] CHECK_LAST = STEP_W'(STEPS - 2);
  localparam logic [STEP_W-1:0] GATE_FIRST = STEP_W'(4);
  localparam logic [STEP_W-1:0] DONE_STEP = STEP_W'(STEPS - 1);
  localparam int FLUSH_W = $clog2(CMP_LAT + 1);
  localparam logic [FLUSH_W-1:0] FLUSH_CYCLES = FLUSH_W'(CMP_LAT);

  // Load of one copy's input registers. A code load inverts the vectors of
  // the cores it names. ZEROS puts all zeros on a and c and all ones on b, so
  // every leaf is 00, and ONES the reverse, so every leaf is 11.
  typedef enum logic [1:0] {
    LIVE  = 2'd0,
    CODE  = 2'd1,
    ZEROS = 2'd2,
    ONES  = 2'd3
  } load_e;

  // One step of the test. A field with a value per copy holds copy 1 on the
  // left, and a core mask holds core 0 in bit 0.
  typedef struct packed {
    load_e [1:0]            load;
    logic [1:0][VOTE_W-1:0] invert;
    logic [1:0]             error;     // alarm word expected non-code
    logic [1:0][VOTE_W-1:0] name;      // names expected from the verdict stage
    logic [1:0]             reopen;
    logic [1:0]             failstop;
    logic                   close;
    logic                   open;      // both gate probes expected high
    logic                   pair;      // check-bit pair sent
    logic [ECC_CHECK_W-1:0] check_a;
    logic [ECC_CHECK_W-1:0] check_b;
    logic                   verdict;   // bank verdicts checked
    logic                   differ;    // every bank expected to differ
  } step_t;

  // Verdict columns of a 3-core step. Mask, flip and split go with the load
  // like invert, and minor is checked with the names.
  typedef struct packed {
    logic [1:0][VOTE_W-1:0] mask;   // cores set aside in place of i_mask
    logic [1:0]             flip;   // alarm word sent with both rails inverted
    logic [1:0]             split;  // each inverted core on its own third of the leaves
    logic [1:0][VOTE_W-1:0] minor;  // minority expected from the verdict stage
  } vote_t;

  typedef struct packed {
    step_t step;
    vote_t vote;
  } triple_step_t;

  // verilog_format: off
  // Rows past the last step are reached only from an upset step register
  localparam step_t PAST_END =
          '{'{LIVE,  LIVE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0};

  // Loads and checks of each step with two cores. The columns follow step_t,
  // with the fail-stop terms under stop and the single bits close, open,
  // pair, verdict and differ under cl, op, pr, vd and df. The alarm word of a
  // load is checked three steps later, and every non-code word and fail-stop
  // pulse meets an open fence. Outside the pairs the check-bit sides differ,
  // so that a test select stuck on marks every write uncorrectable rather
  // than blinding the compare.
  localparam step_t PAIR_SCHEDULE[STEP_SPAN] = '{
      //    load             invert             error  name               reopen stop   cl op pr a      b      vd df
      0:  '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0},
      1:  '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0},
      2:  '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0},
      3:  '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0},
      4:  '{'{CODE,  ZEROS}, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 1, 1, 8'h00, 8'h00, 0, 0},
      5:  '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 1, 1, 8'hff, 8'hff, 0, 0},
      6:  '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 1, 1, 8'h01, 8'h00, 0, 0},
      7:  '{'{ZEROS, CODE }, '{3'b000, 3'b000}, 2'b01, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 1, 8'h00, 8'h02, 1, 0},
      8:  '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b01, 2'b00, 0, 0, 1, 8'h04, 8'h00, 1, 0},
      9:  '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 1, 8'h00, 8'h08, 1, 1},
      10: '{'{CODE,  ONES }, '{3'b000, 3'b000}, 2'b10, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 1, 8'h10, 8'h00, 1, 1},
      11: '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b10, 2'b00, 0, 0, 1, 8'h00, 8'h20, 1, 1},
      12: '{'{ONES,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 1, 8'h40, 8'h00, 1, 1},
      13: '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b01, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 1, 8'h00, 8'h80, 1, 1},
      14: '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 1, 1},
      15: '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b10, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 1, 1},
      16: '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 1, 1},
      17: '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b01, 0, 0, 0, 8'h00, 8'h01, 0, 0},
      18: '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0},
      19: '{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b10, 0, 0, 0, 8'h00, 8'h01, 0, 0},
      20: '{'{LIVE,  LIVE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0},
      21: '{'{LIVE,  LIVE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 1, 1, 0, 8'h00, 8'h01, 0, 0},
      22: '{'{LIVE,  LIVE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0},
      23: '{'{LIVE,  LIVE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0},
      default: PAST_END
  };

  // With three cores a ZEROS or ONES load names core 1 in one copy only, so
  // both no-majority words are non-code. Steps 13 and 15 name core 0 in copy
  // 0 and core 2 in copy 1 alone, so the copies disagree on one core.
  //
  // From step 16 every load inverts the same cores in both copies. Cores 0
  // and 2 are inverted in three code phases each, which gives every majority
  // leaf both values of every core. A minority sets its core aside for the
  // next verdict, and a mask sets a core aside in one copy only, so that one
  // alarm word is non-code while the other is a code word in steps 20, 22,
  // 24 and 26, each behind a reopen. The vote columns follow the step
  // columns as mask, flip, split and minor.
  localparam triple_step_t TRIPLE_PAST_END = '{PAST_END, '0};

  localparam triple_step_t TRIPLE_SCHEDULE[TRIPLE_SPAN] = '{
      //    load               invert             error  name               reopen stop   cl op pr a      b      vd df     mask               flip   split  minor
      0:  '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      1:  '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b01, 2'b00, '{3'b000, 3'b000}}},
      2:  '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b10, 2'b00, '{3'b000, 3'b000}}},
      3:  '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      4:  '{'{'{CODE,  ZEROS}, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 1, 1, 8'h00, 8'h00, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      5:  '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 1, 1, 8'hff, 8'hff, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      6:  '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 1, 1, 8'h01, 8'h00, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      7:  '{'{'{ZEROS, CODE }, '{3'b000, 3'b000}, 2'b11, '{3'b000, 3'b010}, 2'b00, 2'b00, 0, 0, 1, 8'h00, 8'h02, 1, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      8:  '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b01, 2'b00, 0, 0, 1, 8'h04, 8'h00, 1, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      9:  '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 1, 8'h00, 8'h08, 1, 1}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      10: '{'{'{CODE,  ONES }, '{3'b000, 3'b000}, 2'b11, '{3'b010, 3'b000}, 2'b00, 2'b00, 0, 0, 1, 8'h10, 8'h00, 1, 1}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      11: '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b10, 2'b00, 0, 0, 1, 8'h00, 8'h20, 1, 1}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      12: '{'{'{ONES,  CODE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 1, 8'h40, 8'h00, 1, 1}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      13: '{'{'{CODE,  CODE }, '{3'b000, 3'b001}, 2'b11, '{3'b000, 3'b010}, 2'b00, 2'b00, 0, 0, 1, 8'h00, 8'h80, 1, 1}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      14: '{'{'{CODE,  CODE }, '{3'b001, 3'b001}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 1, 1}, '{'{3'b000, 3'b100}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      15: '{'{'{CODE,  CODE }, '{3'b100, 3'b000}, 2'b11, '{3'b010, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 1, 1}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      16: '{'{'{CODE,  CODE }, '{3'b001, 3'b001}, 2'b11, '{3'b000, 3'b001}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 1, 1}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      17: '{'{'{CODE,  CODE }, '{3'b010, 3'b010}, 2'b01, '{3'b001, 3'b001}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b010, 3'b000}, 2'b00, 2'b00, '{3'b001, 3'b000}}},
      18: '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b11, '{3'b100, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      19: '{'{'{CODE,  CODE }, '{3'b100, 3'b100}, 2'b00, '{3'b001, 3'b001}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b010}, 2'b01, 2'b00, '{3'b001, 3'b001}}},
      20: '{'{'{CODE,  CODE }, '{3'b100, 3'b100}, 2'b01, '{3'b010, 3'b010}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      21: '{'{'{CODE,  CODE }, '{3'b100, 3'b100}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b001, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      22: '{'{'{CODE,  CODE }, '{3'b010, 3'b010}, 2'b01, '{3'b100, 3'b100}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b100, 3'b000}}},
      23: '{'{'{CODE,  CODE }, '{3'b001, 3'b001}, 2'b00, '{3'b100, 3'b100}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b001}, 2'b10, 2'b00, '{3'b000, 3'b100}}},
      24: '{'{'{CODE,  CODE }, '{3'b100, 3'b100}, 2'b10, '{3'b100, 3'b100}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      25: '{'{'{CODE,  CODE }, '{3'b100, 3'b100}, 2'b00, '{3'b010, 3'b010}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b010, 3'b010}}},
      26: '{'{'{CODE,  CODE }, '{3'b010, 3'b010}, 2'b10, '{3'b001, 3'b001}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      27: '{'{'{CODE,  CODE }, '{3'b010, 3'b010}, 2'b00, '{3'b100, 3'b100}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b100, 3'b100}}},
      28: '{'{'{CODE,  CODE }, '{3'b011, 3'b011}, 2'b00, '{3'b100, 3'b100}, 2'b00, 2'b01, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b11, '{3'b000, 3'b000}}},
      29: '{'{'{CODE,  CODE }, '{3'b101, 3'b101}, 2'b00, '{3'b010, 3'b010}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b11, '{3'b010, 3'b010}}},
      30: '{'{'{CODE,  CODE }, '{3'b110, 3'b110}, 2'b00, '{3'b010, 3'b010}, 2'b00, 2'b10, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b11, '{3'b000, 3'b000}}},
      31: '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b11, '{3'b011, 3'b011}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      32: '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b11, '{3'b101, 3'b101}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      33: '{'{'{CODE,  CODE }, '{3'b000, 3'b000}, 2'b11, '{3'b110, 3'b110}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      34: '{'{'{LIVE,  LIVE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b11, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      35: '{'{'{LIVE,  LIVE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 1, 1, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      36: '{'{'{LIVE,  LIVE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      37: '{'{'{LIVE,  LIVE }, '{3'b000, 3'b000}, 2'b00, '{3'b000, 3'b000}, 2'b00, 2'b00, 0, 0, 0, 8'h00, 8'h01, 0, 0}, '{'{3'b000, 3'b000}, 2'b00, 2'b00, '{3'b000, 3'b000}}},
      default: TRIPLE_PAST_END
  };
  // verilog_format: on

  localparam column_table_t COLUMN = leaf_columns(CMP_W);

  function automatic logic [CMP_W-1:0] third(int core);
    logic [CMP_W-1:0] leaves;
    for (int leaf = 0; leaf < CMP_W; leaf++) begin
      leaves[leaf] = (leaf % VOTE_W) == core;
    end
    return leaves;
  endfunction

  localparam logic [CMP_W-1:0] THIRDS[VOTE_W] = '{third(0), third(1), third(2)};

  function automatic logic [CMP_W-1:0] code_pattern(logic [PHASE_W-1:0] phase);
    logic [CMP_W-1:0] pattern;
    for (int leaf = 0; leaf < CMP_W; leaf++) begin
      pattern[leaf] = COLUMN[leaf][phase];
    end
    return pattern;
  endfunction

  localparam logic [CMP_W-1:0] CODE_PATTERN[TREE_PHASES] = '{
      code_pattern(2'd0),
      code_pattern(2'd1),
      code_pattern(2'd2),
      code_pattern(2'd3)
  };

  // --------------------------------------------------------------------------
  // Self-test sequencer
  // --------------------------------------------------------------------------
  logic              busy_r;
  logic              busy_nxt;
  logic [STEP_W-1:0] step_r;
  logic [STEP_W-1:0] step_nxt;
  logic              test_start;
  logic              test_abort;
  logic              test_done;

  // A recover request or a fail-stop inside the window ends the test without
  // a verdict, so the recovery is not taken as a failed test and its fence
  // stays closed. A miss found before the abort still fails the test, because
  // the fault that the test found may itself be what raised the fail-stop.
  assign test_start = i_test_start & ~busy_r & ~i_test_abort;
  assign test_abort = busy_r & i_test_abort;
  assign test_done  = busy_r & (step_r == DONE_STEP) & ~i_test_abort;

  always_comb begin
    busy_nxt = busy_r;
    step_nxt = step_r;
    if (test_start) begin
      busy_nxt = 1'b1;
      step_nxt = FIRST_STEP;
    end else if (test_done || test_abort) begin
      busy_nxt = 1'b0;
      step_nxt = FIRST_STEP;
    end else if (busy_r) begin
      step_nxt = step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= FIRST_STEP;
    end else begin
      busy_r <= busy_nxt;
      step_r <= step_nxt;
    end
  end

  // Loads and checks of the current step
  step_t row;

  if (TRIPLE) begin : g_triple_row
    assign row = TRIPLE_SCHEDULE[step_r].step;
  end else begin : g_pair_row
    assign row = PAIR_SCHEDULE[step_r];
  end

  // --------------------------------------------------------------------------
  // Alarm mask after an abort
  // --------------------------------------------------------------------------
  // The test vectors of an aborted window are still in the trees for CMP_LAT
  // cycles, so the source mask is held that long after the abort.
  logic [FLUSH_W-1:0] flush_r;
  logic [FLUSH_W-1:0] flush_nxt;
  logic               src_mask;

  always_comb begin
    flush_nxt = flush_r;
    if (test_abort) begin
      flush_nxt = FLUSH_CYCLES;
    end else if (flush_r != '0) begin
      flush_nxt = flush_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= '0;
    end else begin
      flush_r <= flush_nxt;
    end
  end

  assign src_mask = busy_r | (flush_r != '0);

  // --------------------------------------------------------------------------
  // Input selection
  // --------------------------------------------------------------------------
  // Each copy loads its own vectors, so one alarm word can be non-code while
  // the other is a code word. A core's inversion covers the leaves in its
  // reach, which is every leaf but in a split step of the 3-core test.
  logic             complement_load[2];
  logic [CMP_W-1:0] in_a           [2];
  logic [CMP_W-1:0] in_b           [2];
  logic [CMP_W-1:0] reach          [2] [VOTE_W];

  for (genvar copy = 0; copy < 2; copy++) begin : g_select
    assign complement_load[copy] = (row.load[copy] == ZEROS) | (row.load[copy] == ONES);

    always_comb begin
      in_a[copy] = i_a;
      in_b[copy] = i_b;
      if (busy_r && complement_load[copy]) begin
        in_a[copy] = {CMP_W{row.load[copy] == ONES}};
        in_b[copy] = ~in_a[copy];
      end else if (busy_r && row.load[copy] == CODE) begin
        in_a[copy] = CODE_PATTERN[step_r[PHASE_W-1:0]] ^ ({CMP_W{row.invert[copy][0]}} & reach[copy][0]);
        in_b[copy] = CODE_PATTERN[step_r[PHASE_W-1:0]] ^ ({CMP_W{row.invert[copy][1]}} & reach[copy][1]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input registers
  // --------------------------------------------------------------------------
  // Copy 1 stores both vectors inverted, and the registers of both copies are
  // kept. Synthesis otherwise proves the copies equal and joins them into one.
  (* keep *)
  logic [CMP_W-1:0] copy0_a_r;
  (* keep *)
  logic [CMP_W-1:0] copy0_b_r;
  (* keep *)
  logic [CMP_W-1:0] copy1_a_n_r;
  (* keep *)
  logic [CMP_W-1:0] copy1_b_n_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy0_a_r   <= '0;
      copy0_b_r   <= '0;
      copy1_a_n_r <= '1;
      copy1_b_n_r <= '1;
    end else begin
      copy0_a_r   <= in_a[0];
      copy0_b_r   <= in_b[0];
      copy1_a_n_r <= ~in_a[1];
      copy1_b_n_r <= ~in_b[1];
    end
  end

  // --------------------------------------------------------------------------
  // Checker trees
  // --------------------------------------------------------------------------
  tr_t              copy0_leaf  [CMP_W];
  tr_t              copy1_leaf  [CMP_W];
  tr_t              root        [    2];

  // Core 0's tree compares with core 1's vector in the 2-core build and
  // with the copy's own majority in the 3-core build
  logic [CMP_W-1:0] copy0_ref;
  logic [CMP_W-1:0] copy1_ref_n;

  for (genvar leaf = 0; leaf < CMP_W; leaf++) begin : g_leaf
    assign copy0_leaf[leaf] = '{t: copy0_a_r[leaf], f: ~copy0_ref[leaf]};
    assign copy1_leaf[leaf] = '{t: ~copy1_a_n_r[leaf], f: copy1_ref_n[leaf]};
  end

  hwd_tr_tree #(
      .LEAVES    (CMP_W),
      .PIPE_LEVEL(TREE_PIPE_LEVEL)
  ) u_tree0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_leaf (copy0_leaf),
      .o_root (root[0])
  );

  hwd_tr_tree #(
      .LEAVES    (CMP_W),
      .PIPE_LEVEL(TREE_PIPE_LEVEL)
  ) u_tree1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_leaf (copy1_leaf),
      .o_root (root[1])
  );

  // --------------------------------------------------------------------------
  // Pair or triple
  // --------------------------------------------------------------------------
  tr_t               alarm_nxt   [2];
  logic [VOTE_W-1:0] minor       [2];
  logic [VOTE_W-1:0] name        [2];
  logic [VOTE_W-1:0] expect_minor[2];

  if (!TRIPLE) begin : g_pair
    for (genvar copy = 0; copy < 2; copy++) begin : g_reach
      for (genvar core = 0; core < VOTE_W; core++) begin : g_reach_core
        assign reach[copy][core] = '1;
      end
    end

    assign copy0_ref    = copy0_b_r;
    assign copy1_ref_n  = copy1_b_n_r;
    assign alarm_nxt[0] = root[0];
    assign alarm_nxt[1] = root[1];
    assign minor[0]     = '0;
    assign minor[1]     = '0;
    assign name[0]      = '0;
    assign name[1]      = '0;
    assign expect_minor = '{default: '0};
  end else begin : g_triple
    vote_t vote_row;

    assign vote_row = TRIPLE_SCHEDULE[step_r].vote;

    for (genvar copy = 0; copy < 2; copy++) begin : g_expect
      assign expect_minor[copy] = vote_row.minor[copy];
    end

    // Split steps give core k the leaves whose index is k modulo 3, so every
    // inverted core differs from the majority on leaves of its own
    for (genvar copy = 0; copy < 2; copy++) begin : g_reach
      for (genvar core = 0; core < VOTE_W; core++) begin : g_reach_core
        assign reach[copy][core] = vote_row.split[copy] ? THIRDS[core] : '1;
      end
    end

    // Core 2's load. It follows core 0 in the complementary steps, so that
    // core 1 is the one named there.
    logic [CMP_W-1:0] in_c[2];

    for (genvar copy = 0; copy < 2; copy++) begin : g_select_core2
      always_comb begin
        in_c[copy] = i_c;
        if (busy_r && complement_load[copy]) begin
          in_c[copy] = {CMP_W{row.load[copy] == ONES}};
        end else if (busy_r && row.load[copy] == CODE) begin
          in_c[copy] = CODE_PATTERN[step_r[PHASE_W-1:0]] ^ ({CMP_W{row.invert[copy][2]}} & reach[copy][2]);
        end
      end
    end

    // Core 2's registers, inverted in copy 1 as the others
    (* keep *)
    logic [CMP_W-1:0] copy0_c_r;
    (* keep *)
    logic [CMP_W-1:0] copy1_c_n_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        copy0_c_r   <= '0;
        copy1_c_n_r <= '1;
      end else begin
        copy0_c_r   <= in_c[0];
        copy1_c_n_r <= ~in_c[1];
      end
    end

    // Majority of each copy. The majority of the inverted vectors is the
    // inverted majority, so copy 1 needs no inverter.
    (* keep *)
    logic [CMP_W-1:0] copy0_major;
    (* keep *)
    logic [CMP_W-1:0] copy1_major_n;

    assign copy0_major = (copy0_a_r & copy0_b_r) | (copy0_a_r & copy0_c_r) |
        (copy0_b_r & copy0_c_r);
    assign copy1_major_n = (copy1_a_n_r & copy1_b_n_r) | (copy1_a_n_r & copy1_c_n_r) |
        (copy1_b_n_r & copy1_c_n_r);
    assign copy0_ref = copy0_major;
    assign copy1_ref_n = copy1_major_n;

    // Trees of cores 1 and 2
    logic [CMP_W-1:0] copy0_vector  [VOTE_W];
    logic [CMP_W-1:0] copy1_vector_n[VOTE_W];
    tr_t              word          [     2] [VOTE_W];

    assign copy0_vector[1]   = copy0_b_r;
    assign copy0_vector[2]   = copy0_c_r;
    assign copy1_vector_n[1] = copy1_b_n_r;
    assign copy1_vector_n[2] = copy1_c_n_r;
    assign word[0][0]        = root[0];
    assign word[1][0]        = root[1];

    for (genvar core = 1; core < VOTE_W; core++) begin : g_core
      tr_t leaf0[CMP_W];
      tr_t leaf1[CMP_W];

      for (genvar leaf = 0; leaf < CMP_W; leaf++) begin : g_core_leaf
        assign leaf0[leaf] = '{t: copy0_vector[core][leaf], f: ~copy0_major[leaf]};
        assign leaf1[leaf] = '{t: ~copy1_vector_n[core][leaf], f: copy1_major_n[leaf]};
      end

      hwd_tr_tree #(
          .LEAVES    (CMP_W),
          .PIPE_LEVEL(TREE_PIPE_LEVEL)
      ) u_core_tree0 (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_leaf (leaf0),
          .o_root (word[0][core])
      );

      hwd_tr_tree #(
          .LEAVES    (CMP_W),
          .PIPE_LEVEL(TREE_PIPE_LEVEL)
      ) u_core_tree1 (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_leaf (leaf1),
          .o_root (word[1][core])
      );
    end

    // Verdict controls of a test load, two cycles behind the load as its
    // words are. The test mask stands in for the sequencer's mask, so that a
    // retired core does not change the verdicts that the test expects.
    typedef struct packed {
      logic              test;
      logic              flip;
      logic [VOTE_W-1:0] mask;
    } vote_ctl_t;

    vote_ctl_t              ctl_load [2];
    vote_ctl_t              ctl_reg  [2];
    vote_ctl_t              ctl_vote [2];
    logic      [VOTE_W-1:0] vote_mask[2];

    for (genvar copy = 0; copy < 2; copy++) begin : g_vote_ctl
      assign ctl_load[copy].test = busy_r & (row.load[copy] != LIVE);
      assign ctl_load[copy].flip = busy_r & vote_row.flip[copy];
      assign ctl_load[copy].mask = vote_row.mask[copy];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ctl_reg[copy]  <= '0;
          ctl_vote[copy] <= '0;
        end else begin
          ctl_reg[copy]  <= ctl_load[copy];
          ctl_vote[copy] <= ctl_reg[copy];
        end
      end

      assign vote_mask[copy] = ctl_vote[copy].test ? ctl_vote[copy].mask : i_mask[copy];
    end

    // Verdict of each copy, from the words of both copies. The copy sets
    // aside the core it has just named for the one cycle before the
    // sequencer mask holds it.
    for (genvar copy = 0; copy < 2; copy++) begin : g_verdict
      (* keep *)
      logic [VOTE_W-1:0] name_own;
      (* keep *)
      logic [VOTE_W-1:0] name_other;
      logic [VOTE_W-1:0] set_aside;
      logic [VOTE_W-1:0] outside;
      logic              disagree;
      logic              several;
      logic              no_major;
      (* keep *)
      logic [VOTE_W-1:0] minor_r;
      (* keep *)
      logic [VOTE_W-1:0] name_r;

      for (genvar core = 0; core < VOTE_W; core++) begin : g_name
        assign name_own[core]   = word[copy][core].t ~^ word[copy][core].f;
        assign name_other[core] = word[1-copy][core].t ~^ word[1-copy][core].f;
      end

      assign set_aside = vote_mask[copy] | minor_r;
      assign outside = name_own & ~set_aside;
      assign disagree = name_own != name_other;
      assign several = (name_own[0] & name_own[1]) | (name_own[0] & name_own[2]) |
          (name_own[1] & name_own[2]);
      assign no_major = disagree | several | ((set_aside != '0) & (outside != '0));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          minor_r <= '0;
          name_r  <= '0;
        end else begin
          minor_r <= no_major ? '0 : outside;
          name_r  <= name_own;
        end
      end

      // A flipped word inverts both rails, which keeps its code state
      assign alarm_nxt[copy] = '{t: ~no_major ^ ctl_vote[copy].flip, f: ctl_vote[copy].flip};
      assign minor[copy]     = minor_r;
      assign name[copy]      = name_r;
    end
  end

  // --------------------------------------------------------------------------
  // Alarm registers
  // --------------------------------------------------------------------------
  (* keep *)
  tr_t alarm_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alarm_r[0] <= TR_OK;
      alarm_r[1] <= TR_OK;
    end else begin
      alarm_r[0] <= alarm_nxt[0];
      alarm_r[1] <= alarm_nxt[1];
    end
  end

  assign o_alarm[0] = alarm_r[0];
  assign o_alarm[1] = alarm_r[1];

  // --------------------------------------------------------------------------
  // Check-bit compare pairs
  // --------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_check_test <= 1'b0;
    end else begin
      o_check_test <= busy_r & row.pair;
    end
  end

  always_ff @(posedge i_clk) begin
    o_check_a <= row.check_a;
    o_check_b <= row.check_b;
  end

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  // The checks read the o_alarm nets, not alarm_r, so that a stuck alarm
  // output is seen by the test exactly as the fence sees it.
  logic alarm_code [2];
  logic expect_code[2];
  logic alarm_miss [2];
  logic name_miss  [2];
  logic minor_miss [2];
  logic check;
  logic gate_open;
  logic gate_miss;
  logic check_miss;
  logic miss;
  logic fail_r;
  logic fail_nxt;
  logic failed_r;
  logic failed_nxt;

  assign check = busy_r & (step_r >= CHECK_FIRST) & (step_r <= CHECK_LAST);

  for (genvar copy = 0; copy < 2; copy++) begin : g_check
    assign alarm_code[copy]  = o_alarm[copy].t ^ o_alarm[copy].f;
    assign expect_code[copy] = ~row.error[copy];
    assign alarm_miss[copy]  = check & (alarm_code[copy] ^ expect_code[copy]);
    assign name_miss[copy]   = check & (name[copy] != row.name[copy]);
    assign minor_miss[copy]  = check & (minor[copy] != expect_minor[copy]);
  end

  // Both probes must follow the expected fence state in every gate step
  assign gate_open = row.open;
  assign gate_miss = o_gate_test & (gate_open ? ~(i_gate_probe[0] & i_gate_probe[1])
                                              : (i_gate_probe[0] | i_gate_probe[1]));

  // Every bank must give the verdict of its pair
  assign check_miss = busy_r & row.verdict & (i_check_diff != {TCM_BANKS{row.differ}});
  assign miss = alarm_miss[0] | alarm_miss[1] | name_miss[0] | name_miss[1] | minor_miss[0] |
      minor_miss[1] | gate_miss | check_miss;

  always_comb begin
    fail_nxt   = fail_r | miss;
    failed_nxt = failed_r;
    if (test_start) begin
      fail_nxt = 1'b0;
    end
    if (test_done) begin
      failed_nxt = fail_r;
    end else if (test_abort && fail_r) begin
      failed_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r   <= 1'b0;
      failed_r <= 1'b0;
    end else begin
      fail_r   <= fail_nxt;
      failed_r <= failed_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_test_busy    = busy_r;
  assign o_test_done    = test_done;
  assign o_test_pass    = test_done & ~fail_r;
  assign o_test_failed  = failed_r;
  assign o_gate_test    = busy_r & (step_r >= GATE_FIRST) & (step_r <= CHECK_LAST);
  assign o_src_alarm[0] = src_mask ? TR_OK : o_alarm[0];
  assign o_src_alarm[1] = src_mask ? TR_OK : o_alarm[1];
  assign o_src_test     = '{t: ~failed_r, f: 1'b0};

  // Names made by test loads, or still in the pipeline after an abort, do
  // not reach the sequencer
  for (genvar copy = 0; copy < 2; copy++) begin : g_minor
    assign o_minor[copy] = (check | (flush_r != '0)) ? '0 : minor[copy];
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_fence
    assign o_fence_reopen[copy]   = busy_r & row.reopen[copy];
    assign o_fence_failstop[copy] = busy_r & row.failstop[copy];
  end

  assign o_fence_close         = busy_r & row.close;
  assign o_fence_failstop_test = busy_r & (row.failstop[0] | row.failstop[1]);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic live;

  assign live = ~busy_r | (step_r >= LIVE_FIRST);

  if (!TRIPLE) begin : g_pair_check
    logic       live_equal;
    logic       live_differ;
    logic       running_q;
    logic [3:0] root_bits;
    logic [3:0] root_bits_q;
    logic [3:0] alarm_bits;

    assign live_equal  = live & (i_a == i_b);
    assign live_differ = live & (i_a != i_b);
    assign root_bits   = {root[1], root[0]};
    assign alarm_bits  = {alarm_r[1], alarm_r[0]};

    always_ff @(posedge i_clk) begin
      running_q   <= i_rst_n;
      root_bits_q <= root_bits;
    end

    a_alarm_registered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) running_q |-> alarm_bits == root_bits_q);

    a_equal_is_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_equal |-> ##CMP_LAT (alarm_r[0].t != alarm_r[0].f) && (alarm_r[1].t != alarm_r[1].f));

    a_differ_is_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_differ |-> ##CMP_LAT (alarm_r[0].t == alarm_r[0].f) && (alarm_r[1].t == alarm_r[1].f));
  end else begin : g_triple_check
    logic live_triple_equal;

    assign live_triple_equal = live & (i_a == i_b) & (i_b == i_c);

    a_triple_equal_passes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_triple_equal |-> ##CMP_LAT (alarm_r[0] == TR_OK) && (alarm_r[1] == TR_OK)
        && minor[0] == '0 && minor[1] == '0);

    for (genvar copy = 0; copy < 2; copy++) begin : g_copy
      logic test_load;

      assign test_load = g_triple.ctl_vote[copy].test;

      a_minor_one_hot :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(minor[copy]));

      a_minor_passes :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          minor[copy] != '0 |-> alarm_r[copy].t != alarm_r[copy].f);

      // A flipped word leaves the alarm register three cycles after its load
      a_flip_in_test :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) alarm_r[copy].f |-> $past(
          busy_r, 3
      ));

      a_test_mask_in_window :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) test_load |-> $past(busy_r, 2));

      a_minor_names_own :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          minor[copy] != '0 |-> (minor[copy] & name[copy]) == minor[copy]);
    end
  end

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_test_done |=> !o_test_done);

  a_masked_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> o_src_alarm[0].t && !o_src_alarm[0].f && o_src_alarm[1].t && !o_src_alarm[1].f);

  a_masked_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) test_abort |=> src_mask [* CMP_LAT]);

  a_abort_no_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      test_abort && !fail_r |-> !o_test_done ##1 !busy_r && $stable(
      failed_r
  ));

  a_abort_keeps_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      test_abort && fail_r |-> !o_test_done ##1 !busy_r && failed_r);

  a_check_pairs_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_check_test |-> $past(
      busy_r
  ) && $past(
      step_r
  ) < LIVE_FIRST);

  a_step_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r <= DONE_STEP);
`endif

endmodule
