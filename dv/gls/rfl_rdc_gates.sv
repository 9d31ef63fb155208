// =============================================================================
// rfl_rdc_gates.sv : rfl_rdc shell around the synthesized netlist
// =============================================================================

// The netlist holds the default build with its top renamed to
// rfl_rdc_netlist. This shell keeps the RTL name, parameters and struct ports,
// so the top-level testbench and its binds take it unchanged.
module rfl_rdc
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg        = RflCfgDefault,
    parameter type      apb_req_t  = rfl_apb_req_t,
    parameter type      apb_rsp_t  = rfl_apb_rsp_t,
    parameter type      axis_req_t = rfl_axis_req_t,
    parameter type      axis_rsp_t = rfl_axis_rsp_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic      [Cfg.lanes-1:0][AdcWidth-1:0] adc_i,
    input  logic                                    rd_gate_i,
    output axis_req_t                               axis_req_o,
    input  axis_rsp_t                               axis_rsp_i,
    input  logic                                    pclk_i,
    input  logic                                    presetn_ni,
    input  apb_req_t                                apb_req_i,
    output apb_rsp_t                                apb_rsp_o,
    output logic                                    irq_o
);

  // ===========================================================================
  // Flattened ports
  // ===========================================================================

  logic [$bits(adc_i)-1:0] adc;
  logic [$bits(axis_req_o)-1:0] axis_req;
  logic [$bits(axis_rsp_i)-1:0] axis_rsp;
  logic [$bits(apb_req_i)-1:0] apb_req;
  logic [$bits(apb_rsp_o)-1:0] apb_rsp;

  assign adc        = adc_i;
  assign axis_rsp   = axis_rsp_i;
  assign apb_req    = apb_req_i;
  assign axis_req_o = axis_req;
  assign apb_rsp_o  = apb_rsp;

  rfl_rdc_netlist u_netlist (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .adc_i     (adc),
      .rd_gate_i (rd_gate_i),
      .axis_req_o(axis_req),
      .axis_rsp_i(axis_rsp),
      .pclk_i    (pclk_i),
      .presetn_ni(presetn_ni),
      .apb_req_i (apb_req),
      .apb_rsp_o (apb_rsp),
      .irq_o     (irq_o)
  );

  // ===========================================================================
  // Build check
  // ===========================================================================

  initial begin
    assert (Cfg == RflCfgDefault)
    else $fatal(1, "the netlist is the default build only");
  end

endmodule
