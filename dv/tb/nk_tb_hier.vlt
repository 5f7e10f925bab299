// ============================================================================
// nk_tb_hier.vlt : Verilator hierarchical blocks of the cluster testbench
// ============================================================================

`verilator_config

// The lane array is compiled once and shared by its 16 instances, which cuts
// the cluster build from hours to minutes. No testbench reference crosses it.
hier_block -module "nk_lane_array"
