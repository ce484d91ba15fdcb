// ============================================================================
// hwd_tr_tree_pkg.sv  Two-rail tree shape and test columns
// ============================================================================

package hwd_tr_tree_pkg;

  // --------------------------------------------------------------------------
  // Test columns
  // --------------------------------------------------------------------------
  // Bit j of a column is the code value (the t rail) that a node carries in
  // pattern or leaf phase j. The root column is balanced, and every split
  // below keeps both children balanced.
  localparam int TREE_PHASES = 4;
  localparam int PHASE_W = 2;
  localparam logic [TREE_PHASES-1:0] ROOT_COLUMN = 4'b1100;

  // --------------------------------------------------------------------------
  // Tree shape
  // --------------------------------------------------------------------------
  // Node n of level l has children 2n and 2n+1 of level l-1. A node whose
  // second child does not exist passes its first child through.
  localparam int MAX_LEAVES = 1024;

  function automatic int unsigned level_size(int unsigned leaves, int unsigned level);
    int unsigned size = leaves;
    for (int unsigned step = 0; step < level; step++) begin
      size = (size + 1) >> 1;
    end
    return size;
  endfunction

  function automatic int unsigned tree_levels(int unsigned leaves);
    int unsigned levels = 0;
    while (level_size(
        leaves, levels
    ) > 1) begin
      levels++;
    end
    return levels;
  endfunction

  function automatic int unsigned level_base(int unsigned leaves, int unsigned level);
    int unsigned base = 0;
    for (int unsigned step = 0; step < level; step++) begin
      base += level_size(leaves, step);
    end
    return base;
  endfunction

  function automatic int unsigned tree_nodes(int unsigned leaves);
    return level_base(leaves, tree_levels(leaves) + 1);
  endfunction

  // --------------------------------------------------------------------------
  // Leaf columns
  // --------------------------------------------------------------------------
  // A cell outputs the XNOR of its inputs. Where the parent is 0 the children
  // take 01 and 10, where it is 1 they take 00 and 11, so the cell sees every
  // code-word combination once.
  typedef logic [MAX_LEAVES-1:0][TREE_PHASES-1:0] column_table_t;

  function automatic logic [2*TREE_PHASES-1:0] split_column(logic [TREE_PHASES-1:0] parent);
    logic [TREE_PHASES-1:0] left;
    logic [TREE_PHASES-1:0] right;
    logic                   seen_zero;
    logic                   seen_one;
    left      = '0;
    right     = '0;
    seen_zero = 1'b0;
    seen_one  = 1'b0;
    for (int phase = 0; phase < TREE_PHASES; phase++) begin
      if (!parent[phase]) begin
        left[phase]  = seen_zero;
        right[phase] = ~seen_zero;
        seen_zero    = 1'b1;
      end else begin
        left[phase]  = seen_one;
        right[phase] = seen_one;
        seen_one     = 1'b1;
      end
    end
    return {left, right};
  endfunction

  function automatic column_table_t leaf_columns(int unsigned leaves);
    column_table_t                   upper;
    column_table_t                   lower;
    logic          [TREE_PHASES-1:0] left;
    logic          [TREE_PHASES-1:0] right;
    int unsigned                     children;
    upper    = '0;
    upper[0] = ROOT_COLUMN;
    for (int unsigned level = tree_levels(leaves); level > 0; level--) begin
      children = level_size(leaves, level - 1);
      lower    = '0;
      for (int unsigned child = 0; child < children; child += 2) begin
        if (child + 1 < children) begin
          {left, right}  = split_column(upper[child>>1]);
          lower[child]   = left;
          lower[child+1] = right;
        end else begin
          lower[child] = upper[child>>1];
        end
      end
      upper = lower;
    end
    return upper;
  endfunction

  // --------------------------------------------------------------------------
  // Reaction select sweep
  // --------------------------------------------------------------------------
  // The select code carries all eight values of the register field, so codes
  // 5 to 7 reach the decode during the sweep. In the spread part of the sweep
  // source i takes reaction i mod 5, so each injected group of five sources
  // puts one source in every tree.
  // In the code part source i takes the sweep code XOR (i mod 7), so that a
  // stuck code line moves an odd number of sources out of some tree, which
  // the column parity sees. Moving all 64 together would not change it.
  localparam int SELECT_W = 3;
  localparam int SWEEP_SPREAD = 5;
  localparam int SWEEP_KEYS = 7;

  function automatic logic [SELECT_W-1:0] spread_code(int source);
    return SELECT_W'(unsigned'(source % SWEEP_SPREAD));
  endfunction

  function automatic logic [SELECT_W-1:0] sweep_key(int source);
    return SELECT_W'(unsigned'(source % SWEEP_KEYS));
  endfunction

  function automatic int spread_group(int source);
    return source / SWEEP_SPREAD;
  endfunction

endpackage
