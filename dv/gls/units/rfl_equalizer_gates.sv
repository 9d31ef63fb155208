// =============================================================================
// rfl_equalizer_gates.sv : rfl_equalizer shell around its netlist
// =============================================================================

module rfl_equalizer
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          valid_i,
    input  logic         [Cfg.lanes-1:0][SampleWidth-1:0] data_i,
    input  rfl_side_t                                     side_i,
    input  rfl_run_cfg_t                                  cfg_i,
    input  logic                                          reload_i,
    output logic                                          valid_o,
    output logic         [Cfg.lanes-1:0][     YWidth-1:0] y_o,
    output logic         [Cfg.lanes-1:0][     YWidth-1:0] yhat_o,
    output logic         [Cfg.lanes-1:0][     YWidth-1:0] err_o,
    output rfl_side_t                                     side_o,
    output logic         [  MaxTaps-1:0][   TapWidth-1:0] taps_o,
    output logic         [TrimWidth-1:0]                  trim_o
);

  \rfl_equalizer$rfl_rdc.u_equalizer u_netlist (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .data_i  (data_i),
      .side_i  (side_i),
      .cfg_i   (cfg_i),
      .reload_i(reload_i),
      .valid_o (valid_o),
      .y_o     (y_o),
      .yhat_o  (yhat_o),
      .err_o   (err_o),
      .side_o  (side_o),
      .taps_o  (taps_o),
      .trim_o  (trim_o)
  );

  // ===========================================================================
  // Trim of the input word
  // ===========================================================================

  // The testbench's FIR check reads trim_used inside the equalizer. The
  // netlist keeps it only as the D inputs of the first trim pipeline stage.
  logic [TrimWidth-1:0] trim_used;

  assign trim_used[0]  = u_netlist.\trim_pipe_q[0]$_DFF_P_ .D;
  assign trim_used[1]  = u_netlist.\trim_pipe_q[1]$_DFF_P_ .D;
  assign trim_used[2]  = u_netlist.\trim_pipe_q[2]$_DFF_P_ .D;
  assign trim_used[3]  = u_netlist.\trim_pipe_q[3]$_DFF_P_ .D;
  assign trim_used[4]  = u_netlist.\trim_pipe_q[4]$_DFF_P_ .D;
  assign trim_used[5]  = u_netlist.\trim_pipe_q[5]$_DFF_P_ .D;
  assign trim_used[6]  = u_netlist.\trim_pipe_q[6]$_DFF_P_ .D;
  assign trim_used[7]  = u_netlist.\trim_pipe_q[7]$_DFF_P_ .D;
  assign trim_used[8]  = u_netlist.\trim_pipe_q[8]$_DFF_P_ .D;
  assign trim_used[9]  = u_netlist.\trim_pipe_q[9]$_DFF_P_ .D;
  assign trim_used[10] = u_netlist.\trim_pipe_q[10]$_DFF_P_ .D;
  assign trim_used[11] = u_netlist.\trim_pipe_q[11]$_DFF_P_ .D;
  assign trim_used[12] = u_netlist.\trim_pipe_q[12]$_DFF_P_ .D;
  assign trim_used[13] = u_netlist.\trim_pipe_q[13]$_DFF_P_ .D;
  assign trim_used[14] = u_netlist.\trim_pipe_q[14]$_DFF_P_ .D;
  assign trim_used[15] = u_netlist.\trim_pipe_q[15]$_DFF_P_ .D;

  // ===========================================================================
  // Build check
  // ===========================================================================

  initial begin
    assert (Cfg == RflCfgDefault)
    else $fatal(1, "the netlist is the default build only");
  end

endmodule
