// ============================================================================
// nk_tb_hier.vlt : Verilator hierarchical blocks of the cluster testbench
// ============================================================================

`verilator_config

// The tile is compiled once and shared by its 16 instances. The testbench
// does not reach into it by hierarchical name: the monitors and the memory
// backdoor are bound into the tile's units and talk to the model over DPI.
// The lane array is not a block of its own inside the tile, because a block
// nested in another sees its inputs change at time 0 as they leave their
// random initial values, and its bound checkers then fire before any reset.
hier_block -module "nk_tile"
