// =============================================================================
// rfl_frontend_gates.sv : rfl_frontend shell around its netlist
// =============================================================================

module rfl_frontend
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic         [Cfg.lanes-1:0][   AdcWidth-1:0] adc_i,
    input  rfl_side_t                                     side_i,
    input  rfl_run_cfg_t                                  cfg_i,
    input  logic                                          eq_valid_i,
    input  logic         [Cfg.lanes-1:0][     YWidth-1:0] eq_err_i,
    input  logic         [Cfg.lanes-1:0][     YWidth-1:0] eq_yhat_i,
    input  rfl_side_t                                     eq_side_i,
    output logic                                          valid_o,
    output logic         [Cfg.lanes-1:0][SampleWidth-1:0] data_o,
    output rfl_side_t                                     side_o,
    output logic                                          ta_event_o
);

  \rfl_frontend$rfl_rdc.u_frontend u_netlist (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .adc_i     (adc_i),
      .side_i    (side_i),
      .cfg_i     (cfg_i),
      .eq_valid_i(eq_valid_i),
      .eq_err_i  (eq_err_i),
      .eq_yhat_i (eq_yhat_i),
      .eq_side_i (eq_side_i),
      .valid_o   (valid_o),
      .data_o    (data_o),
      .side_o    (side_o),
      .ta_event_o(ta_event_o)
  );

  initial begin
    assert (Cfg == RflCfgDefault)
    else $fatal(1, "the netlist is the default build only");
  end

endmodule
