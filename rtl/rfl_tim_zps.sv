// =============================================================================
// rfl_tim_zps.sv : zero-phase start and frequency preset
// =============================================================================

module rfl_tim_zps
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                             valid_i,
    input  logic        [    Cfg.lanes-1:0][SampleWidth-1:0] data_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only rg, rise, dft and ta matter here
    input  rfl_side_t                                        side_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [BitCountWidth-1:0]                  dft_start_i,
    input  logic        [BitCountWidth-1:0]                  dft_end_i,
    input  logic signed [  TargetWidth-1:0]                  g0_i,
    input  logic signed [  TargetWidth-1:0]                  g1_i,
    input  logic signed [  TargetWidth-1:0]                  g2_i,
    input  logic signed [              7:0]                  trim_i,
    input  logic        [   OmegaWidth-1:0]                  omega_nom_i,
    input  logic        [   OmegaWidth-1:0]                  omega_i,
    input  logic        [      MaxTaps-1:0][   TapWidth-1:0] taps_i,
    // verilator lint_off UNUSEDSIGNAL
    // The whole-sample part of the phase drops out modulo one bit
    input  logic        [   OmegaWidth-1:0]                  nco_phase_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                             preset_valid_o,
    output logic signed [             23:0]                  preset_freq_o,
    output logic                                             jump_valid_o,
    output logic signed [   OmegaWidth-2:0]                  jump_o,
    output logic                                             dft_valid_o,
    output logic                                             dft_start_o,
    output logic signed [  SampleWidth+3:0]                  dft_i_o,
    output logic signed [  SampleWidth+3:0]                  dft_q_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned SubSamples = 16;
  localparam int unsigned SubWords = SubSamples / Lanes;
  localparam int unsigned LogLanes = $clog2(Lanes);
  localparam int unsigned MaxSubs = 32;
  localparam int unsigned SubWidth = $clog2(MaxSubs + 1);
  localparam int unsigned FracWidth = OmegaWidth - 2;
  localparam int unsigned PhaseWidth = 16;
  localparam int unsigned CordicIn = 14;
  localparam int unsigned TagWidth = 3;
  localparam int unsigned DftWidth = SampleWidth + $clog2(SubSamples);
  localparam int unsigned StepWidth = 5;
  localparam int unsigned SumWidth = 26;
  localparam int unsigned RampWidth = 30;
  localparam int unsigned MantWidth = 10;
  localparam int unsigned ChunkWidth = 10;
  localparam int unsigned SlopeWidth = 30;

  // Solve steps, in cycles after the last word of the window is seen
  localparam int unsigned StepTarget = 3;
  localparam int unsigned StepEq = 4;
  localparam int unsigned StepSolve = 10;
  localparam int unsigned StepMoment = 11;
  localparam int unsigned StepScale = 12;
  localparam int unsigned StepScaleSum = 13;
  localparam int unsigned StepNorm = 14;
  localparam int unsigned StepExtrap = 15;
  localparam int unsigned StepSum = 16;
  localparam int unsigned StepFire = 17;

  // Frequency preset and slope limit, 2^-6 in units of 2^-24
  localparam int RhoLimit = 1 << 18;

  localparam logic [1:0] TagSub = 2'd0;
  localparam logic [1:0] TagTarget = 2'd1;
  localparam logic [1:0] TagEq = 2'd2;

  typedef enum logic [1:0] {
    ZpsIdle,
    ZpsMeasure,
    ZpsSolve
  } zps_state_e;

  typedef logic signed [DftWidth-1:0] dft_t;
  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [CordicIn-1:0] cordic_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [RampWidth-1:0] ramp_t;
  typedef logic signed [SlopeWidth-1:0] slope_t;

  // A constant k(S) as a 10-bit mantissa and a right shift
  typedef struct packed {
    logic [MantWidth-1:0] mant;
    logic [5:0]           shift;
  } scale_t;

  typedef enum logic [1:0] {
    ScaleSlope,
    ScaleExtrap,
    ScaleMean
  } scale_e;

  // Least-squares constants for S sub-windows: the slope in 2^-24 UI per
  // sample is 2N * 96 / (S (S^2 - 1)) and the extrapolation to the jump
  // (8S + 1 - P) times that, with 2N = sum (2i - S + 1) phi_i. The mean is
  // 1 / S.
  function automatic scale_t scale_of(scale_e kind, int subs);
    real    count;
    real    spread;
    real    value;
    scale_t result;
    int     shift;
    if (subs < 2) return '0;
    count  = real'(subs);
    spread = count * (count * count - 1.0);
    unique case (kind)
      ScaleSlope:  value = 96.0 / spread;
      ScaleExtrap: value = 96.0 * (8.0 * count + 1.0 - real'(Lanes)) / spread;
      default:     value = 1.0 / count;
    endcase
    shift = 0;
    while (value * real'(1 << shift) < real'(1 << (MantWidth - 1))) shift++;
    result.mant  = MantWidth'($rtoi(value * real'(1 << shift) + 0.5));
    result.shift = 6'(shift);
    return result;
  endfunction

  typedef scale_t [MaxSubs:0] scale_table_t;

  function automatic scale_table_t table_of(scale_e kind);
    scale_table_t values;
    for (int subs = 0; subs <= MaxSubs; subs++) values[subs] = scale_of(kind, subs);
    return values;
  endfunction

  localparam scale_table_t SlopeTable = table_of(ScaleSlope);
  localparam scale_table_t ExtrapTable = table_of(ScaleExtrap);
  localparam scale_table_t MeanTable = table_of(ScaleMean);

  // Value times mantissa as three 10-bit chunk products, summed a stage later
  typedef logic signed [ChunkWidth+MantWidth+2:0] part_t;
  typedef part_t [2:0] parts_t;

  function automatic parts_t chunk_products(slope_t value, logic [MantWidth-1:0] mant);
    parts_t parts;
    logic signed [MantWidth:0] factor;
    factor   = $signed({1'b0, mant});
    parts[0] = part_t'($signed({1'b0, value[ChunkWidth-1:0]}) * factor);
    parts[1] = part_t'($signed({1'b0, value[2*ChunkWidth-1:ChunkWidth]}) * factor);
    parts[2] = part_t'($signed(value[SlopeWidth-1:2*ChunkWidth]) * factor);
    return parts;
  endfunction

  function automatic longint chunk_sum(parts_t parts);
    return (longint'(parts[2]) <<< (2 * ChunkWidth)) + (longint'(parts[1]) <<< ChunkWidth)
           + longint'(parts[0]);
  endfunction

  // Rounded arithmetic right shift
  function automatic longint round_shift(longint value, logic [5:0] shift);
    if (shift == '0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int clamp(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic longint clamp_wide(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // ===========================================================================
  // Window size
  // ===========================================================================

  // Every whole 16-sample sub-window of the dft span is used, at most 32
  logic [BitCountWidth-1:0] span;
  logic [BitCountWidth-1:0] subs_avail;
  logic [     SubWidth-1:0] subs;
  logic [     SubWidth-1:0] subs_q;

  always_comb begin
    span       = dft_end_i - dft_start_i;
    subs_avail = span >> $clog2(SubSamples);
    subs       = subs_avail >= BitCountWidth'(MaxSubs) ? SubWidth'(MaxSubs) : SubWidth'(subs_avail);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      subs_q <= '0;
    end else begin
      subs_q <= subs;
    end
  end

  // ===========================================================================
  // Measurement control
  // ===========================================================================

  zps_state_e                          state_q;
  logic                                done_q;
  logic                                bad_q;
  logic       [$clog2(SubWords+1)-1:0] word_q;
  logic       [          SubWidth-1:0] sub_q;
  logic       [         StepWidth-1:0] step_q;
  logic                                start;
  logic                                in_window;
  logic                                sub_last_word;
  logic                                window_last_word;
  logic       [          SubWidth-1:0] sub_count;

  assign sub_count = subs_q - 1'b1;
  assign start            = valid_i && side_i.rg && side_i.dft && !done_q && !side_i.rise
                            && state_q == ZpsIdle && subs_q >= SubWidth'(2);
  assign in_window = valid_i && (start || state_q == ZpsMeasure);
  assign sub_last_word = word_q == ($clog2(SubWords + 1))'(SubWords - 1);
  assign window_last_word = sub_last_word && sub_q == sub_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ZpsIdle;
      done_q  <= 1'b0;
      bad_q   <= 1'b0;
      word_q  <= '0;
      sub_q   <= '0;
      step_q  <= '0;
    end else if (valid_i && (side_i.rise || !side_i.rg)) begin
      state_q <= ZpsIdle;
      done_q  <= 1'b0;
      bad_q   <= 1'b0;
      word_q  <= '0;
      sub_q   <= '0;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        ZpsIdle: begin
          if (start) begin
            state_q <= ZpsMeasure;
            bad_q   <= side_i.ta;
            word_q  <= ($clog2(SubWords + 1))'(SubWords > 1 ? 1 : 0);
            sub_q   <= '0;
          end
        end
        ZpsMeasure: begin
          if (valid_i) begin
            if (!side_i.dft) begin
              state_q <= ZpsIdle;
              done_q  <= 1'b1;
            end else begin
              bad_q <= bad_q || side_i.ta;
              if (sub_last_word) begin
                word_q <= '0;
                sub_q  <= sub_q + 1'b1;
              end else begin
                word_q <= word_q + 1'b1;
              end
              if (window_last_word) begin
                state_q <= ZpsSolve;
                step_q  <= StepWidth'(1);
              end
            end
          end
        end
        ZpsSolve: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(StepFire)) begin
            state_q <= ZpsIdle;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= ZpsIdle;
      endcase
    end
  end

  // ===========================================================================
  // DFT at a quarter of the bit rate
  // ===========================================================================

  // I = x0 - x2 + x4 - ..., Q = -x1 + x3 - x5 + ...
  dft_t word_i_q;
  dft_t word_q_q;
  logic acc_en_q;
  logic acc_first_q;
  logic acc_last_q;
  logic acc_lead_q;
  dft_t sum_i_q;
  dft_t sum_q_q;
  logic sub_valid_q;
  logic sub_lead_q;

  always_ff @(posedge clk_i) begin
    dft_t acc_i;
    dft_t acc_q;
    acc_i = '0;
    acc_q = '0;
    for (int j = 0; j < Lanes; j++) begin
      unique case (j % 4)
        0: acc_i = acc_i + dft_t'($signed(data_i[j]));
        1: acc_q = acc_q - dft_t'($signed(data_i[j]));
        2: acc_i = acc_i - dft_t'($signed(data_i[j]));
        default: acc_q = acc_q + dft_t'($signed(data_i[j]));
      endcase
    end
    word_i_q <= acc_i;
    word_q_q <= acc_q;
  end

  // Word sums of the window for the SNR measurement
  assign dft_valid_o = acc_en_q;
  assign dft_start_o = acc_first_q && acc_lead_q;
  assign dft_i_o     = word_i_q;
  assign dft_q_o     = word_q_q;

  always_ff @(posedge clk_i) begin
    if (acc_en_q) begin
      sum_i_q <= acc_first_q ? word_i_q : sum_i_q + word_i_q;
      sum_q_q <= acc_first_q ? word_q_q : sum_q_q + word_q_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_en_q    <= 1'b0;
      acc_first_q <= 1'b0;
      acc_last_q  <= 1'b0;
      acc_lead_q  <= 1'b0;
      sub_valid_q <= 1'b0;
      sub_lead_q  <= 1'b0;
    end else begin
      acc_en_q    <= in_window && side_i.dft;
      acc_first_q <= start || word_q == '0;
      acc_last_q  <= start ? SubWords == 1 : sub_last_word;
      acc_lead_q  <= start || sub_q == '0;
      sub_valid_q <= acc_en_q && acc_last_q;
      sub_lead_q  <= acc_lead_q;
    end
  end

  // ===========================================================================
  // Target and FIR responses at a quarter of the bit rate
  // ===========================================================================

  // G = (g0 - g2) - j g1, H = sum of w_i exp(-j pi i / 2)
  localparam int unsigned TapSumWidth = TapWidth + $clog2(MaxTaps / 4) + 1;

  logic signed [3:0][TapSumWidth-1:0] tap_class_q;
  cordic_t                            eq_re_q;
  cordic_t                            eq_im_q;
  cordic_t                            target_re;
  cordic_t                            target_im;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 4; c++) begin
      logic signed [TapSumWidth-1:0] sum;
      sum = '0;
      for (int i = c; i < MaxTaps; i += 4) begin
        sum = sum + TapSumWidth'($signed(taps_i[i]));
      end
      tap_class_q[c] <= sum;
    end
    eq_re_q <= cordic_t'(tap_class_q[0]) - cordic_t'(tap_class_q[2]);
    eq_im_q <= cordic_t'(tap_class_q[3]) - cordic_t'(tap_class_q[1]);
  end

  assign target_re = (cordic_t'(g0_i) - cordic_t'(g2_i)) <<< 6;
  assign target_im = -(cordic_t'(g1_i) <<< 6);

  // ===========================================================================
  // Phase of every sub-window, the target and the FIR
  // ===========================================================================

  logic                   cordic_valid;
  logic    [TagWidth-1:0] cordic_tag;
  cordic_t                cordic_x;
  cordic_t                cordic_y;
  logic                   angle_valid;
  logic    [TagWidth-1:0] angle_tag;
  phase_t                 angle;

  always_comb begin
    cordic_valid = 1'b0;
    cordic_tag   = '0;
    cordic_x     = cordic_t'(sum_i_q) <<< 1;
    cordic_y     = cordic_t'(sum_q_q) <<< 1;
    if (sub_valid_q) begin
      cordic_valid = 1'b1;
      cordic_tag   = {TagSub, sub_lead_q};
    end else if (state_q == ZpsSolve && step_q == StepWidth'(StepTarget)) begin
      cordic_valid = 1'b1;
      cordic_tag   = {TagTarget, 1'b0};
      cordic_x     = target_re;
      cordic_y     = target_im;
    end else if (state_q == ZpsSolve && step_q == StepWidth'(StepEq)) begin
      cordic_valid = 1'b1;
      cordic_tag   = {TagEq, 1'b0};
      cordic_x     = eq_re_q;
      cordic_y     = eq_im_q;
    end
  end

  rfl_tim_cordic #(
      .InWidth (CordicIn),
      .TagWidth(TagWidth)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_valid),
      .tag_i  (cordic_tag),
      .x_i    (cordic_x),
      .y_i    (cordic_y),
      .valid_o(angle_valid),
      .tag_o  (angle_tag),
      .angle_o(angle)
  );

  // ===========================================================================
  // Unwrap and running sums
  // ===========================================================================

  // Phases are kept in bit periods (UI): four times the angle in turns,
  // modulo one. sum_q is the sum of the unwrapped phases and ramp_q the sum
  // of sum_q over all but the last phase, so that the first moment needs no
  // multiply per sub-window.
  phase_t psi;
  phase_t psi_last_q;
  int     unwrap_q;
  logic   unwrap_valid_q;
  sum_t   sum_q;
  ramp_t  ramp_q;
  phase_t target_angle_q;

  assign psi = {angle[PhaseWidth-3:0], 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unwrap_valid_q <= 1'b0;
    end else begin
      unwrap_valid_q <= angle_valid && angle_tag[2:1] == TagSub;
    end
  end

  always_ff @(posedge clk_i) begin
    if (angle_valid && angle_tag[2:1] == TagSub) begin
      psi_last_q <= psi;
      if (angle_tag[0]) begin
        unwrap_q <= int'($signed(psi));
      end else begin
        unwrap_q <= unwrap_q + int'($signed(psi - psi_last_q));
      end
    end
    if (angle_valid && angle_tag[2:1] == TagTarget) begin
      target_angle_q <= angle;
    end
    if (start) begin
      sum_q  <= '0;
      ramp_q <= '0;
    end else if (unwrap_valid_q) begin
      sum_q  <= sum_q + sum_t'(unwrap_q);
      ramp_q <= ramp_q + ramp_t'(sum_q);
    end
  end

  // ===========================================================================
  // Solve
  // ===========================================================================

  // Least-squares line through the S sub-window phases. The centre phase is
  // at sample 8S - 1/2 of the window. All later terms are in 2^-24 UI and
  // only their value modulo one bit is used.
  logic        [          SubWidth-1:0] moment_subs_q;
  logic signed [SumWidth-13+SubWidth:0] moment_hi_q;
  logic signed [         13+SubWidth:0] moment_lo_q;
  logic signed [           RampWidth:0] ramp_twice_q;
  sum_t                                 mean_sum_q;
  slope_t                               moment_q;
  parts_t      [                   2:0] parts_q;
  longint                               scaled_q      [3];
  phase_t                               centre_q;
  phase_t                               expect_q;
  int                                   rho_q;
  logic        [         FracWidth-1:0] term_slope_q;
  logic        [         FracWidth-1:0] term_phase_q;
  logic        [         FracWidth-1:0] term_nco_q;
  logic        [         FracWidth-1:0] offset_q;
  logic                                 fire_q;
  longint                               moment_full;

  // Each unwrap step is below half a bit, so abs(2N) stays below 2^29 and
  // the top chunk of the moment is a signed 10-bit value
  assign moment_full = (longint'(moment_hi_q) <<< 13) + longint'(moment_lo_q)
                       - longint'(ramp_twice_q);

  always_ff @(posedge clk_i) begin
    // 2N = (S - 1) sum - 2 ramp, the product split at bit 13
    if (state_q == ZpsSolve && step_q == StepWidth'(StepSolve)) begin
      moment_subs_q <= subs_q;
      moment_hi_q <= $signed(sum_q[SumWidth-1:13]) * $signed({1'b0, sub_count});
      moment_lo_q <= $signed({1'b0, sum_q[12:0]}) * $signed({1'b0, sub_count});
      ramp_twice_q <= $signed({ramp_q, 1'b0});
      mean_sum_q <= sum_q;
      // u_exp = -1/4 turn' + 4 (arg G - arg H) + trim
      expect_q <= phase_t'(16'h8000 + ((target_angle_q - angle) << 2) + (phase_t'(trim_i) << 8));
    end
    if (state_q == ZpsSolve && step_q == StepWidth'(StepMoment)) begin
      moment_q <= slope_t'(moment_full);
    end

    // Constants of S as mantissa products, then their sums and shifts
    if (state_q == ZpsSolve && step_q == StepWidth'(StepScale)) begin
      parts_q[ScaleSlope]  <= chunk_products(moment_q, SlopeTable[moment_subs_q].mant);
      parts_q[ScaleExtrap] <= chunk_products(moment_q, ExtrapTable[moment_subs_q].mant);
      parts_q[ScaleMean]   <= chunk_products(slope_t'(mean_sum_q), MeanTable[moment_subs_q].mant);
    end
    if (state_q == ZpsSolve && step_q == StepWidth'(StepScaleSum)) begin
      for (int k = 0; k < 3; k++) begin
        scaled_q[k] <= chunk_sum(parts_q[k]);
      end
    end
    if (state_q == ZpsSolve && step_q == StepWidth'(StepNorm)) begin
      rho_q <= int'(clamp_wide(
          round_shift(scaled_q[ScaleSlope], SlopeTable[moment_subs_q].shift), longint'(RhoLimit)
      ));
      term_slope_q <= FracWidth'(round_shift(
          scaled_q[ScaleExtrap], ExtrapTable[moment_subs_q].shift
      ));
      centre_q <= phase_t'(round_shift(scaled_q[ScaleMean], MeanTable[moment_subs_q].shift));
    end

    if (state_q == ZpsSolve && step_q == StepWidth'(StepExtrap)) begin
      term_phase_q  <= FracWidth'(longint'(phase_t'(centre_q - expect_q)) <<< (FracWidth - PhaseWidth));
      // (omega - 1) 2P: lattice drift over the two cycles to the jump
      term_nco_q <= FracWidth'((longint'(omega_i) - (64'sd1 <<< FracWidth)) <<< (LogLanes + 1));
      preset_freq_o <= 24'(clamp((1 << FracWidth) - int'(omega_nom_i) - rho_q, RhoLimit));
    end
    if (state_q == ZpsSolve && step_q == StepWidth'(StepSum)) begin
      offset_q <= term_slope_q + term_phase_q + term_nco_q;
    end
  end

  // ===========================================================================
  // Fire
  // ===========================================================================

  // The jump uses the live NCO phase two cycles before it applies
  logic [FracWidth-1:0] error_at_jump;

  assign error_at_jump = nco_phase_i[FracWidth-1:0] + offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q         <= 1'b0;
      preset_valid_o <= 1'b0;
      jump_valid_o   <= 1'b0;
      jump_o         <= '0;
    end else begin
      fire_q         <= state_q == ZpsSolve && step_q == StepWidth'(StepSum);
      preset_valid_o <= state_q == ZpsSolve && step_q == StepWidth'(StepSum) && !bad_q;
      jump_valid_o   <= fire_q;
      jump_o         <= bad_q ? (OmegaWidth - 1)'(0) : -(OmegaWidth - 1)'($signed(error_at_jump));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (SubSamples % Lanes == 0)
    else $error("rfl_tim_zps: lanes must divide the sub-window");
  end

  // Target and FIR slots never meet a sub-window
  property p_cordic_slot;
    @(posedge clk_i) disable iff (!rst_ni)
    sub_valid_q |-> !(state_q == ZpsSolve && step_q > StepWidth'(2));
  endproperty
  a_cordic_slot :
  assert property (p_cordic_slot);

  property p_jump_range;
    @(posedge clk_i) disable iff (!rst_ni)
    jump_valid_o |-> jump_o >= -(OmegaWidth - 1)'(1 << (FracWidth - 1))
                  && jump_o <= (OmegaWidth - 1)'(1 << (FracWidth - 1));
  endproperty
  a_jump_range :
  assert property (p_jump_range);

  property p_moment_range;
    @(posedge clk_i) disable iff (!rst_ni)
    state_q == ZpsSolve && step_q == StepWidth'(StepMoment) |->
        moment_full < (64'sd1 <<< (SlopeWidth - 1)) && moment_full >= -(64'sd1 <<< (SlopeWidth - 1));
  endproperty
  a_moment_range :
  assert property (p_moment_range);
`endif

endmodule
