// ============================================================================
// nk_tb_pkg.sv : shared testbench declarations
// ============================================================================
package nk_tb_pkg;

  `include "nk_tb_dpi.svh"

  // ---------------------------------------------------------------- run state
  // Errors found by the monitors, read by the top at the end.
  int unsigned monitor_errors = 0;

  // ---------------------------------------------------------------- instance index
  // The tile of a bound monitor is the last generate index in its path, for
  // example 3 in "nk_tb_top.u_dut.g_tile[3].u_tile.u_core.u_retire_mon".
  function automatic int path_index(string path);
    int value = -1;
    int digits = 0;
    int result = -1;
    for (int i = 0; i < path.len(); i++) begin
      byte ch = path[i];
      if (ch == "[") begin
        value  = 0;
        digits = 0;
      end else if (ch == "]") begin
        if (digits > 0) result = value;
        value = -1;
      end else if (value >= 0 && ch >= "0" && ch <= "9") begin
        value = value * 10 + int'(ch) - int'("0");
        digits++;
      end else begin
        value = -1;
      end
    end
    return result;
  endfunction

endpackage
