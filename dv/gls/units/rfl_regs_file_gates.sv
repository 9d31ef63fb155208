// =============================================================================
// rfl_regs_file_gates.sv : rfl_regs_file shell around its netlist
// =============================================================================

module rfl_regs_file
  import rfl_pkg::*;
  import rfl_reg_pkg::*;
#(
    parameter rfl_cfg_t Cfg       = RflCfgDefault,
    parameter type      apb_req_t = rfl_apb_req_t,
    parameter type      apb_rsp_t = rfl_apb_rsp_t
) (
    input  logic                               pclk_i,
    input  logic                               prst_ni,
    input  apb_req_t                           apb_req_i,
    output apb_rsp_t                           apb_rsp_o,
    output logic                               irq_o,
    output logic                               desc_push_o,
    output rfl_desc_t                          desc_o,
    input  logic                               desc_full_i,
    input  logic                               desc_rst_i,
    input  logic          [DescLevelWidth-1:0] desc_level_i,
    output logic                               enable_o,
    output logic                               abort_toggle_o,
    output logic                               fir_reload_toggle_o,
    output logic                               cnt_clear_toggle_o,
    output rfl_run_cfg_t                       cfg_o,
    input  logic                               chan_reset_i,
    input  rfl_snapshot_t                      snapshot_i,
    input  logic                               snapshot_update_i
);

  \rfl_regs_file$rfl_rdc.u_regs.u_file u_netlist (
      .pclk_i             (pclk_i),
      .prst_ni            (prst_ni),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o),
      .irq_o              (irq_o),
      .desc_push_o        (desc_push_o),
      .desc_o             (desc_o),
      .desc_full_i        (desc_full_i),
      .desc_rst_i         (desc_rst_i),
      .desc_level_i       (desc_level_i),
      .enable_o           (enable_o),
      .abort_toggle_o     (abort_toggle_o),
      .fir_reload_toggle_o(fir_reload_toggle_o),
      .cnt_clear_toggle_o (cnt_clear_toggle_o),
      .cfg_o              (cfg_o),
      .chan_reset_i       (chan_reset_i),
      .snapshot_i         (snapshot_i),
      .snapshot_update_i  (snapshot_update_i)
  );

  initial begin
    assert (Cfg == RflCfgDefault)
    else $fatal(1, "the netlist is the default build only");
  end

endmodule
