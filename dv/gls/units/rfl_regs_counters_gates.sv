// =============================================================================
// rfl_regs_counters_gates.sv : rfl_regs_counters shell around its netlist
// =============================================================================

module rfl_regs_counters
  import rfl_pkg::*;
  import rfl_reg_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                clear_i,
    input  rfl_sector_stat_t                                    sector_stat_i,
    input  logic                                                sync_timeout_i,
    input  logic                                                ta_i,
    input  logic                                                discard_i,
    output logic             [CounterCount-1:0][CountWidth-1:0] counters_o
);

  \rfl_regs_counters$rfl_rdc.u_regs.u_counters u_netlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .sector_stat_i (sector_stat_i),
      .sync_timeout_i(sync_timeout_i),
      .ta_i          (ta_i),
      .discard_i     (discard_i),
      .counters_o    (counters_o)
  );

endmodule
