// =============================================================================
// rfl_frontend_gates.sv : rfl_frontend shell around its netlist
// =============================================================================

module rfl_frontend
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic          [Cfg.lanes-1:0][   AdcWidth-1:0] adc_i,
    input  rfl_seq_side_t                                  side_i,
    input  rfl_run_cfg_t                                   cfg_i,
    input  logic                                           eq_valid_i,
    input  logic          [Cfg.lanes-1:0][     YWidth-1:0] eq_err_i,
    input  logic          [Cfg.lanes-1:0][     YWidth-1:0] eq_yhat_i,
    input  logic          [TrimWidth-1:0]                  eq_trim_i,
    input  rfl_side_t                                      eq_side_i,
    output logic                                           valid_o,
    output logic          [Cfg.lanes-1:0][SampleWidth-1:0] data_o,
    output rfl_side_t                                      side_o,
    output logic                                           ta_event_o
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
      .eq_trim_i (eq_trim_i),
      .eq_side_i (eq_side_i),
      .valid_o   (valid_o),
      .data_o    (data_o),
      .side_o    (side_o),
      .ta_event_o(ta_event_o)
  );

  // ===========================================================================
  // Gain of the word
  // ===========================================================================

  // The testbench's gain probe reads gain_acc_q inside the frontend. The
  // netlist keeps it as flops with an inverted output.
  localparam int unsigned GainAccWidth = GainWidth + 12;

  logic [GainAccWidth-1:0] gain_acc_q;

  assign gain_acc_q[0]  = ~u_netlist.\gain_acc_q[0]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[1]  = ~u_netlist.\gain_acc_q[1]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[2]  = ~u_netlist.\gain_acc_q[2]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[3]  = ~u_netlist.\gain_acc_q[3]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[4]  = ~u_netlist.\gain_acc_q[4]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[5]  = ~u_netlist.\gain_acc_q[5]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[6]  = ~u_netlist.\gain_acc_q[6]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[7]  = ~u_netlist.\gain_acc_q[7]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[8]  = ~u_netlist.\gain_acc_q[8]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[9]  = ~u_netlist.\gain_acc_q[9]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[10] = ~u_netlist.\gain_acc_q[10]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[11] = ~u_netlist.\gain_acc_q[11]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[12] = ~u_netlist.\gain_acc_q[12]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[13] = ~u_netlist.\gain_acc_q[13]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[14] = ~u_netlist.\gain_acc_q[14]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[15] = ~u_netlist.\gain_acc_q[15]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[16] = ~u_netlist.\gain_acc_q[16]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[17] = ~u_netlist.\gain_acc_q[17]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[18] = ~u_netlist.\gain_acc_q[18]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[19] = ~u_netlist.\gain_acc_q[19]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[20] = ~u_netlist.\gain_acc_q[20]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[21] = ~u_netlist.\gain_acc_q[21]$_DFFE_PN1P_ .QN;
  assign gain_acc_q[22] = ~u_netlist.\gain_acc_q[22]$_DFFE_PN0P_ .QN;
  assign gain_acc_q[23] = ~u_netlist.\gain_acc_q[23]$_DFFE_PN0P_ .QN;

  // ===========================================================================
  // Build check
  // ===========================================================================

  initial begin
    assert (Cfg == RflCfgDefault)
    else $fatal(1, "the netlist is the default build only");
  end

endmodule
