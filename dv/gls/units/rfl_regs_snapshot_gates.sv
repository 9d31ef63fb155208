// =============================================================================
// rfl_regs_snapshot_gates.sv : rfl_regs_snapshot shell around its netlist
// =============================================================================

module rfl_regs_snapshot
  import rfl_pkg::*;
  import rfl_reg_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          crst_i,
    input  rfl_snapshot_t live_i,
    input  rfl_event_t    event_i,
    input  logic          pclk_i,
    input  logic          prst_ni,
    input  logic          pcrst_i,
    output rfl_snapshot_t snapshot_o,
    output logic          update_o
);

  \rfl_regs_snapshot$rfl_rdc.u_regs.u_snapshot u_netlist (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .crst_i    (crst_i),
      .live_i    (live_i),
      .event_i   (event_i),
      .pclk_i    (pclk_i),
      .prst_ni   (prst_ni),
      .pcrst_i   (pcrst_i),
      .snapshot_o(snapshot_o),
      .update_o  (update_o)
  );

endmodule
