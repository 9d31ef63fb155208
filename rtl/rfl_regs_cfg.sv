// =============================================================================
// rfl_regs_cfg.sv : CFG registers, decode and field rules
// =============================================================================

module rfl_regs_cfg
  import rfl_pkg::*;
  import rfl_reg_pkg::*;
#(
    parameter rfl_cfg_t Cfg = RflCfgDefault
) (
    input  logic                            pclk_i,
    input  logic                            prst_ni,
    // Setup phase
    input  logic                            setup_i,
    input  logic         [ApbAddrWidth-1:0] addr_i,
    output logic                            hit_o,
    output logic         [ApbDataWidth-1:0] read_o,
    input  logic         [ApbDataWidth-1:0] merged_i,
    output logic                            merged_valid_o,
    // Access phase
    input  logic                            write_i,
    input  logic         [ApbDataWidth-1:0] word_i,
    output rfl_run_cfg_t                    cfg_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Taps = Cfg.fir_taps;
  localparam int unsigned IndexBits = 5;

  typedef logic [ApbDataWidth-1:0] word_t;
  typedef logic [IndexBits-1:0] index_t;

  // verilog_format: off
  typedef logic [4:0] reg_sel_t;

  localparam reg_sel_t SelNone        = 5'd0;
  localparam reg_sel_t SelSectorBits  = 5'd1;
  localparam reg_sel_t SelSyncPattern = 5'd2;
  localparam reg_sel_t SelSyncCtrl    = 5'd3;
  localparam reg_sel_t SelSyncWindow  = 5'd4;
  localparam reg_sel_t SelAcqDft      = 5'd5;
  localparam reg_sel_t SelAcqTrack    = 5'd6;
  localparam reg_sel_t SelAcqLms      = 5'd7;
  localparam reg_sel_t SelAcqTa       = 5'd8;
  localparam reg_sel_t SelAcqGear     = 5'd9;
  localparam reg_sel_t SelOmegaNom    = 5'd10;
  localparam reg_sel_t SelLoopGains   = 5'd11;
  localparam reg_sel_t SelLockCtrl    = 5'd12;
  localparam reg_sel_t SelZpsTrim     = 5'd13;
  localparam reg_sel_t SelAgcTarget   = 5'd14;
  localparam reg_sel_t SelAgcCtrl     = 5'd15;
  localparam reg_sel_t SelDcCtrl      = 5'd16;
  localparam reg_sel_t SelTaCtrl      = 5'd17;
  localparam reg_sel_t SelTaMax       = 5'd18;
  localparam reg_sel_t SelLmsMu       = 5'd19;
  localparam reg_sel_t SelTarget      = 5'd20;
  localparam reg_sel_t SelLlrScale    = 5'd21;
  localparam reg_sel_t SelTimNorm     = 5'd22;
  localparam reg_sel_t SelSnrThresh   = 5'd23;
  localparam reg_sel_t SelSnrGain     = 5'd24;
  localparam reg_sel_t SelTimSlope    = 5'd25;
  localparam reg_sel_t SelFirTap      = 5'd26;
  localparam reg_sel_t SelPdnpPred    = 5'd27;
  localparam reg_sel_t SelPdnpWeight  = 5'd28;
  localparam reg_sel_t SelBranchM     = 5'd29;
  // verilog_format: on

  // ===========================================================================
  // Helper functions
  // ===========================================================================

  function automatic logic lanes_aligned(logic [BitCountWidth-1:0] value);
    return (value & BitCountWidth'(Lanes - 1)) == '0;
  endfunction

  function automatic logic in_array(logic [ApbAddrWidth-1:0] address, logic [ApbAddrWidth-1:0] base,
                                    int unsigned count);
    return address >= base && {1'b0, address} < {1'b0, base} + (ApbAddrWidth + 1)'(4 * count);
  endfunction

  function automatic index_t array_index(logic [ApbAddrWidth-1:0] address,
                                         logic [ApbAddrWidth-1:0] base);
    return index_t'((address - base) >> 2);
  endfunction

  // Register word of a CFG register
  function automatic word_t cfg_word(reg_sel_t sel, index_t index, rfl_run_cfg_t cfg);
    word_t word;
    word = '0;
    case (sel)
      SelSectorBits:  word[SectorBitsValueWidth-1:0] = cfg.sector_bits;
      SelSyncPattern: word[SyncPatternValueWidth-1:0] = cfg.sync_pattern;
      SelSyncCtrl: begin
        word[SyncCtrlSyncLenLsb+:SyncCtrlSyncLenWidth] = cfg.sync_len;
        word[SyncCtrlSyncTolLsb+:SyncCtrlSyncTolWidth] = cfg.sync_tol;
      end
      SelSyncWindow: begin
        word[WindowStartLsb+:WindowWidth] = cfg.sync_win_start;
        word[WindowEndLsb+:WindowWidth]   = cfg.sync_win_end;
      end
      SelAcqDft: begin
        word[WindowStartLsb+:WindowWidth] = cfg.acq_dft_start;
        word[WindowEndLsb+:WindowWidth]   = cfg.acq_dft_end;
      end
      SelAcqTrack:    word[AcqValueWidth-1:0] = cfg.acq_track;
      SelAcqLms:      word[AcqValueWidth-1:0] = cfg.acq_lms;
      SelAcqTa:       word[AcqValueWidth-1:0] = cfg.acq_ta;
      SelAcqGear:     word[AcqValueWidth-1:0] = cfg.acq_gear;
      SelOmegaNom:    word[OmegaNomValueWidth-1:0] = cfg.omega_nom;
      SelLoopGains: begin
        word[LoopGainsKpAcqLsb+:LoopGainsWidth] = cfg.kp_acq;
        word[LoopGainsKiAcqLsb+:LoopGainsWidth] = cfg.ki_acq;
        word[LoopGainsKpTrkLsb+:LoopGainsWidth] = cfg.kp_trk;
        word[LoopGainsKiTrkLsb+:LoopGainsWidth] = cfg.ki_trk;
      end
      SelLockCtrl: begin
        word[LockCtrlThreshLsb+:LockCtrlWidth] = cfg.lock_thresh;
        word[LockCtrlCountLsb+:LockCtrlWidth]  = cfg.lock_count;
      end
      SelZpsTrim:     word[ZpsTrimValueWidth-1:0] = unsigned'(cfg.zps_trim);
      SelAgcTarget:   word[AgcTargetValueWidth-1:0] = cfg.agc_target;
      SelAgcCtrl: begin
        word[AgcCtrlGainInitLsb+:AgcCtrlGainInitWidth] = cfg.agc_gain_init;
        word[AgcCtrlMuPreLsb+:AgcCtrlMuWidth]          = cfg.agc_mu_pre;
        word[AgcCtrlMuDdLsb+:AgcCtrlMuWidth]           = cfg.agc_mu_dd;
      end
      SelDcCtrl: begin
        word[DcCtrlMuPreLsb+:DcCtrlMuWidth] = cfg.dc_mu_pre;
        word[DcCtrlMuDdLsb+:DcCtrlMuWidth]  = cfg.dc_mu_dd;
      end
      SelTaCtrl: begin
        word[TaCtrlThreshLsb+:TaCtrlFieldWidth]  = cfg.ta_thresh;
        word[TaCtrlAssertLsb+:TaCtrlFieldWidth]  = cfg.ta_assert;
        word[TaCtrlReleaseLsb+:TaCtrlFieldWidth] = cfg.ta_release;
        word[TaCtrlEraseLsb]                     = cfg.ta_erase;
      end
      SelTaMax:       word[TaMaxValueWidth-1:0] = cfg.ta_max;
      SelLmsMu:       word[LmsMuValueWidth-1:0] = cfg.lms_mu;
      SelTarget: begin
        word[TargetG0Lsb+:TargetWidth] = unsigned'(cfg.g0);
        word[TargetG1Lsb+:TargetWidth] = unsigned'(cfg.g1);
        word[TargetG2Lsb+:TargetWidth] = unsigned'(cfg.g2);
      end
      SelLlrScale: begin
        word[LlrScaleScaleLsb+:LlrScaleScaleWidth]       = cfg.llr_scale;
        word[LlrScaleRelShiftLsb+:LlrScaleRelShiftWidth] = cfg.rel_shift;
      end
      SelTimNorm: begin
        word[TimNormSnrEnLsb]                      = cfg.snr_norm_en;
        word[TimNormPatEnLsb]                      = cfg.pat_norm_en;
        word[TimNormPdMaskLsb]                     = cfg.pd_mask_en;
        word[TimNormWindowLsb+:TimNormWindowWidth] = cfg.pat_window;
        word[TimNormRefLsb+:TimNormFieldWidth]     = cfg.pat_ref;
        word[TimNormMinLsb+:TimNormFieldWidth]     = unsigned'(cfg.pat_min);
        word[TimNormMaxLsb+:TimNormFieldWidth]     = unsigned'(cfg.pat_max);
      end
      SelSnrThresh:   word = cfg.snr_thresh;
      SelSnrGain:     word = cfg.snr_gain;
      SelTimSlope:    word = cfg.slope[8*index[2:0]+:8];
      SelFirTap:      word[FirTapValueWidth-1:0] = cfg.fir_tap[index[3:0]];
      SelPdnpPred: begin
        word[PdnpPredP1Lsb+:PdnpPredWidth] = unsigned'(cfg.pdnp[index[2:0]].p1);
        word[PdnpPredP2Lsb+:PdnpPredWidth] = unsigned'(cfg.pdnp[index[2:0]].p2);
      end
      SelPdnpWeight: begin
        word[PdnpWeightWshiftLsb+:PdnpWeightWshiftWidth] = cfg.pdnp[index[2:0]].wshift;
        word[PdnpWeightWaddLsb]                          = cfg.pdnp[index[2:0]].wadd;
        word[PdnpWeightBiasLsb+:PdnpWeightBiasWidth]     = cfg.pdnp[index[2:0]].bias;
      end
      SelBranchM:     word[BranchMValueWidth-1:0] = cfg.branch_m[index];
      default:        word = '0;
    endcase
    return word;
  endfunction

  // Configuration after a write of word to a CFG register
  function automatic rfl_run_cfg_t cfg_written(reg_sel_t sel, index_t index, rfl_run_cfg_t cfg,
                                               word_t word);
    rfl_run_cfg_t next;
    next = cfg;
    case (sel)
      SelSectorBits:  next.sector_bits = word[SectorBitsValueWidth-1:0];
      SelSyncPattern: next.sync_pattern = word[SyncPatternValueWidth-1:0];
      SelSyncCtrl: begin
        next.sync_len = word[SyncCtrlSyncLenLsb+:SyncCtrlSyncLenWidth];
        next.sync_tol = word[SyncCtrlSyncTolLsb+:SyncCtrlSyncTolWidth];
      end
      SelSyncWindow: begin
        next.sync_win_start = word[WindowStartLsb+:WindowWidth];
        next.sync_win_end   = word[WindowEndLsb+:WindowWidth];
      end
      SelAcqDft: begin
        next.acq_dft_start = word[WindowStartLsb+:WindowWidth];
        next.acq_dft_end   = word[WindowEndLsb+:WindowWidth];
      end
      SelAcqTrack:    next.acq_track = word[AcqValueWidth-1:0];
      SelAcqLms:      next.acq_lms = word[AcqValueWidth-1:0];
      SelAcqTa:       next.acq_ta = word[AcqValueWidth-1:0];
      SelAcqGear:     next.acq_gear = word[AcqValueWidth-1:0];
      SelOmegaNom:    next.omega_nom = word[OmegaNomValueWidth-1:0];
      SelLoopGains: begin
        next.kp_acq = word[LoopGainsKpAcqLsb+:LoopGainsWidth];
        next.ki_acq = word[LoopGainsKiAcqLsb+:LoopGainsWidth];
        next.kp_trk = word[LoopGainsKpTrkLsb+:LoopGainsWidth];
        next.ki_trk = word[LoopGainsKiTrkLsb+:LoopGainsWidth];
      end
      SelLockCtrl: begin
        next.lock_thresh = word[LockCtrlThreshLsb+:LockCtrlWidth];
        next.lock_count  = word[LockCtrlCountLsb+:LockCtrlWidth];
      end
      SelZpsTrim:     next.zps_trim = signed'(word[ZpsTrimValueWidth-1:0]);
      SelAgcTarget:   next.agc_target = word[AgcTargetValueWidth-1:0];
      SelAgcCtrl: begin
        next.agc_gain_init = word[AgcCtrlGainInitLsb+:AgcCtrlGainInitWidth];
        next.agc_mu_pre    = word[AgcCtrlMuPreLsb+:AgcCtrlMuWidth];
        next.agc_mu_dd     = word[AgcCtrlMuDdLsb+:AgcCtrlMuWidth];
      end
      SelDcCtrl: begin
        next.dc_mu_pre = word[DcCtrlMuPreLsb+:DcCtrlMuWidth];
        next.dc_mu_dd  = word[DcCtrlMuDdLsb+:DcCtrlMuWidth];
      end
      SelTaCtrl: begin
        next.ta_thresh  = word[TaCtrlThreshLsb+:TaCtrlFieldWidth];
        next.ta_assert  = word[TaCtrlAssertLsb+:TaCtrlFieldWidth];
        next.ta_release = word[TaCtrlReleaseLsb+:TaCtrlFieldWidth];
        next.ta_erase   = word[TaCtrlEraseLsb];
      end
      SelTaMax:       next.ta_max = word[TaMaxValueWidth-1:0];
      SelLmsMu:       next.lms_mu = word[LmsMuValueWidth-1:0];
      SelTarget: begin
        next.g0 = signed'(word[TargetG0Lsb+:TargetWidth]);
        next.g1 = signed'(word[TargetG1Lsb+:TargetWidth]);
        next.g2 = signed'(word[TargetG2Lsb+:TargetWidth]);
      end
      SelLlrScale: begin
        next.llr_scale = word[LlrScaleScaleLsb+:LlrScaleScaleWidth];
        next.rel_shift = word[LlrScaleRelShiftLsb+:LlrScaleRelShiftWidth];
      end
      SelTimNorm: begin
        next.snr_norm_en = word[TimNormSnrEnLsb];
        next.pat_norm_en = word[TimNormPatEnLsb];
        next.pd_mask_en  = word[TimNormPdMaskLsb];
        next.pat_window  = word[TimNormWindowLsb+:TimNormWindowWidth];
        next.pat_ref     = word[TimNormRefLsb+:TimNormFieldWidth];
        next.pat_min     = signed'(word[TimNormMinLsb+:TimNormFieldWidth]);
        next.pat_max     = signed'(word[TimNormMaxLsb+:TimNormFieldWidth]);
      end
      SelSnrThresh:   next.snr_thresh = word;
      SelSnrGain:     next.snr_gain = word;
      SelTimSlope:    next.slope[8*index[2:0]+:8] = word;
      SelFirTap:      next.fir_tap[index[3:0]] = word[FirTapValueWidth-1:0];
      SelPdnpPred: begin
        next.pdnp[index[2:0]].p1 = signed'(word[PdnpPredP1Lsb+:PdnpPredWidth]);
        next.pdnp[index[2:0]].p2 = signed'(word[PdnpPredP2Lsb+:PdnpPredWidth]);
      end
      SelPdnpWeight: begin
        next.pdnp[index[2:0]].wshift = word[PdnpWeightWshiftLsb+:PdnpWeightWshiftWidth];
        next.pdnp[index[2:0]].wadd   = word[PdnpWeightWaddLsb];
        next.pdnp[index[2:0]].bias   = word[PdnpWeightBiasLsb+:PdnpWeightBiasWidth];
      end
      SelBranchM:     next.branch_m[index] = word[BranchMValueWidth-1:0];
      default:        next = cfg;
    endcase
    return next;
  endfunction

  // Field rules of the CFG registers, checked on the merged word
  function automatic logic cfg_word_valid(reg_sel_t sel, word_t word);
    logic [       BitCountWidth-1:0] low;
    logic [       BitCountWidth-1:0] high;
    logic [SyncCtrlSyncLenWidth-1:0] sync_len;
    logic [SyncCtrlSyncTolWidth-1:0] sync_tol;
    logic                            valid;
    low      = word[WindowStartLsb+:WindowWidth];
    high     = word[WindowEndLsb+:WindowWidth];
    sync_len = word[SyncCtrlSyncLenLsb+:SyncCtrlSyncLenWidth];
    sync_tol = word[SyncCtrlSyncTolLsb+:SyncCtrlSyncTolWidth];
    case (sel)
      SelSectorBits: begin
        valid = low >= BitCountWidth'(SectorBitsMin) && low <= BitCountWidth'(SectorBitsMax) &&
                lanes_aligned(low);
      end
      SelSyncCtrl: begin
        valid = sync_len >= SyncCtrlSyncLenWidth'(SyncLenMin) &&
                sync_len <= SyncCtrlSyncLenWidth'(SyncLenMax) &&
                sync_tol <= SyncCtrlSyncTolWidth'(SyncTolMax);
      end
      SelSyncWindow: valid = low < high;
      SelAcqDft: valid = low < high && lanes_aligned(low) && lanes_aligned(high);
      SelAcqTrack, SelAcqLms, SelAcqTa, SelAcqGear: valid = lanes_aligned(low);
      default: valid = 1'b1;
    endcase
    return valid;
  endfunction

  // ===========================================================================
  // Address decode
  // ===========================================================================

  reg_sel_t setup_sel;
  index_t   setup_index;

  always_comb begin
    setup_sel   = SelNone;
    setup_index = '0;
    if (addr_i[1:0] == 2'b00) begin
      case (addr_i)
        RegSectorBits:   setup_sel = SelSectorBits;
        RegSyncPattern:  setup_sel = SelSyncPattern;
        RegSyncCtrl:     setup_sel = SelSyncCtrl;
        RegSyncWindow:   setup_sel = SelSyncWindow;
        RegAcqDft:       setup_sel = SelAcqDft;
        RegAcqTrack:     setup_sel = SelAcqTrack;
        RegAcqLms:       setup_sel = SelAcqLms;
        RegAcqTa:        setup_sel = SelAcqTa;
        RegAcqGear:      setup_sel = SelAcqGear;
        RegOmegaNom:     setup_sel = SelOmegaNom;
        RegLoopGains:    setup_sel = SelLoopGains;
        RegLockCtrl:     setup_sel = SelLockCtrl;
        RegZpsTrim:      setup_sel = SelZpsTrim;
        RegAgcTarget:    setup_sel = SelAgcTarget;
        RegAgcCtrl:      setup_sel = SelAgcCtrl;
        RegDcCtrl:       setup_sel = SelDcCtrl;
        RegTaCtrl:       setup_sel = SelTaCtrl;
        RegTaMax:        setup_sel = SelTaMax;
        RegLmsMu:        setup_sel = SelLmsMu;
        RegTarget:       setup_sel = SelTarget;
        RegLlrScale:     setup_sel = SelLlrScale;
        RegTimNorm:      setup_sel = SelTimNorm;
        RegTimSnrThresh: setup_sel = SelSnrThresh;
        RegTimSnrGain:   setup_sel = SelSnrGain;
        default: begin
          if (in_array(addr_i, RegFirTap0, Taps)) begin
            setup_sel   = SelFirTap;
            setup_index = array_index(addr_i, RegFirTap0);
          end else if (in_array(addr_i, RegPdnpPred0, PdnpPredCount)) begin
            setup_sel   = SelPdnpPred;
            setup_index = array_index(addr_i, RegPdnpPred0);
          end else if (in_array(addr_i, RegPdnpWeight0, PdnpPredCount)) begin
            setup_sel   = SelPdnpWeight;
            setup_index = array_index(addr_i, RegPdnpWeight0);
          end else if (in_array(addr_i, RegTimSlope0, SlopeRegCount)) begin
            setup_sel   = SelTimSlope;
            setup_index = array_index(addr_i, RegTimSlope0);
          end else if (in_array(addr_i, RegBranchM0, BranchCount)) begin
            setup_sel   = SelBranchM;
            setup_index = array_index(addr_i, RegBranchM0);
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Read value and field rules in the setup phase
  // ===========================================================================

  rfl_run_cfg_t cfg_q;

  assign hit_o          = setup_sel != SelNone;
  assign read_o         = cfg_word(setup_sel, setup_index, cfg_q);
  assign merged_valid_o = cfg_word_valid(setup_sel, merged_i);

  // ===========================================================================
  // Registers
  // ===========================================================================

  reg_sel_t acc_sel_q;
  index_t   acc_index_q;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      acc_sel_q   <= SelNone;
      acc_index_q <= '0;
    end else if (setup_i) begin
      acc_sel_q   <= setup_sel;
      acc_index_q <= setup_index;
    end
  end

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      cfg_q <= run_cfg_reset(Taps);
    end else if (write_i) begin
      cfg_q <= cfg_written(acc_sel_q, acc_index_q, cfg_q, word_i);
    end
  end

  assign cfg_o = cfg_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Reset values of the register words against the package table
  localparam rfl_run_cfg_t CfgReset = run_cfg_reset(Taps);

  if (cfg_word(
          SelSectorBits, '0, CfgReset
      ) != SectorBitsReset || cfg_word(
          SelSyncPattern, '0, CfgReset
      ) != SyncPatternReset || cfg_word(
          SelSyncCtrl, '0, CfgReset
      ) != SyncCtrlReset || cfg_word(
          SelSyncWindow, '0, CfgReset
      ) != SyncWindowReset || cfg_word(
          SelAcqDft, '0, CfgReset
      ) != AcqDftReset || cfg_word(
          SelAcqTrack, '0, CfgReset
      ) != AcqTrackReset || cfg_word(
          SelAcqLms, '0, CfgReset
      ) != AcqLmsReset || cfg_word(
          SelAcqTa, '0, CfgReset
      ) != AcqTaReset || cfg_word(
          SelAcqGear, '0, CfgReset
      ) != AcqGearReset || cfg_word(
          SelOmegaNom, '0, CfgReset
      ) != OmegaNomReset || cfg_word(
          SelLoopGains, '0, CfgReset
      ) != LoopGainsReset || cfg_word(
          SelLockCtrl, '0, CfgReset
      ) != LockCtrlReset || cfg_word(
          SelZpsTrim, '0, CfgReset
      ) != ZpsTrimReset || cfg_word(
          SelAgcTarget, '0, CfgReset
      ) != AgcTargetReset || cfg_word(
          SelAgcCtrl, '0, CfgReset
      ) != AgcCtrlReset || cfg_word(
          SelDcCtrl, '0, CfgReset
      ) != DcCtrlReset || cfg_word(
          SelTaCtrl, '0, CfgReset
      ) != TaCtrlReset || cfg_word(
          SelTaMax, '0, CfgReset
      ) != TaMaxReset || cfg_word(
          SelLmsMu, '0, CfgReset
      ) != LmsMuReset || cfg_word(
          SelTarget, '0, CfgReset
      ) != TargetReset || cfg_word(
          SelLlrScale, '0, CfgReset
      ) != LlrScaleReset || cfg_word(
          SelTimNorm, '0, CfgReset
      ) != TimNormReset || cfg_word(
          SelSnrThresh, '0, CfgReset
      ) != TimSnrThreshReset || cfg_word(
          SelSnrGain, '0, CfgReset
      ) != TimSnrGainReset || cfg_word(
          SelTimSlope, '0, CfgReset
      ) != TimSlopeReset[0] || cfg_word(
          SelTimSlope, index_t'(SlopeRegCount - 1), CfgReset
      ) != TimSlopeReset[SlopeRegCount-1] || cfg_word(
          SelFirTap, index_t'(Taps / 2 - 1), CfgReset
      ) != FirTapCursorReset || cfg_word(
          SelPdnpPred, '0, CfgReset
      ) != PdnpPredReset || cfg_word(
          SelPdnpWeight, '0, CfgReset
      ) != PdnpWeightReset) begin : gen_reset_check
    $error("register reset values differ from the package table");
  end

  // The reset disables the property, which is not a second reset path
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge pclk_i) disable iff (!prst_ni) write_i |-> acc_sel_q != SelNone)
  else $error("CFG write without a CFG register selected");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
