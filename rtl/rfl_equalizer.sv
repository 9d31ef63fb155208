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

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned Lanes     = Cfg.lanes;
  localparam int unsigned LaneBits  = $clog2(Lanes);
  localparam int unsigned Taps      = Cfg.fir_taps;
  localparam int unsigned Cursor    = Taps / 2 - 1;
  localparam int unsigned HeldFirst = Cursor - 1;
  localparam int unsigned HeldLast  = Cursor + 1;
  localparam int unsigned HistLen   = Taps - 1;
  localparam int unsigned WindowLen = Lanes + HistLen;

  // FIR arithmetic, taps signed 2.8
  localparam int unsigned TapPoint     = 8;
  localparam int unsigned ProdWidth    = TapWidth + SampleWidth;
  localparam int unsigned QuadWidth    = ProdWidth + 2;
  localparam int unsigned SumWidth     = ProdWidth + 4;
  localparam int unsigned RoundedWidth = SumWidth - TapPoint;

  // slicer levels
  localparam int unsigned LevelWidth  = TargetWidth + 2;
  localparam int unsigned MagWidth    = TargetWidth + 1;
  localparam int unsigned ThreshWidth = MagWidth + 1;
  localparam int unsigned AbsWidth    = YWidth + 1;
  localparam int unsigned DiffWidth   = AbsWidth + 1;
  localparam int unsigned Levels      = 4;

  // LMS, accumulators 12 bits below the tap LSB
  localparam int unsigned TapFracWidth = 12;
  localparam int unsigned TapAccWidth  = TapWidth + TapFracWidth;
  localparam int unsigned LmsProdWidth = YWidth + SampleWidth;
  localparam int unsigned LmsStepWidth = LmsProdWidth + TapFracWidth;
  localparam int unsigned TapSumWidth  = LmsStepWidth + 1;
  localparam int unsigned LmsDelay     = 5;

  localparam logic [LaneBits-1:0] LaneStep = LaneBits'(1'b1);

  // DC trim of y, Q8.8 in y LSBs, kept with 8 more fraction bits
  localparam int unsigned TreeLanes      = 8;
  localparam int unsigned TrimExtraWidth = 8;
  localparam int unsigned TrimAccWidth   = TrimWidth + TrimExtraWidth;
  localparam int unsigned TrimSumWidth   = TrimAccWidth + 1;
  localparam int unsigned ErrHalfWidth   = YWidth + 2;
  localparam int unsigned ErrSumWidth    = YWidth + 3;
  localparam int unsigned TrimGainShift  = 4;
  localparam int unsigned TrimErrMean    = 4;
  localparam int unsigned TrimStepShift  = TrimFracWidth + TrimExtraWidth - LaneBits - TrimGainShift;

  localparam int unsigned          HoldWidth      = 3;
  localparam logic [HoldWidth-1:0] LmsHoldClocks  = 3'd6;
  localparam logic [HoldWidth-1:0] TrimHoldClocks = 3'd6;

  localparam int unsigned RestWidth = 8;

  localparam rfl_run_cfg_t CfgReset = rfl_reg_pkg::run_cfg_reset(Cfg.fir_taps);

  localparam logic signed [RoundedWidth-1:0] YMax       = RoundedWidth'(127);
  localparam logic signed [RoundedWidth-1:0] YMin       = -RoundedWidth'(128);
  localparam logic signed [DiffWidth-1:0]    ErrMax     = DiffWidth'(127);
  localparam logic signed [DiffWidth-1:0]    ErrMin     = -DiffWidth'(128);
  localparam logic signed [ProdWidth-1:0]    RoundConst = ProdWidth'(1) <<< (TapPoint - 1);
  localparam logic signed [TapSumWidth-1:0]  TapAccMax  = TapSumWidth'(2 ** (TapAccWidth - 1) - 1);
  localparam logic signed [TapSumWidth-1:0]  TapAccMin  = -TapAccMax - TapSumWidth'(1);
  localparam logic signed [TrimSumWidth-1:0] TrimMax    = TrimSumWidth'(2 ** (TrimAccWidth - 1) - 1);
  localparam logic signed [TrimSumWidth-1:0] TrimMin    = -TrimMax - TrimSumWidth'(1);
  localparam logic signed [ErrSumWidth-1:0]  TrimErrMax = ErrSumWidth'(TrimErrMean * Lanes);
  // verilog_format: on

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [TapWidth-1:0] tap_t;
  typedef logic signed [ProdWidth-1:0] prod_t;
  typedef logic signed [QuadWidth-1:0] quad_t;
  typedef logic signed [YWidth-1:0] y_t;
  typedef logic [MagWidth-1:0] mag_t;
  typedef logic [ThreshWidth-1:0] thresh_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [TapAccWidth-1:0] tap_acc_t;
  typedef logic signed [LmsProdWidth-1:0] lms_prod_t;
  typedef logic signed [LmsStepWidth-1:0] lms_step_t;
  typedef logic signed [TrimWidth-1:0] trim_t;
  typedef logic signed [ErrHalfWidth-1:0] err_half_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic y_t sat_y(logic signed [SumWidth-1:0] sum);
    logic signed [RoundedWidth-1:0] rounded;
    rounded = RoundedWidth'(sum >>> TapPoint);
    if (rounded > YMax) begin
      return YWidth'(YMax);
    end else if (rounded < YMin) begin
      return YWidth'(YMin);
    end
    return YWidth'(rounded);
  endfunction

  function automatic y_t sat_err(diff_t value);
    if (value > ErrMax) begin
      return YWidth'(ErrMax);
    end else if (value < ErrMin) begin
      return YWidth'(ErrMin);
    end
    return YWidth'(value);
  endfunction

  function automatic mag_t level_mag(logic signed [LevelWidth-1:0] level);
    return MagWidth'($unsigned((level < 0) ? -level : level));
  endfunction

  // ===========================================================================
  // Tap state
  // ===========================================================================

  tap_acc_t [Taps-1:0] tap_acc_q;
  tap_t [Taps-1:0] tap_used;
  logic signed [TrimAccWidth-1:0] trim_acc_q;
  trim_t trim_used;
  logic read_start;
  logic load;

  // The word that starts a read is filtered with the loaded taps and a trim of zero already.
  assign read_start = valid_i & side_i.rise & side_i.first;
  assign load       = reload_i | read_start;
  assign trim_used  = read_start ? '0 : trim_acc_q[TrimAccWidth-1-:TrimWidth];

  for (genvar i = 0; i < Taps; i++) begin : g_tap_used
    assign tap_used[i] = load ? $signed(cfg_i.fir_tap[i]) : tap_t'(tap_acc_q[i] >>> TapFracWidth);
  end

  for (genvar i = 0; i < MaxTaps; i++) begin : g_taps_out
    if (i < Taps) begin : g_used
      assign taps_o[i] = $unsigned(tap_acc_q[i][TapAccWidth-1-:TapWidth]);
    end else begin : g_zero
      assign taps_o[i] = '0;
    end
  end

  // ===========================================================================
  // Sample window
  // ===========================================================================

  // window[HistLen + l] is lane l of the input word, lower indices are older samples
  sample_t [WindowLen-1:0] window;
  sample_t [  HistLen-1:0] hist_q;

  for (genvar j = 0; j < WindowLen; j++) begin : g_window
    if (j < HistLen) begin : g_hist
      assign window[j] = hist_q[j];
    end else begin : g_word
      assign window[j] = $signed(data_i[j-HistLen]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q <= '0;
    end else if (valid_i) begin
      for (int unsigned j = 0; j < HistLen; j++) begin
        hist_q[j] <= window[j+Lanes];
      end
    end
  end

  // ===========================================================================
  // Stage 1: products
  // ===========================================================================

  prod_t [Lanes-1:0][Taps-1:0] prod_q;
  trim_t [LmsDelay-2:0] trim_pipe_q;

  // The rounding constant and the DC trim ride on the product of tap 0 as one more partial
  // product row, so the trim costs no adder level in the tree.
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned i = 0; i < Taps; i++) begin
        if (i == 0) begin
          prod_q[l][i] <= ProdWidth'(tap_used[i]) * ProdWidth'(window[HistLen+l-i]) + RoundConst
                        - ProdWidth'(trim_used);
        end else begin
          prod_q[l][i] <= ProdWidth'(tap_used[i]) * ProdWidth'(window[HistLen+l-i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    trim_pipe_q[0] <= trim_used;
    for (int unsigned s = 1; s < LmsDelay - 1; s++) begin
      trim_pipe_q[s] <= trim_pipe_q[s-1];
    end
    trim_o <= $unsigned(trim_pipe_q[LmsDelay-2]);
  end

  // ===========================================================================
  // Stage 2: adder tree, first two levels
  // ===========================================================================

  prod_t [Lanes-1:0][MaxTaps-1:0] prod_pad;
  quad_t [Lanes-1:0][3:0] quad_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_pad_lane
    for (genvar i = 0; i < MaxTaps; i++) begin : g_pad_tap
      if (i < Taps) begin : g_used
        assign prod_pad[l][i] = prod_q[l][i];
      end else begin : g_zero
        assign prod_pad[l][i] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        quad_q[l][k] <= (QuadWidth'(prod_pad[l][4*k]) + QuadWidth'(prod_pad[l][4*k+1]))
                      + (QuadWidth'(prod_pad[l][4*k+2]) + QuadWidth'(prod_pad[l][4*k+3]));
      end
    end
  end

  // ===========================================================================
  // Stage 3: adder tree, last two levels, round and saturate
  // ===========================================================================

  y_t [Lanes-1:0] y_s3_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      y_s3_q[l] <= sat_y((SumWidth'(quad_q[l][0]) + SumWidth'(quad_q[l][1]))
                         + (SumWidth'(quad_q[l][2]) + SumWidth'(quad_q[l][3])));
    end
  end

  // ===========================================================================
  // Slicer levels from the target
  // ===========================================================================

  // The eight levels are four magnitudes with both signs. Sorting them and forming their
  // midpoints takes four clocks, so the slicer uses a new target five clocks after cfg_i changes.
  level_t [Levels-1:0] level_sum;
  mag_t [Levels-1:0] mag_raw_q;
  mag_t [Levels-1:0] mag_half_q;
  mag_t [Levels-1:0] mag_sorted_q;
  mag_t [Levels-1:0] mag_q;
  thresh_t [Levels-2:0] thresh_q;

  always_comb begin
    level_sum[0] = LevelWidth'(cfg_i.g0) + LevelWidth'(cfg_i.g1) + LevelWidth'(cfg_i.g2);
    level_sum[1] = LevelWidth'(cfg_i.g0) + LevelWidth'(cfg_i.g1) - LevelWidth'(cfg_i.g2);
    level_sum[2] = LevelWidth'(cfg_i.g0) - LevelWidth'(cfg_i.g1) + LevelWidth'(cfg_i.g2);
    level_sum[3] = -LevelWidth'(cfg_i.g0) + LevelWidth'(cfg_i.g1) + LevelWidth'(cfg_i.g2);
  end

  // sorting network, pairs (0,1) (2,3), then (0,2) (1,3), then (1,2)
  mag_t [Levels-1:0] mag_pair;

  always_comb begin
    mag_pair[0] = (mag_raw_q[1] < mag_raw_q[0]) ? mag_raw_q[1] : mag_raw_q[0];
    mag_pair[1] = (mag_raw_q[1] < mag_raw_q[0]) ? mag_raw_q[0] : mag_raw_q[1];
    mag_pair[2] = (mag_raw_q[3] < mag_raw_q[2]) ? mag_raw_q[3] : mag_raw_q[2];
    mag_pair[3] = (mag_raw_q[3] < mag_raw_q[2]) ? mag_raw_q[2] : mag_raw_q[3];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_raw_q    <= '0;
      mag_half_q   <= '0;
      mag_sorted_q <= '0;
      mag_q        <= '0;
      thresh_q     <= '0;
    end else begin
      for (int unsigned k = 0; k < Levels; k++) begin
        mag_raw_q[k] <= level_mag(level_sum[k]);
      end

      mag_half_q[0] <= (mag_pair[2] < mag_pair[0]) ? mag_pair[2] : mag_pair[0];
      mag_half_q[2] <= (mag_pair[2] < mag_pair[0]) ? mag_pair[0] : mag_pair[2];
      mag_half_q[1] <= (mag_pair[3] < mag_pair[1]) ? mag_pair[3] : mag_pair[1];
      mag_half_q[3] <= (mag_pair[3] < mag_pair[1]) ? mag_pair[1] : mag_pair[3];

      mag_sorted_q[0] <= mag_half_q[0];
      mag_sorted_q[1] <= (mag_half_q[2] < mag_half_q[1]) ? mag_half_q[2] : mag_half_q[1];
      mag_sorted_q[2] <= (mag_half_q[2] < mag_half_q[1]) ? mag_half_q[1] : mag_half_q[2];
      mag_sorted_q[3] <= mag_half_q[3];

      mag_q <= mag_sorted_q;
      for (int unsigned k = 0; k < Levels - 1; k++) begin
        thresh_q[k] <= ThreshWidth'(mag_sorted_q[k]) + ThreshWidth'(mag_sorted_q[k+1]);
      end
    end
  end

  // ===========================================================================
  // Stage 4: slicer compare
  // ===========================================================================

  logic [Lanes-1:0][AbsWidth-1:0] y_abs;
  logic [Lanes-1:0][Levels-2:0] above_q;
  diff_t [Lanes-1:0][Levels-1:0] mag_diff_q;
  logic [Lanes-1:0] negative_q;
  y_t [Lanes-1:0] y_s4_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_abs
    assign y_abs[l] = $unsigned((y_s3_q[l] < 0) ? -AbsWidth'(y_s3_q[l]) : AbsWidth'(y_s3_q[l]));
  end

  // A value exactly between two magnitudes is not above the midpoint, so it takes the smaller.
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned k = 0; k < Levels - 1; k++) begin
        above_q[l][k] <= {y_abs[l], 1'b0} > (AbsWidth + 1)'(thresh_q[k]);
      end
      for (int unsigned k = 0; k < Levels; k++) begin
        mag_diff_q[l][k] <= $signed(DiffWidth'(y_abs[l])) - $signed(DiffWidth'(mag_q[k]));
      end
      negative_q[l] <= y_s3_q[l] < 0;
      y_s4_q[l]     <= y_s3_q[l];
    end
  end

  // ===========================================================================
  // Stage 5: slicer select and error
  // ===========================================================================

  mag_t [Levels-1:0] mag_s5_q;
  logic [Lanes-1:0][1:0] pick;

  for (genvar l = 0; l < Lanes; l++) begin : g_pick
    always_comb begin
      case (above_q[l])
        3'b000:  pick[l] = 2'd0;
        3'b001:  pick[l] = 2'd1;
        3'b011:  pick[l] = 2'd2;
        default: pick[l] = 2'd3;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_s5_q <= '0;
    end else begin
      mag_s5_q <= mag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      y_o[l] <= $unsigned(y_s4_q[l]);
      if (negative_q[l]) begin
        yhat_o[l] <= -YWidth'(mag_s5_q[pick[l]]);
        err_o[l]  <= $unsigned(sat_err(-mag_diff_q[l][pick[l]]));
      end else begin
        yhat_o[l] <= YWidth'(mag_s5_q[pick[l]]);
        err_o[l]  <= $unsigned(sat_err(mag_diff_q[l][pick[l]]));
      end
    end
  end

  // ===========================================================================
  // Word valid and sideband
  // ===========================================================================

  logic [LmsDelay-2:0] valid_pipe_q;
  rfl_side_t [LmsDelay-2:0] side_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
      side_pipe_q  <= '0;
      valid_o      <= 1'b0;
      side_o       <= '0;
    end else begin
      valid_pipe_q[0] <= valid_i;
      side_pipe_q[0]  <= side_i;
      for (int unsigned s = 1; s < LmsDelay - 1; s++) begin
        valid_pipe_q[s] <= valid_pipe_q[s-1];
        side_pipe_q[s]  <= side_pipe_q[s-1];
      end
      valid_o <= valid_pipe_q[LmsDelay-2];
      side_o  <= side_pipe_q[LmsDelay-2];
    end
  end

  // ===========================================================================
  // LMS: sample selection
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
          lms_x[i] = window[HistLen+l-i];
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
  // LMS: products, step and accumulators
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

  assign lms_err   = $signed(err_o[lms_lane_pipe_q[LmsDelay-1]]);
  assign lms_adapt = valid_o & side_o.rg & side_o.lms & ~side_o.pre & ~side_o.ta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lms_valid_s1_q <= 1'b0;
      lms_valid_s2_q <= 1'b0;
      lms_hold_q     <= '0;
    end else begin
      lms_valid_s1_q <= lms_adapt & ~load;
      lms_valid_s2_q <= lms_valid_s1_q & ~load;
      if (load) begin
        lms_hold_q <= LmsHoldClocks;
      end else if (lms_hold_q != '0) begin
        lms_hold_q <= lms_hold_q - 3'd1;
      end
    end
  end

  // Updates of words filtered with the taps from before a load are dropped.
  assign lms_update = lms_valid_s2_q & (lms_hold_q == '0) & ~load;

  // The cursor and both its neighbours are held. With only one neighbour held, the other one
  // trades the main-cursor amplitude against the AGC and the response symmetry against the
  // timing loop, and the gain, the taps and the phase walk together over a long read.
  for (genvar i = 0; i < Taps; i++) begin : g_tap
    if (i >= HeldFirst && i <= HeldLast) begin : g_held
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tap_acc_q[i] <= $signed({CfgReset.fir_tap[i], TapFracWidth'(0)});
        end else if (load) begin
          tap_acc_q[i] <= $signed({cfg_i.fir_tap[i], TapFracWidth'(0)});
        end
      end
    end else begin : g_adapted
      lms_prod_t lms_prod_q;
      lms_step_t lms_step_q;
      tap_acc_t tap_loaded;
      logic signed [LeakWidth-1:0] leak_q;
      logic signed [TapSumWidth-1:0] tap_sum;

      assign tap_loaded = $signed({cfg_i.fir_tap[i], TapFracWidth'(0)});

      // The leak is taken from the accumulator one clock late, which is harmless at its rate.
      always_ff @(posedge clk_i) begin
        lms_prod_q <= LmsProdWidth'(lms_err) * LmsProdWidth'(lms_x_pipe_q[LmsDelay-1][i]);
        lms_step_q <= (LmsStepWidth'(lms_prod_q) <<< TapFracWidth) >>> cfg_i.lms_mu;
        leak_q     <= (LeakWidth'(tap_acc_q[i]) - LeakWidth'(tap_loaded)) >>> LeakShift;
      end

      // e = y - yhat, so the descent step is subtracted
      assign tap_sum = TapSumWidth'(tap_acc_q[i]) - TapSumWidth'(lms_step_q) - TapSumWidth'(leak_q);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          tap_acc_q[i] <= $signed({CfgReset.fir_tap[i], TapFracWidth'(0)});
        end else if (load) begin
          tap_acc_q[i] <= $signed({cfg_i.fir_tap[i], TapFracWidth'(0)});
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
  // DC trim: word error
  // ===========================================================================

  // The trim takes up the DC that the frontend's data loop has not yet followed. That loop
  // closes through the timing unit's delay line in about 33 clocks, this one in 8.
  y_t [TreeLanes-1:0] err_lane;
  err_half_t [1:0] err_half_q;
  logic [RestWidth-1:0] trim_rest_q;
  logic trim_adapt;
  logic trim_valid_s1_q;

  for (genvar l = 0; l < TreeLanes; l++) begin : g_err_lane
    if (l < Lanes) begin : g_used
      assign err_lane[l] = $signed(err_o[l]);
    end else begin : g_pad
      assign err_lane[l] = '0;
    end
  end

  assign trim_adapt = valid_o & side_o.rg & ~side_o.pre & ~side_o.ta & (trim_rest_q == '0);

  // The trim rests for 255 words after an asperity, so the frontend recovers on its own error
  // while the slicer still errs, as it does without the trim.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_rest_q <= '0;
    end else if (read_start) begin
      trim_rest_q <= '0;
    end else if (valid_o & side_o.ta) begin
      trim_rest_q <= '1;
    end else if (valid_o & (trim_rest_q != '0)) begin
      trim_rest_q <= trim_rest_q - RestWidth'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < 2; h++) begin
      err_half_q[h] <= (ErrHalfWidth'(err_lane[4*h]) + ErrHalfWidth'(err_lane[4*h+1]))
                     + (ErrHalfWidth'(err_lane[4*h+2]) + ErrHalfWidth'(err_lane[4*h+3]));
    end
  end

  // ===========================================================================
  // DC trim: step and accumulator
  // ===========================================================================

  logic signed [ErrSumWidth-1:0] err_sum;
  logic signed [ErrSumWidth-1:0] err_clamped;
  logic signed [TrimSumWidth-1:0] trim_step_q;
  logic signed [TrimSumWidth-1:0] trim_sum;
  logic trim_valid_s2_q;
  logic [HoldWidth-1:0] trim_hold_q;
  logic trim_update;

  assign err_sum = ErrSumWidth'(err_half_q[0]) + ErrSumWidth'(err_half_q[1]);

  // The word mean of e is limited to 4 Y LSB. The words at the start of an asperity reach the
  // trim before ta is set, and the limit keeps them from moving it far.
  always_comb begin
    err_clamped = err_sum;
    if (err_sum > TrimErrMax) begin
      err_clamped = TrimErrMax;
    end else if (err_sum < -TrimErrMax) begin
      err_clamped = -TrimErrMax;
    end
  end

  always_ff @(posedge clk_i) begin
    trim_step_q <= TrimSumWidth'(err_clamped) <<< TrimStepShift;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_valid_s1_q <= 1'b0;
      trim_valid_s2_q <= 1'b0;
    end else begin
      trim_valid_s1_q <= trim_adapt & ~read_start;
      trim_valid_s2_q <= trim_valid_s1_q & ~read_start;
    end
  end

  // Words of the previous read still in the pipeline when a read starts are dropped.
  assign trim_sum    = TrimSumWidth'(trim_acc_q) + trim_step_q;
  assign trim_update = trim_valid_s2_q & (trim_hold_q == '0) & ~read_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_acc_q  <= '0;
      trim_hold_q <= '0;
    end else begin
      if (read_start) begin
        trim_acc_q <= '0;
      end else if (trim_update) begin
        if (trim_sum > TrimMax) begin
          trim_acc_q <= TrimAccWidth'(TrimMax);
        end else if (trim_sum < TrimMin) begin
          trim_acc_q <= TrimAccWidth'(TrimMin);
        end else begin
          trim_acc_q <= TrimAccWidth'(trim_sum);
        end
      end

      if (read_start) begin
        trim_hold_q <= TrimHoldClocks;
      end else if (trim_hold_q != '0) begin
        trim_hold_q <= trim_hold_q - 3'd1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [Lanes-1:0] err_exact;
  logic load_previous_q;
  logic frozen_q;
  logic read_start_previous_q;
  logic trim_frozen_q;
  tap_acc_t [Taps-1:0] tap_previous_q;
  logic signed [TrimAccWidth-1:0] trim_previous_q;

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      err_exact[l] = (YWidth + 1)'($signed(err_o[l])) ==
          (YWidth + 1)'($signed(y_o[l])) - (YWidth + 1)'($signed(yhat_o[l]));
    end
  end

  always_ff @(posedge clk_i) begin
    load_previous_q       <= load;
    frozen_q              <= ~load & ~lms_update;
    tap_previous_q        <= tap_acc_q;
    read_start_previous_q <= read_start;
    trim_frozen_q         <= ~read_start & ~trim_update;
    trim_previous_q       <= trim_acc_q;
  end

  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the disable clauses below only, never by logic.
  a_err_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> &err_exact);

  a_held_taps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !load_previous_q |-> tap_acc_q[HeldLast:HeldFirst] == tap_previous_q[HeldLast:HeldFirst]);

  a_taps_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frozen_q |-> tap_acc_q == tap_previous_q);

  a_trim_read_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_start_previous_q |-> trim_acc_q == '0);

  a_trim_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trim_frozen_q |-> trim_acc_q == trim_previous_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
