// ============================================================================
// split.vlt  Verilator settings of the coverage builds
// ============================================================================
`verilator_config

// Each tree level reads the level below it in the same node array, which the
// data-flow pass takes as a combinational loop and spends minutes breaking on
// the 591-leaf comparator trees. Split into single nodes, the array forms no
// loop, and the builds keep the pass.
split_var -module "hwd_tr_tree" -var "node"
