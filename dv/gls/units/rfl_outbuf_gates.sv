// =============================================================================
// rfl_outbuf_gates.sv : rfl_outbuf shell around its netlist
// =============================================================================

module rfl_outbuf
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg        = RflCfgDefault,
    parameter type      axis_req_t = rfl_axis_req_t,
    parameter type      axis_rsp_t = rfl_axis_rsp_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           ob_valid_i,
    input  rfl_ob_ctl_t                                    ob_ctl_i,
    input  logic             [Cfg.lanes-1:0][LlrWidth-1:0] ob_data_i,
    output axis_req_t                                      axis_req_o,
    input  axis_rsp_t                                      axis_rsp_i,
    output logic                                           read_end_o,
    output logic                                           read_end_aborted_o,
    output logic                                           overflow_o,
    output rfl_sector_stat_t                               stat_o
);

  \rfl_outbuf$rfl_rdc.u_outbuf u_netlist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ob_valid_i        (ob_valid_i),
      .ob_ctl_i          (ob_ctl_i),
      .ob_data_i         (ob_data_i),
      .axis_req_o        (axis_req_o),
      .axis_rsp_i        (axis_rsp_i),
      .read_end_o        (read_end_o),
      .read_end_aborted_o(read_end_aborted_o),
      .overflow_o        (overflow_o),
      .stat_o            (stat_o)
  );

  initial begin
    assert (Cfg == RflCfgDefault)
    else $fatal(1, "the netlist is the default build only");
  end

endmodule
