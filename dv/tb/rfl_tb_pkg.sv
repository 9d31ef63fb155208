// =============================================================================
// rfl_tb_pkg.sv : top-level testbench classes and reference model
// =============================================================================

package rfl_tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  import rfl_pkg::*;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegBuild = 12'h004;
  localparam bit [11:0] RegCtrl = 12'h008;
  localparam bit [11:0] RegStatus = 12'h00C;
  localparam bit [11:0] RegIrqStatus = 12'h010;
  localparam bit [11:0] RegIrqEnable = 12'h014;
  localparam bit [11:0] RegDescPush = 12'h018;
  localparam bit [11:0] RegDescLevel = 12'h01C;
  localparam bit [11:0] RegCntSectors = 12'h020;
  localparam bit [11:0] RegCntOverflow = 12'h024;
  localparam bit [11:0] RegCntTrunc = 12'h028;
  localparam bit [11:0] RegCntSyncTimeout = 12'h02C;
  localparam bit [11:0] RegCntTa = 12'h030;
  localparam bit [11:0] RegCntDiscard = 12'h034;
  localparam bit [11:0] RegSectorBits = 12'h040;
  localparam bit [11:0] RegSyncPattern = 12'h044;
  localparam bit [11:0] RegSyncCtrl = 12'h048;
  localparam bit [11:0] RegSyncWindow = 12'h04C;
  localparam bit [11:0] RegAcqDft = 12'h060;
  localparam bit [11:0] RegAcqTrack = 12'h064;
  localparam bit [11:0] RegAcqLms = 12'h068;
  localparam bit [11:0] RegAcqTa = 12'h06C;
  localparam bit [11:0] RegAcqGear = 12'h070;
  localparam bit [11:0] RegOmegaNom = 12'h080;
  localparam bit [11:0] RegLoopGains = 12'h084;
  localparam bit [11:0] RegLockCtrl = 12'h088;
  localparam bit [11:0] RegZpsTrim = 12'h08C;
  localparam bit [11:0] RegTimNorm = 12'h090;
  localparam bit [11:0] RegTimSnrThresh = 12'h094;
  localparam bit [11:0] RegTimSnrGain = 12'h098;
  localparam bit [11:0] RegAgcTarget = 12'h0A0;
  localparam bit [11:0] RegAgcCtrl = 12'h0A4;
  localparam bit [11:0] RegDcCtrl = 12'h0A8;
  localparam bit [11:0] RegTaCtrl = 12'h0AC;
  localparam bit [11:0] RegTaMax = 12'h0B0;
  localparam bit [11:0] RegLmsMu = 12'h0C0;
  localparam bit [11:0] RegTarget = 12'h0C4;
  localparam bit [11:0] RegLlrScale = 12'h0C8;
  localparam bit [11:0] RegTimSlope = 12'h0E0;
  localparam int unsigned TimSlopeRegs = 8;
  localparam bit [11:0] RegFirTap = 12'h100;
  localparam bit [11:0] RegFirAdapt = 12'h140;
  localparam bit [11:0] RegPdnpPred = 12'h200;
  localparam bit [11:0] RegPdnpWeight = 12'h220;
  localparam bit [11:0] RegBranchM = 12'h280;

  localparam bit [31:0] IdValue = 32'h52464C01;

  // STATUS fields
  localparam int unsigned StatusBusy = 0;
  localparam int unsigned StatusLock = 1;
  localparam int unsigned StatusChanReset = 2;
  localparam int unsigned StatusCfgLocked = 3;

  // CTRL fields
  localparam bit [31:0] CtrlEnable = 32'h1;
  localparam bit [31:0] CtrlAbort = 32'h2;
  localparam bit [31:0] CtrlFirReload = 32'h4;
  localparam bit [31:0] CtrlCntClear = 32'h8;

  // ===========================================================================
  // Events (IRQ_STATUS bits)
  // ===========================================================================

  localparam int unsigned EvReadDone = 0;
  localparam int unsigned EvNoDesc = 1;
  localparam int unsigned EvDiscard = 2;
  localparam int unsigned EvSyncTimeout = 3;
  localparam int unsigned EvRgDrop = 4;
  localparam int unsigned EvTa = 5;
  localparam int unsigned EvOverflow = 6;
  localparam int unsigned EvRateErr = 7;
  localparam int unsigned EvAbort = 8;
  localparam bit [31:0] EvAll = 32'h1FF;
  localparam int EventBits = 9;

  // ===========================================================================
  // Testbench constants
  // ===========================================================================

  // ADC to AXIS latency bound, in clocks, stated with the waveform format
  localparam int LatencyMax = 400;
  // ADC word to AXIS budget with the LDPC ready, and the slack of the clock
  // bookkeeping between the waveform line and the observed beat
  localparam int LatencyBudget = 320;
  localparam int LatencySlack = 2;
  // Clocks of slack on every timed prediction (synchronizers, snapshot)
  localparam int SlackClocks = 32;
  // Output buffer limits of the default build
  localparam int SectorQueueSize = 8;
  localparam int StagingBeats = 8;
  // Thermal asperity of the TA cases, and the TA_CTRL reset fields
  localparam int TaBits = 1024;
  localparam int TaAmplitude = 60;
  localparam int TaThreshold = 16;
  localparam int TaAssertWords = 4;
  localparam int TaReleaseWords = 4;
  localparam int TaMaxWords = 1024;
  // Asperity in the preamble of every read
  localparam int TaPreambleBits = 64;
  // Margin in ADC LSB around the threshold where a word mean is ambiguous
  localparam real TaMargin = 2.0;
  // Threshold step across the margin, half the finest word mean step of 1/8 LSB
  localparam real TaStep = 0.0625;
  // Words after the asperity in which bit signs are not checked, because the
  // DC loop only starts to follow the decaying tail when ta falls
  localparam int TaRecoveryWords = 256;
  // Bits before the zero tail of a sector closed by a rate error that are not
  // checked, on top of two slack periods: bits after the first dropped
  // interpolant reach the framer before the abort does, and the SOVA looks
  // ahead into them
  localparam int RateGuardBits = 64;
  // Words of the mean gain before an asperity in the data field and after
  // it, and the bound between them, that of the settled gain after a step
  localparam int TaGainWords = 64;
  localparam real TaGainDb = 0.2;
  // pclk edges after presetn_ni rises during which the register block refuses
  localparam int ApbResetEdges = 2;
  // Descriptor FIFO entries, and the clocks around a gate rise within which a
  // reset meets the descriptor pop
  localparam int DescDepth = 8;
  localparam int EdgeClocks = 16;

  typedef enum int {
    KindMain,
    KindSplit,
    KindSyncErr,
    KindOverflow,
    KindRgDrop,
    KindNoDesc,
    KindDiscard,
    KindRstChan,
    KindRstApb,
    KindAbort,
    KindTa,
    KindRegs,
    KindSyncTimeout,
    KindRate,
    KindRstRise,
    KindDc,
    KindTaSync,
    KindLockFlush,
    KindFormat,
    KindAbortPush,
    KindDropPush,
    KindRstDrain,
    KindApbEdge,
    KindChanEdge,
    KindFifoFull,
    KindChanDrain,
    KindReads,
    KindEnable,
    KindSplitReads,
    KindRateRestart,
    KindRstFormat,
    KindAbortRetry,
    KindRstPulse
  } rfl_tb_kind_e;

  typedef enum int {
    ActPush,
    ActRstChan,
    ActRstApb,
    ActAbort,
    ActRstRise,
    ActCfgLocked,
    ActCfgUnlock,
    ActDisable,
    ActEnable,
    ActAbortPush
  } rfl_tb_act_e;

  typedef enum int {
    OvfNever,
    OvfMust,
    OvfMay
  } rfl_tb_ovf_e;

  typedef enum int {
    EndFull,
    EndCut,
    EndChanReset
  } rfl_tb_end_e;

  `include "rfl_tb_util.svh"
  `include "rfl_tb_fir_stats.svh"
  `include "rfl_tb_scenario.svh"
  `include "rfl_tb_model.svh"
  `include "rfl_tb_apb_agent.svh"
  `include "rfl_tb_afe_driver.svh"
  `include "rfl_tb_axis_agent.svh"
  `include "rfl_tb_coverage.svh"
  `include "rfl_tb_scoreboard.svh"
  `include "rfl_tb_timing_check.svh"
  `include "rfl_tb_mark_check.svh"
  `include "rfl_tb_tap_watch.svh"
  `include "rfl_tb_gain_check.svh"
  `include "rfl_tb_env.svh"

endpackage
