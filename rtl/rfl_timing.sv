// =============================================================================
// rfl_timing.sv : interpolated timing recovery
// =============================================================================

module rfl_timing
  import rfl_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                                          clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions use rst_ni as their disable condition
    input  logic                                          rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                          valid_i,
    input  logic         [Cfg.lanes-1:0][SampleWidth-1:0] data_i,
    input  rfl_side_t                                     side_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the timing fields of the run configuration are used here
    input  rfl_run_cfg_t                                  cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                          eq_valid_i,
    input  logic         [Cfg.lanes-1:0][     YWidth-1:0] eq_y_i,
    input  logic         [Cfg.lanes-1:0][     YWidth-1:0] eq_yhat_i,
    input  rfl_side_t                                     eq_side_i,
    input  logic         [  MaxTaps-1:0][   TapWidth-1:0] taps_i,
    output logic                                          valid_o,
    output logic         [Cfg.lanes-1:0][SampleWidth-1:0] data_o,
    output rfl_side_t                                     side_o,
    output logic                                          lock_o,
    output logic                                          rate_err_o
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Outs = Lanes + 1;
  localparam int unsigned BaseWidth = $clog2(Lanes + 1);
  localparam int unsigned ErrWidth = 2 * YWidth + $clog2(Lanes) + 2;
  localparam int unsigned ScaledWidth = ErrWidth + 3;

  // A word on data_i reaches the NCO NcoDelay cycles later. The ZPS needs
  // 20 cycles from the last word of its window to the jump, so the jump
  // lands on the last word of the window. One word later, a backward jump
  // at -1,000 ppm could move the first bit after the window into the word
  // before the jump.
  localparam int unsigned NcoDelay = 20;
  localparam int unsigned DelayWords = NcoDelay - 4;
  localparam int unsigned HornerDepth = 4;

  // Gear-down: from ACQ_GEAR bits on, KI grows by one shift every
  // GearStepBits and KP by one every two steps, until both reach their
  // tracking values. The bits are those of the words whose detector sums
  // the loop takes, so the gear follows the word at the phase detector.
  // A fragment with a zero jump takes the tracking values throughout, and
  // one with a phase-only jump starts at the first step.
  localparam int unsigned GearStepBits = 256;
  localparam int unsigned PdDepth = 2;
  localparam int unsigned ShiftWidth = 4;
  localparam int unsigned GearWidth = ShiftWidth + 2;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                                   in_valid_q;
  logic      [Lanes-1:0][SampleWidth-1:0] in_data_q;
  rfl_side_t                              in_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_side_q  <= '0;
    end else begin
      in_valid_q <= valid_i;
      in_side_q  <= side_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= data_i;
  end

  // ===========================================================================
  // Interpolator input delay
  // ===========================================================================

  // The ZPS measures on the undelayed words, so this delay is outside the
  // timing loop
  logic      [DelayWords-1:0]                             delay_valid_q;
  rfl_side_t [DelayWords-1:0]                             delay_side_q;
  logic      [DelayWords-1:0][Lanes-1:0][SampleWidth-1:0] delay_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
      delay_side_q  <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DelayWords-2:0], in_valid_q};
      delay_side_q  <= {delay_side_q[DelayWords-2:0], in_side_q};
    end
  end

  always_ff @(posedge clk_i) begin
    delay_data_q <= {delay_data_q[DelayWords-2:0], in_data_q};
  end

  // ===========================================================================
  // Zero-phase start
  // ===========================================================================

  logic                          zps_preset;
  logic signed [           23:0] zps_freq;
  logic                          zps_jump_valid;
  logic signed [ OmegaWidth-2:0] zps_jump;
  logic                          zps_zero;
  logic                          zps_short;
  logic        [ OmegaWidth-1:0] nco_phase;
  logic        [ OmegaWidth-1:0] omega;
  logic                          dft_fire;
  logic                          dft_valid;
  logic                          dft_start;
  logic signed [SampleWidth+3:0] dft_i;
  logic signed [SampleWidth+3:0] dft_q;

  rfl_tim_zps #(
      .Cfg(Cfg)
  ) u_zps (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (in_valid_q),
      .data_i          (in_data_q),
      .side_i          (in_side_q),
      .dft_start_i     (cfg_i.acq_dft_start),
      .dft_end_i       (cfg_i.acq_dft_end),
      .sync_win_start_i(cfg_i.sync_win_start),
      .g0_i            (cfg_i.g0),
      .g1_i            (cfg_i.g1),
      .g2_i            (cfg_i.g2),
      .trim_i          (cfg_i.zps_trim),
      .omega_nom_i     (cfg_i.omega_nom),
      .omega_i         (omega),
      .taps_i          (taps_i),
      .nco_phase_i     (nco_phase),
      .preset_valid_o  (zps_preset),
      .preset_freq_o   (zps_freq),
      .jump_valid_o    (zps_jump_valid),
      .jump_o          (zps_jump),
      .zero_o          (zps_zero),
      .short_o         (zps_short),
      .dft_fire_o      (dft_fire),
      .dft_valid_o     (dft_valid),
      .dft_start_o     (dft_start),
      .dft_i_o         (dft_i),
      .dft_q_o         (dft_q)
  );

  // ===========================================================================
  // Preamble SNR
  // ===========================================================================

  // The code is taken at the preset of a first window with no hold on its
  // words, so a fragment with hold there or with a retry window keeps code 0.
  logic signed [7:0] snr_code;
  logic              norm_frag;

  rfl_tim_snr #(
      .Cfg(Cfg)
  ) u_snr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (in_valid_q),
      .data_i     (in_data_q),
      .rise_i     (in_side_q.rise),
      .dft_valid_i(dft_valid),
      .dft_start_i(dft_start),
      .dft_i_i    (dft_i),
      .dft_q_i    (dft_q),
      .fire_i     (dft_fire),
      .thresh_i   (cfg_i.snr_thresh),
      .gain_i     (cfg_i.snr_gain),
      .read_frag_i(norm_frag),
      .code_o     (snr_code)
  );

  // ===========================================================================
  // Sub-filters
  // ===========================================================================

  logic                          word_valid;
  rfl_side_t                     word_side;
  logic      [Lanes:0][3:0][9:0] coef;

  rfl_tim_subfilt #(
      .Cfg(Cfg)
  ) u_subfilt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (delay_valid_q[DelayWords-1]),
      .data_i      (delay_data_q[DelayWords-1]),
      .side_i      (delay_side_q[DelayWords-1]),
      .word_valid_o(word_valid),
      .word_side_o (word_side),
      .coef_o      (coef)
  );

  // ===========================================================================
  // NCO
  // ===========================================================================

  logic        [      Outs-1:0]                inst_valid;
  logic        [      Outs-1:0][BaseWidth-1:0] inst_base;
  logic        [      Outs-1:0][          7:0] inst_mu;
  logic                                        inst_jumped;
  logic                                        hang;
  logic                                        hang_late;
  logic                                        nco_jump_valid;
  logic signed [OmegaWidth-2:0]                nco_jump;
  logic signed [OmegaWidth-2:0]                hang_move;
  logic signed [OmegaWidth-2:0]                move_early_q;
  logic signed [OmegaWidth-2:0]                move_late_q;

  // Hang-up move of 3/8 or 5/8 of a bit, later either way. Both sizes are
  // registered from omega one clock old, which keeps the shift-add off the
  // NCO's step path. The zero-phase start's jump comes before the loop takes
  // its first word, so the two never meet.
  always_ff @(posedge clk_i) begin
    move_early_q <= (OmegaWidth - 1)'((omega >> 2) + (omega >> 3));
    move_late_q  <= (OmegaWidth - 1)'((omega >> 1) + (omega >> 3));
  end

  assign hang_move = hang_late ? move_late_q : move_early_q;
  assign nco_jump_valid = zps_jump_valid || hang;
  assign nco_jump = zps_jump_valid ? zps_jump : hang_move;

  rfl_tim_nco #(
      .Cfg(Cfg)
  ) u_nco (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (word_valid),
      .omega_i     (omega),
      .jump_valid_i(nco_jump_valid),
      .jump_i      (nco_jump),
      .inst_valid_o(inst_valid),
      .inst_base_o (inst_base),
      .inst_mu_o   (inst_mu),
      .jumped_o    (inst_jumped),
      .phase_o     (nco_phase)
  );

  // ===========================================================================
  // Loop state per word
  // ===========================================================================

  // Instants from the jump on are post-jump until the next fragment starts
  rfl_side_t inst_side_q;
  logic      inst_rise_q;
  logic      closed_q;
  logic      inst_post;

  assign inst_post = inst_jumped || (closed_q && !inst_rise_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_side_q <= '0;
      inst_rise_q <= 1'b0;
      closed_q    <= 1'b0;
    end else begin
      inst_side_q <= word_side;
      inst_rise_q <= word_valid && word_side.rise;
      closed_q    <= inst_post;
    end
  end

  // ===========================================================================
  // Horner
  // ===========================================================================

  logic      [       Outs-1:0]                  interp_valid;
  logic      [       Outs-1:0][SampleWidth-1:0] interp;
  rfl_side_t [HornerDepth-1:0]                  interp_side_q;
  logic      [HornerDepth-1:0]                  interp_post_q;

  rfl_tim_horner #(
      .Cfg(Cfg)
  ) u_horner (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .inst_valid_i  (inst_valid),
      .inst_base_i   (inst_base),
      .inst_mu_i     (inst_mu),
      .coef_i        (coef),
      .interp_valid_o(interp_valid),
      .interp_o      (interp)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interp_side_q <= '0;
      interp_post_q <= '0;
    end else begin
      interp_side_q <= {interp_side_q[HornerDepth-2:0], inst_side_q};
      interp_post_q <= {interp_post_q[HornerDepth-2:0], inst_post};
    end
  end

  // ===========================================================================
  // Repacker
  // ===========================================================================

  logic out_settled;

  rfl_tim_repack #(
      .Cfg(Cfg)
  ) u_repack (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(interp_valid),
      .in_data_i (interp),
      .in_side_i (interp_side_q[HornerDepth-1]),
      .in_post_i (interp_post_q[HornerDepth-1]),
      .valid_o   (valid_o),
      .data_o    (data_o),
      .side_o    (side_o),
      .settled_o (out_settled),
      .rate_err_o(rate_err_o)
  );

  // ===========================================================================
  // Phase detector
  // ===========================================================================

  logic                          err_valid;
  logic signed [   ErrWidth-1:0] err;
  logic signed [ScaledWidth-1:0] scaled;
  logic        [            1:0] norm_frac;
  logic                          eq_rise;
  logic                          eq_use;
  logic                          gear_zero_q;

  rfl_tim_pd #(
      .Cfg(Cfg)
  ) u_pd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .out_valid_i  (valid_o),
      .out_rise_i   (side_o.rise),
      .out_settled_i(out_settled),
      .eq_valid_i   (eq_valid_i),
      .eq_y_i       (eq_y_i),
      .eq_yhat_i    (eq_yhat_i),
      .g0_i         (cfg_i.g0),
      .g1_i         (cfg_i.g1),
      .g2_i         (cfg_i.g2),
      .eq_side_i    (eq_side_i),
      .hang_en_i    (gear_zero_q),
      .frac_i       (norm_frac),
      .mask_en_i    (cfg_i.pd_mask_en),
      .slope_i      (cfg_i.slope),
      .hang_o       (hang),
      .hang_late_o  (hang_late),
      .err_valid_o  (err_valid),
      .err_o        (err),
      .scaled_o     (scaled),
      .frag_rise_o  (eq_rise),
      .use_o        (eq_use)
  );

  // ===========================================================================
  // Data pattern
  // ===========================================================================

  logic signed [7:0] pat_code;

  rfl_tim_pattern #(
      .Cfg(Cfg)
  ) u_pattern (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .eq_valid_i(eq_valid_i),
      .eq_yhat_i (eq_yhat_i),
      .rise_i    (eq_side_i.rise),
      .use_i     (eq_use),
      .g0_i      (cfg_i.g0),
      .g1_i      (cfg_i.g1),
      .g2_i      (cfg_i.g2),
      .window_i  (cfg_i.pat_window),
      .ref_i     (cfg_i.pat_ref),
      .min_i     (cfg_i.pat_min),
      .max_i     (cfg_i.pat_max),
      .slope_i   (cfg_i.slope),
      .code_o    (pat_code)
  );

  // ===========================================================================
  // Gear shift
  // ===========================================================================

  // The words into the phase detector are followed to its second stage, and
  // the gains of each word are registered there, so they reach the loop
  // filter with the word's sum. A word at bit b from the rise takes step
  // n = 1 + (b - ACQ_GEAR) / GearStepBits once b reaches ACQ_GEAR. Counting
  // stops once the tracking gains are reached, so neither counter wraps.
  logic [    PdDepth-1:0] pd_word_q;
  logic [    PdDepth-1:0] pd_rise_q;
  logic [BitCountWidth:0] gear_bits_q;
  logic [BitCountWidth:0] gear_next_q;
  logic [  GearWidth-1:0] gear_step_q;
  logic                   gear_track_q;
  logic [ ShiftWidth-1:0] gear_kp_q;
  logic [ ShiftWidth-1:0] gear_ki_q;
  logic                   gear_zero;
  logic                   gear_short_q;
  logic                   gear_short;
  logic [  GearWidth-1:0] gear_step_gain;
  logic                   gear_word;
  logic                   gear_rise;
  logic [BitCountWidth:0] gear_bits;
  logic [BitCountWidth:0] gear_next;
  logic [  GearWidth-1:0] gear_step;
  logic                   gear_due;
  logic [  GearWidth-1:0] gear_step_next;
  logic [  GearWidth-1:0] gear_kp_sum;
  logic [  GearWidth-1:0] gear_ki_sum;
  logic [ ShiftWidth-1:0] gear_kp;
  logic [ ShiftWidth-1:0] gear_ki;
  logic                   gear_load;
  logic [ ShiftWidth-1:0] gear_kp_next;
  logic [ ShiftWidth-1:0] gear_ki_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_word_q <= '0;
      pd_rise_q <= '0;
    end else begin
      pd_word_q <= {pd_word_q[PdDepth-2:0], eq_valid_i};
      pd_rise_q <= {pd_rise_q[PdDepth-2:0], eq_valid_i && eq_side_i.rise};
    end
  end

  assign gear_word      = pd_word_q[PdDepth-1];
  assign gear_rise      = pd_rise_q[PdDepth-1];
  assign gear_bits      = gear_rise ? '0 : gear_bits_q;
  assign gear_next      = gear_rise ? (BitCountWidth + 1)'(cfg_i.acq_gear) : gear_next_q;
  assign gear_step      = gear_rise ? '0 : gear_step_q;
  assign gear_due       = gear_bits >= gear_next;
  assign gear_step_next = gear_step + GearWidth'(gear_due);
  assign gear_zero      = gear_zero_q && !gear_rise;
  assign gear_short     = gear_short_q && !gear_rise;
  assign gear_step_gain = gear_short && gear_step_next == '0 ? GearWidth'(1) : gear_step_next;

  always_comb begin
    gear_kp_sum = GearWidth'(cfg_i.kp_acq) + (gear_step_gain >> 1);
    gear_ki_sum = GearWidth'(cfg_i.ki_acq) + gear_step_gain;
    gear_kp     = gear_kp_sum >= GearWidth'(cfg_i.kp_trk) ? cfg_i.kp_trk : ShiftWidth'(gear_kp_sum);
    gear_ki     = gear_ki_sum >= GearWidth'(cfg_i.ki_trk) ? cfg_i.ki_trk : ShiftWidth'(gear_ki_sum);
    if (gear_step_gain == '0) begin
      gear_kp = cfg_i.kp_acq;
      gear_ki = cfg_i.ki_acq;
    end
    if (gear_zero) begin
      gear_kp = cfg_i.kp_trk;
      gear_ki = cfg_i.ki_trk;
    end
  end

  // The loop closes from an arbitrary phase after a zero jump. The
  // acquisition shifts overshoot from there and can settle the integrator
  // at a false frequency, so the fragment keeps the tracking shifts. A
  // phase-only jump has no preset, and KI_ACQ + 1 slips fewer reads at a
  // frequency offset than KI_ACQ. Either jump comes after the fragment's
  // own rise has reached this stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_zero_q  <= 1'b0;
      gear_short_q <= 1'b0;
    end else if (gear_word && gear_rise) begin
      gear_zero_q  <= 1'b0;
      gear_short_q <= 1'b0;
    end else begin
      if (zps_zero) gear_zero_q <= 1'b1;
      if (zps_short) gear_short_q <= 1'b1;
    end
  end

  // The normalization folds its shift into the gains the registers below
  // will hold
  assign gear_load    = gear_word && (gear_rise || !gear_track_q);
  assign gear_kp_next = gear_load ? gear_kp : gear_kp_q;
  assign gear_ki_next = gear_load ? gear_ki : gear_ki_q;

  // The gear is held from reset to the first rise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_bits_q  <= '0;
      gear_next_q  <= '0;
      gear_step_q  <= '0;
      gear_track_q <= 1'b1;
      gear_kp_q    <= '0;
      gear_ki_q    <= '0;
    end else if (gear_load) begin
      gear_bits_q  <= gear_bits + (BitCountWidth + 1)'(Lanes);
      gear_next_q  <= gear_next + (gear_due ? (BitCountWidth + 1)'(GearStepBits) : '0);
      gear_step_q  <= gear_step_next;
      gear_track_q <= gear_kp == cfg_i.kp_trk && gear_ki == cfg_i.ki_trk;
      gear_kp_q    <= gear_kp;
      gear_ki_q    <= gear_ki;
    end
  end

  // ===========================================================================
  // Normalization
  // ===========================================================================

  // The code is applied in the detector's last stage, so the loop keeps its
  // latency of 16 clocks with either factor on
  logic [ShiftWidth-1:0] norm_kp;
  logic [ShiftWidth-1:0] norm_ki;

  rfl_tim_norm u_norm (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .snr_en_i  (cfg_i.snr_norm_en),
      .pat_en_i  (cfg_i.pat_norm_en),
      .snr_code_i(snr_code),
      .pat_code_i(pat_code),
      .rise_i    (gear_word && gear_rise),
      .kp_i      (gear_kp_next),
      .ki_i      (gear_ki_next),
      .frag_o    (norm_frag),
      .frac_o    (norm_frac),
      .kp_o      (norm_kp),
      .ki_o      (norm_ki)
  );

  // ===========================================================================
  // Loop filter
  // ===========================================================================

  rfl_tim_loop #(
      .Lanes   (Lanes),
      .ErrWidth(ScaledWidth)
  ) u_loop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .err_valid_i  (err_valid),
      .err_i        (scaled),
      .kp_i         (norm_kp),
      .ki_i         (norm_ki),
      .omega_nom_i  (cfg_i.omega_nom),
      .clear_i      (word_valid && word_side.rise && word_side.first),
      .preset_i     (zps_preset),
      .preset_freq_i(zps_freq),
      .omega_o      (omega)
  );

  // ===========================================================================
  // Lock detector
  // ===========================================================================

  rfl_tim_lock #(
      .ErrWidth(ErrWidth)
  ) u_lock (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .err_valid_i(err_valid),
      .err_i      (err),
      .clear_i    (eq_rise),
      .thresh_i   (cfg_i.lock_thresh),
      .count_i    (cfg_i.lock_count),
      .lock_o     (lock_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================


`ifndef SYNTHESIS
  // The stream from the frontend has no gaps
  property p_continuous;
    @(posedge clk_i) disable iff (!rst_ni) in_valid_q |=> in_valid_q;
  endproperty
  a_continuous :
  assert property (p_continuous);

  property p_side_rg;
    @(posedge clk_i) disable iff (!rst_ni) valid_o && !side_o.rg |-> side_o[6:0] == '0;
  endproperty
  a_side_rg :
  assert property (p_side_rg);

  // The gear returns to the acquisition gains only at a fragment start
  property p_gear_hold;
    @(posedge clk_i) disable iff (!rst_ni)
    gear_track_q && !(gear_word && gear_rise) |=> gear_track_q && $stable(
        gear_kp_q
    ) && $stable(
        gear_ki_q
    );
  endproperty
  a_gear_hold :
  assert property (p_gear_hold);

  // Every step moves the shifts by at most one
  property p_gear_step;
    @(posedge clk_i) disable iff (!rst_ni)
    !(gear_word && gear_rise) && !gear_track_q |=> gear_ki_q <= $past(
        gear_ki_q
    ) + 1'b1 || gear_ki_q == cfg_i.ki_trk;
  endproperty
  a_gear_step :
  assert property (p_gear_step);

  // A zero jump belongs to the fragment already at the phase detector
  property p_zero_not_rise;
    @(posedge clk_i) disable iff (!rst_ni) (zps_zero || zps_short) |-> !(gear_word && gear_rise);
  endproperty
  a_zero_not_rise :
  assert property (p_zero_not_rise);

  // After a zero jump every word takes the tracking shifts until the next rise
  property p_zero_track;
    @(posedge clk_i) disable iff (!rst_ni)
    gear_zero && gear_word |=> gear_kp_q == cfg_i.kp_trk && gear_ki_q == cfg_i.ki_trk;
  endproperty
  a_zero_track :
  assert property (p_zero_track);

  // After a phase-only jump no word takes the acquisition KI
  property p_short_step;
    @(posedge clk_i) disable iff (!rst_ni)
    gear_short && gear_word |=> gear_ki_q != cfg_i.ki_acq || cfg_i.ki_acq == cfg_i.ki_trk;
  endproperty
  a_short_step :
  assert property (p_short_step);

  property p_short_zero;
    @(posedge clk_i) disable iff (!rst_ni) !(gear_zero_q && gear_short_q);
  endproperty
  a_short_zero :
  assert property (p_short_zero);

  // A hang-up move only follows a zero jump
  property p_hang_zero;
    @(posedge clk_i) disable iff (!rst_ni) hang |-> gear_zero_q && !zps_jump_valid && hang_move > 0;
  endproperty
  a_hang_zero :
  assert property (p_hang_zero);

  // The jump and the integrator preset never meet a fragment start
  property p_jump_not_rise;
    @(posedge clk_i) disable iff (!rst_ni) zps_preset |-> !(word_valid && word_side.rise);
  endproperty
  a_jump_not_rise :
  assert property (p_jump_not_rise);
`endif

endmodule
