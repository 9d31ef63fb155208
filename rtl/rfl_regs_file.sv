// =============================================================================
// rfl_regs_file.sv : APB slave and register file
// =============================================================================

module rfl_regs_file
  import rfl_pkg::*;
  import rfl_reg_pkg::*;
#(
    parameter rfl_cfg_t Cfg       = RflCfgDefault,
    parameter type      apb_req_t = rfl_apb_req_t,
    parameter type      apb_rsp_t = rfl_apb_rsp_t
) (
    input  logic                               pclk_i,
    input  logic                               prst_ni,
    // PPROT is ignored
    // verilator lint_off UNUSEDSIGNAL
    input  apb_req_t                           apb_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t                           apb_rsp_o,
    output logic                               irq_o,
    // Descriptor FIFO, write side
    output logic                               desc_push_o,
    output rfl_desc_t                          desc_o,
    input  logic                               desc_full_i,
    input  logic                               desc_rst_i,
    input  logic          [DescLevelWidth-1:0] desc_level_i,
    // Controls
    output logic                               enable_o,
    output logic                               abort_toggle_o,
    output logic                               fir_reload_toggle_o,
    output logic                               cnt_clear_toggle_o,
    output rfl_run_cfg_t                       cfg_o,
    // Status
    input  logic                               chan_reset_i,
    input  rfl_snapshot_t                      snapshot_i,
    input  logic                               snapshot_update_i
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Taps = Cfg.fir_taps;
  localparam int unsigned Depth = Cfg.sova_depth;
  localparam int unsigned IndexBits = 5;
  localparam int unsigned StrbBits = ApbDataWidth / 8;

  typedef logic [ApbDataWidth-1:0] word_t;
  typedef logic [IndexBits-1:0] index_t;

  // verilog_format: off
  typedef logic [5:0] reg_sel_t;

  localparam reg_sel_t SelNone        = 6'd0;
  localparam reg_sel_t SelId          = 6'd1;
  localparam reg_sel_t SelBuild       = 6'd2;
  localparam reg_sel_t SelCtrl        = 6'd3;
  localparam reg_sel_t SelStatus      = 6'd4;
  localparam reg_sel_t SelIrqStatus   = 6'd5;
  localparam reg_sel_t SelIrqEnable   = 6'd6;
  localparam reg_sel_t SelDescPush    = 6'd7;
  localparam reg_sel_t SelDescLevel   = 6'd8;
  localparam reg_sel_t SelCounter     = 6'd9;
  localparam reg_sel_t SelSectorBits  = 6'd10;
  localparam reg_sel_t SelSyncPattern = 6'd11;
  localparam reg_sel_t SelSyncCtrl    = 6'd12;
  localparam reg_sel_t SelSyncWindow  = 6'd13;
  localparam reg_sel_t SelAcqDft      = 6'd14;
  localparam reg_sel_t SelAcqTrack    = 6'd15;
  localparam reg_sel_t SelAcqLms      = 6'd16;
  localparam reg_sel_t SelAcqTa       = 6'd17;
  localparam reg_sel_t SelOmegaNom    = 6'd18;
  localparam reg_sel_t SelLoopGains   = 6'd19;
  localparam reg_sel_t SelLockCtrl    = 6'd20;
  localparam reg_sel_t SelZpsTrim     = 6'd21;
  localparam reg_sel_t SelAgcTarget   = 6'd22;
  localparam reg_sel_t SelAgcCtrl     = 6'd23;
  localparam reg_sel_t SelDcCtrl      = 6'd24;
  localparam reg_sel_t SelTaCtrl      = 6'd25;
  localparam reg_sel_t SelTaMax       = 6'd26;
  localparam reg_sel_t SelLmsMu       = 6'd27;
  localparam reg_sel_t SelTarget      = 6'd28;
  localparam reg_sel_t SelLlrScale    = 6'd29;
  localparam reg_sel_t SelFirTap      = 6'd30;
  localparam reg_sel_t SelFirAdapt    = 6'd31;
  localparam reg_sel_t SelPdnpPred    = 6'd32;
  localparam reg_sel_t SelPdnpWeight  = 6'd33;
  localparam reg_sel_t SelBranchM     = 6'd34;
  localparam reg_sel_t SelAcqGear     = 6'd35;
  localparam reg_sel_t SelTimNorm     = 6'd36;
  localparam reg_sel_t SelSnrThresh   = 6'd37;
  localparam reg_sel_t SelSnrGain     = 6'd38;
  localparam reg_sel_t SelTimSlope    = 6'd39;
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

  function automatic logic is_cfg(reg_sel_t sel);
    return sel inside {[SelSectorBits : SelFirTap], SelPdnpPred, SelPdnpWeight, SelBranchM,
                       [SelAcqGear : SelTimSlope]};
  endfunction

  function automatic logic is_read_only(reg_sel_t sel);
    return sel inside {SelId, SelBuild, SelStatus, SelDescLevel, SelCounter, SelFirAdapt};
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

  function automatic logic desc_word_valid(logic [DescFragBitsWidth-1:0] frag_bits, logic first,
                                           logic restart, logic [StrbBits-1:0] strb);
    return strb == '1 && frag_bits != '0 && (frag_bits & DescFragBitsWidth'(Lanes - 1)) == '0 &&
           (first || !restart);
  endfunction

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic     [ApbAddrWidth-1:0] addr;
  reg_sel_t                    setup_sel;
  index_t                      setup_index;

  assign addr = apb_req_i.paddr;

  always_comb begin
    setup_sel   = SelNone;
    setup_index = '0;
    if (addr[1:0] == 2'b00) begin
      case (addr)
        RegId:           setup_sel = SelId;
        RegBuild:        setup_sel = SelBuild;
        RegCtrl:         setup_sel = SelCtrl;
        RegStatus:       setup_sel = SelStatus;
        RegIrqStatus:    setup_sel = SelIrqStatus;
        RegIrqEnable:    setup_sel = SelIrqEnable;
        RegDescPush:     setup_sel = SelDescPush;
        RegDescLevel:    setup_sel = SelDescLevel;
        RegCntSectors, RegCntOverflow, RegCntTrunc, RegCntSyncTimeout, RegCntTa,
        RegCntDiscard: begin
          setup_sel   = SelCounter;
          setup_index = array_index(addr, RegCntSectors);
        end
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
          if (in_array(addr, RegFirTap0, Taps)) begin
            setup_sel   = SelFirTap;
            setup_index = array_index(addr, RegFirTap0);
          end else if (in_array(addr, RegFirAdapt0, Taps)) begin
            setup_sel   = SelFirAdapt;
            setup_index = array_index(addr, RegFirAdapt0);
          end else if (in_array(addr, RegPdnpPred0, PdnpPredCount)) begin
            setup_sel   = SelPdnpPred;
            setup_index = array_index(addr, RegPdnpPred0);
          end else if (in_array(addr, RegPdnpWeight0, PdnpPredCount)) begin
            setup_sel   = SelPdnpWeight;
            setup_index = array_index(addr, RegPdnpWeight0);
          end else if (in_array(addr, RegTimSlope0, SlopeRegCount)) begin
            setup_sel   = SelTimSlope;
            setup_index = array_index(addr, RegTimSlope0);
          end else if (in_array(addr, RegBranchM0, BranchCount)) begin
            setup_sel   = SelBranchM;
            setup_index = array_index(addr, RegBranchM0);
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Read value, merge and checks in the setup phase
  // ===========================================================================

  rfl_run_cfg_t                cfg_q;
  logic                        enable_q;
  logic         [IrqWidth-1:0] irq_status_q;
  logic         [IrqWidth-1:0] irq_enable_q;
  logic                        cfg_locked;
  word_t                       status_word;
  word_t                       setup_read;
  word_t                       strb_mask;
  word_t                       setup_merged;
  logic                        setup_refused;
  logic                        setup;
  logic                        access;

  assign setup  = apb_req_i.psel & ~apb_req_i.penable;
  assign access = apb_req_i.psel & apb_req_i.penable;

  always_comb begin
    status_word                                         = '0;
    status_word[StatusBusyLsb]                          = snapshot_i.busy;
    status_word[StatusLockLsb]                          = snapshot_i.lock;
    status_word[StatusChanResetLsb]                     = chan_reset_i;
    status_word[StatusCfgLockedLsb]                     = cfg_locked;
    status_word[StatusSyncErrsLsb+:StatusSyncErrsWidth] = snapshot_i.sync_errs;
  end

  always_comb begin
    setup_read = '0;
    case (setup_sel)
      SelId: setup_read = IdValue;
      SelBuild:
      setup_read =
          build_value(BuildLanesWidth'(Lanes), BuildTapsWidth'(Taps), BuildDepthWidth'(Depth));
      SelCtrl: setup_read[CtrlEnableLsb] = enable_q;
      SelStatus: setup_read = status_word;
      SelIrqStatus: setup_read[IrqWidth-1:0] = irq_status_q;
      SelIrqEnable: setup_read[IrqWidth-1:0] = irq_enable_q;
      SelDescLevel: setup_read[DescLevelWidth-1:0] = desc_level_i;
      SelCounter: setup_read = snapshot_i.counters[setup_index[2:0]];
      SelFirAdapt: setup_read[FirTapValueWidth-1:0] = snapshot_i.taps[setup_index[3:0]];
      default: setup_read = cfg_word(setup_sel, setup_index, cfg_q);
    endcase
  end

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < StrbBits; byte_index++) begin
      strb_mask[8*byte_index+:8] = {8{apb_req_i.pstrb[byte_index]}};
    end
  end

  // W1C and W1P bits merge against zero, so the stored word is the set bits
  always_comb begin
    if (setup_sel == SelIrqStatus) begin
      setup_merged = apb_req_i.pwdata & strb_mask;
    end else begin
      setup_merged = (setup_read & ~strb_mask) | (apb_req_i.pwdata & strb_mask);
    end
  end

  always_comb begin
    setup_refused = 1'b0;
    if (setup_sel == SelNone) begin
      setup_refused = 1'b1;
    end else if (apb_req_i.pwrite) begin
      if (is_read_only(setup_sel)) begin
        setup_refused = 1'b1;
      end else if (is_cfg(setup_sel)) begin
        setup_refused = !cfg_word_valid(setup_sel, setup_merged);
      end else if (setup_sel == SelDescPush) begin
        setup_refused = !desc_word_valid(
          apb_req_i.pwdata[DescFragBitsLsb+:DescFragBitsWidth],
          apb_req_i.pwdata[DescFirstLsb],
          apb_req_i.pwdata[DescRestartLsb],
          apb_req_i.pstrb
        );
      end
    end
  end

  // ===========================================================================
  // Access phase
  // ===========================================================================

  reg_sel_t acc_sel_q;
  index_t   acc_index_q;
  logic     acc_write_q;
  word_t    acc_word_q;
  logic     acc_refused_q;
  logic     acc_setup_q;
  word_t    rdata_q;
  logic     refused;
  logic     commit;

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      acc_sel_q     <= SelNone;
      acc_index_q   <= '0;
      acc_write_q   <= 1'b0;
      acc_refused_q <= 1'b0;
    end else if (setup) begin
      acc_sel_q     <= setup_sel;
      acc_index_q   <= setup_index;
      acc_write_q   <= apb_req_i.pwrite;
      acc_refused_q <= setup_refused;
    end
  end

  always_ff @(posedge pclk_i) begin
    if (setup) begin
      acc_word_q <= apb_req_i.pwrite ? setup_merged : '0;
      rdata_q    <= apb_req_i.pwrite ? '0 : setup_read;
    end
  end

  // A setup phase seen while the block was still in reset leaves no record, so
  // its access phase is refused instead of completing without effect
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      acc_setup_q <= 1'b0;
    end else begin
      acc_setup_q <= setup;
    end
  end

  // Lock and FIFO state may move between the phases, so they are checked here
  always_comb begin
    refused = acc_refused_q || !acc_setup_q;
    if (acc_write_q && is_cfg(acc_sel_q) && cfg_locked) begin
      refused = 1'b1;
    end
    if (acc_write_q && acc_sel_q == SelDescPush && (desc_full_i || desc_rst_i)) begin
      refused = 1'b1;
    end
  end

  assign commit = access & acc_write_q & ~refused;

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.prdata  = rdata_q;
    apb_rsp_o.pready  = 1'b1;
    apb_rsp_o.pslverr = access & refused;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                           abort_toggle_q;
  logic                           fir_reload_toggle_q;
  logic                           cnt_clear_toggle_q;
  logic      [ReadCountWidth-1:0] reads_pushed_q;
  logic      [      IrqWidth-1:0] irq_status_d;
  logic      [      IrqWidth-1:0] irq_events;
  logic                           irq_q;
  rfl_desc_t                      commit_desc;

  always_comb begin
    commit_desc           = '0;
    commit_desc.frag_bits = acc_word_q[DescFragBitsLsb+:DescFragBitsWidth];
    commit_desc.first     = acc_word_q[DescFirstLsb];
    commit_desc.last      = acc_word_q[DescLastLsb];
    commit_desc.restart   = acc_word_q[DescRestartLsb];
  end

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      cfg_q <= run_cfg_reset(Taps);
    end else if (commit && is_cfg(acc_sel_q)) begin
      cfg_q <= cfg_written(acc_sel_q, acc_index_q, cfg_q, acc_word_q);
    end
  end

  // Control
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      enable_q            <= 1'b0;
      abort_toggle_q      <= 1'b0;
      fir_reload_toggle_q <= 1'b0;
      cnt_clear_toggle_q  <= 1'b0;
      irq_enable_q        <= '0;
    end else if (commit) begin
      if (acc_sel_q == SelCtrl) begin
        enable_q            <= acc_word_q[CtrlEnableLsb];
        abort_toggle_q      <= abort_toggle_q ^ acc_word_q[CtrlAbortLsb];
        fir_reload_toggle_q <= fir_reload_toggle_q ^ acc_word_q[CtrlFirReloadLsb];
        cnt_clear_toggle_q  <= cnt_clear_toggle_q ^ acc_word_q[CtrlCntClearLsb];
      end
      if (acc_sel_q == SelIrqEnable) begin
        irq_enable_q <= acc_word_q[IrqWidth-1:0];
      end
    end
  end

  // Interrupts, a new event wins over a clear in the same cycle
  always_comb begin
    irq_events                 = '0;
    irq_events[IrqReadDone]    = snapshot_i.events.read_done;
    irq_events[IrqNoDesc]      = snapshot_i.events.no_desc;
    irq_events[IrqDiscard]     = snapshot_i.events.discard;
    irq_events[IrqSyncTimeout] = snapshot_i.events.sync_timeout;
    irq_events[IrqRgDrop]      = snapshot_i.events.rg_drop;
    irq_events[IrqTa]          = snapshot_i.events.ta;
    irq_events[IrqOverflow]    = snapshot_i.events.overflow;
    irq_events[IrqRateErr]     = snapshot_i.events.rate_err;
    irq_events[IrqAbort]       = snapshot_i.events.cmd_abort;
  end

  always_comb begin
    irq_status_d = irq_status_q;
    if (commit && acc_sel_q == SelIrqStatus) begin
      irq_status_d = irq_status_d & ~acc_word_q[IrqWidth-1:0];
    end
    if (snapshot_update_i) begin
      irq_status_d = irq_status_d | irq_events;
    end
  end

  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  // Configuration lock
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      reads_pushed_q <= '0;
    end else if (desc_rst_i) begin
      reads_pushed_q <= '0;
    end else if (commit && acc_sel_q == SelDescPush && commit_desc.first) begin
      reads_pushed_q <= reads_pushed_q + ReadCountWidth'(1'b1);
    end
  end

  assign cfg_locked          = reads_pushed_q != snapshot_i.reads_finished;

  assign desc_push_o         = commit & (acc_sel_q == SelDescPush);
  assign desc_o              = commit_desc;
  assign enable_o            = enable_q;
  assign abort_toggle_o      = abort_toggle_q;
  assign fir_reload_toggle_o = fir_reload_toggle_q;
  assign cnt_clear_toggle_o  = cnt_clear_toggle_q;
  assign cfg_o               = cfg_q;
  assign irq_o               = irq_q;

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

  if ((Lanes & (Lanes - 1)) != 0 || Taps > MaxTaps) begin : gen_build_check
    $error("lanes must be a power of two and taps at most MaxTaps");
  end

  // The reset disables the properties, which is not a second reset path
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge pclk_i) disable iff (!prst_ni) access |-> $past(setup))
  else $error("APB access phase without a setup phase");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) setup |=> access)
  else $error("APB setup phase not followed by its access phase");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) access |-> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ))
  else $error("APB request changed between setup and access");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) !access |-> !apb_rsp_o.pslverr)
  else $error("PSLVERR outside an access phase");

  assert property (@(posedge pclk_i) disable iff (!prst_ni)
                   desc_push_o |-> !desc_full_i && !desc_rst_i)
  else $error("descriptor pushed into a full or resetting FIFO");

  assert property (@(posedge pclk_i) disable iff (!prst_ni) commit && is_cfg(
      acc_sel_q
  ) |-> !cfg_locked)
  else $error("configuration written while locked");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
