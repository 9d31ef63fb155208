// =============================================================================
// rfl_tb_util.svh : random source, error log and register table
// =============================================================================

// =============================================================================
// Random source for payloads
// =============================================================================

// Payload bits come from splitmix64 and not from the simulator's generator, so
// the plan step and the run step rebuild exactly the same bits from one seed.
class rfl_tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed;
  endfunction

  function longint unsigned next64();
    longint unsigned z;
    state = state + 64'h9E3779B97F4A7C15;
    z     = state;
    z     = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z     = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned below(int unsigned n);
    longint unsigned value;
    value = next64();
    return int'(value % longint'(n));
  endfunction

  function int range(int lo, int hi);
    return lo + int'(below(hi - lo + 1));
  endfunction

  function bit coin();
    longint unsigned value;
    value = next64();
    return value[40];
  endfunction
endclass

// =============================================================================
// Error log
// =============================================================================

class rfl_tb_log;
  static int errors  = 0;
  static int shown   = 0;
  static int verbose = 0;

  static function void error(string text);
    errors++;
    if (shown < 60) begin
      $display("%0t ERROR %s", $time, text);
      shown++;
    end
  endfunction

  static function void info(string text);
    $display("%0t INFO  %s", $time, text);
  endfunction

  static function void check(bit ok, string text);
    if (!ok) error(text);
  endfunction
endclass

// =============================================================================
// Register table
// =============================================================================

class rfl_tb_regmap;

  // Readable field bits of a register, zero where the register reads 0
  static function bit [31:0] read_mask(bit [11:0] addr, int unsigned taps);
    if (addr >= RegFirTap && addr < RegFirTap + 4 * taps) return 32'h3FF;
    if (addr >= RegFirAdapt && addr < RegFirAdapt + 4 * taps) return 32'h3FF;
    if (addr >= RegPdnpPred && addr < RegPdnpPred + 4 * PdnpClasses) return 32'hFFFF;
    if (addr >= RegPdnpWeight && addr < RegPdnpWeight + 4 * PdnpClasses) return 32'hFF0F;
    if (addr >= RegBranchM && addr < RegBranchM + 4 * Branches) return 32'hFF;
    if (addr >= RegTimSlope && addr < RegTimSlope + 4 * TimSlopeRegs) return 32'hFFFFFFFF;
    case (addr)
      RegId: return 32'hFFFFFFFF;
      RegBuild: return 32'h00FFFFFF;
      RegCtrl: return 32'h1;
      RegStatus: return 32'h3F;
      RegIrqStatus: return EvAll;
      RegIrqEnable: return EvAll;
      RegDescPush: return 32'h0;
      RegDescLevel: return 32'hF;
      RegCntSectors, RegCntOverflow, RegCntTrunc, RegCntSyncTimeout, RegCntTa, RegCntDiscard:
      return 32'hFFFFFFFF;
      RegSectorBits: return 32'hFFFF;
      RegSyncPattern: return 32'hFFFFFFFF;
      RegSyncCtrl: return 32'h33F;
      RegSyncWindow: return 32'hFFFFFFFF;
      RegAcqDft: return 32'hFFFFFFFF;
      RegAcqTrack, RegAcqLms, RegAcqTa, RegAcqGear: return 32'hFFFF;
      RegOmegaNom: return 32'h3FFFFFF;
      RegLoopGains: return 32'hFFFF;
      RegLockCtrl: return 32'hFFFF;
      RegZpsTrim: return 32'hFF;
      RegAgcTarget: return 32'hFFFF;
      RegAgcCtrl: return 32'hFF0FFF;
      RegDcCtrl: return 32'hFF;
      RegTaCtrl: return 32'h80FFFFFF;
      RegTaMax: return 32'hFFFF;
      RegLmsMu: return 32'hF;
      RegTarget: return 32'h3F3F3F;
      RegLlrScale: return 32'h70F;
      RegTimNorm: return 32'hFFFFFF37;
      RegTimSnrThresh, RegTimSnrGain: return 32'hFFFFFFFF;
      default: return 32'h0;
    endcase
  endfunction

  static function bit mapped(bit [11:0] addr, int unsigned taps);
    if (addr[1:0] != 2'b00) return 0;
    if (addr >= RegFirTap && addr < RegFirTap + 4 * taps) return 1;
    if (addr >= RegFirAdapt && addr < RegFirAdapt + 4 * taps) return 1;
    if (addr >= RegPdnpPred && addr < RegPdnpPred + 4 * PdnpClasses) return 1;
    if (addr >= RegPdnpWeight && addr < RegPdnpWeight + 4 * PdnpClasses) return 1;
    if (addr >= RegBranchM && addr < RegBranchM + 4 * Branches) return 1;
    if (addr >= RegTimSlope && addr < RegTimSlope + 4 * TimSlopeRegs) return 1;
    return addr == RegDescPush || read_mask(addr, taps) != 0;
  endfunction

  static function bit is_cfg(bit [11:0] addr, int unsigned taps);
    if (addr >= RegFirTap && addr < RegFirTap + 4 * taps) return 1;
    if (addr >= RegPdnpPred && addr < RegBranchM + 4 * Branches) return mapped(addr, taps);
    return addr >= RegSectorBits && addr < RegTimSlope + 4 * TimSlopeRegs && mapped(addr, taps);
  endfunction

  static function bit is_ro(bit [11:0] addr, int unsigned taps);
    if (addr >= RegFirAdapt && addr < RegFirAdapt + 4 * taps) return 1;
    return addr inside {RegId, RegBuild, RegStatus, RegDescLevel, RegCntSectors, RegCntOverflow,
                        RegCntTrunc, RegCntSyncTimeout, RegCntTa, RegCntDiscard};
  endfunction

  // Reset value as listed, masked by the readable bits
  static function bit [31:0] reset_value(bit [11:0] addr, int unsigned lanes, int unsigned taps,
                                         int unsigned depth);
    bit [31:0] value;
    value = 32'h0;
    if (addr >= RegFirTap && addr < RegFirTap + 4 * taps)
      return ((addr - RegFirTap) / 4 == taps / 2 - 1) ? 32'd256 : 32'd0;
    if (addr >= RegFirAdapt && addr < RegFirAdapt + 4 * taps)
      return ((addr - RegFirAdapt) / 4 == taps / 2 - 1) ? 32'd256 : 32'd0;
    if (addr >= RegPdnpWeight && addr < RegPdnpWeight + 4 * PdnpClasses) return 32'h2;
    case (addr)
      RegId:            value = IdValue;
      RegBuild:         value = {8'd0, 8'(depth), 8'(taps), 8'(lanes)};
      RegSectorBits:    value = 32'h8000;
      RegSyncPattern:   value = 32'h0000A1B7;
      RegSyncCtrl:      value = 32'h210;
      RegSyncWindow:    value = 32'h02400100;
      RegAcqDft:        value = 32'h01000010;
      RegAcqTrack:      value = 32'h100;
      RegAcqLms:        value = 32'h200;
      RegAcqTa:         value = 32'h10;
      RegAcqGear:       value = 32'h280;
      RegOmegaNom:      value = 32'h1000000;
      RegLoopGains:     value = 32'hA765;
      RegLockCtrl:      value = 32'h2010;
      RegAgcTarget:     value = 32'h100;
      RegAgcCtrl:       value = 32'h440200;
      RegDcCtrl:        value = 32'h64;
      RegTaCtrl:        value = 32'h00040410;
      RegTaMax:         value = 32'h400;
      RegLmsMu:         value = 32'hC;
      RegTarget:        value = 32'h081008;
      RegLlrScale:      value = 32'h505;
      RegTimNorm:       value = 32'h06005807;
      RegTimSnrThresh:  value = 32'h4A443E38;
      RegTimSnrGain:    value = 32'hFCFDFEFF;
      RegTimSlope:      value = 32'h000000F0;
      RegTimSlope + 4:  value = 32'h00F0007E;
      RegTimSlope + 16: value = 32'h00F00080;
      RegTimSlope + 20: value = 32'h007E00EF;
      default:          value = 32'h0;
    endcase
    return value & read_mask(addr, taps);
  endfunction
endclass
