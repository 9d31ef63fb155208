// =============================================================================
// rfl_frontend.sv : DC and gain correction, thermal asperity detection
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
    // verilator lint_off UNUSEDSIGNAL
    // Only the frontend fields of the run-time configuration are read here.
    input  rfl_run_cfg_t                                   cfg_i,
    // The feedback word needs only its rg, pre and hold bits.
    input  logic                                           eq_valid_i,
    input  logic          [Cfg.lanes-1:0][     YWidth-1:0] eq_err_i,
    input  logic          [Cfg.lanes-1:0][     YWidth-1:0] eq_yhat_i,
    input  logic          [TrimWidth-1:0]                  eq_trim_i,
    input  rfl_side_t                                      eq_side_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                           valid_o,
    output logic          [Cfg.lanes-1:0][SampleWidth-1:0] data_o,
    output rfl_side_t                                      side_o,
    output logic                                           ta_event_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned Lanes     = Cfg.lanes;
  localparam int unsigned LanesLog2 = $clog2(Lanes);
  localparam int unsigned TreeLanes = 8;

  // corrected input d = x - dc, Q7.3 in ADC LSBs
  localparam int unsigned DiffFracWidth = 3;
  localparam int unsigned DiffWidth     = AdcWidth + 1 + DiffFracWidth;
  localparam int unsigned DcSubWidth    = AdcWidth + DiffFracWidth;

  // DC estimate, Q6.16 in ADC LSBs
  localparam int unsigned DcFracWidth = 16;
  localparam int unsigned DcWidth     = AdcWidth + DcFracWidth;
  localparam int unsigned DcSumWidth  = DcWidth + 3;

  // gain, unsigned 4.8, kept with 12 more fraction bits
  localparam int unsigned GainPoint     = 8;
  localparam int unsigned GainFracWidth = 12;
  localparam int unsigned GainAccWidth  = GainWidth + GainFracWidth;
  localparam int unsigned GainLowWidth  = 6;
  localparam int unsigned GainHighWidth = GainWidth - GainLowWidth;

  // output multiply, split in two partial products
  localparam int unsigned PartWidth    = DiffWidth + GainLowWidth + 1;
  localparam int unsigned ScaledWidth  = PartWidth + GainLowWidth + 2;
  localparam int unsigned ProductShift = DiffFracWidth + GainPoint;
  localparam int unsigned RoundedWidth = ScaledWidth - ProductShift;

  // DC word sums, eighths of an ADC LSB
  localparam int unsigned DcLaneWidth  = YWidth + DiffFracWidth;
  localparam int unsigned DcHalfWidth  = DcLaneWidth + 2;
  localparam int unsigned DcErrorWidth = DcLaneWidth + 4;
  localparam int unsigned TrimShift    = TrimFracWidth - DiffFracWidth + 1;
  localparam int unsigned DcStepShift  = DcFracWidth - DiffFracWidth - LanesLog2;
  localparam int unsigned TaLimitWidth = DcErrorWidth + 1;
  localparam int unsigned DcErrMean    = 8;

  // AGC word sums
  localparam int unsigned AgcProdWidth      = 2 * YWidth;
  localparam int unsigned AgcHalfWidth      = AgcProdWidth + 2;
  localparam int unsigned AgcSumWidth       = AgcProdWidth + 3;
  localparam int unsigned AgcErrWidth       = AgcSumWidth + 2;
  localparam int unsigned AgcLevelWidth     = SampleWidth + 2;
  localparam int unsigned AgcLevelSumWidth  = SampleWidth + 3;
  localparam int unsigned AgcLevelSqWidth   = 2 * AgcLevelSumWidth;
  localparam int unsigned AgcShift          = GainFracWidth - 2 - LanesLog2;
  localparam int unsigned LeadWidth         = 16;
  localparam int unsigned LeadExpWidth      = $clog2(LeadWidth);
  localparam int unsigned AgcRightWidth     = 6;
  localparam int unsigned NormExp           = 9;
  localparam int unsigned NormLeft          = GainWidth - 1 - NormExp;
  localparam int unsigned AgcTargetWidth    = 16;
  localparam int unsigned AgcTargetExp      = 10;
  localparam int unsigned AgcStepWidth      = AgcErrWidth + AgcShift + NormLeft + AgcTargetExp;
  localparam int unsigned GainSumWidth      = AgcStepWidth + 1;
  localparam int unsigned AgcErrMeanLog2    = 3;

  // update blanking after a reload, in clocks
  localparam int unsigned          HoldWidth      = 3;
  localparam logic [HoldWidth-1:0] DcHoldClocks   = 3'd4;
  localparam logic [HoldWidth-1:0] GainHoldClocks = 3'd6;

  // equalizer feedback of a word, from data_o to the feedback register, in clocks
  localparam int unsigned TimingClocks     = 26;
  localparam int unsigned RepackWaitClocks = 2;
  localparam int unsigned EqualizerClocks  = 5;
  localparam int unsigned FeedbackClocks   = TimingClocks + RepackWaitClocks + EqualizerClocks + 1;

  // data steps dropped after a restore, in clocks
  localparam int unsigned FeedbackStepClocks = 4;
  localparam int unsigned LeadMarginClocks   = 8;
  localparam int unsigned LeadHoldClocks     = FeedbackClocks + FeedbackStepClocks
                                             + LeadMarginClocks;
  localparam int unsigned LeadHoldWidth      = $clog2(LeadHoldClocks + 1);

  localparam int unsigned TaCountWidth = 8;
  localparam int unsigned TaRunWidth   = 16;

  localparam rfl_run_cfg_t            CfgReset  = rfl_reg_pkg::run_cfg_reset(Cfg.fir_taps);
  localparam logic [GainAccWidth-1:0] GainReset = {CfgReset.agc_gain_init, GainFracWidth'(0)};

  localparam logic signed [DcSumWidth-1:0]   DcMax      = DcSumWidth'(2 ** (DcWidth - 1) - 1);
  localparam logic signed [DcSumWidth-1:0]   DcMin      = -DcMax - DcSumWidth'(1);
  localparam logic signed [GainAccWidth:0]   GainMax    = $signed({1'b0, {GainAccWidth{1'b1}}});
  localparam logic signed [RoundedWidth-1:0] SampleMax  = RoundedWidth'(127);
  localparam logic signed [RoundedWidth-1:0] SampleMin  = -RoundedWidth'(128);
  localparam logic signed [ScaledWidth-1:0]  RoundConst = ScaledWidth'(1) <<< (ProductShift - 1);
  localparam logic signed [DcErrorWidth-1:0] DcErrMax   = DcErrorWidth'(DcErrMean * Lanes)
                                                        <<< DiffFracWidth;
  // verilog_format: on

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [PartWidth-1:0] part_t;
  typedef logic signed [DcHalfWidth-1:0] dc_half_t;
  typedef logic signed [AgcProdWidth-1:0] agc_prod_t;
  typedef logic signed [AgcLevelWidth-1:0] level_half_t;
  typedef logic signed [AgcHalfWidth-1:0] tree_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [SampleWidth-1:0] round_sample(logic signed [ScaledWidth-1:0] value);
    logic signed [RoundedWidth-1:0] rounded;
    rounded = RoundedWidth'((value + RoundConst) >>> ProductShift);
    if (rounded > SampleMax) begin
      return SampleWidth'(SampleMax);
    end else if (rounded < SampleMin) begin
      return SampleWidth'(SampleMin);
    end
    return rounded[SampleWidth-1:0];
  endfunction

  function automatic logic [LeadExpWidth-1:0] leading_one(logic [LeadWidth-1:0] value);
    logic [LeadExpWidth-1:0] position;
    position = '0;
    for (int unsigned b = 0; b < LeadWidth; b++) begin
      if (value[b]) begin
        position = LeadExpWidth'(b);
      end
    end
    return position;
  endfunction

  // Lanes 4h to 4h+3 summed at the width of the widest tree. The DC and level sums keep the low
  // bits only, which is exact because their sums fit.
  function automatic tree_t half_sum(tree_t [TreeLanes-1:0] lane, int unsigned half);
    return (lane[4*half] + lane[4*half+1]) + (lane[4*half+2] + lane[4*half+3]);
  endfunction

  function automatic logic [TargetLevelWidth-1:0] target_mag(logic signed [TargetWidth-1:0] tap);
    logic signed [TargetLevelWidth-1:0] wide;
    wide = TargetLevelWidth'(tap);
    return $unsigned((wide < 0) ? -wide : wide);
  endfunction

  function automatic logic signed [DcWidth-1:0] sat_dc(logic signed [DcSumWidth-1:0] value);
    if (value > DcMax) begin
      return DcWidth'(DcMax);
    end else if (value < DcMin) begin
      return DcWidth'(DcMin);
    end
    return DcWidth'(value);
  endfunction

  // ===========================================================================
  // Loop state
  // ===========================================================================

  logic signed [DcWidth-1:0] dc_acc_q;
  logic [GainAccWidth-1:0] gain_acc_q;
  logic [HoldWidth-1:0] dc_hold_q;
  logic [HoldWidth-1:0] gain_hold_q;
  logic read_start;
  logic ta_release_forced;
  logic hold_restore;
  logic dc_reload;
  logic signed [DcWidth-1:0] dc_mark_q;
  logic [GainAccWidth-1:0] gain_mark_q;
  logic signed [DcWidth-1:0] dc_before_run;
  logic [GainAccWidth-1:0] gain_before_run;
  logic hold_next;
  logic lead_hold;

  // ===========================================================================
  // Stage 0: ADC register
  // ===========================================================================

  logic [Lanes-1:0][AdcWidth-1:0] adc_q;
  logic adc_valid_q;

  always_ff @(posedge clk_i) begin
    adc_q <= adc_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_valid_q <= 1'b0;
    end else begin
      adc_valid_q <= 1'b1;
    end
  end

  assign read_start = side_i.rise & side_i.first;

  // ===========================================================================
  // Stage 1: DC subtraction
  // ===========================================================================

  logic signed [DcSubWidth-1:0] dc_sub;
  diff_t [Lanes-1:0] diff_q;
  logic signed [DcSubWidth-1:0] dc_used_s1_q;
  rfl_seq_side_t side_s1_q;
  logic valid_s1_q;

  // The word that starts a read is already corrected with the reloaded estimate of zero.
  assign dc_sub = read_start ? DcSubWidth'(0) : $signed(dc_acc_q[DcWidth-1-:DcSubWidth]);

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      diff_q[l] <= (DiffWidth'($signed(adc_q[l])) <<< DiffFracWidth) - DiffWidth'(dc_sub);
    end
    dc_used_s1_q <= dc_sub;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_s1_q  <= '0;
      valid_s1_q <= 1'b0;
    end else begin
      side_s1_q  <= side_i;
      valid_s1_q <= adc_valid_q;
    end
  end

  // ===========================================================================
  // Stage 2: gain partial products
  // ===========================================================================

  logic signed [GainHighWidth:0] gain_high;
  logic signed [GainLowWidth:0] gain_low;
  part_t [Lanes-1:0] part_high_q;
  part_t [Lanes-1:0] part_low_q;
  rfl_seq_side_t side_s2_q;
  logic valid_s2_q;

  assign gain_high = $signed({1'b0, gain_acc_q[GainAccWidth-1-:GainHighWidth]});
  assign gain_low  = $signed({1'b0, gain_acc_q[GainFracWidth+:GainLowWidth]});

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      part_high_q[l] <= PartWidth'(diff_q[l]) * PartWidth'(gain_high);
      part_low_q[l]  <= PartWidth'(diff_q[l]) * PartWidth'(gain_low);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_s2_q  <= '0;
      valid_s2_q <= 1'b0;
    end else begin
      side_s2_q  <= side_s1_q;
      valid_s2_q <= valid_s1_q;
    end
  end

  // ===========================================================================
  // Stage 3: sum, round and saturate
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      data_o[l] <= round_sample((ScaledWidth'(part_high_q[l]) <<< GainLowWidth) +
                                ScaledWidth'(part_low_q[l]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_s2_q;
    end
  end

  // ===========================================================================
  // Feedback register
  // ===========================================================================

  logic [Lanes-1:0][YWidth-1:0] eq_err_q;
  logic [Lanes-1:0][YWidth-1:0] eq_yhat_q;
  logic signed [TrimWidth-1:0] eq_trim_q;
  logic eq_valid_q;
  logic eq_rg_q;
  logic eq_pre_q;
  logic eq_hold_q;
  logic eq_usable;

  // error, decisions and trim
  always_ff @(posedge clk_i) begin
    eq_err_q  <= eq_err_i;
    eq_trim_q <= $signed(eq_trim_i);
    for (int unsigned l = 0; l < Lanes; l++) begin
      eq_yhat_q[l] <= eq_yhat_i[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_valid_q <= 1'b0;
      eq_rg_q    <= 1'b0;
      eq_pre_q   <= 1'b0;
      eq_hold_q  <= 1'b0;
    end else begin
      eq_valid_q <= eq_valid_i;
      eq_rg_q    <= eq_side_i.rg;
      eq_pre_q   <= eq_side_i.pre;
      eq_hold_q  <= eq_side_i.hold;
    end
  end

  assign eq_usable = eq_valid_q & eq_rg_q & ~eq_pre_q & ~eq_hold_q;

  // ===========================================================================
  // DC loop: half-word sums
  // ===========================================================================

  tree_t [TreeLanes-1:0] diff_lane;
  tree_t [TreeLanes-1:0] err_lane;
  dc_half_t [1:0] diff_half_q;
  dc_half_t [1:0] err_half_q;
  logic signed [TrimWidth-1:0] eq_trim_s2_q;
  logic signed [DcSubWidth-1:0] dc_used_s2_q;
  logic dc_pre_s2_q;
  logic dc_dd_s2_q;

  for (genvar l = 0; l < TreeLanes; l++) begin : g_dc_lane
    if (l < Lanes) begin : g_used
      assign diff_lane[l] = AgcHalfWidth'(diff_q[l]);
      assign err_lane[l]  = AgcHalfWidth'($signed(eq_err_q[l])) <<< DiffFracWidth;
    end else begin : g_pad
      assign diff_lane[l] = '0;
      assign err_lane[l]  = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < 2; h++) begin
      diff_half_q[h] <= DcHalfWidth'(half_sum(diff_lane, h));
      err_half_q[h]  <= DcHalfWidth'(half_sum(err_lane, h));
    end
    dc_used_s2_q <= dc_used_s1_q;
    eq_trim_s2_q <= eq_trim_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_pre_s2_q <= 1'b0;
      dc_dd_s2_q  <= 1'b0;
    end else begin
      dc_pre_s2_q <= valid_s1_q & side_s1_q.rg & side_s1_q.pre;
      dc_dd_s2_q  <= valid_s1_q & side_s1_q.rg & ~side_s1_q.pre & eq_usable;
    end
  end

  // ===========================================================================
  // DC loop: word sum, TA compare
  // ===========================================================================

  logic signed [DcErrorWidth-1:0] diff_sum;
  logic signed [DcErrorWidth-1:0] err_word;
  logic signed [DcErrorWidth-1:0] err_clamped;
  logic signed [DcErrorWidth-1:0] err_sum;
  logic signed [TaLimitWidth-1:0] ta_limit;
  logic signed [DcErrorWidth-1:0] diff_sum_q;
  logic signed [DcErrorWidth-1:0] dc_error_q;
  logic signed [DcSubWidth-1:0] dc_used_s3_q;
  logic word_over;
  logic ta_over_q;
  logic dc_valid_s3_q;
  logic dc_pre_s3_q;

  assign diff_sum = DcErrorWidth'(diff_half_q[0]) + DcErrorWidth'(diff_half_q[1]);
  assign err_word = DcErrorWidth'(err_half_q[0]) + DcErrorWidth'(err_half_q[1]);

  // The word mean of e is limited to 8 Y LSB. Clipped ADC words that raise no ta drive y to
  // its rails, and without the limit a few of them move the estimate by several ADC LSB,
  // which the decision-directed error then holds.
  always_comb begin
    err_clamped = err_word;
    if (err_word > DcErrMax) begin
      err_clamped = DcErrMax;
    end else if (err_word < -DcErrMax) begin
      err_clamped = -DcErrMax;
    end
  end

  // Half of the equalizer's DC trim is added back to its error. The frontend then takes over
  // whatever DC the trim holds, while after an asperity, when the slicer errs and e is
  // compressed, the trim can only add half of its value to the error seen here.
  assign err_sum   = err_clamped + (DcErrorWidth'(eq_trim_s2_q >>> TrimShift) <<< LanesLog2);
  assign ta_limit  = $signed(TaLimitWidth'({cfg_i.ta_thresh, DiffFracWidth'(0)}) << LanesLog2);
  assign word_over = (TaLimitWidth'(diff_sum) > ta_limit) | (TaLimitWidth'(diff_sum) < -ta_limit);

  always_ff @(posedge clk_i) begin
    diff_sum_q   <= diff_sum;
    dc_error_q   <= dc_pre_s2_q ? diff_sum : err_sum;
    dc_used_s3_q <= dc_used_s2_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ta_over_q     <= 1'b0;
      dc_valid_s3_q <= 1'b0;
      dc_pre_s3_q   <= 1'b0;
    end else begin
      ta_over_q     <= word_over;
      dc_valid_s3_q <= ((dc_pre_s2_q & ~hold_next) | dc_dd_s2_q) & ~read_start & ~dc_reload;
      dc_pre_s3_q   <= dc_pre_s2_q;
    end
  end

  // ===========================================================================
  // DC loop: step and accumulator
  // ===========================================================================

  logic signed [DcSumWidth-1:0] dc_step_q;
  logic signed [DcSumWidth-1:0] dc_reload_sum;
  logic dc_valid_s4_q;
  logic dc_pre_s4_q;
  logic dc_update;

  always_ff @(posedge clk_i) begin
    dc_step_q <= (DcSumWidth'(dc_error_q) <<< DcStepShift)
               >>> (dc_pre_s3_q ? cfg_i.dc_mu_pre : cfg_i.dc_mu_dd);
  end

  // The step still in flight when hold rises belongs to the run, and would land on the
  // restored estimate, so it is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_valid_s4_q <= 1'b0;
      dc_pre_s4_q   <= 1'b0;
    end else begin
      dc_valid_s4_q <= dc_valid_s3_q & ~read_start & ~dc_reload & ~hold_restore;
      dc_pre_s4_q   <= dc_pre_s3_q;
    end
  end

  // A forced release loads the raw word mean, the estimate used for the word plus its residual.
  assign dc_reload_sum = (DcSumWidth'(dc_used_s3_q) <<< (DcFracWidth - DiffFracWidth))
                       + (DcSumWidth'(diff_sum_q) <<< DcStepShift);
  assign dc_update = dc_valid_s4_q & ~side_o.ta & (dc_hold_q == '0) & (dc_pre_s4_q | ~lead_hold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_acc_q  <= '0;
      dc_hold_q <= '0;
    end else begin
      if (read_start) begin
        dc_acc_q <= '0;
      end else if (dc_reload) begin
        dc_acc_q <= sat_dc(dc_reload_sum);
      end else if (hold_restore) begin
        dc_acc_q <= dc_before_run;
      end else if (dc_update) begin
        dc_acc_q <= sat_dc(DcSumWidth'(dc_acc_q) + dc_step_q);
      end

      if (read_start || dc_reload) begin
        dc_hold_q <= DcHoldClocks;
      end else if (dc_hold_q != '0) begin
        dc_hold_q <= dc_hold_q - 3'd1;
      end
    end
  end

  // ===========================================================================
  // TA detector
  // ===========================================================================

  logic [TaCountWidth-1:0] ta_count_q;
  logic [TaCountWidth-1:0] ta_count_next;
  logic [TaRunWidth-1:0] ta_run_q;
  logic [TaRunWidth-1:0] ta_run_next;
  logic ta_active;
  logic ta_over;
  logic ta_next;
  logic ta_en_q;
  rfl_side_t side_next;

  assign ta_active = valid_o & side_o.rg & ta_en_q;

  // Words corrected before a DC reload are not counted, so the stale words that follow a forced
  // release cannot assert ta again.
  assign ta_over   = ta_over_q & (dc_hold_q == '0);

  // A count register of zero acts as one word.
  always_comb begin
    ta_next           = side_o.ta;
    ta_count_next     = ta_count_q;
    ta_run_next       = ta_run_q;
    ta_release_forced = 1'b0;

    if (!ta_active) begin
      ta_next       = 1'b0;
      ta_count_next = '0;
      ta_run_next   = '0;
    end else if (!side_o.ta) begin
      if (ta_over) begin
        ta_count_next = ta_count_q + 8'd1;
        if (ta_count_next >= cfg_i.ta_assert) begin
          ta_next       = 1'b1;
          ta_count_next = '0;
          ta_run_next   = '0;
        end
      end else begin
        ta_count_next = '0;
      end
    end else begin
      ta_run_next = ta_run_q + 16'd1;
      if (ta_run_next == cfg_i.ta_max) begin
        ta_next           = 1'b0;
        ta_count_next     = '0;
        ta_release_forced = 1'b1;
      end else if (!ta_over) begin
        ta_count_next = ta_count_q + 8'd1;
        if (ta_count_next >= cfg_i.ta_release) begin
          ta_next       = 1'b0;
          ta_count_next = '0;
        end
      end else begin
        ta_count_next = '0;
      end
    end
  end

  always_comb begin
    side_next.rg    = side_s2_q.rg;
    side_next.rise  = side_s2_q.rise;
    side_next.first = side_s2_q.first;
    side_next.pre   = side_s2_q.pre;
    side_next.dft   = side_s2_q.dft;
    side_next.lms   = side_s2_q.lms;
    side_next.ta    = ta_next & side_s2_q.rg & side_s2_q.ta_en;
    side_next.hold  = hold_next;
  end

  // ===========================================================================
  // Loop hold
  // ===========================================================================

  // Words over the threshold form runs of one sign. A transition between long runs puts most of
  // a Lorentzian pulse into one word and takes the word mean over the threshold, but such words
  // alternate in sign, so a run is held only once TA_ASSERT words of its sign are counted.
  logic [TaCountWidth-1:0] run_count_q;
  logic [TaCountWidth-1:0] run_quiet_q;
  logic [TaCountWidth-1:0] run_assert_words;
  logic [TaCountWidth-1:0] run_release_words;
  logic run_open_q;
  logic run_negative_q;
  logic run_held_q;
  logic hold_active;
  logic word_negative;
  logic run_start;
  logic run_continue;
  logic run_counted;
  logic run_reaches;
  logic run_end;
  logic run_held;

  // verilog_format: off
  assign hold_active       = valid_s2_q & side_s2_q.rg & side_s2_q.ta_en;
  assign run_assert_words  = (cfg_i.ta_assert == '0) ? TaCountWidth'(1) : cfg_i.ta_assert;
  assign run_release_words = (cfg_i.ta_release == '0) ? TaCountWidth'(1) : cfg_i.ta_release;
  assign word_negative     = diff_sum[DcErrorWidth-1];

  assign run_start    = hold_active & word_over & (~run_open_q | (word_negative != run_negative_q));
  assign run_continue = hold_active & run_open_q & ~run_start;
  assign run_counted  = run_start | (run_continue & word_over);
  assign run_reaches  = run_count_q >= run_assert_words - TaCountWidth'(1);
  assign run_end      = run_continue & ~word_over
                      & (run_quiet_q >= run_release_words - TaCountWidth'(1));
  assign run_held     = (run_start & (run_assert_words == TaCountWidth'(1)))
                      | (run_continue & (run_held_q | (word_over & run_reaches)));
  assign hold_next    = hold_active & (run_held | side_next.ta);
  // verilog_format: on

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_open_q     <= 1'b0;
      run_negative_q <= 1'b0;
      run_held_q     <= 1'b0;
      run_count_q    <= '0;
      run_quiet_q    <= '0;
    end else begin
      run_open_q <= (run_start | run_continue) & ~run_end;
      run_held_q <= run_held & ~run_end;

      if (run_start) begin
        run_negative_q <= word_negative;
      end

      if (run_start) begin
        run_count_q <= TaCountWidth'(1);
      end else if (run_counted && run_count_q != '1) begin
        run_count_q <= run_count_q + TaCountWidth'(1);
      end

      if (run_counted) begin
        run_quiet_q <= '0;
      end else if (run_continue) begin
        run_quiet_q <= run_quiet_q + TaCountWidth'(1);
      end
    end
  end

  // ===========================================================================
  // Loop state before a run
  // ===========================================================================

  // The marks take the accumulators on every word outside a run and on the first word of each
  // run, so within a run they hold the values from before its first word. The loops keep
  // stepping on a run's words until it is held, and the rise of hold loads the marks back. A DC
  // reload moves the DC mark along, because the estimate it replaces is stale.
  assign dc_before_run   = run_continue ? dc_mark_q : dc_acc_q;
  assign gain_before_run = run_continue ? gain_mark_q : gain_acc_q;
  assign hold_restore    = hold_next & ~side_o.hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_mark_q   <= '0;
      gain_mark_q <= GainReset;
    end else if (read_start) begin
      dc_mark_q   <= '0;
      gain_mark_q <= {cfg_i.agc_gain_init, GainFracWidth'(0)};
    end else begin
      dc_mark_q   <= dc_reload ? sat_dc(dc_reload_sum) : dc_before_run;
      gain_mark_q <= gain_before_run;
    end
  end

  // ===========================================================================
  // Data loop hold after a restore
  // ===========================================================================

  // The restore takes back the data steps applied since the run's first word, which came from
  // words up to FeedbackClocks ahead of it. The steps of the run's own words before the hold are
  // still in flight, so data steps are dropped for LeadHoldClocks from the restore on. A restore
  // on a preamble word needs no hold, because the feedback of preamble words is never used.
  logic [LeadHoldWidth-1:0] lead_hold_q;

  assign lead_hold = lead_hold_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_hold_q <= '0;
    end else if (hold_restore && !side_s2_q.pre) begin
      lead_hold_q <= LeadHoldWidth'(LeadHoldClocks);
    end else if (lead_hold) begin
      lead_hold_q <= lead_hold_q - LeadHoldWidth'(1);
    end
  end

  // ===========================================================================
  // DC reload at a forced release
  // ===========================================================================

  // The estimate is reloaded only when every word of the ta run was over the threshold. A data
  // word's mean also carries the low-frequency content of the data, so a run that dipped under
  // the threshold is left to the DC loops and the estimate is kept.
  logic ta_steady_q;
  logic ta_rise;

  assign ta_rise   = ta_next & ~side_o.ta;
  assign dc_reload = ta_release_forced & ta_steady_q & ta_over;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ta_steady_q <= 1'b0;
    end else if (ta_rise) begin
      ta_steady_q <= 1'b1;
    end else if (side_o.ta && !ta_over) begin
      ta_steady_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ta_count_q <= '0;
      ta_run_q   <= '0;
      side_o     <= '0;
      ta_en_q    <= 1'b0;
      ta_event_o <= 1'b0;
    end else begin
      ta_count_q <= ta_count_next;
      ta_run_q   <= ta_run_next;
      side_o     <= side_next;
      ta_en_q    <= side_s2_q.ta_en;
      ta_event_o <= side_next.ta & ~side_o.ta;
    end
  end

  // ===========================================================================
  // AGC loop: products
  // ===========================================================================

  agc_prod_t [Lanes-1:0] agc_prod_q;
  tree_t [TreeLanes-1:0] agc_lane;
  logic agc_pre_s1_q;
  logic agc_dd_s1_q;

  // x * x on the preamble, e * yhat on data
  //
  // The data error is zero forcing on the decisions, so the gain holds y at the target's level
  // scale. Descending e * y instead would shrink y with the noise, by E[y^2] / (E[y^2] + E[e^2]).
  // The data loop keeps running while the LMS adapts. It relies on the equalizer holding the
  // cursor and both its neighbours and leaking its other taps towards their loaded values,
  // which leaves the LMS only a weak and bounded lever on the main-cursor amplitude.
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (side_o.pre) begin
        agc_prod_q[l] <= AgcProdWidth'($signed(data_o[l])) * AgcProdWidth'($signed(data_o[l]));
      end else begin
        agc_prod_q[l] <= AgcProdWidth'($signed(eq_err_q[l])) * AgcProdWidth'($signed(eq_yhat_q[l]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_pre_s1_q <= 1'b0;
      agc_dd_s1_q  <= 1'b0;
    end else begin
      agc_pre_s1_q <= valid_o & side_o.rg & side_o.pre & ~side_o.hold & ~read_start;
      agc_dd_s1_q  <= valid_o & side_o.rg & ~side_o.pre & eq_usable & ~read_start;
    end
  end

  // Word sums of y on the preamble
  //
  // The word spans whole 2T periods, so (Σy)² / P is the power of the residual DC alone. It is
  // taken off Σy² to keep the preamble AGC from trading gain for a DC error that the DC loop has
  // not yet removed.
  tree_t [TreeLanes-1:0] level_lane;
  level_half_t [1:0] agc_level_half_q;
  logic signed [AgcLevelSumWidth-1:0] agc_level_sum;
  logic signed [AgcLevelSqWidth-1:0] agc_level_square_q;

  for (genvar l = 0; l < TreeLanes; l++) begin : g_level_lane
    if (l < Lanes) begin : g_used
      assign level_lane[l] = AgcHalfWidth'($signed(data_o[l]));
    end else begin : g_pad
      assign level_lane[l] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < 2; h++) begin
      agc_level_half_q[h] <= AgcLevelWidth'(half_sum(level_lane, h));
    end
  end

  assign agc_level_sum = AgcLevelSumWidth'(agc_level_half_q[0])
                       + AgcLevelSumWidth'(agc_level_half_q[1]);

  always_ff @(posedge clk_i) begin
    agc_level_square_q <= AgcLevelSqWidth'(agc_level_sum) * AgcLevelSqWidth'(agc_level_sum);
  end

  // ===========================================================================
  // AGC loop: half-word sums
  // ===========================================================================

  tree_t [1:0] agc_half_q;
  logic agc_pre_s2_q;
  logic agc_valid_s2_q;

  for (genvar l = 0; l < TreeLanes; l++) begin : g_agc_lane
    if (l < Lanes) begin : g_used
      assign agc_lane[l] = AgcHalfWidth'(agc_prod_q[l]);
    end else begin : g_pad
      assign agc_lane[l] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < 2; h++) begin
      agc_half_q[h] <= half_sum(agc_lane, h);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_pre_s2_q   <= 1'b0;
      agc_valid_s2_q <= 1'b0;
    end else begin
      agc_pre_s2_q   <= agc_pre_s1_q;
      agc_valid_s2_q <= (agc_pre_s1_q | agc_dd_s1_q) & ~read_start;
    end
  end

  // ===========================================================================
  // AGC loop: word sum and error
  // ===========================================================================

  logic signed [AgcSumWidth-1:0] agc_sum;
  logic signed [AgcErrWidth-1:0] agc_target_sum;
  logic signed [AgcErrWidth-1:0] agc_error_q;
  logic [AgcRightWidth-1:0] agc_right_q;
  logic [LeadExpWidth-1:0] gain_position;
  logic [LeadExpWidth-1:0] target_position;
  logic agc_pre_s3_q;
  logic agc_valid_s3_q;

  assign agc_sum = AgcSumWidth'(agc_half_q[0]) + AgcSumWidth'(agc_half_q[1]);
  assign gain_position = leading_one(LeadWidth'(gain_acc_q[GainAccWidth-1-:GainWidth]));
  assign target_position = leading_one(cfg_i.agc_target);
  assign agc_target_sum = $signed(
      {{(AgcErrWidth - AgcTargetWidth - LanesLog2) {1'b0}}, cfg_i.agc_target, LanesLog2'(0)}
  );

  // The step is scaled by the power of two just below the gain, which keeps the loop gain
  // within a factor of two over the whole gain range. The preamble power error grows with the
  // target, so its step is also divided by the power of two just below AGC_TARGET.
  always_ff @(posedge clk_i) begin
    if (agc_pre_s2_q) begin
      agc_error_q <= agc_target_sum - AgcErrWidth'(agc_sum)
                   + AgcErrWidth'(agc_level_square_q >>> LanesLog2);
      agc_right_q <= AgcRightWidth'(cfg_i.agc_mu_pre)
                   + AgcRightWidth'(GainWidth - 1)
                   + AgcRightWidth'(target_position)
                   - AgcRightWidth'(gain_position);
    end else begin
      agc_error_q <= -AgcErrWidth'(agc_sum);
      agc_right_q <= AgcRightWidth'(cfg_i.agc_mu_dd)
                   + AgcRightWidth'(GainWidth - 1 + AgcTargetExp)
                   - AgcRightWidth'(gain_position);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_pre_s3_q   <= 1'b0;
      agc_valid_s3_q <= 1'b0;
    end else begin
      agc_pre_s3_q   <= agc_pre_s2_q;
      agc_valid_s3_q <= agc_valid_s2_q & ~read_start;
    end
  end

  // ===========================================================================
  // AGC loop: step and accumulator
  // ===========================================================================

  logic [TargetLevelWidth-1:0] level_top;
  logic signed [AgcErrWidth-1:0] agc_data_limit_q;
  logic signed [AgcErrWidth-1:0] agc_limit;
  logic signed [AgcErrWidth-1:0] agc_error_clamped;
  logic signed [AgcStepWidth-1:0] agc_step_q;
  logic signed [GainSumWidth-1:0] gain_sum;
  logic agc_valid_s4_q;
  logic agc_pre_s4_q;
  logic gain_update;

  // outer target level
  assign level_top = target_mag(cfg_i.g0) + target_mag(cfg_i.g1) + target_mag(cfg_i.g2);

  always_ff @(posedge clk_i) begin
    agc_data_limit_q <= $signed(AgcErrWidth'(level_top) << (AgcErrMeanLog2 + LanesLog2));
  end

  // Preamble power error limited to one target either way, to avoid a deep undershoot when the
  // input arrives far above the target and the loop delay lets several large steps through.
  // The data error is limited to 8P times the outer level, a word mean of e of 8 Y LSB at
  // that level, so that clipped words with y at its rails cannot pull the gain far.
  assign agc_limit = agc_pre_s3_q ? agc_target_sum : agc_data_limit_q;

  always_comb begin
    agc_error_clamped = agc_error_q;
    if (agc_error_q > agc_limit) begin
      agc_error_clamped = agc_limit;
    end else if (agc_error_q < -agc_limit) begin
      agc_error_clamped = -agc_limit;
    end
  end

  always_ff @(posedge clk_i) begin
    agc_step_q <= (AgcStepWidth'(agc_error_clamped) <<< (AgcShift + NormLeft + AgcTargetExp))
                >>> agc_right_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_valid_s4_q <= 1'b0;
      agc_pre_s4_q   <= 1'b0;
    end else begin
      agc_valid_s4_q <= agc_valid_s3_q & ~read_start;
      agc_pre_s4_q   <= agc_pre_s3_q;
    end
  end

  assign gain_sum = GainSumWidth'($signed({1'b0, gain_acc_q})) + GainSumWidth'(agc_step_q);
  assign gain_update = agc_valid_s4_q & ~side_o.ta & (gain_hold_q == '0)
                     & (agc_pre_s4_q | ~lead_hold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_acc_q  <= GainReset;
      gain_hold_q <= '0;
    end else begin
      if (read_start) begin
        gain_acc_q <= {cfg_i.agc_gain_init, GainFracWidth'(0)};
      end else if (hold_restore) begin
        gain_acc_q <= gain_before_run;
      end else if (gain_update) begin
        if (gain_sum < 0) begin
          gain_acc_q <= '0;
        end else if (gain_sum > GainSumWidth'(GainMax)) begin
          gain_acc_q <= '1;
        end else begin
          gain_acc_q <= gain_sum[GainAccWidth-1:0];
        end
      end

      if (read_start || hold_restore) begin
        gain_hold_q <= GainHoldClocks;
      end else if (gain_hold_q != '0) begin
        gain_hold_q <= gain_hold_q - 3'd1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned RefWidth = TaCountWidth + 1;

  logic ta_previous_q;
  logic hold_previous_q;
  logic loops_frozen_q;
  logic read_start_previous_q;
  logic dc_reload_previous_q;
  logic signed [DcWidth-1:0] dc_previous_q;
  logic [GainAccWidth-1:0] gain_previous_q;
  logic [GainWidth-1:0] gain_init_previous_q;
  logic hold_restore_previous_q;
  logic hold_first_previous_q;
  logic dc_kept_previous_q;
  logic hold_run_short;
  logic lead_pending_q;
  logic eq_held_s2_q;
  logic eq_held_s3_q;
  logic dc_held_s4_q;
  logic [3:0] agc_held_q;

  always_ff @(posedge clk_i) begin
    ta_previous_q           <= side_o.ta;
    hold_previous_q         <= side_o.hold;
    loops_frozen_q          <= side_o.ta & ~read_start & ~ta_release_forced;
    read_start_previous_q   <= read_start;
    dc_reload_previous_q    <= dc_reload;
    dc_previous_q           <= dc_acc_q;
    gain_previous_q         <= gain_acc_q;
    gain_init_previous_q    <= cfg_i.agc_gain_init;
    hold_restore_previous_q <= hold_restore & ~read_start;
    hold_first_previous_q   <= side_o.hold & ~hold_previous_q;
    dc_kept_previous_q      <= ta_release_forced & ~dc_reload & ~read_start;
  end

  // Run rule, rebuilt on the output word
  //
  // A run is open while fewer than TA_RELEASE words have passed since its last word over the
  // threshold. The tally counts the over words of the last sign since the run began.
  logic [RefWidth-1:0] ref_since_q;
  logic [RefWidth-1:0] ref_tally_q;
  logic [RefWidth-1:0] ref_tally;
  logic ref_negative_q;
  logic ref_negative;
  logic ref_open;
  logic ref_first;
  logic ref_held;
  logic signed [DcWidth-1:0] ref_dc_before_q;
  logic signed [DcWidth-1:0] ref_dc_before;
  logic [GainAccWidth-1:0] ref_gain_before_q;
  logic [GainAccWidth-1:0] ref_gain_before;

  assign ref_negative = diff_sum_q < 0;
  assign ref_open     = ref_since_q < RefWidth'(run_release_words);
  assign ref_first    = ta_active && ta_over_q && !(ref_open && ref_negative == ref_negative_q);

  always_comb begin
    if (!ta_active) begin
      ref_tally = '0;
    end else if (ref_first) begin
      ref_tally = RefWidth'(1);
    end else if (ta_over_q && ref_tally_q != '1) begin
      ref_tally = ref_tally_q + RefWidth'(1);
    end else if (ta_over_q) begin
      ref_tally = ref_tally_q;
    end else if (ref_open) begin
      ref_tally = ref_tally_q;
    end else begin
      ref_tally = '0;
    end
  end

  assign ref_held        = ref_tally >= RefWidth'(run_assert_words);
  assign ref_dc_before   = ref_first ? dc_previous_q : ref_dc_before_q;
  assign ref_gain_before = ref_first ? gain_previous_q : ref_gain_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_since_q    <= '1;
      ref_tally_q    <= '0;
      ref_negative_q <= 1'b0;
    end else if (!ta_active) begin
      ref_since_q    <= '1;
      ref_tally_q    <= '0;
      ref_negative_q <= 1'b0;
    end else begin
      ref_tally_q <= ref_tally;
      if (ta_over_q) begin
        ref_since_q    <= '0;
        ref_negative_q <= ref_negative;
      end else if (ref_since_q != '1) begin
        ref_since_q <= ref_since_q + RefWidth'(1);
      end
    end
  end

  // Values from before the run's first word, taken along by a load
  always_ff @(posedge clk_i) begin
    if (read_start_previous_q || dc_reload_previous_q) begin
      ref_dc_before_q <= dc_acc_q;
    end else begin
      ref_dc_before_q <= ref_dc_before;
    end

    if (read_start_previous_q) begin
      ref_gain_before_q <= gain_acc_q;
    end else begin
      ref_gain_before_q <= ref_gain_before;
    end
  end

  // Hold of the word behind each step, down to the accumulators
  always_ff @(posedge clk_i) begin
    eq_held_s2_q <= eq_hold_q;
    eq_held_s3_q <= eq_held_s2_q;
    dc_held_s4_q <= dc_pre_s3_q ? side_o.hold : eq_held_s3_q;
    agc_held_q   <= {agc_held_q[2:0], side_o.pre ? side_o.hold : eq_hold_q};
  end

  // A restore in the data field waits for the first feedback word with hold. A held run of one
  // word can leave no timing word of its own, so it is not followed.
  assign hold_run_short = (hold_restore_previous_q | hold_first_previous_q) & ~side_o.hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_pending_q <= 1'b0;
    end else if (hold_restore && !side_s2_q.pre) begin
      lead_pending_q <= 1'b1;
    end else if ((eq_valid_q && eq_hold_q) || read_start || hold_run_short) begin
      lead_pending_q <= 1'b0;
    end
  end

  // verilator lint_off SYNCASYNCNET
  // The reset is sampled by the disable clauses below only, never by logic.
  a_valid_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |=> valid_o);

  a_ta_in_fragment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_o.ta |-> side_o.rg && ta_en_q);

  a_ta_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ta_event_o == (side_o.ta && !ta_previous_q));

  a_hold_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_o.hold == (ta_active && (ref_held || side_o.ta)));

  a_hold_in_fragment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) side_o.hold |-> side_o.rg && ta_en_q);

  a_no_held_dc_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_held_s4_q |-> !dc_update);

  a_no_held_gain_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) agc_held_q[3] |-> !gain_update);

  a_frozen_under_ta :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loops_frozen_q |-> dc_acc_q == dc_previous_q && gain_acc_q == gain_previous_q);

  a_read_start_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_start_previous_q |-> dc_acc_q == '0
      && gain_acc_q == {gain_init_previous_q, GainFracWidth'(0)});

  a_hold_restores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_o.hold && !hold_previous_q && !read_start_previous_q
      |-> dc_acc_q == ref_dc_before && gain_acc_q == ref_gain_before);

  a_dc_kept_at_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_kept_previous_q |-> dc_acc_q == dc_previous_q);

  a_dc_error_limited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_clamped <= DcErrMax && err_clamped >= -DcErrMax);

  a_agc_data_error_limited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      agc_valid_s3_q && !agc_pre_s3_q
      |-> agc_error_clamped <= agc_data_limit_q && agc_error_clamped >= -agc_data_limit_q);

  a_lead_feedback_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lead_pending_q && eq_valid_q && eq_rg_q && !eq_pre_q && !eq_hold_q
      |-> lead_hold_q > LeadHoldWidth'(FeedbackStepClocks));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
