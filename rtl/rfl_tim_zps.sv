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
    // Only rg, rise, dft and hold matter here
    input  rfl_side_t                                        side_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [BitCountWidth-1:0]                  dft_start_i,
    input  logic        [BitCountWidth-1:0]                  dft_end_i,
    input  logic        [BitCountWidth-1:0]                  sync_win_start_i,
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
    output logic                                             zero_o,
    output logic                                             short_o,
    output logic                                             dft_fire_o,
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
  localparam int unsigned LogSubWords = $clog2(SubWords);
  localparam int unsigned MaxSubs = 32;
  localparam int unsigned SubWidth = $clog2(MaxSubs + 1);
  localparam int unsigned FracWidth = OmegaWidth - 2;
  localparam int unsigned PhaseWidth = 16;
  localparam int unsigned CordicIn = 14;
  localparam int unsigned TagWidth = 4;
  localparam int unsigned DftWidth = SampleWidth + $clog2(SubSamples);
  localparam int unsigned StepWidth = 5;
  localparam int unsigned SumWidth = 26;
  localparam int unsigned RampWidth = 31;
  localparam int unsigned FirstWidth = $clog2(MaxSubs * (MaxSubs - 1) / 2 + 1);
  localparam int unsigned SecondWidth = $clog2((MaxSubs - 1) * MaxSubs * (2 * MaxSubs - 1) / 6 + 1);
  localparam int unsigned ExtentWidth = 16;
  localparam int unsigned IndexWidth = $clog2(MaxSubs * SubWords + 32);

  // An asperity's first word can stay under the frontend's threshold, and
  // hold comes on the TA_ASSERT-th word over it, so the four words before a
  // hold word are dirty too. The reset TA_ASSERT of 4 is taken, because the
  // window must be known before hold is.
  localparam int unsigned TaLookahead = 4;

  // The retry window starts on the word that completes the marks of the
  // first window, RetryGap bits after its end
  localparam int unsigned RetryGap = TaLookahead * Cfg.lanes;
  localparam int unsigned OriginWidth = BitCountWidth + 1;

  // Shortest clean run of sub-windows that is fitted
  localparam int unsigned MinRun = 6;

  // Solve steps, in cycles after the last word of the window is seen
  localparam int unsigned StepTarget = 3;
  localparam int unsigned StepEq = 4;
  localparam int unsigned StepSolve = 10;
  localparam int unsigned StepSum = 16;
  localparam int unsigned StepFire = 17;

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

  // Retry window: as many whole sub-windows as fit between its first bit
  // and SYNC_WIN_START, at most those of the first window
  logic [OriginWidth-1:0] retry_origin_q;
  logic [  OriginWidth:0] retry_room;
  logic [OriginWidth-1:0] retry_avail;
  logic [   SubWidth-1:0] retry_subs_q;

  always_comb begin
    retry_room  = {2'b00, sync_win_start_i} - {1'b0, retry_origin_q};
    retry_avail = retry_room[OriginWidth-1:0] >> $clog2(SubSamples);
    if (retry_room[OriginWidth]) retry_avail = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_origin_q <= '0;
      retry_subs_q   <= '0;
    end else begin
      retry_origin_q <= OriginWidth'(dft_start_i) + OriginWidth'({subs_q, 4'b0000})
                        + OriginWidth'(RetryGap);
      retry_subs_q <= retry_avail >= OriginWidth'(subs_q) ? subs_q : SubWidth'(retry_avail);
    end
  end

  // ===========================================================================
  // Measurement control
  // ===========================================================================

  zps_state_e                          state_q;
  logic                                done_q;
  logic                                retry_q;
  logic       [$clog2(SubWords+1)-1:0] word_q;
  logic       [          SubWidth-1:0] sub_q;
  logic       [         StepWidth-1:0] step_q;
  logic                                start;
  logic                                retry_start;
  logic                                window_start;
  logic                                in_window;
  logic                                sub_last_word;
  logic                                window_last_word;
  logic       [          SubWidth-1:0] window_subs;
  logic       [          SubWidth-1:0] sub_count;

  assign window_subs = retry_q ? retry_subs_q : subs_q;
  assign sub_count = window_subs - 1'b1;
  assign start            = valid_i && side_i.rg && side_i.dft && !done_q && !side_i.rise
                            && state_q == ZpsIdle && subs_q >= SubWidth'(2);
  assign window_start = start || retry_start;
  assign in_window = valid_i && (window_start || state_q == ZpsMeasure);
  assign sub_last_word = word_q == ($clog2(SubWords + 1))'(SubWords - 1);
  assign window_last_word = sub_last_word && sub_q == sub_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ZpsIdle;
      done_q  <= 1'b0;
      retry_q <= 1'b0;
      word_q  <= '0;
      sub_q   <= '0;
      step_q  <= '0;
    end else if (valid_i && (side_i.rise || !side_i.rg)) begin
      state_q <= ZpsIdle;
      done_q  <= 1'b0;
      retry_q <= 1'b0;
      word_q  <= '0;
      sub_q   <= '0;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        ZpsIdle: begin
          if (start) begin
            state_q <= ZpsMeasure;
            word_q  <= ($clog2(SubWords + 1))'(SubWords > 1 ? 1 : 0);
            sub_q   <= '0;
          end
        end
        ZpsMeasure: begin
          if (valid_i) begin
            // The retry window may run past ACQ_DFT_END
            if (!side_i.dft && !retry_q) begin
              state_q <= ZpsIdle;
              done_q  <= 1'b1;
            end else begin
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
          if (retry_start) begin
            state_q <= ZpsMeasure;
            retry_q <= 1'b1;
            word_q  <= ($clog2(SubWords + 1))'(SubWords > 1 ? 1 : 0);
            sub_q   <= '0;
          end
        end
        default: state_q <= ZpsIdle;
      endcase
    end
  end

  // ===========================================================================
  // Sub-windows touched by hold
  // ===========================================================================

  // A hold word marks its own sub-window and those of the TaLookahead words
  // before it. Words keep being counted after the window, so that hold
  // rising just past its end still marks the last sub-windows.
  logic [IndexWidth-1:0] index_q;
  logic [   MaxSubs-1:0] dirty_q;
  logic [   MaxSubs-1:0] marks;

  always_comb begin
    marks = '0;
    if (window_start) begin
      marks[0] = side_i.hold;
    end else if (valid_i && (state_q == ZpsMeasure || state_q == ZpsSolve) && side_i.hold) begin
      for (int k = 0; k <= TaLookahead; k++) begin
        if (32'(index_q) >= k && ((32'(index_q) - k) >> LogSubWords) < MaxSubs) begin
          marks[(32'(index_q)-k)>>LogSubWords] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      dirty_q <= '0;
    end else if (window_start) begin
      index_q <= IndexWidth'(1);
      dirty_q <= marks;
    end else if (valid_i && (state_q == ZpsMeasure || state_q == ZpsSolve)) begin
      if (index_q != '1) index_q <= index_q + 1'b1;
      dirty_q <= dirty_q | marks;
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
  logic acc_retry_q;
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

  // Word sums of the first window for the SNR measurement
  assign dft_valid_o = acc_en_q && !acc_retry_q;
  assign dft_start_o = acc_first_q && acc_lead_q && !acc_retry_q;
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
      acc_retry_q <= 1'b0;
      sub_valid_q <= 1'b0;
      sub_lead_q  <= 1'b0;
    end else begin
      acc_en_q    <= in_window && (side_i.dft || retry_start || retry_q);
      acc_first_q <= window_start || word_q == '0;
      acc_last_q  <= window_start ? SubWords == 1 : sub_last_word;
      acc_lead_q  <= window_start || sub_q == '0;
      acc_retry_q <= retry_start || retry_q;
      sub_valid_q <= acc_en_q && acc_last_q;
      sub_lead_q  <= acc_lead_q;
    end
  end

  // ===========================================================================
  // Target and FIR responses at a quarter of the bit rate
  // ===========================================================================

  // G = (g0 - g2) - j g1, H = sum of w_i exp(-j pi i / 2)
  localparam int unsigned TapSumWidth = TapWidth + $clog2(MaxTaps / 4) + 1;

  // The element type carries the sign, so that a select of one class sum is
  // signed and sign-extends into the CORDIC width
  typedef logic signed [TapSumWidth-1:0] tap_sum_t;

  tap_sum_t [3:0] tap_class_q;
  cordic_t        eq_re_q;
  cordic_t        eq_im_q;
  cordic_t        target_re;
  cordic_t        target_im;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 4; c++) begin
      tap_sum_t sum;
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
      cordic_tag   = {retry_q, TagSub, sub_lead_q};
    end else if (state_q == ZpsSolve && step_q == StepWidth'(StepTarget)) begin
      cordic_valid = 1'b1;
      cordic_tag   = {retry_q, TagTarget, 1'b0};
      cordic_x     = target_re;
      cordic_y     = target_im;
    end else if (state_q == ZpsSolve && step_q == StepWidth'(StepEq)) begin
      cordic_valid = 1'b1;
      cordic_tag   = {retry_q, TagEq, 1'b0};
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
  // modulo one. Each clean phase is unwrapped from the clean one before it,
  // across any dirty sub-windows, and dirty phases are left out. sum_q is
  // the sum of the clean phases so far and ramp_q the sum of sum_q before
  // each sub-window, so that the first moment needs no multiply per
  // sub-window. The longest clean run is tracked for the shortest-run rule,
  // and unwrap_q ends on the phase of the last clean sub-window. Phases of
  // the first window still in the CORDIC when the retry window opens are
  // dropped by their tag, and one that arrives as it opens is dropped too.
  phase_t                psi;
  logic                  phase_valid;
  phase_t                psi_last_q;
  int                    unwrap_q;
  logic                  unwrap_valid_q;
  logic   [SubWidth-1:0] arrive_q;
  logic   [SubWidth-1:0] arrive_next;
  logic                  seen_q;
  logic                  clean_next;
  logic                  clean;
  sum_t                  sum_q;
  ramp_t                 ramp_q;
  sum_t                  sum_add;
  logic   [SubWidth-1:0] run_len_q;
  logic   [SubWidth-1:0] best_len_q;
  logic   [SubWidth-1:0] best_last_q;
  logic   [SubWidth-1:0] clean_last_q;
  phase_t                target_angle_q;

  assign phase_valid = angle_valid && angle_tag[2:1] == TagSub && angle_tag[3] == retry_q
                       && !window_start;
  assign psi = {angle[PhaseWidth-3:0], 2'b00};
  assign arrive_next = angle_tag[0] ? '0 : arrive_q + 1'b1;
  assign clean_next = !dirty_q[arrive_next[SubWidth-2:0]];
  assign clean = !dirty_q[arrive_q[SubWidth-2:0]];
  assign sum_add = clean ? sum_t'(unwrap_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unwrap_valid_q <= 1'b0;
      arrive_q       <= '0;
      seen_q         <= 1'b0;
      run_len_q      <= '0;
      best_len_q     <= '0;
      best_last_q    <= '0;
      clean_last_q   <= '0;
    end else begin
      unwrap_valid_q <= phase_valid;
      if (phase_valid) begin
        arrive_q <= arrive_next;
        seen_q   <= (seen_q && !angle_tag[0]) || clean_next;
      end
      if (window_start) begin
        run_len_q    <= '0;
        best_len_q   <= '0;
        clean_last_q <= '0;
      end else if (unwrap_valid_q) begin
        run_len_q <= clean ? run_len_q + 1'b1 : '0;
        if (clean) clean_last_q <= arrive_q;
        if (clean && run_len_q + 1'b1 >= best_len_q) begin
          best_len_q  <= run_len_q + 1'b1;
          best_last_q <= arrive_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_valid && clean_next) begin
      psi_last_q <= psi;
      if (angle_tag[0] || !seen_q) begin
        unwrap_q <= int'($signed(psi));
      end else begin
        unwrap_q <= unwrap_q + int'($signed(psi - psi_last_q));
      end
    end
    if (angle_valid && angle_tag[2:1] == TagTarget) begin
      target_angle_q <= angle;
    end
    if (unwrap_valid_q) begin
      sum_q  <= arrive_q == '0 ? sum_add : sum_q + sum_add;
      ramp_q <= arrive_q == '0 ? '0 : ramp_q + ramp_t'(sum_q);
    end
  end

  // ===========================================================================
  // Moments of the clean set
  // ===========================================================================

  // A sub-window's marks are complete once the word TaLookahead words past
  // its end is on data_i, well before its phase arrives. From then on it
  // adds to n, Σy, Σy² and E = Σ (16y + 9 - P), with y counted back from the
  // last sub-window, and the last one starts the scales of the fit.
  logic        [   SubWidth-1:0] last_sub_q;
  logic        [ 2*SubWidth-1:0] last_square_q;
  logic        [   SubWidth-1:0] retry_last_sub_q;
  logic        [ 2*SubWidth-1:0] retry_last_square_q;
  logic        [   SubWidth-1:0] final_q;
  logic        [   SubWidth-1:0] back_q;
  logic        [SecondWidth-1:0] back_square_q;
  logic        [   SubWidth-1:0] count_q;
  logic        [ FirstWidth-1:0] first_q;
  logic        [SecondWidth-1:0] second_q;
  logic signed [ExtentWidth-1:0] extent_q;
  logic                          set_start_q;
  logic                          finalize;

  assign finalize = valid_i && (state_q == ZpsMeasure || state_q == ZpsSolve)
                    && final_q < window_subs
                    && 32'(index_q) == ((32'(final_q) + 1) << LogSubWords) + TaLookahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sub_q          <= '0;
      last_square_q       <= '0;
      retry_last_sub_q    <= '0;
      retry_last_square_q <= '0;
      final_q             <= '0;
      back_q              <= '0;
      back_square_q       <= '0;
      count_q             <= '0;
      first_q             <= '0;
      second_q            <= '0;
      extent_q            <= '0;
      set_start_q         <= 1'b0;
    end else begin
      last_sub_q          <= subs_q - 1'b1;
      last_square_q       <= last_sub_q * last_sub_q;
      retry_last_sub_q    <= retry_subs_q - 1'b1;
      retry_last_square_q <= retry_last_sub_q * retry_last_sub_q;
      set_start_q         <= finalize && final_q == sub_count && !retry_start;
      if (window_start) begin
        final_q       <= '0;
        back_q        <= retry_start ? retry_last_sub_q : last_sub_q;
        back_square_q <= SecondWidth'(retry_start ? retry_last_square_q : last_square_q);
        count_q       <= '0;
        first_q       <= '0;
        second_q      <= '0;
        extent_q      <= '0;
      end else if (finalize) begin
        final_q       <= final_q + 1'b1;
        back_q        <= back_q - 1'b1;
        back_square_q <= back_square_q - SecondWidth'({back_q, 1'b0}) + 1'b1;
        if (!dirty_q[final_q[SubWidth-2:0]]) begin
          count_q  <= count_q + 1'b1;
          first_q  <= first_q + FirstWidth'(back_q);
          second_q <= second_q + back_square_q;
          extent_q <= extent_q + ExtentWidth'({back_q, 4'b0000}) + ExtentWidth'(9 - int'(Lanes));
        end
      end
    end
  end

  // ===========================================================================
  // Retry decision
  // ===========================================================================

  // The clean runs are followed in the order the sub-windows finalize, so
  // the fit rule is known at the last one, ahead of the phases. A first
  // window that would not be fitted is dropped for the retry window, which
  // then starts on that same word.
  logic [SubWidth-1:0] final_run_q;
  logic                final_fit_q;
  logic                final_clean;
  logic [SubWidth-1:0] final_run;
  logic                final_fit;

  assign final_clean = !dirty_q[final_q[SubWidth-2:0]];
  assign final_run = final_clean ? final_run_q + 1'b1 : '0;
  assign final_fit = final_fit_q || final_run >= SubWidth'(MinRun) || final_run == window_subs;
  assign retry_start = finalize && final_q == sub_count && !retry_q && !final_fit
                       && retry_subs_q >= SubWidth'(MinRun);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_run_q <= '0;
      final_fit_q <= 1'b0;
    end else if (window_start) begin
      final_run_q <= '0;
      final_fit_q <= 1'b0;
    end else if (finalize) begin
      final_run_q <= final_run;
      final_fit_q <= final_fit;
    end
  end

  // ===========================================================================
  // Solve
  // ===========================================================================

  // Without a dirty sub-window the whole window is one run and the tables of
  // S fit it. Otherwise one line goes through every clean sub-window. A
  // window whose longest clean run is too short gets no preset. From a run
  // of 2 it jumps on the phase of its last clean sub-window, carried to the
  // jump at omega_nom, and below that the jump is zero.
  logic                 solve_start;
  logic                 reject_q;
  logic                 zero_q;
  logic                 fire_q;
  logic [ SubWidth-1:0] gap;
  logic                 general;
  logic                 short_run;
  logic                 nominal;
  logic [FracWidth-1:0] offset;
  logic [FracWidth-1:0] error_at_jump;

  assign solve_start = state_q == ZpsSolve && step_q == StepWidth'(StepSolve);
  assign gap = sub_count - best_last_q;
  assign general = count_q != window_subs;
  assign short_run = best_len_q != window_subs && best_len_q < SubWidth'(MinRun);
  assign nominal = short_run && best_len_q >= SubWidth'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_q <= 1'b0;
      zero_q   <= 1'b0;
    end else if (solve_start) begin
      reject_q <= short_run;
      zero_q   <= short_run && !nominal;
    end
  end

  rfl_tim_lsq #(
      .Cfg        (Cfg),
      .MaxSubs    (MaxSubs),
      .SubWidth   (SubWidth),
      .SumWidth   (SumWidth),
      .RampWidth  (RampWidth),
      .PhaseWidth (PhaseWidth),
      .FirstWidth (FirstWidth),
      .SecondWidth(SecondWidth),
      .ExtentWidth(ExtentWidth),
      .MinRun     (MinRun)
  ) u_lsq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .set_start_i   (set_start_q),
      .count_i       (count_q),
      .first_i       (first_q),
      .second_i      (second_q),
      .extent_i      (extent_q),
      .start_i       (solve_start && best_len_q >= SubWidth'(2)),
      .nominal_i     (nominal),
      .general_i     (general && !nominal),
      .subs_i        (nominal ? SubWidth'(1) : general ? count_q : best_len_q),
      .gap_i         (nominal ? sub_count - clean_last_q : general ? '0 : gap),
      .sum_i         (nominal ? sum_t'(unwrap_q) : sum_q),
      .ramp_i        (nominal ? '0 : ramp_q),
      .target_angle_i(target_angle_q),
      .eq_angle_i    (angle),
      .trim_i        (trim_i),
      .omega_nom_i   (omega_nom_i),
      .omega_i       (omega_i),
      .preset_freq_o (preset_freq_o),
      .offset_o      (offset)
  );

  // ===========================================================================
  // Fire
  // ===========================================================================

  // A first window with hold on one of its words gives no SNR code, also
  // when it is fitted, because the asperity's energy is in the measure
  logic window_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_hold_q <= 1'b0;
    end else if (start) begin
      window_hold_q <= side_i.hold;
    end else if (in_window && !retry_q && side_i.hold) begin
      window_hold_q <= 1'b1;
    end
  end

  // The jump uses the live NCO phase two cycles before it applies
  assign error_at_jump = nco_phase_i[FracWidth-1:0] + offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q         <= 1'b0;
      preset_valid_o <= 1'b0;
      dft_fire_o     <= 1'b0;
      jump_valid_o   <= 1'b0;
      jump_o         <= '0;
      zero_o         <= 1'b0;
      short_o        <= 1'b0;
    end else begin
      fire_q <= state_q == ZpsSolve && step_q == StepWidth'(StepSum);
      preset_valid_o <= state_q == ZpsSolve && step_q == StepWidth'(StepSum) && !reject_q;
      // SNR code strobe, first window only
      dft_fire_o <= state_q == ZpsSolve && step_q == StepWidth'(StepSum) && !reject_q && !retry_q
                    && !window_hold_q;
      jump_valid_o <= fire_q;
      zero_o <= fire_q && zero_q;
      short_o <= fire_q && reject_q && !zero_q;
      jump_o <= zero_q ? (OmegaWidth - 1)'(0) : -(OmegaWidth - 1)'($signed(error_at_jump));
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

  // Every sub-window has added to the moments when the fit starts
  property p_moments_final;
    @(posedge clk_i) disable iff (!rst_ni) solve_start |-> final_q == window_subs;
  endproperty
  a_moments_final :
  assert property (p_moments_final);

  // A zero jump comes with no preset
  property p_zero_jump;
    @(posedge clk_i) disable iff (!rst_ni) zero_o |-> jump_valid_o && jump_o == '0;
  endproperty
  a_zero_jump :
  assert property (p_zero_jump);

  property p_zero_preset;
    @(posedge clk_i) disable iff (!rst_ni) fire_q && reject_q |-> !preset_valid_o;
  endproperty
  a_zero_preset :
  assert property (p_zero_preset);

  // A short run jumps from a clean sub-window at or after the run's end
  property p_short_last;
    @(posedge clk_i) disable iff (!rst_ni)
    solve_start && nominal |-> clean_last_q >= best_last_q && clean_last_q <= sub_count;
  endproperty
  a_short_last :
  assert property (p_short_last);

  property p_short_jump;
    @(posedge clk_i) disable iff (!rst_ni) short_o |-> jump_valid_o && !zero_o && !preset_valid_o;
  endproperty
  a_short_jump :
  assert property (p_short_jump);

  property p_jump_range;
    @(posedge clk_i) disable iff (!rst_ni)
    jump_valid_o |-> jump_o >= -(OmegaWidth - 1)'(1 << (FracWidth - 1))
                  && jump_o <= (OmegaWidth - 1)'(1 << (FracWidth - 1));
  endproperty
  a_jump_range :
  assert property (p_jump_range);

  // No hold word marks a sub-window after its phase has been summed, which
  // holds while valid_i stays high for TaLookahead words past the window
  logic [MaxSubs-1:0] summed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summed_q <= '0;
    end else if (window_start) begin
      summed_q <= '0;
    end else if (unwrap_valid_q) begin
      summed_q[arrive_q[SubWidth-2:0]] <= 1'b1;
    end
  end

  property p_marks_in_time;
    @(posedge clk_i) disable iff (!rst_ni) !window_start |-> (marks & summed_q) == '0;
  endproperty
  a_marks_in_time :
  assert property (p_marks_in_time);

  // At most one retry per fragment, from a first window that is not fitted,
  // and the retry window ends at or before SYNC_WIN_START
  property p_retry_once;
    @(posedge clk_i) disable iff (!rst_ni)
    retry_start |-> !retry_q && state_q == ZpsSolve && !final_fit
                 && retry_subs_q >= SubWidth'(MinRun) && retry_subs_q <= subs_q
                 && 32'(retry_origin_q) + (32'(retry_subs_q) << 4) <= 32'(sync_win_start_i);
  endproperty
  a_retry_once :
  assert property (p_retry_once);

  // The fit rule of the finalize order agrees with the one of the solve
  property p_retry_rule;
    @(posedge clk_i) disable iff (!rst_ni) solve_start |-> final_fit_q == !short_run;
  endproperty
  a_retry_rule :
  assert property (p_retry_rule);
`endif

endmodule
