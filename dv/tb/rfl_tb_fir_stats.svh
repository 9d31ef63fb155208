// =============================================================================
// rfl_tb_fir_stats.svh : counts of the bound FIR output check
// =============================================================================

class rfl_tb_fir_stats;
  static int checked    = 0;
  static int mismatches = 0;
endclass
