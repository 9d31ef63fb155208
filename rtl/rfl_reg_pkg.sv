// =============================================================================
// rfl_reg_pkg.sv : register offsets, fields and reset values
// =============================================================================

package rfl_reg_pkg;

  import rfl_pkg::*;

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
  localparam logic [ApbAddrWidth-1:0] RegOmegaNom       = 12'h080;
  localparam logic [ApbAddrWidth-1:0] RegLoopGains      = 12'h084;
  localparam logic [ApbAddrWidth-1:0] RegLockCtrl       = 12'h088;
  localparam logic [ApbAddrWidth-1:0] RegZpsTrim        = 12'h08C;
  localparam logic [ApbAddrWidth-1:0] RegAgcTarget      = 12'h0A0;
  localparam logic [ApbAddrWidth-1:0] RegAgcCtrl        = 12'h0A4;
  localparam logic [ApbAddrWidth-1:0] RegDcCtrl         = 12'h0A8;
  localparam logic [ApbAddrWidth-1:0] RegTaCtrl         = 12'h0AC;
  localparam logic [ApbAddrWidth-1:0] RegTaMax          = 12'h0B0;
  localparam logic [ApbAddrWidth-1:0] RegLmsMu          = 12'h0C0;
  localparam logic [ApbAddrWidth-1:0] RegTarget         = 12'h0C4;
  localparam logic [ApbAddrWidth-1:0] RegLlrScale       = 12'h0C8;
  localparam logic [ApbAddrWidth-1:0] RegFirTap0        = 12'h100;
  localparam logic [ApbAddrWidth-1:0] RegFirAdapt0      = 12'h140;
  localparam logic [ApbAddrWidth-1:0] RegPdnpPred0      = 12'h200;
  localparam logic [ApbAddrWidth-1:0] RegPdnpWeight0    = 12'h220;
  localparam logic [ApbAddrWidth-1:0] RegBranchM0       = 12'h280;

  localparam logic [ApbDataWidth-1:0] IdValue           = 32'h5246_4C01;

  // ===========================================================================
  // Reset values of the run-time configuration
  // ===========================================================================

  localparam logic signed [TargetWidth-1:0] G0Reset = 6'sd8;
  localparam logic signed [TargetWidth-1:0] G1Reset = 6'sd16;
  localparam logic signed [TargetWidth-1:0] G2Reset = 6'sd8;

  // Noiseless level of branch t = {b_k, b_k-1, b_k-2, b_k-3, b_k-4}, zero predictors
  function automatic logic [7:0] branch_level(int unsigned branch);
    int level;
    level = (((branch >> 4) & 1) != 0 ? 1 : -1) * int'(G0Reset)
          + (((branch >> 3) & 1) != 0 ? 1 : -1) * int'(G1Reset)
          + (((branch >> 2) & 1) != 0 ? 1 : -1) * int'(G2Reset);
    return 8'(level);
  endfunction

  function automatic rfl_run_cfg_t run_cfg_reset(int unsigned fir_taps);
    rfl_run_cfg_t cfg;
    cfg                = '0;
    cfg.sector_bits    = 16'h8000;
    cfg.sync_pattern   = 32'h0000_A1B7;
    cfg.sync_len       = 6'd16;
    cfg.sync_tol       = 2'd1;
    cfg.sync_win_start = 16'h0100;
    cfg.sync_win_end   = 16'h0240;
    cfg.acq_dft_start  = 16'h0040;
    cfg.acq_dft_end    = 16'h00C0;
    cfg.acq_track      = 16'h0100;
    cfg.acq_lms        = 16'h0200;
    cfg.acq_ta         = 16'h0080;
    cfg.omega_nom      = 26'h100_0000;
    cfg.kp_acq         = 4'h6;
    cfg.ki_acq         = 4'h8;
    cfg.kp_trk         = 4'h7;
    cfg.ki_trk         = 4'h9;
    cfg.lock_thresh    = 8'h10;
    cfg.lock_count     = 8'h20;
    cfg.zps_trim       = 8'sh00;
    cfg.agc_target     = 16'h0400;
    cfg.agc_gain_init  = 12'h200;
    cfg.agc_mu_pre     = 4'h4;
    cfg.agc_mu_dd      = 4'h4;
    cfg.dc_mu_pre      = 4'h4;
    cfg.dc_mu_dd       = 4'h6;
    cfg.ta_thresh      = 8'h10;
    cfg.ta_assert      = 8'h04;
    cfg.ta_release     = 8'h04;
    cfg.ta_max         = 16'h0400;
    cfg.ta_erase       = 1'b0;
    cfg.fir_tap[fir_taps/2-1] = TapWidth'(256);
    cfg.lms_mu         = 4'h8;
    cfg.g0             = G0Reset;
    cfg.g1             = G1Reset;
    cfg.g2             = G2Reset;
    cfg.llr_scale      = 4'h4;
    for (int c = 0; c < PdnpClasses; c++) begin
      cfg.pdnp[c].wshift = 3'd2;
    end
    for (int t = 0; t < Branches; t++) begin
      cfg.branch_m[t] = branch_level(t);
    end
    return cfg;
  endfunction

endpackage
