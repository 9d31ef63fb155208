// =============================================================================
// rfl_reg_pkg.sv : register offsets, fields and reset values
// =============================================================================

package rfl_reg_pkg;

  import rfl_pkg::*;

  // verilog_format: off
  // ===========================================================================
  // Offsets
  // ===========================================================================

  localparam logic [ApbAddrWidth-1:0] RegId             = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegBuild          = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegCtrl           = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegStatus         = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus      = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable      = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegDescPush       = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegDescLevel      = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegCntSectors     = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegCntOverflow    = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegCntTrunc       = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegCntSyncTimeout = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegCntTa          = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegCntDiscard     = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegSectorBits     = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegSyncPattern    = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegSyncCtrl       = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegSyncWindow     = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] RegAcqDft         = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegAcqTrack       = 12'h064;
  localparam logic [ApbAddrWidth-1:0] RegAcqLms         = 12'h068;
  localparam logic [ApbAddrWidth-1:0] RegAcqTa          = 12'h06C;
  localparam logic [ApbAddrWidth-1:0] RegAcqGear        = 12'h070;
  localparam logic [ApbAddrWidth-1:0] RegOmegaNom       = 12'h080;
  localparam logic [ApbAddrWidth-1:0] RegLoopGains      = 12'h084;
  localparam logic [ApbAddrWidth-1:0] RegLockCtrl       = 12'h088;
  localparam logic [ApbAddrWidth-1:0] RegZpsTrim        = 12'h08C;
  localparam logic [ApbAddrWidth-1:0] RegTimNorm        = 12'h090;
  localparam logic [ApbAddrWidth-1:0] RegTimSnrThresh   = 12'h094;
  localparam logic [ApbAddrWidth-1:0] RegTimSnrGain     = 12'h098;
  localparam logic [ApbAddrWidth-1:0] RegAgcTarget      = 12'h0A0;
  localparam logic [ApbAddrWidth-1:0] RegAgcCtrl        = 12'h0A4;
  localparam logic [ApbAddrWidth-1:0] RegDcCtrl         = 12'h0A8;
  localparam logic [ApbAddrWidth-1:0] RegTaCtrl         = 12'h0AC;
  localparam logic [ApbAddrWidth-1:0] RegTaMax          = 12'h0B0;
  localparam logic [ApbAddrWidth-1:0] RegLmsMu          = 12'h0C0;
  localparam logic [ApbAddrWidth-1:0] RegTarget         = 12'h0C4;
  localparam logic [ApbAddrWidth-1:0] RegLlrScale       = 12'h0C8;
  localparam logic [ApbAddrWidth-1:0] RegTimSlope0      = 12'h0E0;
  localparam logic [ApbAddrWidth-1:0] RegFirTap0        = 12'h100;
  localparam logic [ApbAddrWidth-1:0] RegFirAdapt0      = 12'h140;
  localparam logic [ApbAddrWidth-1:0] RegPdnpPred0      = 12'h200;
  localparam logic [ApbAddrWidth-1:0] RegPdnpWeight0    = 12'h220;
  localparam logic [ApbAddrWidth-1:0] RegBranchM0       = 12'h280;

  localparam logic [ApbDataWidth-1:0] IdValue = 32'h5246_4C01;

  // ===========================================================================
  // Register arrays and counters
  // ===========================================================================

  localparam int unsigned PdnpPredCount  = PdnpClasses;
  localparam int unsigned BranchCount    = Branches;
  localparam int unsigned SlopeRegCount  = SlopeEntries / 8;
  localparam int unsigned CounterCount   = 6;
  localparam int unsigned DescLevelWidth = 4;

  localparam int unsigned CntSectors     = 0;
  localparam int unsigned CntOverflow    = 1;
  localparam int unsigned CntTrunc       = 2;
  localparam int unsigned CntSyncTimeout = 3;
  localparam int unsigned CntTa          = 4;
  localparam int unsigned CntDiscard     = 5;

  // ===========================================================================
  // Fields (least significant bit and width)
  // ===========================================================================

  localparam int unsigned BuildLanesLsb   = 0;
  localparam int unsigned BuildLanesWidth = 8;
  localparam int unsigned BuildTapsLsb    = 8;
  localparam int unsigned BuildTapsWidth  = 8;
  localparam int unsigned BuildDepthLsb   = 16;
  localparam int unsigned BuildDepthWidth = 8;

  localparam int unsigned CtrlEnableLsb    = 0;
  localparam int unsigned CtrlAbortLsb     = 1;
  localparam int unsigned CtrlFirReloadLsb = 2;
  localparam int unsigned CtrlCntClearLsb  = 3;

  localparam int unsigned StatusBusyLsb       = 0;
  localparam int unsigned StatusLockLsb       = 1;
  localparam int unsigned StatusChanResetLsb  = 2;
  localparam int unsigned StatusCfgLockedLsb  = 3;
  localparam int unsigned StatusSyncErrsLsb   = 4;
  localparam int unsigned StatusSyncErrsWidth = SyncErrWidth;

  localparam int unsigned IrqReadDone    = 0;
  localparam int unsigned IrqNoDesc      = 1;
  localparam int unsigned IrqDiscard     = 2;
  localparam int unsigned IrqSyncTimeout = 3;
  localparam int unsigned IrqRgDrop      = 4;
  localparam int unsigned IrqTa          = 5;
  localparam int unsigned IrqOverflow    = 6;
  localparam int unsigned IrqRateErr     = 7;
  localparam int unsigned IrqAbort       = 8;
  localparam int unsigned IrqWidth       = EventCount;

  localparam int unsigned DescFragBitsLsb   = 0;
  localparam int unsigned DescFragBitsWidth = FragBitsWidth;
  localparam int unsigned DescFirstLsb      = 24;
  localparam int unsigned DescLastLsb       = 25;
  localparam int unsigned DescRestartLsb    = 26;

  localparam int unsigned SyncCtrlSyncLenLsb   = 0;
  localparam int unsigned SyncCtrlSyncLenWidth = 6;
  localparam int unsigned SyncCtrlSyncTolLsb   = 8;
  localparam int unsigned SyncCtrlSyncTolWidth = 2;

  localparam int unsigned WindowStartLsb = 0;
  localparam int unsigned WindowEndLsb   = 16;
  localparam int unsigned WindowWidth    = BitCountWidth;

  localparam int unsigned LoopGainsKpAcqLsb = 0;
  localparam int unsigned LoopGainsKiAcqLsb = 4;
  localparam int unsigned LoopGainsKpTrkLsb = 8;
  localparam int unsigned LoopGainsKiTrkLsb = 12;
  localparam int unsigned LoopGainsWidth    = 4;

  localparam int unsigned LockCtrlThreshLsb = 0;
  localparam int unsigned LockCtrlCountLsb  = 8;
  localparam int unsigned LockCtrlWidth     = 8;

  localparam int unsigned AgcCtrlGainInitLsb   = 0;
  localparam int unsigned AgcCtrlGainInitWidth = GainWidth;
  localparam int unsigned AgcCtrlMuPreLsb      = 16;
  localparam int unsigned AgcCtrlMuDdLsb       = 20;
  localparam int unsigned AgcCtrlMuWidth       = 4;

  localparam int unsigned DcCtrlMuPreLsb = 0;
  localparam int unsigned DcCtrlMuDdLsb  = 4;
  localparam int unsigned DcCtrlMuWidth  = 4;

  localparam int unsigned TaCtrlThreshLsb  = 0;
  localparam int unsigned TaCtrlAssertLsb  = 8;
  localparam int unsigned TaCtrlReleaseLsb = 16;
  localparam int unsigned TaCtrlFieldWidth = 8;
  localparam int unsigned TaCtrlEraseLsb   = 31;

  localparam int unsigned TargetG0Lsb = 0;
  localparam int unsigned TargetG1Lsb = 8;
  localparam int unsigned TargetG2Lsb = 16;

  localparam int unsigned PdnpPredP1Lsb = 0;
  localparam int unsigned PdnpPredP2Lsb = 8;
  localparam int unsigned PdnpPredWidth = 8;

  localparam int unsigned PdnpWeightWshiftLsb   = 0;
  localparam int unsigned PdnpWeightWshiftWidth = 3;
  localparam int unsigned PdnpWeightWaddLsb     = 3;
  localparam int unsigned PdnpWeightBiasLsb     = 8;
  localparam int unsigned PdnpWeightBiasWidth   = 8;

  localparam int unsigned LlrScaleScaleLsb      = 0;
  localparam int unsigned LlrScaleScaleWidth    = 4;
  localparam int unsigned LlrScaleRelShiftLsb   = 8;
  localparam int unsigned LlrScaleRelShiftWidth = 3;

  localparam int unsigned TimNormSnrEnLsb    = 0;
  localparam int unsigned TimNormPatEnLsb    = 1;
  localparam int unsigned TimNormPdMaskLsb   = 2;
  localparam int unsigned TimNormWindowLsb   = 4;
  localparam int unsigned TimNormWindowWidth = 2;
  localparam int unsigned TimNormRefLsb      = 8;
  localparam int unsigned TimNormMinLsb      = 16;
  localparam int unsigned TimNormMaxLsb      = 24;
  localparam int unsigned TimNormFieldWidth  = 8;

  // Single-field registers
  localparam int unsigned SectorBitsValueWidth  = SectorBitsWidth;
  localparam int unsigned SyncPatternValueWidth = 32;
  localparam int unsigned AcqValueWidth         = BitCountWidth;
  localparam int unsigned OmegaNomValueWidth    = OmegaWidth;
  localparam int unsigned ZpsTrimValueWidth     = 8;
  localparam int unsigned AgcTargetValueWidth   = 16;
  localparam int unsigned TaMaxValueWidth       = 16;
  localparam int unsigned LmsMuValueWidth       = 4;
  localparam int unsigned FirTapValueWidth      = TapWidth;
  localparam int unsigned BranchMValueWidth     = 8;

  // ===========================================================================
  // Field limits
  // ===========================================================================

  localparam int unsigned SectorBitsMin = 4096;
  localparam int unsigned SectorBitsMax = 40960;
  localparam int unsigned SyncLenMin    = 8;
  localparam int unsigned SyncLenMax    = 32;
  localparam int unsigned SyncTolMax    = 2;

  // ===========================================================================
  // Reset values of the registers with a fixed reset
  // ===========================================================================

  localparam logic [ApbDataWidth-1:0] StatusReset      = 32'h0000_0004;
  localparam logic [ApbDataWidth-1:0] SectorBitsReset  = 32'h0000_8000;
  localparam logic [ApbDataWidth-1:0] SyncPatternReset = 32'h0000_A1B7;
  localparam logic [ApbDataWidth-1:0] SyncCtrlReset    = 32'h0000_0210;
  localparam logic [ApbDataWidth-1:0] SyncWindowReset  = 32'h0240_0100;
  localparam logic [ApbDataWidth-1:0] AcqDftReset      = 32'h0100_0010;
  localparam logic [ApbDataWidth-1:0] AcqTrackReset    = 32'h0000_0100;
  localparam logic [ApbDataWidth-1:0] AcqLmsReset      = 32'h0000_0200;
  localparam logic [ApbDataWidth-1:0] AcqTaReset       = 32'h0000_0010;
  localparam logic [ApbDataWidth-1:0] AcqGearReset     = 32'h0000_0280;
  localparam logic [ApbDataWidth-1:0] OmegaNomReset    = 32'h0100_0000;
  localparam logic [ApbDataWidth-1:0] LoopGainsReset   = 32'h0000_A765;
  localparam logic [ApbDataWidth-1:0] LockCtrlReset    = 32'h0000_2010;
  localparam logic [ApbDataWidth-1:0] ZpsTrimReset     = 32'h0000_0000;
  localparam logic [ApbDataWidth-1:0] TimNormReset     = 32'h0600_5807;
  localparam logic [ApbDataWidth-1:0] TimSnrThreshReset = 32'h4A44_3E38;
  localparam logic [ApbDataWidth-1:0] TimSnrGainReset   = 32'hFCFD_FEFF;
  // TIM_SLOPE0 is the last word of the list
  localparam logic [SlopeRegCount-1:0][ApbDataWidth-1:0] TimSlopeReset = '{
      32'h0000_0000, 32'h0000_0000, 32'h007E_00EF, 32'h00F0_0080,
      32'h0000_0000, 32'h0000_0000, 32'h00F0_007E, 32'h0000_00F0
  };
  localparam logic [ApbDataWidth-1:0] AgcTargetReset   = 32'h0000_0100;
  localparam logic [ApbDataWidth-1:0] AgcCtrlReset = 32'h0044_0200;
  localparam logic [ApbDataWidth-1:0] DcCtrlReset  = 32'h0000_0064;
  localparam logic [ApbDataWidth-1:0] TaCtrlReset       = 32'h0004_0410;
  localparam logic [ApbDataWidth-1:0] TaMaxReset        = 32'h0000_0400;
  localparam logic [ApbDataWidth-1:0] LmsMuReset        = 32'h0000_000C;
  localparam logic [ApbDataWidth-1:0] TargetReset       = 32'h0008_1008;
  localparam logic [ApbDataWidth-1:0] LlrScaleReset     = 32'h0000_0505;
  localparam logic [ApbDataWidth-1:0] FirTapCursorReset = 32'h0000_0100;
  localparam logic [ApbDataWidth-1:0] PdnpPredReset     = 32'h0000_0000;
  localparam logic [ApbDataWidth-1:0] PdnpWeightReset   = 32'h0000_0002;
  // verilog_format: on

  function automatic logic [ApbDataWidth-1:0] build_value(logic [BuildLanesWidth-1:0] lanes,
                                                          logic [BuildTapsWidth-1:0] taps,
                                                          logic [BuildDepthWidth-1:0] depth);
    logic [ApbDataWidth-1:0] value;
    value                                 = '0;
    value[BuildLanesLsb+:BuildLanesWidth] = lanes;
    value[BuildTapsLsb+:BuildTapsWidth]   = taps;
    value[BuildDepthLsb+:BuildDepthWidth] = depth;
    return value;
  endfunction

  // ===========================================================================
  // Status snapshot carried from clk to pclk
  // ===========================================================================

  typedef struct packed {
    logic                                    busy;
    logic                                    lock;
    logic [SyncErrWidth-1:0]                 sync_errs;
    rfl_event_t                              events;
    logic [ReadCountWidth-1:0]               reads_finished;
    logic [CounterCount-1:0][CountWidth-1:0] counters;
    logic [MaxTaps-1:0][TapWidth-1:0]        taps;
  } rfl_snapshot_t;

  // ===========================================================================
  // Reset values of the run-time configuration
  // ===========================================================================

  localparam logic signed [TargetWidth-1:0] G0Reset = 6'sd8;
  localparam logic signed [TargetWidth-1:0] G1Reset = 6'sd16;
  localparam logic signed [TargetWidth-1:0] G2Reset = 6'sd8;

  // Noiseless level of branch t = {b_k, b_k-1, b_k-2, b_k-3, b_k-4}, zero predictors
  function automatic logic [7:0] branch_level(int unsigned branch);
    logic signed [7:0] g0;
    logic signed [7:0] g1;
    logic signed [7:0] g2;
    g0 = 8'(G0Reset);
    g1 = 8'(G1Reset);
    g2 = 8'(G2Reset);
    return unsigned'((((branch >> 4) & 1) != 0 ? g0 : -g0)
                  + (((branch >> 3) & 1) != 0 ? g1 : -g1)
                  + (((branch >> 2) & 1) != 0 ? g2 : -g2));
  endfunction

  function automatic rfl_run_cfg_t run_cfg_reset(int unsigned fir_taps);
    rfl_run_cfg_t cfg;
    cfg                       = '0;
    cfg.sector_bits           = 16'h8000;
    cfg.sync_pattern          = 32'h0000_A1B7;
    cfg.sync_len              = 6'd16;
    cfg.sync_tol              = 2'd2;
    cfg.sync_win_start        = 16'h0100;
    cfg.sync_win_end          = 16'h0240;
    cfg.acq_dft_start         = 16'h0010;
    cfg.acq_dft_end           = 16'h0100;
    cfg.acq_track             = 16'h0100;
    cfg.acq_lms               = 16'h0200;
    cfg.acq_ta                = 16'h0010;
    cfg.acq_gear              = 16'h0280;
    cfg.omega_nom             = 26'h100_0000;
    cfg.kp_acq                = 4'h5;
    cfg.ki_acq                = 4'h6;
    cfg.kp_trk                = 4'h7;
    cfg.ki_trk                = 4'hA;
    cfg.lock_thresh           = 8'h10;
    cfg.lock_count            = 8'h20;
    cfg.zps_trim              = 8'sh00;
    cfg.snr_norm_en           = TimNormReset[TimNormSnrEnLsb];
    cfg.pat_norm_en           = TimNormReset[TimNormPatEnLsb];
    cfg.pd_mask_en            = TimNormReset[TimNormPdMaskLsb];
    cfg.pat_window            = TimNormReset[TimNormWindowLsb+:TimNormWindowWidth];
    cfg.pat_ref               = TimNormReset[TimNormRefLsb+:TimNormFieldWidth];
    cfg.pat_min               = TimNormReset[TimNormMinLsb+:TimNormFieldWidth];
    cfg.pat_max               = TimNormReset[TimNormMaxLsb+:TimNormFieldWidth];
    cfg.snr_thresh            = TimSnrThreshReset;
    cfg.snr_gain              = TimSnrGainReset;
    cfg.slope                 = TimSlopeReset;
    cfg.agc_target            = 16'h0100;
    cfg.agc_gain_init         = 12'h200;
    cfg.agc_mu_pre            = 4'h4;
    cfg.agc_mu_dd             = 4'h4;
    cfg.dc_mu_pre             = 4'h4;
    cfg.dc_mu_dd              = 4'h6;
    cfg.ta_thresh             = 8'h10;
    cfg.ta_assert             = 8'h04;
    cfg.ta_release            = 8'h04;
    cfg.ta_max                = 16'h0400;
    cfg.ta_erase              = 1'b0;
    cfg.fir_tap[fir_taps/2-1] = TapWidth'(256);
    cfg.lms_mu                = 4'hC;
    cfg.g0                    = G0Reset;
    cfg.g1                    = G1Reset;
    cfg.g2                    = G2Reset;
    cfg.llr_scale             = LlrScaleReset[LlrScaleScaleLsb+:LlrScaleScaleWidth];
    cfg.rel_shift             = LlrScaleReset[LlrScaleRelShiftLsb+:LlrScaleRelShiftWidth];
    for (int unsigned c = 0; c < PdnpClasses; c++) begin
      cfg.pdnp[c].wshift = 3'd2;
    end
    for (int unsigned t = 0; t < Branches; t++) begin
      cfg.branch_m[t] = branch_level(t);
    end
    return cfg;
  endfunction

endpackage
