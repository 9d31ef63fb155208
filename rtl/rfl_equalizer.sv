// =============================================================================
// rfl_equalizer.sv : adaptive FIR, slicer and LMS tap update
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
    // verilator lint_off UNUSEDSIGNAL
    // Only the equalizer fields of the run-time configuration are read here.
    input  rfl_run_cfg_t                                  cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                          reload_i,
    output logic                                          valid_o,
    output logic         [Cfg.lanes-1:0][     YWidth-1:0] y_o,
    output logic         [Cfg.lanes-1:0][     YWidth-1:0] yhat_o,
    output logic         [Cfg.lanes-1:0][     YWidth-1:0] err_o,
    output logic         [TrimWidth-1:0]                  trim_o,
    output rfl_side_t                                     side_o,
    output logic         [  MaxTaps-1:0][   TapWidth-1:0] taps_o
);

  // verilog_format: off
  localparam int unsigned Lanes     = Cfg.lanes;
  localparam int unsigned Taps      = Cfg.fir_taps;
  localparam int unsigned HistLen   = Taps - 1;
  localparam int unsigned WindowLen = Lanes + HistLen;
  // verilog_format: on

  // ===========================================================================
  // Read start and tap load
  // ===========================================================================

  logic read_start;
  logic load;

  // The word that starts a read is filtered with the loaded taps and a trim of zero already.
  assign read_start = valid_i & side_i.rise & side_i.first;
  assign load       = reload_i | read_start;

  // ===========================================================================
  // Sample window
  // ===========================================================================

  logic [WindowLen-1:0][SampleWidth-1:0] window;

  rfl_eq_window #(
      .Lanes(Lanes),
      .Taps (Taps)
  ) u_window (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i),
      .data_i  (data_i),
      .window_o(window)
  );

  // ===========================================================================
  // FIR lanes
  // ===========================================================================

  logic [Taps-1:0][TapWidth-1:0] taps_used;
  logic [TrimWidth-1:0] trim_used;
  logic [Lanes-1:0][YWidth-1:0] y_fir;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic [Taps-1:0][SampleWidth-1:0] samples;

    for (genvar i = 0; i < Taps; i++) begin : g_sample
      assign samples[i] = window[HistLen+l-i];
    end

    rfl_eq_fir_lane #(
        .Taps(Taps)
    ) u_fir_lane (
        .clk_i    (clk_i),
        .samples_i(samples),
        .taps_i   (taps_used),
        .trim_i   (trim_used),
        .y_o      (y_fir[l])
    );
  end

  // ===========================================================================
  // Slicer
  // ===========================================================================

  rfl_eq_slicer #(
      .Lanes(Lanes)
  ) u_slicer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .side_i (side_i),
      .y_i    (y_fir),
      .g0_i   (cfg_i.g0),
      .g1_i   (cfg_i.g1),
      .g2_i   (cfg_i.g2),
      .valid_o(valid_o),
      .y_o    (y_o),
      .yhat_o (yhat_o),
      .err_o  (err_o),
      .side_o (side_o)
  );

  // ===========================================================================
  // LMS
  // ===========================================================================

  rfl_eq_lms #(
      .Lanes(Lanes),
      .Taps (Taps)
  ) u_lms (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .window_i   (window),
      .load_i     (load),
      .fir_tap_i  (cfg_i.fir_tap[Taps-1:0]),
      .lms_mu_i   (cfg_i.lms_mu),
      .out_valid_i(valid_o),
      .out_side_i (side_o),
      .err_i      (err_o),
      .taps_used_o(taps_used),
      .taps_o     (taps_o)
  );

  // ===========================================================================
  // DC trim
  // ===========================================================================

  rfl_eq_trim #(
      .Lanes(Lanes)
  ) u_trim (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_start_i(read_start),
      .out_valid_i (valid_o),
      .out_side_i  (side_o),
      .err_i       (err_o),
      .trim_used_o (trim_used),
      .trim_o      (trim_o)
  );

endmodule
