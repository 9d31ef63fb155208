// =============================================================================
// rfl_equalizer_4lanes.sv : four-lane equalizer for layout
// =============================================================================

module rfl_equalizer_4lanes
  import rfl_pkg::*;
#(
    localparam int unsigned Lanes = 4
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          valid_i,
    input  logic         [    Lanes-1:0][SampleWidth-1:0] data_i,
    input  rfl_side_t                                     side_i,
    input  rfl_run_cfg_t                                  cfg_i,
    input  logic                                          reload_i,
    output logic                                          valid_o,
    output logic         [    Lanes-1:0][     YWidth-1:0] y_o,
    output logic         [    Lanes-1:0][     YWidth-1:0] yhat_o,
    output logic         [    Lanes-1:0][     YWidth-1:0] err_o,
    output logic         [TrimWidth-1:0]                  trim_o,
    output rfl_side_t                                     side_o,
    output logic         [  MaxTaps-1:0][   TapWidth-1:0] taps_o
);

  rfl_equalizer #(
      .Cfg(rfl_cfg_make(Lanes, 12, 32))
  ) u_equalizer (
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
      .trim_o  (trim_o),
      .side_o  (side_o),
      .taps_o  (taps_o)
  );

endmodule
