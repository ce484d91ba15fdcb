// ============================================================================
// hwd_tr_tree.sv  Two-rail checker tree with optional pipeline stage
// ============================================================================

module hwd_tr_tree
  import hwd_pkg::*;
  import hwd_tr_tree_pkg::*;
#(
    parameter int LEAVES     = 2,
    // Level whose outputs are registered, 0 for a combinational tree
    parameter int PIPE_LEVEL = 0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  tr_t  i_leaf [LEAVES],
    output tr_t  o_root
);

  localparam int LEVELS = tree_levels(LEAVES);
  localparam int NODES = tree_nodes(LEAVES);
  localparam int ROOT = NODES - 1;
  localparam int LATENCY = (PIPE_LEVEL > 0) ? 1 : 0;

  // --------------------------------------------------------------------------
  // Nodes as their parents see them, leaves first
  // --------------------------------------------------------------------------
  tr_t node[NODES];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    assign node[leaf] = i_leaf[leaf];
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int SIZE = level_size(LEAVES, level);
    localparam int BASE = level_base(LEAVES, level);
    localparam int CHILDREN = level_size(LEAVES, level - 1);
    localparam int CHILD_BASE = level_base(LEAVES, level - 1);

    for (genvar index = 0; index < SIZE; index++) begin : g_node
      tr_t value;

      if (2 * index + 1 < CHILDREN) begin : g_cell
        hwd_tr_cell u_cell (
            .i_a(node[CHILD_BASE+2*index]),
            .i_b(node[CHILD_BASE+2*index+1]),
            .o_z(value)
        );
      end else begin : g_pass
        assign value = node[CHILD_BASE+2*index];
      end

      if (level == PIPE_LEVEL) begin : g_reg
        tr_t value_r;

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            value_r <= TR_OK;
          end else begin
            value_r <= value;
          end
        end

        assign node[BASE+index] = value_r;
      end else begin : g_wire
        assign node[BASE+index] = value;
      end
    end
  end

  assign o_root = node[ROOT];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic leaves_code;
  logic leaves_code_q;

  always_comb begin
    leaves_code = 1'b1;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      leaves_code &= i_leaf[leaf].t ^ i_leaf[leaf].f;
    end
  end

  if (LATENCY == 0) begin : g_comb_check
    assign leaves_code_q = leaves_code;
  end else begin : g_pipe_check
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        leaves_code_q <= 1'b1;
      end else begin
        leaves_code_q <= leaves_code;
      end
    end
  end

  // Code in gives code out, and a non-code leaf reaches the root
  a_code_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaves_code_q |-> o_root.t != o_root.f);

  a_error_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !leaves_code_q |-> o_root.t == o_root.f);
`endif

endmodule
