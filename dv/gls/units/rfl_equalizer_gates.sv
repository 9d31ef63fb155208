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
  // netlist keeps it as the output port of the trim module.
  logic [TrimWidth-1:0] trim_used;

  assign trim_used = u_netlist.u_trim.trim_used_o;

  // ===========================================================================
  // Build check
  // ===========================================================================

  initial begin
    assert (Cfg == RflCfgDefault)
    else $fatal(1, "the netlist is the default build only");
  end

endmodule
