// =============================================================================
// rfl_lint_top.sv : parameter-build wrapper for lint and elaboration
// =============================================================================

module rfl_lint_top
  import rfl_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned TAPS  = 12,
    parameter int unsigned DEPTH = 32
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic         [     LANES-1:0][AdcWidth-1:0] adc_i,
    input  logic                                        rd_gate_i,
    output logic                                        tvalid_o,
    output logic         [     LANES-1:0][LlrWidth-1:0] tdata_o,
    output logic                                        tlast_o,
    output logic         [TuserWidth-1:0]               tuser_o,
    input  logic                                        tready_i,
    input  logic                                        pclk_i,
    input  logic                                        presetn_ni,
    input  rfl_apb_req_t                                apb_req_i,
    output rfl_apb_rsp_t                                apb_rsp_o,
    output logic                                        irq_o
);

  localparam rfl_cfg_t Cfg = rfl_cfg_make(LANES, TAPS, DEPTH);

  typedef struct packed {
    logic                           tvalid;
    logic [LANES-1:0][LlrWidth-1:0] tdata;
    logic                           tlast;
    logic [TuserWidth-1:0]          tuser;
  } axis_req_t;

  axis_req_t     axis_req;
  rfl_axis_rsp_t axis_rsp;

  rfl_rdc #(
      .Cfg       (Cfg),
      .apb_req_t (rfl_apb_req_t),
      .apb_rsp_t (rfl_apb_rsp_t),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(rfl_axis_rsp_t)
  ) u_rdc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .adc_i     (adc_i),
      .rd_gate_i (rd_gate_i),
      .axis_req_o(axis_req),
      .axis_rsp_i(axis_rsp),
      .pclk_i    (pclk_i),
      .presetn_ni(presetn_ni),
      .apb_req_i (apb_req_i),
      .apb_rsp_o (apb_rsp_o),
      .irq_o     (irq_o)
  );

  assign tvalid_o        = axis_req.tvalid;
  assign tdata_o         = axis_req.tdata;
  assign tlast_o         = axis_req.tlast;
  assign tuser_o         = axis_req.tuser;
  assign axis_rsp.tready = tready_i;

endmodule
