// =============================================================================
// rfl_eq_lms.sv : equalizer taps and their LMS update
// =============================================================================

module rfl_eq_lms
  import rfl_pkg::*;
#(
    parameter  int unsigned Lanes     = 8,
    parameter  int unsigned Taps      = 12,
    localparam int unsigned WindowLen = Lanes + Taps - 1
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       valid_i,
    input  logic      [WindowLen-1:0][SampleWidth-1:0] window_i,
    input  logic                                       load_i,
    input  logic      [     Taps-1:0][   TapWidth-1:0] fir_tap_i,
    input  logic      [          3:0]                  lms_mu_i,
    input  logic                                       out_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the read and adaptation bits of the sideband are read here.
    input  rfl_side_t                                  out_side_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [    Lanes-1:0][     YWidth-1:0] err_i,
    output logic      [     Taps-1:0][   TapWidth-1:0] taps_used_o,
    output logic      [  MaxTaps-1:0][   TapWidth-1:0] taps_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned LaneBits  = $clog2(Lanes);
  localparam int unsigned Cursor    = Taps / 2 - 1;
  localparam int unsigned HeldFirst = Cursor - 1;
  localparam int unsigned HeldLast  = Cursor + 1;
  localparam int unsigned HistLen   = Taps - 1;

  // accumulators 12 bits below the tap LSB
  localparam int unsigned TapFracWidth = 12;
  localparam int unsigned TapAccWidth  = TapWidth + TapFracWidth;
  localparam int unsigned LmsProdWidth = YWidth + SampleWidth;
  localparam int unsigned LmsStepWidth = LmsProdWidth + TapFracWidth;
  localparam int unsigned TapSumWidth  = LmsStepWidth + 1;
  localparam int unsigned LmsDelay     = 5;

  localparam logic [LaneBits-1:0] LaneStep = LaneBits'(1'b1);

  localparam int unsigned          HoldWidth     = 3;
  localparam logic [HoldWidth-1:0] LmsHoldClocks = 3'd6;

  localparam rfl_run_cfg_t CfgReset = rfl_reg_pkg::run_cfg_reset(Taps);

  localparam logic signed [TapSumWidth-1:0] TapAccMax = TapSumWidth'(2 ** (TapAccWidth - 1) - 1);
  localparam logic signed [TapSumWidth-1:0] TapAccMin = -TapAccMax - TapSumWidth'(1);
  // verilog_format: on

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [TapWidth-1:0] tap_t;
  typedef logic signed [YWidth-1:0] y_t;
  typedef logic signed [TapAccWidth-1:0] tap_acc_t;
  typedef logic signed [LmsProdWidth-1:0] lms_prod_t;
  typedef logic signed [LmsStepWidth-1:0] lms_step_t;

  // ===========================================================================
  // Tap state
  // ===========================================================================

  tap_acc_t [Taps-1:0] tap_acc_q;

  for (genvar i = 0; i < Taps; i++) begin : g_taps_used
    assign taps_used_o[i] = load_i ? fir_tap_i[i] : $unsigned(
        tap_acc_q[i][TapAccWidth-1-:TapWidth]
    );
  end

  for (genvar i = 0; i < MaxTaps; i++) begin : g_taps_out
    if (i < Taps) begin : g_used
      assign taps_o[i] = $unsigned(tap_acc_q[i][TapAccWidth-1-:TapWidth]);
    end else begin : g_zero
      assign taps_o[i] = '0;
    end
  end

  // ===========================================================================
  // Sample selection
  // ===========================================================================

  // One lane per valid word is adapted, in turn from lane 0 upwards.
  logic [LaneBits-1:0] lms_lane_q;
  logic [LaneBits-1:0] lms_lane_pipe_q[LmsDelay];
  sample_t [Taps-1:0] lms_x_pipe_q[LmsDelay];
  sample_t [Taps-1:0] lms_x;

  always_comb begin
    for (int unsigned i = 0; i < Taps; i++) begin
      lms_x[i] = '0;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (lms_lane_q == LaneBits'(l)) begin
          lms_x[i] = window_i[HistLen+l-i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lms_lane_q <= '0;
    end else if (valid_i) begin
      lms_lane_q <= lms_lane_q + LaneStep;
    end
  end

  always_ff @(posedge clk_i) begin
    lms_x_pipe_q[0]    <= lms_x;
    lms_lane_pipe_q[0] <= lms_lane_q;
    for (int unsigned s = 1; s < LmsDelay; s++) begin
      lms_x_pipe_q[s]    <= lms_x_pipe_q[s-1];
      lms_lane_pipe_q[s] <= lms_lane_pipe_q[s-1];
    end
  end

  // ===========================================================================
  // Products, step and accumulators
  // ===========================================================================

  // An adapted tap leaks 2^-15 of its distance from its loaded value per update. The leak bounds
  // the slow pull of the LMS towards a smaller response, which the zero-forcing gain follows
  // upwards over a long read. It stays well below the slowest LMS mode, because a leak of 2^-10
  // took the LMS off its sampling-phase correction and cost bit errors.
  localparam int unsigned LeakShift = 15;
  localparam int unsigned LeakWidth = TapAccWidth + 1;

  y_t lms_err;
  logic lms_adapt;
  logic lms_valid_s1_q;
  logic lms_valid_s2_q;
  logic [HoldWidth-1:0] lms_hold_q;
  logic lms_update;

  assign lms_err = $signed(err_i[lms_lane_pipe_q[LmsDelay-1]]);
  assign lms_adapt = out_valid_i & out_side_i.rg & out_side_i.lms & ~out_side_i.pre
                   & ~out_side_i.hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lms_valid_s1_q <= 1'b0;
      lms_valid_s2_q <= 1'b0;
      lms_hold_q     <= '0;
    end else begin
      lms_valid_s1_q <= lms_adapt & ~load_i;
      lms_valid_s2_q <= lms_valid_s1_q & ~load_i;
      if (load_i) begin
        lms_hold_q <= LmsHoldClocks;
      end else if (lms_hold_q != '0) begin
        lms_hold_q <= lms_hold_q - 3'd1;
      end
    end
  end

  // Updates of words filtered with the taps from before a load are dropped.
  assign lms_update = lms_valid_s2_q & (lms_hold_q == '0) & ~load_i;

  // The cursor and both its neighbours are held. With only one neighbour held, the other one
  // trades the main-cursor amplitude against the AGC and the response symmetry against the
  // timing loop, and the gain, the taps and the phase walk together over a long read.
  for (genvar i = 0; i < Taps; i++) begin : g_tap
    if (i >= HeldFirst && i <= HeldLast) begin : g_held
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tap_acc_q[i] <= $signed({CfgReset.fir_tap[i], TapFracWidth'(0)});
        end else if (load_i) begin
          tap_acc_q[i] <= $signed({fir_tap_i[i], TapFracWidth'(0)});
        end
      end
    end else begin : g_adapted
      lms_prod_t lms_prod_q;
      lms_step_t lms_step_q;
      tap_acc_t tap_loaded;
      logic signed [LeakWidth-1:0] leak_q;
      logic signed [TapSumWidth-1:0] tap_sum;

      assign tap_loaded = $signed({fir_tap_i[i], TapFracWidth'(0)});

      // The leak is taken from the accumulator one clock late, which is harmless at its rate.
      always_ff @(posedge clk_i) begin
        lms_prod_q <= LmsProdWidth'(lms_err) * LmsProdWidth'(lms_x_pipe_q[LmsDelay-1][i]);
        lms_step_q <= (LmsStepWidth'(lms_prod_q) <<< TapFracWidth) >>> lms_mu_i;
        leak_q     <= (LeakWidth'(tap_acc_q[i]) - LeakWidth'(tap_loaded)) >>> LeakShift;
      end

      // e = y - yhat, so the descent step is subtracted
      assign tap_sum = TapSumWidth'(tap_acc_q[i]) - TapSumWidth'(lms_step_q) - TapSumWidth'(leak_q);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tap_acc_q[i] <= $signed({CfgReset.fir_tap[i], TapFracWidth'(0)});
        end else if (load_i) begin
          tap_acc_q[i] <= $signed({fir_tap_i[i], TapFracWidth'(0)});
        end else if (lms_update) begin
          if (tap_sum > TapAccMax) begin
            tap_acc_q[i] <= TapAccWidth'(TapAccMax);
          end else if (tap_sum < TapAccMin) begin
            tap_acc_q[i] <= TapAccWidth'(TapAccMin);
          end else begin
            tap_acc_q[i] <= TapAccWidth'(tap_sum);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic load_previous_q;
  logic frozen_q;
  tap_acc_t [Taps-1:0] tap_previous_q;
  logic [1:0] held_q;

  always_ff @(posedge clk_i) begin
    load_previous_q <= load_i;
    frozen_q        <= ~load_i & ~lms_update;
    tap_previous_q  <= tap_acc_q;
    held_q          <= {held_q[0], out_valid_i & out_side_i.hold};
  end

  // verilator lint_off SYNCASYNCNET
  a_held_taps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !load_previous_q |-> tap_acc_q[HeldLast:HeldFirst] == tap_previous_q[HeldLast:HeldFirst]);

  a_taps_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frozen_q |-> tap_acc_q == tap_previous_q);

  a_no_held_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[1] |-> !lms_update);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
