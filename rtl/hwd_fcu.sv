// ============================================================================
// hwd_fcu.sv  Fault collection, reaction trees and fail-stop
// ============================================================================

module hwd_fcu
  import hwd_pkg::*;
  import hwd_tr_tree_pkg::*;
#(
    parameter int PERIOD_W = 16
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  tr_t                   i_src          [NUM_SRC],
    input  react_e                i_react        [NUM_SRC],
    input  logic   [SELECT_W-1:0] i_select       [NUM_SRC],
    input  logic   [SELECT_W-1:0] i_select_check [NUM_SRC],
    input  logic   [ NUM_SRC-1:0] i_inject,
    input  logic   [ NUM_SRC-1:0] i_stop_check,
    input  logic   [ NUM_SRC-1:0] i_gate_inject,
    input  logic   [ NUM_SRC-1:0] i_gate_check,
    input  tr_t                   i_repair_hold,
    input  logic   [ NUM_SRC-1:0] i_status_clear,
    input  tr_t                   i_failstop_req,
    input  logic   [PERIOD_W-1:0] i_sweep_period,
    output logic                  o_sweep,
    output logic                  o_sweep_spread,
    output logic   [SELECT_W-1:0] o_sweep_select,
    output logic   [ NUM_SRC-1:0] o_sweep_inject,
    output logic   [SELECT_W-1:0] o_sweep_flip,
    output logic   [ NUM_SRC-1:0] o_sweep_walk,
    output logic                  o_sweep_hold,
    output logic                  o_check_sweep,
    output logic                  o_check_spread,
    output logic   [SELECT_W-1:0] o_check_select,
    output logic   [ NUM_SRC-1:0] o_check_inject,
    output logic   [SELECT_W-1:0] o_check_flip,
    output logic   [ NUM_SRC-1:0] o_check_walk,
    output logic                  o_check_hold,
    output logic   [ NUM_SRC-1:0] o_status,
    output logic                  o_first_valid,
    output logic   [   SRC_W-1:0] o_first_src,
    output logic                  o_irq,
    output logic                  o_nmi,
    output logic                  o_recover_req,
    output logic                  o_failstop     [      2],
    output logic                  o_failstop_next
);

  // --------------------------------------------------------------------------
  // Leaf phase
  // --------------------------------------------------------------------------
  logic [PHASE_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Select sweep
  // --------------------------------------------------------------------------
  // The register block presents the sweep codes and injections in place of
  // the configuration, so the select inputs themselves change. The code part
  // holds each of the eight codes on every source for four phases, and the
  // spread part injects one group of five sources for four phases each. In
  // the walk part the register block passes its select copies again, but
  // flips them with a mask that changes every step and flips the injection
  // copies of one source per step, so the lines that carry the configuration
  // take both values. Code bits matter only while the fail-stop bit is 0, so
  // the masks flip the code bits and the fail-stop bit apart as well as
  // together.
  // In the last step the first drive alone walks the injection of one
  // source, and both drives ask the register block for its repair hold-off
  // one cycle later. The lines then differ from their checks exactly as in
  // a repair, and the check of that cycle must be held off.
  // The sweep runs on its own period timer, counted from its last start, so
  // it runs in every mode and always covers every group.
  localparam int SWEEP_CODES = 2 ** SELECT_W;
  localparam int SWEEP_CODE_STEPS = SWEEP_CODES * TREE_PHASES;
  localparam int SWEEP_GROUPS = (NUM_SRC + SWEEP_SPREAD - 1) / SWEEP_SPREAD;
  localparam int SWEEP_SPREAD_STEPS = SWEEP_GROUPS * TREE_PHASES;
  localparam int SWEEP_WALK_STEPS = NUM_SRC;
  localparam int SWEEP_STEPS = SWEEP_CODE_STEPS + SWEEP_SPREAD_STEPS + SWEEP_WALK_STEPS;
  localparam int SWEEP_W = $clog2(SWEEP_STEPS);
  localparam int QUAD_W = SWEEP_W - PHASE_W;
  localparam int SPREAD_QUAD = SWEEP_CODE_STEPS / TREE_PHASES;
  localparam logic [SWEEP_W-1:0] SWEEP_LAST = SWEEP_W'(SWEEP_STEPS - 1);
  localparam logic [SWEEP_W-1:0] SPREAD_FIRST = SWEEP_W'(SWEEP_CODE_STEPS);
  localparam logic [SWEEP_W-1:0] WALK_FIRST = SWEEP_W'(SWEEP_CODE_STEPS + SWEEP_SPREAD_STEPS);
  localparam logic [SWEEP_W-1:0] WALK_REQUEST = SWEEP_W'(SWEEP_CODE_STEPS + SWEEP_SPREAD_STEPS - 1);

  logic                sweep_r;
  logic                sweep_nxt;
  logic [ SWEEP_W-1:0] sweep_step_r;
  logic [ SWEEP_W-1:0] sweep_step_nxt;
  logic                swept_r;
  logic [PERIOD_W-1:0] wait_r;
  logic [PERIOD_W-1:0] wait_nxt;
  logic                sweep_start;

  assign sweep_start = ~sweep_r & (wait_r >= i_sweep_period);

  always_comb begin
    sweep_nxt      = sweep_r;
    sweep_step_nxt = sweep_step_r;
    wait_nxt       = wait_r + 1'b1;
    if (sweep_start) begin
      sweep_nxt      = 1'b1;
      sweep_step_nxt = '0;
      wait_nxt       = '0;
    end else if (sweep_r && sweep_step_r == SWEEP_LAST) begin
      sweep_nxt      = 1'b0;
      sweep_step_nxt = '0;
    end else if (sweep_r) begin
      sweep_step_nxt = sweep_step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r      <= 1'b0;
      sweep_step_r <= '0;
      swept_r      <= 1'b0;
      wait_r       <= '0;
    end else begin
      sweep_r      <= sweep_nxt;
      sweep_step_r <= sweep_step_nxt;
      swept_r      <= sweep_r;
      wait_r       <= wait_nxt;
    end
  end

  // Sweep drive
  // The check inputs of the register block are decoded from a second copy of
  // the sweep state, so a stuck drive line differs from its check.
  localparam logic [SELECT_W-1:0] FLIP_CODE = 3'b011;
  localparam logic [SELECT_W-1:0] FLIP_STOP = 3'b100;
  localparam logic [SELECT_W-1:0] FLIP_BOTH = 3'b111;
  localparam int HOLD_SOURCE = SRC_SELFTEST;

  (* keep *)
  logic               check_sweep_r;
  (* keep *)
  logic [SWEEP_W-1:0] check_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_sweep_r <= 1'b0;
      check_step_r  <= '0;
    end else begin
      check_sweep_r <= sweep_nxt;
      check_step_r  <= sweep_step_nxt;
    end
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_drive
    logic                active;
    logic [ SWEEP_W-1:0] step;
    logic [  QUAD_W-1:0] quad;
    logic                codes;
    logic                spread;
    logic [SELECT_W-1:0] select;
    logic [ NUM_SRC-1:0] inject;
    logic                walk_request;
    logic [SELECT_W-1:0] flip_mask;
    logic [SELECT_W-1:0] flip;
    logic [ NUM_SRC-1:0] walk;
    logic                hold_test;
    (* keep *)
    logic                hold_request_r;

    assign active = (copy == 0) ? sweep_r : check_sweep_r;
    assign step   = (copy == 0) ? sweep_step_r : check_step_r;
    assign quad   = step[PHASE_W+:QUAD_W];
    assign codes  = active & (step < WALK_FIRST);
    assign spread = codes & (step >= SPREAD_FIRST);
    assign select = step[PHASE_W+:SELECT_W];

    // Each group of five sources is injected for the four phases of its quad
    for (genvar source = 0; source < NUM_SRC; source++) begin : g_inject
      localparam logic [QUAD_W-1:0] QUAD = QUAD_W'(SPREAD_QUAD + spread_group(source));

      assign inject[source] = active & (quad == QUAD);
    end

    // Walk requests
    // The register block loads its copies one cycle after a request, so the
    // requests lead the walk part by one step and end one step before it.
    assign walk_request = active & (step >= WALK_REQUEST) & (step < SWEEP_LAST);

    always_comb begin
      case (step[1:0])
        2'd1: flip_mask = FLIP_STOP;
        2'd2: flip_mask = FLIP_BOTH;
        default: flip_mask = FLIP_CODE;
      endcase
    end

    assign flip = walk_request ? flip_mask : '0;

    // One source per walk step, in source order, and the hold-off test
    assign hold_test = active & (step == SWEEP_LAST);

    for (genvar source = 0; source < NUM_SRC; source++) begin : g_walk
      localparam logic [SWEEP_W-1:0] STEP = SWEEP_W'(SWEEP_CODE_STEPS + SWEEP_SPREAD_STEPS - 1 + source);

      if (copy == 0 && source == HOLD_SOURCE) begin : g_hold
        assign walk[source] = active & ((step == STEP) | (step == SWEEP_LAST));
      end else begin : g_plain
        assign walk[source] = active & (step == STEP);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_request_r <= 1'b0;
      end else begin
        hold_request_r <= hold_test;
      end
    end
  end

  assign o_sweep        = g_drive[0].codes;
  assign o_sweep_spread = g_drive[0].spread;
  assign o_sweep_select = g_drive[0].select;
  assign o_sweep_inject = g_drive[0].inject;
  assign o_sweep_flip   = g_drive[0].flip;
  assign o_sweep_walk   = g_drive[0].walk;
  assign o_sweep_hold   = g_drive[0].hold_request_r;
  assign o_check_sweep  = g_drive[1].codes;
  assign o_check_spread = g_drive[1].spread;
  assign o_check_select = g_drive[1].select;
  assign o_check_inject = g_drive[1].inject;
  assign o_check_flip   = g_drive[1].flip;
  assign o_check_walk   = g_drive[1].walk;
  assign o_check_hold   = g_drive[1].hold_request_r;

  // --------------------------------------------------------------------------
  // Reaction select
  // --------------------------------------------------------------------------
  // Codes above fail-stop are taken as fail-stop. The column check decodes
  // the check copy as the trees a source is not configured for, with
  // OR gates where the select uses AND gates, so a stuck select input or
  // decode differs from its check.
  logic [NUM_SRC-1:0] react_mask[NUM_REACT];
  logic [NUM_SRC-1:0] idle_mask [NUM_REACT];

  for (genvar source = 0; source < NUM_SRC; source++) begin : g_select
    logic       stop;
    logic [1:0] code;
    logic [3:0] low;
    logic       check_stop;
    logic [1:0] check_code;

    assign stop       = i_select[source][2];
    assign code       = i_select[source][1:0];
    assign check_stop = i_select_check[source][2];
    assign check_code = i_select_check[source][1:0];

    assign low[0]     = ~code[1] & ~code[0];
    assign low[1]     = ~code[1] & code[0];
    assign low[2]     = code[1] & ~code[0];
    assign low[3]     = code[1] & code[0];

    for (genvar react = 0; react < NUM_REACT; react++) begin : g_react
      localparam logic [1:0] CODE = 2'(react);

      logic select;
      logic idle;

      if (react == int'(REACT_FAILSTOP)) begin : g_stop
        assign select = stop;
        assign idle   = ~check_stop;
      end else begin : g_low
        assign select = ~stop & low[react];
        assign idle   = check_stop | (check_code[1] ^ CODE[1]) | (check_code[0] ^ CODE[0]);
      end

      assign react_mask[react][source] = select;
      assign idle_mask[react][source]  = idle;
    end
  end

  // --------------------------------------------------------------------------
  // Configured reactions
  // --------------------------------------------------------------------------
  // The outputs follow the configuration, which the sweep leaves in place, so
  // a real fault raised during the sweep takes its own reaction.
  logic [NUM_SRC-1:0] config_mask[NUM_REACT];

  for (genvar react = 0; react < NUM_REACT; react++) begin : g_config
    for (genvar source = 0; source < NUM_SRC; source++) begin : g_source
      if (react == int'(REACT_FAILSTOP)) begin : g_stop
        assign config_mask[react][source] = i_react[source] >= REACT_FAILSTOP;
      end else begin : g_low
        assign config_mask[react][source] = i_react[source] == react_e'(react);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Phased leaves
  // --------------------------------------------------------------------------
  // Both rails of every source are inverted where its column holds 0, before
  // the injection gate, so a healthy leaf carries its column value and the
  // injection gate sees both values. A tree reads a source configured for
  // another reaction as the inverted column taken from the t rail alone, so
  // its failures stay out of that tree but the select changes the root value.
  tr_t                leaf        [  NUM_SRC];
  logic [NUM_SRC-1:0] leaf_t;
  logic [NUM_SRC-1:0] source_flag;
  logic [NUM_SRC-1:0] expect_flag;
  logic [NUM_SRC-1:0] flag;
  tr_t                tree_leaf   [NUM_REACT] [NUM_SRC];

  localparam column_table_t COLUMN = leaf_columns(NUM_SRC);

  // The flags are taken from the source rails and the injection bits, not
  // from the leaves, so a stuck injection gate or leaf rail shows as a root
  // that disagrees with its flags. The expected flags read the second
  // injection copy, so a stuck gate input differs from them as well. The
  // gates see the sweep injections, and the reactions only the configured
  // ones.
  for (genvar source = 0; source < NUM_SRC; source++) begin : g_leaf
    logic value;
    logic inject;
    tr_t  phased;

    assign value = COLUMN[source][phase_r];
    assign inject = i_gate_inject[source];
    assign phased = '{t: i_src[source].t ^ ~value, f: i_src[source].f ^ ~value};
    assign leaf[source] = inject ? '{t: phased.t, f: phased.t} : phased;
    assign leaf_t[source] = leaf[source].t;
    assign source_flag[source] = i_src[source].t ~^ i_src[source].f;
    assign expect_flag[source] = source_flag[source] | i_gate_check[source];
    assign flag[source] = source_flag[source] | i_inject[source];

    for (genvar react = 0; react < NUM_REACT; react++) begin : g_tree_leaf
      logic f_rail;

      assign f_rail = leaf[source].f;
      assign tree_leaf[react][source].t = leaf[source].t ~^ react_mask[react][source];
      assign tree_leaf[react][source].f = react_mask[react][source] ? f_rail : leaf[source].t;
    end
  end

  // --------------------------------------------------------------------------
  // Reaction trees
  // --------------------------------------------------------------------------
  // The roots are kept so that synthesis builds each tree as a tree. A root
  // is logically the OR of its flags, and a joined cone would leave the
  // comparison of roots and flags below with nothing to check.
  (* keep *)
  tr_t                  root       [NUM_REACT];
  logic [NUM_REACT-1:0] root_error;
  logic [NUM_REACT-1:0] react_flag;

  for (genvar react = 0; react < NUM_REACT; react++) begin : g_tree
    hwd_tr_tree #(
        .LEAVES    (NUM_SRC),
        .PIPE_LEVEL(0)
    ) u_tree (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_leaf (tree_leaf[react]),
        .o_root (root[react])
    );

    assign root_error[react] = root[react].t ~^ root[react].f;
    assign react_flag[react] = |(expect_flag & react_mask[react]);
  end

  // --------------------------------------------------------------------------
  // Root column check
  // --------------------------------------------------------------------------
  // A code root carries the parity of its t inputs, inverted once for every
  // cell. The parity is taken from the leaves and the idle decode, so it
  // follows the sources and the phase but not a stuck select.
  localparam logic CELL_PARITY = 1'((NUM_SRC - 1) % 2);

  (* keep *)
  logic [NUM_REACT-1:0] column_error;

  for (genvar react = 0; react < NUM_REACT; react++) begin : g_column
    logic expect_t;

    assign expect_t = ^(leaf_t ^ idle_mask[react]) ^ CELL_PARITY;
    assign column_error[react] = ~root_error[react] & (root[react].t ^ expect_t);
  end

  // --------------------------------------------------------------------------
  // Detection stage
  // --------------------------------------------------------------------------
  logic [  NUM_SRC-1:0] flag_r;
  logic [NUM_REACT-1:0] root_error_r;
  logic [NUM_REACT-1:0] react_flag_r;
  logic [NUM_REACT-1:0] column_error_r;
  logic                 recover_r;
  logic                 stop_flag_r;
  (* keep *)
  logic                 stop_check_r;
  logic [  NUM_SRC-1:0] check_flag;

  // Fail-stop copy 0 reads a second flag decode during the sweep, taken from
  // the raw pairs and the second stored configuration copy, so the two copies
  // share no flag logic. The pair is decoded with a multiplexer because
  // synthesis would otherwise join it with the flag decode.
  for (genvar source = 0; source < NUM_SRC; source++) begin : g_check_flag
    assign check_flag[source] = i_inject[source] |
        (i_src[source].t ? i_src[source].f : ~i_src[source].f);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_r         <= '0;
      root_error_r   <= '0;
      react_flag_r   <= '0;
      column_error_r <= '0;
      recover_r      <= 1'b0;
      stop_flag_r    <= 1'b0;
      stop_check_r   <= 1'b0;
    end else begin
      flag_r         <= flag;
      root_error_r   <= root_error;
      react_flag_r   <= react_flag;
      column_error_r <= column_error;
      recover_r      <= |(flag & ~flag_r & config_mask[REACT_RECOVER]);
      stop_flag_r    <= |(flag & config_mask[REACT_FAILSTOP]);
      stop_check_r   <= |(check_flag & i_stop_check);
    end
  end

  // --------------------------------------------------------------------------
  // Fail-stop copies
  // --------------------------------------------------------------------------
  // A root and the flags of its sources must agree, and a code root must
  // carry its expected column. Any difference is a checker fault. Copy 0
  // follows the fail-stop root and copy 1 the configured fail-stop flags.
  // While the sweep moves the sources between trees, copy 0 follows the
  // second flag decode. Copy 1 is stored inverted, and both are kept so that
  // synthesis does not join them.
  logic stop_root;
  logic line_error;
  logic hold;
  logic checker_fault;
  logic request_error;
  (* keep *)
  logic failstop0_r;
  logic failstop0_nxt;
  (* keep *)
  logic running1_r;
  logic running1_nxt;

  // Repair hold-off
  // The register block raises the hold in the cycle after a copy of the
  // lines is reloaded, when the checks of the disturbed cycle arrive here.
  // Those checks are dropped, and copy 0 takes the second flag decode in
  // place of the fail-stop root, as in the sweep. A hold pair that is not a
  // code word is a checker fault. The fault is formed with one select on the
  // f rail, which gives the same function as a mask and a separate pair
  // check with fewer gates that the self-test cannot reach.
  assign line_error = |(root_error_r ^ react_flag_r) | |column_error_r;
  assign hold = i_repair_hold.t;
  assign checker_fault = i_repair_hold.f ? (line_error | hold) : ~hold;
  assign request_error = i_failstop_req.t ~^ i_failstop_req.f;
  assign stop_root = (swept_r | hold) ? stop_check_r : root_error_r[REACT_FAILSTOP];
  assign failstop0_nxt = failstop0_r | stop_root | checker_fault | request_error;
  assign running1_nxt = running1_r & ~(stop_flag_r | checker_fault | request_error);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failstop0_r <= 1'b0;
      running1_r  <= 1'b1;
    end else begin
      failstop0_r <= failstop0_nxt;
      running1_r  <= running1_nxt;
    end
  end

  assign o_failstop[0]   = failstop0_r;
  assign o_failstop[1]   = ~running1_r;

  // The system ports stop admitting one cycle ahead of the flags, because
  // their output stages present a request one cycle after it is taken.
  assign o_failstop_next = failstop0_nxt | ~running1_nxt;

  // --------------------------------------------------------------------------
  // Status and first-fault log
  // --------------------------------------------------------------------------
  logic [NUM_SRC-1:0] status_r;
  logic [NUM_SRC-1:0] status_nxt;
  logic [NUM_SRC-1:0] status_kept;
  logic               first_valid_r;
  logic               first_valid_nxt;
  logic [  SRC_W-1:0] first_src_r;
  logic [  SRC_W-1:0] first_src_nxt;
  logic [  SRC_W-1:0] lowest_flag;

  assign status_kept = status_r & ~i_status_clear;
  assign status_nxt  = status_kept | flag_r;

  always_comb begin
    lowest_flag = '0;
    for (int source = NUM_SRC - 1; source >= 0; source--) begin
      if (flag_r[source]) begin
        lowest_flag = source[SRC_W-1:0];
      end
    end
  end

  always_comb begin
    first_valid_nxt = first_valid_r;
    first_src_nxt   = first_src_r;
    if (!(first_valid_r && |status_kept)) begin
      first_valid_nxt = |flag_r;
      first_src_nxt   = |flag_r ? lowest_flag : first_src_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r      <= '0;
      first_valid_r <= 1'b0;
      first_src_r   <= '0;
    end else begin
      status_r      <= status_nxt;
      first_valid_r <= first_valid_nxt;
      first_src_r   <= first_src_nxt;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign o_status      = status_r;
  assign o_first_valid = first_valid_r;
  assign o_first_src   = first_src_r;
  assign o_irq         = |(status_r & config_mask[REACT_IRQ]);
  assign o_nmi         = |(status_r & config_mask[REACT_NMI]) | failstop0_r | ~running1_r;
  assign o_recover_req = recover_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // A line that differs from its check is either the hold-off test or a
  // copy in repair, and its check is held off in the next cycle.
  a_root_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) column_error != '0 |=> hold);

  a_failstop_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      failstop0_r || !running1_r |=> failstop0_r && !running1_r);

  a_failstop_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) failstop0_r == !running1_r);

  a_failstop_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> (failstop0_r || !running1_r) == $past(
      o_failstop_next
  ));

  a_status_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> ($past(
      status_r
  ) & ~$past(
      i_status_clear
  ) & ~status_r) == '0);

  a_first_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_valid_r == |status_r);

  a_sweep_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_step_r <= SWEEP_LAST);

  a_sweep_inject_in_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sweep_r && i_gate_inject != i_inject |=> hold);

  a_gate_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gate_inject != i_gate_check |=> hold);

  a_walk_inside_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |o_sweep_walk && !g_drive[0].hold_test |-> |o_sweep_flip);

  a_hold_test_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sweep_hold |=> i_repair_hold.t && !i_repair_hold.f);

  a_hold_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_repair_hold.t != i_repair_hold.f);

  a_check_state_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_sweep_r == sweep_r && check_step_r == sweep_step_r && o_check_hold == o_sweep_hold);

  a_first_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      first_valid_r
  ) |-> status_r[first_src_r]);
`endif

endmodule
