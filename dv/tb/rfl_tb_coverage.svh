// =============================================================================
// rfl_tb_coverage.svh : covergroups on scenarios and observed sectors
// =============================================================================

class rfl_tb_coverage;

  // Scenario sample
  int kind;
  int sector_bits;
  int frags;
  int bp_mode;
  int sync_tol;
  int sync_errs;
  int lanes;

  // Sector sample
  bit sec_overflow;
  bit sec_trunc;
  bit sec_ta;
  bit sec_stalled;
  bit sec_split;
  int sec_ending;

  covergroup cg_scenario;
    cp_kind: coverpoint kind {
      bins main = {KindMain};
      bins split = {KindSplit};
      bins sync_err = {KindSyncErr};
      bins overflow = {KindOverflow};
      bins rg_drop = {KindRgDrop};
      bins no_desc = {KindNoDesc};
      bins discard = {KindDiscard};
      bins rst_chan = {KindRstChan};
      bins rst_apb = {KindRstApb};
      bins abort = {KindAbort};
      bins ta = {KindTa};
      bins regs = {KindRegs};
      bins timeout = {KindSyncTimeout};
      bins rate = {KindRate};
      bins rst_rise = {KindRstRise};
      bins dc = {KindDc};
      bins ta_sync = {KindTaSync};
      bins lock_flush = {KindLockFlush};
      bins format = {KindFormat};
      bins abort_push = {KindAbortPush};
      bins drop_push = {KindDropPush};
      bins rst_drain = {KindRstDrain};
      bins apb_edge = {KindApbEdge};
      bins chan_edge = {KindChanEdge};
      bins fifo_full = {KindFifoFull};
      bins chan_drain = {KindChanDrain};
      bins enable = {KindEnable};
    }
    cp_sector_bits: coverpoint sector_bits {
      bins smallest = {4096}; bins middle = {[4097 : 32767]}; bins largest = {[32768 : 40960]};
    }
    cp_frags: coverpoint frags {
      bins none = {0}; bins one = {1}; bins few = {[2 : 3]}; bins many = {[4 : 16]};
    }
    cp_backpressure: coverpoint bp_mode {bins ready = {0}; bins random = {1}; bins stall = {2};}
    cp_sync_tol: coverpoint sync_tol {bins tol[] = {[0 : 2]};}
    cp_sync_errs: coverpoint sync_errs {bins errs[] = {[0 : 2]};}
    cp_lanes: coverpoint lanes {bins four = {4}; bins eight = {8};}
  endgroup

  covergroup cg_sector;
    cp_overflow: coverpoint sec_overflow;
    cp_trunc: coverpoint sec_trunc;
    cp_ta: coverpoint sec_ta;
    cp_stalled: coverpoint sec_stalled;
    cp_split: coverpoint sec_split;
    cp_ending: coverpoint sec_ending {
      bins full = {EndFull}; bins cut = {EndCut}; bins reset = {EndChanReset};
    }
    x_flags: cross cp_overflow, cp_trunc;
    x_split_stalled: cross cp_split, cp_stalled;
  endgroup

  function new();
    cg_scenario = new();
    cg_sector   = new();
  endfunction

  function void sample_scenario(rfl_tb_scenario sc, int errs);
    kind        = sc.kind;
    sector_bits = sc.sector_bits;
    frags       = sc.frags.size();
    bp_mode     = sc.stall_clocks > 0 ? 2 : (sc.stall_budget > 0 ? 1 : 0);
    sync_tol    = sc.sync_tol;
    sync_errs   = errs;
    lanes       = sc.lanes;
    cg_scenario.sample();
  endfunction

  function void sample_sector(rfl_tb_obs_sector obs, rfl_tb_exp_sector exp, rfl_tb_end_e ending);
    sec_overflow = obs.overflow;
    sec_trunc    = obs.trunc;
    sec_ta       = obs.ta;
    sec_stalled  = obs.stalls > 0;
    sec_split    = exp.split;
    sec_ending   = ending;
    cg_sector.sample();
  endfunction
endclass
