// =============================================================================
// rfl_tb_env.svh : test flow, firmware sequence and end-of-run checks
// =============================================================================

class rfl_tb_env;
  virtual rfl_tb_apb_if        apb_vif;
  virtual rfl_tb_rst_if        rst_vif;
  virtual rfl_tb_afe_if        afe_vif;

  int unsigned                 lanes;
  int unsigned                 taps;
  int unsigned                 depth;
  int unsigned                 seed;
  rfl_tb_kind_e                kind;

  rfl_tb_rng                   rng;
  rfl_tb_scenario              sc;
  rfl_tb_model                 model;
  rfl_tb_apb_agent             apb;
  rfl_tb_afe_driver            afe;
  rfl_tb_axis_agent            axis;
  rfl_tb_scoreboard            sb;
  rfl_tb_coverage              cov;
  rfl_tb_tap_watch             tap_watch;

  bit                   [11:0] reg_addr          [        $];
  bit                   [31:0] reg_data          [        $];

  // Clocks of the APB reset alone, for counters it clears
  int                          apb_reset_start;
  int                          apb_reset_end;

  // Configuration lock: reads pushed, and checks made with a certain answer
  int                          pushed_reads;
  int                          lock_set_checks;
  int                          lock_clear_checks;

  // Lock polled in any kind, alternating with the event polls
  bit                          lock_poll;

  // Firmware that clears every event it sees, and the events it counted
  bit                          irq_poll;
  int                          irq_seen          [EventBits];
  bit                   [31:0] irq_seen_mask;

  // Firmware that writes CFG registers while a read holds the lock
  bit                          cfg_poke;
  int                          cfg_refused;

  // DESC_LEVEL read once after each gate rise, and the reads judged
  bit                          level_poll;
  int                          level_next;
  int                          level_checks;

  function new(virtual rfl_tb_apb_if apb_vif, virtual rfl_tb_rst_if rst_vif,
               virtual rfl_tb_afe_if afe_vif, virtual rfl_tb_axis_if axis_vif, int unsigned lanes,
               int unsigned taps, int unsigned depth);
    string name;
    this.apb_vif = apb_vif;
    this.rst_vif = rst_vif;
    this.afe_vif = afe_vif;
    this.lanes   = lanes;
    this.taps    = taps;
    this.depth   = depth;
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "+seed=<n> is required");
    if (!$value$plusargs("kind=%s", name)) name = "main";
    kind = kind_of(name);
    rng  = new(64'(seed) ^ 64'h5DEECE66D);
    apb  = new(apb_vif, rng);
    afe  = new(afe_vif, lanes);
    axis = new(axis_vif, rst_vif, afe, rng, lanes);
    cov  = new();
  endfunction

  static function rfl_tb_kind_e kind_of(string name);
    case (name)
      "main":         return KindMain;
      "split":        return KindSplit;
      "sync_err":     return KindSyncErr;
      "overflow":     return KindOverflow;
      "rg_drop":      return KindRgDrop;
      "no_desc":      return KindNoDesc;
      "discard":      return KindDiscard;
      "rst_chan":     return KindRstChan;
      "rst_apb":      return KindRstApb;
      "abort":        return KindAbort;
      "ta":           return KindTa;
      "regs":         return KindRegs;
      "sync_timeout": return KindSyncTimeout;
      "rate":         return KindRate;
      "rst_rise":     return KindRstRise;
      "dc":           return KindDc;
      "ta_sync":      return KindTaSync;
      "lock_flush":   return KindLockFlush;
      "format":       return KindFormat;
      "abort_push":   return KindAbortPush;
      "drop_push":    return KindDropPush;
      "reads":        return KindReads;
      "rst_drain":    return KindRstDrain;
      "apb_edge":     return KindApbEdge;
      "chan_edge":    return KindChanEdge;
      "fifo_full":    return KindFifoFull;
      "chan_drain":   return KindChanDrain;
      "enable":       return KindEnable;
      "split_reads":  return KindSplitReads;
      "rate_restart": return KindRateRestart;
      "rst_format":   return KindRstFormat;
      "abort_retry":  return KindAbortRetry;
      "rst_pulse":    return KindRstPulse;
      default:        $fatal(1, "unknown +kind=%s", name);
    endcase
    return KindMain;
  endfunction

  // ===========================================================================
  // Scenario
  // ===========================================================================

  function void make_scenario();
    int    value;
    real   level;
    string text;
    sc = new(kind, lanes, taps, depth, seed);
    if ($value$plusargs("sector_bits=%d", value)) sc.fix_sector_bits = value;
    if ($value$plusargs("sectors=%d", value)) sc.fix_sectors = value;
    if ($value$plusargs("bp=%d", value)) sc.fix_bp_percent = value;
    if ($value$plusargs("snr_db=%f", level)) sc.snr_db = level;
    if ($value$plusargs("ta_erase=%d", value)) sc.ta_erase = value != 0;
    if ($value$plusargs("lms_mu=%d", value)) sc.lms_mu = value;
    if ($value$plusargs("acq_lms=%d", value)) sc.acq_lms = value;
    if ($value$plusargs("preamble=%d", value)) sc.fix_preamble = value;
    if ($value$plusargs("tail_bits=%d", value)) sc.tail_bits = value;
    if ($value$plusargs("mark_errors=%d", value)) sc.mark_errors = value;
    if ($value$plusargs("ppm=%d", value)) sc.ppm = value;
    if ($value$plusargs("omega_nom_ppm=%d", value)) sc.omega_nom_ppm = value;
    if ($value$plusargs("amp_ramp_db=%f", level)) sc.amp_ramp_db = level;
    if ($value$plusargs("amp_step_db=%f", level)) sc.amp_step_db = level;
    if ($value$plusargs("reads=%d", value)) sc.read_count = value;
    if ($value$plusargs("max_run=%d", value)) sc.max_run = value;
    if ($test$plusargs("run_mix")) sc.run_mix = 1;
    if ($test$plusargs("sync_either")) sc.sync_either = 1;
    if ($value$plusargs("phase=%d", value)) sc.fix_phase_milli = value;
    if ($value$plusargs("gain_init=%d", value)) sc.gain_init_percent = value;
    if ($value$plusargs("stall_bits=%d", value)) sc.fix_stall_bits = value;
    if ($value$plusargs("stall_clocks=%d", value)) sc.fix_stall_clocks = value;
    if ($value$plusargs("dc=%d", value)) sc.fix_dc = value;
    if ($value$plusargs("wander=%d", value)) sc.wander_lsb = value;
    if ($value$plusargs("wander_period=%d", value)) sc.wander_period = value;
    if ($value$plusargs("edge_first=%d", value)) sc.edge_first = value;
    if ($value$plusargs("edge_step=%d", value)) sc.edge_step = value;
    if ($value$plusargs("edge_rounds=%d", value)) sc.edge_rounds = value;
    void'($value$plusargs("drop_at=%s", sc.drop_at));
    irq_poll = $test$plusargs("irq_poll");
    cfg_poke = $test$plusargs("cfg_poke");
    if ($value$plusargs("sync_tol=%d", value)) sc.fix_sync_tol = value;
    if ($value$plusargs("sync_errors=%d", value)) sc.sync_errors = value;
    if ($value$plusargs("drop_sector=%d", value)) sc.drop_sector = value;
    if ($value$plusargs("restart=%d", value)) sc.restart_read = value != 0;
    if ($value$plusargs("abort_early=%d", value)) sc.abort_early = value != 0;
    if ($value$plusargs("ta_preamble=%d", value)) sc.ta_preamble = value;
    if ($value$plusargs("ta_assert=%d", value)) sc.ta_assert = value;
    sc.pr_channel = $test$plusargs("pr_channel");
    if ($value$plusargs("ta_level=%d", value)) sc.ta_level = value;
    if ($value$plusargs("ta_data=%s", text)) begin
      int first [$];
      int second[$];
      pairs(text, 0, first, second);
      foreach (first[t]) begin
        sc.ta_data_bit.push_back(first[t]);
        sc.ta_data_words.push_back(second[t]);
      end
    end
    if ($value$plusargs("rounds=%d", value)) sc.rounds = value;
    if ($value$plusargs("restart_bits=%d", value)) sc.restart_bits = value;
    sc.timeout_reads = $test$plusargs("timeout_reads");
    sc.stall_reads   = $test$plusargs("stall_reads");
    lock_poll        = $test$plusargs("lock_poll");
    level_poll       = $test$plusargs("level_poll");
    if ($value$plusargs("waiting=%d", value)) sc.waiting = value;
    if ($value$plusargs("push_lead_ps=%d", value)) sc.push_lead_ps = value;
    if ($value$plusargs("push_lead_step_ps=%d", value)) sc.push_lead_step_ps = value;
    if ($value$plusargs("short_bits=%d", value)) sc.short_bits = value;
    if ($value$plusargs("formats=%d", value)) sc.format_changes = value;
    if ($value$plusargs("lead_sectors=%d", value)) sc.lead_sectors = value;
    if ($value$plusargs("read_bits=%d", value)) sc.read_bits = value;
    if ($value$plusargs("spare_frags=%d", value)) sc.spare_frags = value;
    sc.srandom(seed);
    if (!sc.randomize()) $fatal(1, "scenario randomization failed");
    sc.build();
    if ($test$plusargs("ready")) sc.stall_budget = 0;
    if ($value$plusargs("ta_thresh=%d", value)) sc.ta_thresh = value;
  endfunction

  task plan(string path);
    make_scenario();
    sc.write(path);
    rfl_tb_log::info($sformatf(
                     "scenario %s seed %0d: %0d fragments, %0d-bit sectors",
                     kind.name(),
                     seed,
                     sc.frags.size(),
                     sc.sector_bits
                     ));
  endtask

  // Items of a list plusarg such as 4000:10,12000:14, read as pairs of
  // decimals, or of a decimal and a hexadecimal
  static function void pairs(string text, bit hex, ref int first[$], ref int second[$]);
    int    start;
    int    a;
    int    b;
    string item;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        item = text.substr(start, i - 1);
        if ((hex ? $sscanf(item, "%d:%h", a, b) : $sscanf(item, "%d:%d", a, b)) != 2)
          $fatal(1, "bad list item '%s' in '%s'", item, text);
        first.push_back(a);
        second.push_back(b);
        start = i + 1;
      end
    end
  endfunction

  // FIR_TAP writes after the register file: every tap at its reset value
  // with +fir_reset, then the taps of +fir_tap=<index>:<hex>,... With
  // +reset_regs the register file is left out, so every register the
  // testbench does not set keeps its reset value.
  function void fir_overrides();
    string text;
    int    index[$];
    int    value[$];
    if ($test$plusargs("reset_regs")) begin
      reg_addr.delete();
      reg_data.delete();
    end
    if ($test$plusargs("fir_reset")) begin
      for (int i = 0; i < int'(taps); i++) begin
        reg_addr.push_back(RegFirTap + 12'(4 * i));
        reg_data.push_back(rfl_tb_regmap::reset_value(RegFirTap + 12'(4 * i), lanes, taps, depth));
      end
    end
    if ($value$plusargs("fir_tap=%s", text)) pairs(text, 1, index, value);
    foreach (index[i]) begin
      if (index[i] < 0 || index[i] >= int'(taps)) $fatal(1, "+fir_tap: no tap %0d", index[i]);
      reg_addr.push_back(RegFirTap + 12'(4 * index[i]));
      reg_data.push_back(32'(value[i]) & 32'h3FF);
    end
  endfunction

  function void load_regs(string path);
    int    fd;
    string addr_text;
    string data_text;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot read %s", path);
    while ($fscanf(
        fd, "%s %s", addr_text, data_text
    ) == 2) begin
      if (addr_text.substr(0, 1) != "0x" || data_text.substr(0, 1) != "0x")
        $fatal(1, "%s: bad line '%s %s'", path, addr_text, data_text);
      reg_addr.push_back(12'(addr_text.substr(2, addr_text.len() - 1).atohex()));
      reg_data.push_back(data_text.substr(2, data_text.len() - 1).atohex());
    end
    $fclose(fd);
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  task run(string prefix);
    int    limit;
    string dump_path;
    make_scenario();
    afe.load({prefix, ".wave"});
    load_regs({prefix, ".regs"});
    fir_overrides();
    if (afe.rises.size() != sc.frags.size())
      $fatal(
          1, "waveform has %0d read gate periods, scenario %0d", afe.rises.size(), sc.frags.size()
      );
    foreach (sc.frags[k]) begin
      sc.frags[k].rise_clock = afe.rises[k];
      sc.frags[k].fall_clock = afe.falls[k];
    end
    foreach (afe.words[w]) begin
      int sum;
      sum = 0;
      for (int lane = 0; lane < int'(lanes); lane++) sum += int'($signed(afe.words[w][lane]));
      sc.word_mean.push_back(real'(sum) / real'(lanes));
    end

    model = new(sc);
    model.predict();
    sb      = new(model, cov, lanes);
    axis.sb = sb;
    if ($value$plusargs("dump=%s", dump_path)) sb.open_dump(dump_path);
    if (sc.stall_budget > 0) begin
      axis.bp_percent = sc.bp_percent;
      axis.budget     = sc.stall_budget;
    end
    axis.stall_start  = sc.stall_start;
    axis.stall_clocks = sc.stall_clocks;
    rfl_tb_log::info($sformatf(
                     "%s seed %0d: %0d reads, %0d sectors expected, %0d clocks",
                     kind.name(),
                     seed,
                     model.reads.size(),
                     model.cnt_sectors,
                     afe.length()
                     ));

    apb.idle();
    fork
      afe.run();
      axis.run_sink();
    join_none
    reset_both();
    fork
      axis.run_monitor();
    join_none

    limit = afe.length() + 40000;
    fork
      begin
        repeat (limit) @(posedge afe_vif.clk);
        rfl_tb_log::error($sformatf("watchdog: no end after %0d clocks", limit));
        report();
      end
    join_none

    if ($test$plusargs("tap_watch")) begin
      tap_watch = new(apb, afe, sc, taps);
      fork
        tap_watch.run();
      join_none
    end

    firmware();
    end_checks();
    if (tap_watch != null) tap_watch.check();
    if (rfl_tb_timing_check::wanted()) begin
      rfl_tb_timing_check timing;
      timing = new(sc);
      timing.check(afe);
    end
    if (kind != KindRegs) begin
      rfl_tb_gain_check gain;
      gain = new(sc, acq_track(), {prefix, ".gain"});
      gain.check();
      if ($test$plusargs("check_ta_gain")) gain.asperities(model);
    end
    cov.sample_scenario(sc, model.sync_errs);
    report();
  endtask

  function void report();
    rfl_tb_log::info($sformatf(
                     "%0d sectors, %0d bits checked, %0d bit errors, %0d APB accesses",
                     sb.obs_sectors,
                     sb.checked_bits,
                     sb.bit_errors,
                     apb.accesses
                     ));
    if (sc.stall_budget == 0 && sc.stall_clocks == 0)
      rfl_tb_log::info($sformatf("longest ADC to tlast latency %0d clocks", sb.latency_max));
    if (kind != KindRegs) begin
      rfl_tb_log::info($sformatf(
                       "FIR output checked on %0d words, %0d lanes differ",
                       rfl_tb_fir_stats::checked,
                       rfl_tb_fir_stats::mismatches
                       ));
      rfl_tb_log::check(rfl_tb_fir_stats::checked > 0, "FIR check: no equalizer word checked");
      rfl_tb_log::check(sb.checked_bits > 0, "no data bit checked");
    end
    if (rfl_tb_log::errors == 0) begin
      $display("TEST PASSED %s seed %0d", kind.name(), seed);
      $finish;
    end else begin
      $display("TEST FAILED %s seed %0d: %0d errors", kind.name(), seed, rfl_tb_log::errors);
      $fatal(1, "test failed");
    end
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================

  // Both resets are already low from the test top. No access is started
  // until the register block is out of reset.
  //
  // The releases are nonblocking because a random release time can fall on
  // a rising edge of the synchronizer's clock. A blocking release there races
  // the first stage, which may then take the new value at that edge while
  // the assertions still sample the reset low. The nonblocking release lands
  // after the edge, as a release that just misses it would in silicon.
  task reset_both();
    repeat (16) @(posedge apb_vif.pclk);
    #(rng.below(5000) * 1ps);
    rst_vif.presetn <= 1'b1;
    #(rng.below(20000) * 1ps);
    rst_vif.rst_n <= 1'b1;
    repeat (ApbResetEdges + 1) @(posedge apb_vif.pclk);
    wait_chan_ready();
  endtask

  task wait_chan_ready();
    bit [31:0] status;
    for (int i = 0; i < 64; i++) begin
      apb.read(RegStatus, status);
      if (!status[StatusChanReset]) return;
    end
    rfl_tb_log::error("STATUS.CHAN_RESET still set 64 reads after the channel reset ended");
  endtask

  task wait_chan_reset_seen();
    bit [31:0] status;
    for (int i = 0; i < 64; i++) begin
      apb.read(RegStatus, status);
      if (status[StatusChanReset]) return;
    end
    rfl_tb_log::error("STATUS.CHAN_RESET not set during the channel reset");
  endtask

  // Push that starts in the first pclk cycle after a reset ends. A refused
  // push is retried; one that ends without PSLVERR must have been taken.
  task push_first_cycle(rfl_tb_desc desc);
    bit [31:0] rdata;
    bit        err;
    apb.access(1, RegDescPush, desc.word(), 4'hF, rdata, err, 1);
    for (int i = 0; err && i < 64; i++) apb.access(1, RegDescPush, desc.word(), 4'hF, rdata, err);
    rfl_tb_log::check(!err, "DESC_PUSH still refused 64 accesses after the reset ended");
  endtask

  // ===========================================================================
  // Firmware
  // ===========================================================================

  task configure();
    bit [31:0] value;
    apb.write_check(RegSectorBits, sc.sector_bits, taps);
    apb.write_check(RegSyncPattern, sc.sync_pattern, taps);
    apb.write_check(RegSyncCtrl, (sc.sync_tol << 8) | sc.sync_len, taps);
    apb.write_check(RegSyncWindow, (sc.win_end << 16) | sc.win_start, taps);
    apb.write_check(RegOmegaNom, 32'(longint'(sc.omega_nom * real'(1 << 24))), taps);
    apb.write_check(RegAcqDft, (sc.acq_dft_end << 16) | sc.acq_dft_start, taps);
    apb.write_check(RegAcqTa, sc.acq_ta, taps);
    apb.write_check(RegTaMax, sc.ta_max, taps);
    apb.write_check(RegTaCtrl, {
                    sc.ta_erase, 7'd0, 8'(TaReleaseWords), 8'(sc.ta_assert), 8'(sc.ta_thresh)},
                    taps);
    if (sc.dc_mu_pre >= 0) apb.write_check(RegDcCtrl, 32'h60 | sc.dc_mu_pre, taps);
    apb.write_check(RegTarget, {10'd0, 6'(sc.g2), 2'd0, 6'(sc.g1), 2'd0, 6'(sc.g0)}, taps);
    foreach (reg_addr[i]) apb.write_check(reg_addr[i], reg_data[i], taps);
    if (sc.gain_init_percent != 0) apb.write_check(RegAgcCtrl, scaled_gain(), taps);
    if (sc.lms_mu >= 0) apb.write_check(RegLmsMu, sc.lms_mu, taps);
    if (sc.acq_lms >= 0) apb.write_check(RegAcqLms, sc.acq_lms, taps);
    if ($value$plusargs("acq_dft=%h", value)) apb.write_check(RegAcqDft, value, taps);
    if ($value$plusargs("loop_gains=%h", value)) apb.write_check(RegLoopGains, value, taps);
    apb.write_check(RegIrqEnable, EvAll, taps);
    apb.write_check(RegCtrl, CtrlEnable, taps);
  endtask

  // AGC_CTRL of the register file with GAIN_INIT scaled away from the
  // trained gain
  function bit [31:0] scaled_gain();
    bit [31:0] value;
    int        gain;
    value = 32'h440200;
    foreach (reg_addr[i]) if (reg_addr[i] == RegAgcCtrl) value = reg_data[i];
    gain = int'(value[11:0]) * int'(sc.gain_init_percent) / 100;
    if (gain < 1) gain = 1;
    if (gain > 4095) gain = 4095;
    return {value[31:12], 12'(gain)};
  endfunction

  // ACQ_TRACK as written by the register file, else its reset value
  function int unsigned acq_track();
    int unsigned value;
    value = rfl_tb_regmap::reset_value(RegAcqTrack, lanes, taps, depth);
    foreach (reg_addr[i]) if (reg_addr[i] == RegAcqTrack) value = reg_data[i] & 32'hFFFF;
    return value;
  endfunction

  task push(rfl_tb_desc desc);
    apb.write(RegDescPush, desc.word());
    if (desc.first) pushed_reads++;
  endtask

  // Push whose setup phase follows the access that just ended
  task push_now(rfl_tb_desc desc);
    bit [31:0] rdata;
    bit        err;
    apb.access(1, RegDescPush, desc.word(), 4'hF, rdata, err, 1);
    rfl_tb_log::check(!err, "DESC_PUSH right after an access refused");
    if (desc.first) pushed_reads++;
  endtask

  // ===========================================================================
  // Configuration lock
  // ===========================================================================

  function bit lock_kind();
    return kind inside {KindLockFlush, KindFormat, KindAbortPush, KindDropPush, KindRstDrain} ||
        sc.abort_early || lock_poll;
  endfunction

  // STATUS.CFG_LOCKED against the reads pushed and the model's finished
  // reads, where the model is certain at both ends of the access
  task lock_check(string where);
    bit [31:0] data;
    int        start_clock;
    int        end_clock;
    int        least;
    int        most;
    start_clock = afe.clock;
    apb.read(RegStatus, data);
    end_clock = afe.clock;
    // The model places an APB reset at its planned clock, but it is applied
    // only after the access that spans that clock, so such a read is not judged
    if (model.epoch_at(start_clock) != model.epoch_at(end_clock)) return;
    least = model.finished_min(start_clock, sb.left_clock);
    most  = model.finished_max(end_clock, sb.left_clock);
    if (most < pushed_reads) begin
      lock_set_checks++;
      rfl_tb_log::check(data[StatusCfgLocked], $sformatf(
                        "%s: CFG_LOCKED clear at clock %0d, %0d reads pushed, at most %0d finished",
                        where,
                        end_clock,
                        pushed_reads,
                        most
                        ));
    end else if (least >= pushed_reads) begin
      lock_clear_checks++;
      rfl_tb_log::check(!data[StatusCfgLocked], $sformatf(
                        "%s: CFG_LOCKED set at clock %0d, %0d reads pushed and finished",
                        where,
                        start_clock,
                        pushed_reads
                        ));
    end
  endtask

  task wait_checking(int clock);
    while (afe.clock < clock) begin
      if (level_poll && afe.started) poll_level();
      if (lock_kind() && afe.started) begin
        lock_check("polled");
        if (lock_poll && irq_poll) poll_irq();
      end else if ((irq_poll || cfg_poke) && afe.started) begin
        if (irq_poll) poll_irq();
        if (cfg_poke) poke_cfg();
      end else @(posedge afe_vif.clk);
    end
  endtask

  // The read is judged only when it falls wholly inside the clocks over
  // which the model holds the level, with slack for the pclk view
  task poll_level();
    bit [31:0] data;
    int        k;
    k = level_next;
    if (k >= sc.frags.size() || afe.clock < sc.frags[k].rise_clock + rfl_tb_model::LevelClocks)
      return;
    level_next++;
    apb.read(RegDescLevel, data);
    if (afe.clock + SlackClocks > model.level_until[k]) return;
    level_checks++;
    rfl_tb_log::check(int'(data[3:0]) == model.rise_level[k], $sformatf(
                      "DESC_LEVEL %0d at clock %0d after the gate rise of fragment %0d at %0d, expected %0d",
                      data[3:0],
                      afe.clock,
                      k,
                      sc.frags[k].rise_clock,
                      model.rise_level[k]
                      ));
  endtask

  // A CFG write while the lock is closed is refused and changes nothing. The
  // lock is certain only when the model cannot have finished every pushed
  // read by the end of the accesses, because a sector held by the LDPC can
  // leave during them. A write taken after the lock opened is undone at
  // once, before any read is pushed. IRQ_ENABLE, which is no CFG register,
  // is written between them.
  task poke_cfg();
    bit [11:0] addr;
    bit [31:0] old_value;
    bit [31:0] new_value;
    bit [31:0] value;
    bit [31:0] rdata;
    bit        err;
    bit        locked;
    if (model.finished_max(afe.clock + 4 * SlackClocks, sb.left_clock) >= pushed_reads) begin
      @(posedge afe_vif.clk);
      return;
    end
    addr = cfg_address();
    apb.read(addr, old_value);
    value = ~old_value;
    if (addr == RegSectorBits) value = sc.sector_bits == 4096 ? 8192 : 4096;
    apb.access(1, addr, value, 4'hF, rdata, err);
    apb.read(addr, new_value);
    locked = model.finished_max(afe.clock, sb.left_clock) < pushed_reads;
    if (locked) cfg_refused++;
    rfl_tb_log::check((err || !locked) && (!err || new_value == old_value), $sformatf(
                      "CFG write 0x%03h = 0x%08h during a read: pslverr %0b, 0x%08h read before, 0x%08h read after",
                      addr,
                      value,
                      err,
                      old_value,
                      new_value
                      ));
    if (!err) apb.write(addr, old_value);
    apb.write_check(RegIrqEnable, 32'(rng.next64()) & EvAll, taps);
    apb.write_check(RegIrqEnable, EvAll, taps);
  endtask

  function bit [11:0] cfg_address();
    bit [11:0] fixed[$];
    int        pick;
    fixed = '{
        RegSectorBits,
        RegSyncPattern,
        RegSyncCtrl,
        RegSyncWindow,
        RegAcqDft,
        RegAcqTrack,
        RegAcqLms,
        RegAcqTa,
        RegAcqGear,
        RegOmegaNom,
        RegLoopGains,
        RegLockCtrl,
        RegZpsTrim,
        RegTimNorm,
        RegTimSnrThresh,
        RegTimSnrGain,
        RegAgcTarget,
        RegAgcCtrl,
        RegDcCtrl,
        RegTaCtrl,
        RegTaMax,
        RegLmsMu,
        RegTarget,
        RegLlrScale
    };
    pick = int'(rng.below(fixed.size() + 5));
    case (pick - fixed.size())
      0: return RegFirTap + 12'(4 * rng.below(taps));
      1: return RegTimSlope + 12'(4 * rng.below(TimSlopeRegs));
      2: return RegPdnpPred + 12'(4 * rng.below(PdnpClasses));
      3: return RegPdnpWeight + 12'(4 * rng.below(PdnpClasses));
      4: return RegBranchM + 12'(4 * rng.below(Branches));
      default: return fixed[pick];
    endcase
  endfunction

  // Each event bit seen set is counted and cleared
  task poll_irq();
    bit [31:0] data;
    apb.read(RegIrqStatus, data);
    data &= EvAll;
    if (data == 0) return;
    for (int e = 0; e < EventBits; e++) if (data[e]) irq_seen[e]++;
    irq_seen_mask |= data;
    apb.write(RegIrqStatus, data);
  endtask

  // Instances of every event against the model. Two instances of one event
  // are never closer than a poll in the cases that count them.
  function void count_events(bit [31:0] status);
    int seen;
    int least;
    int most;
    for (int e = 0; e < EventBits; e++) begin
      if (model.events_may[e]) continue;
      seen  = irq_seen[e] + int'(status[e]);
      least = model.ev_count[e];
      most  = model.ev_count[e];
      if (e == EvOverflow) begin
        least = sb.obs_overflow;
        most  = sb.obs_overflow;
      end
      if (e == EvTa) least = most - (model.ta_count_max - model.ta_count_min);
      rfl_tb_log::check(
          seen >= least && seen <= most, $sformatf(
          "event %0d seen %0d times in IRQ_STATUS, expected %0d to %0d", e, seen, least, most));
    end
  endfunction

  function int next_rise();
    foreach (sc.frags[k]) if (sc.frags[k].rise_clock > afe.clock) return sc.frags[k].rise_clock;
    return afe.length();
  endfunction

  // A CFG write while the model holds the lock closed for certain
  task cfg_locked();
    int other;
    other = sc.sector_bits == 4096 ? 8192 : 4096;
    rfl_tb_log::check(model.finished_max(afe.clock + SlackClocks, sb.left_clock) < pushed_reads,
                      "scenario: the lock is not certain to be closed at a locked write");
    lock_check("before a locked write");
    if (kind == KindFormat)
      rfl_tb_log::check(sb.obs_sectors == 0, "read A's sectors left before the locked write");
    apb.write(RegSectorBits, other, 1);
    apb.expect_read(RegSectorBits, sc.sector_bits, 32'hFFFF, "after a locked write");
    apb.write(RegSyncWindow, 32'h01000040, 1);
    apb.expect_read(RegSyncWindow, (sc.win_end << 16) | sc.win_start, 32'hFFFFFFFF,
                    "after a locked write");
  endtask

  // Wait until every pushed read has finished for certain, then the lock must
  // be open and a CFG write taken. A descriptor given with its own sector
  // length is pushed after that length is written.
  task cfg_unlock(rfl_tb_desc desc);
    int rise;
    int deadline;
    int other;
    rise     = next_rise();
    deadline = rise - 64;
    while (model.finished_min(
        afe.clock, sb.left_clock
    ) < pushed_reads && afe.clock < deadline)
      lock_check("waiting for the lock to open");
    rfl_tb_log::check(model.finished_min(afe.clock, sb.left_clock) >= pushed_reads, $sformatf(
                      "reads still unfinished at clock %0d, before the next rise", afe.clock));
    lock_check("after every read finished");
    if (desc != null && desc.omega_nom != 0.0)
      apb.write_check(RegOmegaNom, 32'(longint'(desc.omega_nom * real'(1 << 24))), taps);
    if (desc != null && desc.sector_bits != 0) begin
      apb.write_check(RegSectorBits, desc.sector_bits, taps);
    end else begin
      other = sc.sector_bits == 4096 ? 8192 : 4096;
      apb.write_check(RegSectorBits, other, taps);
      apb.write_check(RegSectorBits, sc.sector_bits, taps);
    end
    if (desc == null) return;
    push(desc);
    rfl_tb_log::check(afe.clock < rise, $sformatf(
                      "push at clock %0d, after the rise at %0d", afe.clock, rise));
    lock_check("after the push");
    apb.write(RegSyncPattern, ~sc.sync_pattern, 1);
    apb.expect_read(RegSyncPattern, sc.sync_pattern, 32'hFFFFFFFF, "locked again");
  endtask

  task firmware();
    bit        has_first;
    bit [31:0] data;

    apb.expect_read(RegId, IdValue, 32'hFFFFFFFF, "ID");
    apb.expect_read(RegBuild, {8'd0, 8'(depth), 8'(taps), 8'(lanes)}, 32'h00FFFFFF, "BUILD");

    if (kind == KindRegs) begin
      afe.started = 1;
      register_checks();
      return;
    end

    configure();
    has_first = 0;
    foreach (sc.start_descs[i]) begin
      push(sc.start_descs[i]);
      has_first |= sc.start_descs[i].first;
    end
    apb.expect_read(RegDescLevel, sc.start_descs.size(), 32'hF, "DESC_LEVEL after pushes");
    if (kind == KindFifoFull) begin
      apb.write(RegDescPush, sc.new_desc(lanes, 1, 1, 0).word(), 1);
      apb.expect_read(RegDescLevel, DescDepth, 32'hF, "DESC_LEVEL after a push to a full FIFO");
    end

    // configuration lock while a read is pushed
    if (has_first) begin
      apb.read(RegStatus, data);
      rfl_tb_log::check(data[StatusCfgLocked], "CFG_LOCKED clear after a first descriptor");
      apb.write(RegSyncPattern, ~sc.sync_pattern, 1);
      apb.expect_read(RegSyncPattern, sc.sync_pattern, 32'hFFFFFFFF, "locked");
    end

    afe.started = 1;
    for (int i = 0; i < sc.actions.size(); i++) begin
      rfl_tb_action action;
      action = next_action(i);
      wait_checking(action.clock);
      do_action(action);
    end

    wait_checking(afe.length());
    while (!sb.complete() && afe.clock < afe.length() + 20000) begin
      if (irq_poll) poll_irq();
      else @(posedge afe_vif.clk);
    end
    repeat (64) @(posedge apb_vif.pclk);
  endtask

  function rfl_tb_action next_action(int i);
    rfl_tb_action sorted[$];
    sorted = sc.actions;
    sorted.sort(a) with (a.clock);
    return sorted[i];
  endfunction

  task do_action(rfl_tb_action action);
    rfl_tb_desc probe;
    bit [31:0] data;
    case (action.kind)
      ActPush: push(action.desc);
      ActCfgLocked: cfg_locked();
      ActCfgUnlock: cfg_unlock(action.desc);
      ActDisable: apb.write(RegCtrl, 32'h0);

      // The descriptor pushed while ENABLE was clear must still be queued
      ActEnable: begin
        apb.expect_read(RegDescLevel, 1, 32'hF, "DESC_LEVEL after a gate rise with ENABLE clear");
        apb.write(RegCtrl, CtrlEnable);
      end

      ActRstChan: begin
        #(rng.below(2000) * 1ps);
        rst_vif.rst_n = 1'b0;
        wait_chan_reset_seen();
        probe = sc.new_desc(lanes, 0, 0, 0);
        apb.write(RegDescPush, probe.word(), 1);
        apb.expect_read(RegDescLevel, 0, 32'hF, "DESC_LEVEL in channel reset");
        // Released with the read gate still high, which is not a rise
        afe.wait_clock(action.clock + action.hold);
        if (kind == KindChanDrain)
          rfl_tb_log::check(sb.obs_sectors == 0,
                            "read A left the buffer before the channel reset ended");
        else
          rfl_tb_log::check(afe_vif.rd_gate === 1'b1, "read gate low at the channel reset release");
        @(posedge apb_vif.pclk);
        #(1ns);
        rst_vif.rst_n = 1'b1;
        foreach (action.after[i]) push_first_cycle(action.after[i]);
        if (kind == KindChanEdge)
          apb.expect_read(RegDescLevel, action.after.size(), 32'hF,
                          "DESC_LEVEL after the channel reset");
      end

      // Released one clock before the gate rises, with the gate low
      ActRstRise: begin
        #(rng.below(2000) * 1ps);
        rst_vif.rst_n = 1'b0;
        wait_chan_reset_seen();
        afe.wait_clock(sc.frags[action.frag+1].rise_clock - 1);
        #(1ns);
        rfl_tb_log::check(afe_vif.rd_gate === 1'b0, "read gate high at the channel reset release");
        rst_vif.rst_n = 1'b1;
        wait_chan_ready();
      end

      ActRstApb: begin
        if (action.cycles > 0) begin
          apb_pulse(action.cycles);
        end else begin
          if (kind != KindApbEdge) @(posedge apb_vif.pclk);
          #(rng.below(2000) * 1ps);
          rst_vif.presetn = 1'b0;
          apb_reset_start = afe.clock;
          pushed_reads    = 0;
          if (kind inside {KindApbEdge, KindRstDrain}) access_in_reset();
          afe.wait_clock(action.clock + action.hold);
          @(posedge apb_vif.pclk);
          #(1ns);
          rst_vif.presetn = 1'b1;
        end
        apb_reset_end = afe.clock;
        first_cycle_push(action.after[0]);
        apb.expect_read(RegSectorBits, 32'h8000, 32'hFFFF, "reset value after the APB reset");
        apb.expect_read(RegCtrl, 32'h0, 32'h1, "CTRL after the APB reset");
        apb.expect_read(RegDescLevel, 0, 32'hF, "DESC_LEVEL after the APB reset");
        configure();
        if (kind == KindApbEdge) begin
          apb.read(RegIrqStatus, data);
          rfl_tb_log::info(
              $sformatf("reset at %0d clocks from the rise: IRQ_STATUS 0x%03h", action.offset, data
              ));
        end
        foreach (action.after[i]) begin
          if (action.after[i].sector_bits != 0)
            apb.write_check(RegSectorBits, action.after[i].sector_bits, taps);
          push(action.after[i]);
        end
        if (kind inside {KindRstDrain, KindRstFormat})
          rfl_tb_log::check(sb.obs_sectors == 0, "read A left the buffer before read B was pushed");
      end

      ActAbort: begin
        apb.write(RegCtrl, CtrlEnable | CtrlAbort);
        apb.expect_read(RegCtrl, CtrlEnable, 32'hFFFFFFFF, "CTRL after ABORT");
        afe.wait_clock(afe.clock + SlackClocks);
        foreach (action.after[i]) push(action.after[i]);
      end

      ActAbortPush: begin
        if (action.lead_ps > 0) begin
          abort_before_rise(action);
        end else begin
          rfl_tb_log::info($sformatf(
                           "CTRL.ABORT at clock %0d, restart read pushed %0d pclk cycles after it",
                           afe.clock,
                           action.cycles
                           ));
          apb.write(RegCtrl, CtrlEnable | CtrlAbort);
          repeat (action.cycles) @(posedge apb_vif.pclk);
          push_now(action.after[0]);
          apb.expect_read(RegCtrl, CtrlEnable, 32'hFFFFFFFF, "CTRL after ABORT");
        end
      end

      default: ;
    endcase
  endtask

  // CTRL.ABORT and the restart push in the next access, which starts at the
  // last pclk edge that still leaves lead_ps from the end of the push to the
  // clk edge that first samples the gate of the action's fragment high.
  // DESC_LEVEL is read a little after that rise.
  task abort_before_rise(rfl_tb_action action);
    realtime        rise_edge;
    realtime        start;
    realtime        pclk_period;
    realtime        abort_end;
    realtime        push_end;
    bit      [31:0] rdata;
    bit             err;
    int             rise;
    int             level;
    rise      = sc.frags[action.frag].rise_clock;
    rise_edge = afe.first_edge + real'(rise + 1) * afe.period;
    @(posedge apb_vif.pclk);
    start = $realtime;
    @(posedge apb_vif.pclk);
    pclk_period = $realtime - start;
    while (rise_edge - ($realtime + 5 * pclk_period) >= real'(action.lead_ps))
      @(posedge apb_vif.pclk);
    rfl_tb_log::check(rise_edge - ($realtime + 4 * pclk_period) >= real'(action.lead_ps), $sformatf(
                      "CTRL.ABORT for the rise at clock %0d started too late", rise));

    apb.access(1, RegCtrl, CtrlEnable | CtrlAbort, 4'hF, rdata, err, 1);
    abort_end = $realtime;
    rfl_tb_log::check(!err, "CTRL.ABORT before a gate rise refused");
    push_now(action.after[0]);
    push_end = $realtime;
    rfl_tb_log::info($sformatf(
                     "rise at clock %0d: ABORT ended %0.2f and the push %0.2f clk cycles before it",
                     rise,
                     (rise_edge - abort_end) / afe.period,
                     (rise_edge - push_end) / afe.period
                     ));

    level = model.rise_level[action.frag];
    rfl_tb_log::check(
        model.level_until[action.frag] >= rise + rfl_tb_model::LevelClocks + 2 * SlackClocks,
        $sformatf("model: no certain DESC_LEVEL after the rise at clock %0d", rise));
    afe.wait_clock(rise + rfl_tb_model::LevelClocks);
    apb.expect_read(RegDescLevel, level, 32'hF, "DESC_LEVEL after the gate rise");
    apb.expect_read(RegCtrl, CtrlEnable, 32'hFFFFFFFF, "CTRL after ABORT");
  endtask

  // presetn_ni alone for a number of pclk cycles, placed between two clk
  // edges so that the channel sees only the synchronized request. Both
  // edges of the pulse fall 100 ps after a pclk edge.
  task apb_pulse(int cycles);
    realtime clk_edge;
    @(posedge afe_vif.clk);
    clk_edge = $realtime;
    @(posedge apb_vif.pclk);
    #(100ps);
    rst_vif.presetn = 1'b0;
    apb_reset_start = afe.clock;
    pushed_reads    = 0;
    repeat (cycles) @(posedge apb_vif.pclk);
    #(100ps);
    rfl_tb_log::check($realtime - clk_edge < afe.period, $sformatf(
                      "a clk edge falls inside the presetn_ni pulse of %0d pclk cycles", cycles));
    rst_vif.presetn = 1'b1;
  endtask

  // Accesses while presetn_ni is low end with PSLVERR and change nothing
  task access_in_reset();
    bit [31:0] data;
    bit        err;
    apb.access(0, RegId, 32'h0, 4'h0, data, err);
    rfl_tb_log::check(err, "ID read taken during the APB reset");
    apb.access(1, RegDescPush, sc.new_desc(lanes, 1, 1, 0).word(), 4'hF, data, err);
    rfl_tb_log::check(err, "DESC_PUSH taken during the APB reset");
  endtask

  // RW write in the first pclk cycle after the APB reset ends. Its setup
  // phase falls inside the register block's reset, so it must be refused.
  task first_cycle_write();
    bit [31:0] rdata;
    bit        err;
    apb.access(1, RegIrqEnable, EvAll, 4'hF, rdata, err, 1);
    rfl_tb_log::check(err, "IRQ_ENABLE write in the first cycle after the APB reset taken");
    apb.expect_read(RegIrqEnable, 32'h0, 32'hFFFFFFFF, "after a write refused in reset");
    apb.write_check(RegIrqEnable, EvAll, taps);
  endtask

  // The same for a descriptor push
  task first_cycle_push(rfl_tb_desc desc);
    bit [31:0] rdata;
    bit        err;
    apb.access(1, RegDescPush, desc.word(), 4'hF, rdata, err, 1);
    rfl_tb_log::check(err, "DESC_PUSH in the first cycle after the APB reset taken");
    apb.expect_read(RegDescLevel, 0, 32'hF, "DESC_LEVEL after a push refused in reset");
  endtask

  // ===========================================================================
  // End of run
  // ===========================================================================

  task end_checks();
    bit [31:0] events;
    bit [31:0] data;
    bit [31:0] status;

    sb.final_check();
    events = model.events;
    if (sb.obs_overflow > 0) events[EvOverflow] = 1'b1;

    apb.read(RegIrqStatus, data);
    status = data;
    if (irq_poll) begin
      count_events(status);
      data |= irq_seen_mask;
    end
    rfl_tb_log::check((data & ~model.events_may) == (events & ~model.events_may), $sformatf(
                      "IRQ_STATUS 0x%03h, expected 0x%03h (bits 0x%03h either way)",
                      data,
                      events,
                      model.events_may
                      ));
    events = status & EvAll;
    rfl_tb_log::check(apb_vif.irq === |(events & EvAll), "irq_o differs from IRQ_STATUS");
    if (model.apb_reset_clock >= 0) begin
      count_window(RegCntSectors, 0, 0, "CNT_SECTORS");
      count_window(RegCntTrunc, 1, 0, "CNT_TRUNC");
      count_window(RegCntOverflow, 0, 1, "CNT_OVERFLOW");
    end else begin
      apb.expect_read(RegCntSectors, model.cnt_sectors, 32'hFFFFFFFF, "CNT_SECTORS");
      apb.expect_read(RegCntSectors, sb.counted_sectors, 32'hFFFFFFFF, "CNT_SECTORS against port");
      apb.expect_read(RegCntOverflow, sb.counted_overflow, 32'hFFFFFFFF, "CNT_OVERFLOW");
      apb.expect_read(RegCntTrunc, model.cnt_trunc, 32'hFFFFFFFF, "CNT_TRUNC");
    end
    apb.expect_read(RegCntSyncTimeout, model.cnt_sync_timeout, 32'hFFFFFFFF, "CNT_SYNC_TIMEOUT");
    apb.read(RegCntTa, data);
    rfl_tb_log::check(
        int'(data) >= model.cnt_ta - (model.ta_count_max - model.ta_count_min) &&
                      int'(data) <= model.cnt_ta,
        $sformatf(
        "CNT_TA %0d, expected %0d to %0d",
        data,
        model.cnt_ta - (model.ta_count_max - model.ta_count_min),
        model.cnt_ta
        ));
    apb.expect_read(RegCntDiscard, model.cnt_discard, 32'hFFFFFFFF, "CNT_DISCARD");
    apb.expect_read(RegDescLevel, model.desc_level, 32'hF, "DESC_LEVEL");

    if (cfg_poke) begin
      rfl_tb_log::info($sformatf("%0d CFG writes refused during reads", cfg_refused));
      rfl_tb_log::check(cfg_refused > 0, "no CFG write was made during a read");
    end
    if (lock_kind()) begin
      lock_check("at the end");
      rfl_tb_log::info(
          $sformatf(
          "CFG_LOCKED checked %0d times set, %0d times clear", lock_set_checks, lock_clear_checks));
      rfl_tb_log::check(lock_set_checks > 0 && lock_clear_checks > 0,
                        "CFG_LOCKED was not checked both set and clear");
    end
    if (level_poll) begin
      rfl_tb_log::info($sformatf("DESC_LEVEL judged after %0d gate rises", level_checks));
      rfl_tb_log::check(level_checks > 0, "DESC_LEVEL was not judged after any gate rise");
    end
    if (lock_poll) begin
      bit [31:0] kept;
      apb.read(RegSectorBits, kept);
      apb.write_check(RegSectorBits, kept == 4096 ? 8192 : 4096, taps);
      apb.write_check(RegSectorBits, kept, taps);
    end
    apb.read(RegStatus, data);
    rfl_tb_log::check(!data[StatusChanReset], "STATUS.CHAN_RESET set at the end");
    rfl_tb_log::check(!data[StatusCfgLocked], "STATUS.CFG_LOCKED set after every read finished");
    // With detector errors counted the mark itself can hold errors, so the
    // expected distance comes from the framer's own input decisions
    if (model.reads.size() > 0) begin
      int expected_errs;
      expected_errs = model.sync_errs;
      if (sb.count_errors) begin
        rfl_tb_mark_check marks;
        marks         = new(sc);
        expected_errs = marks.expected(model.sync_errs);
        rfl_tb_log::check(rfl_tb_mark_log::start.size() > 0, "mark probe saw no fragment");
      end
      rfl_tb_log::check(data[5:4] == 2'(expected_errs), $sformatf(
                        "STATUS.SYNC_ERRS %0d, expected %0d", data[5:4], expected_errs));
    end

    // A channel reset after the last capture reloads the FIR_TAP reset
    // values, so the kinds with one are left out of the reload check
    irq_enable_checks(events);
    if (!(kind inside {KindRegs, KindRstChan, KindRstRise, KindChanEdge, KindChanDrain}))
      fir_reload_check();

    // clear the events and counters
    apb.write(RegIrqStatus, events);
    apb.expect_read(RegIrqStatus, 32'h0, 32'hFFFFFFFF, "after W1C");
    repeat (2) @(posedge apb_vif.pclk);
    rfl_tb_log::check(apb_vif.irq === 1'b0, "irq_o set after IRQ_STATUS was cleared");
    apb.write(RegCtrl, CtrlEnable | CtrlCntClear);
    repeat (64) @(posedge apb_vif.pclk);
    apb.expect_read(RegCntSectors, 32'h0, 32'hFFFFFFFF, "CNT_SECTORS after CNT_CLEAR");
    apb.expect_read(RegCntTrunc, 32'h0, 32'hFFFFFFFF, "CNT_TRUNC after CNT_CLEAR");
    apb.expect_read(RegCntDiscard, 32'h0, 32'hFFFFFFFF, "CNT_DISCARD after CNT_CLEAR");
    apb.expect_read(RegCntOverflow, 32'h0, 32'hFFFFFFFF, "CNT_OVERFLOW after CNT_CLEAR");
    apb.expect_read(RegCntSyncTimeout, 32'h0, 32'hFFFFFFFF, "CNT_SYNC_TIMEOUT after CNT_CLEAR");
    apb.expect_read(RegCntTa, 32'h0, 32'hFFFFFFFF, "CNT_TA after CNT_CLEAR");
  endtask

  // irq_o with only the clear bits of IRQ_STATUS enabled, then one set bit
  task irq_enable_checks(bit [31:0] events);
    bit [31:0] one;
    if (events == 0) return;
    one = events & (~events + 32'h1);
    apb.write_check(RegIrqEnable, ~events & EvAll, taps);
    repeat (2) @(posedge apb_vif.pclk);
    rfl_tb_log::check(
        apb_vif.irq === 1'b0, $sformatf(
        "irq_o set with IRQ_STATUS 0x%03h and IRQ_ENABLE 0x%03h", events, ~events & EvAll));
    apb.write_check(RegIrqEnable, one, taps);
    repeat (2) @(posedge apb_vif.pclk);
    rfl_tb_log::check(apb_vif.irq === 1'b1, $sformatf(
                      "irq_o clear with IRQ_STATUS 0x%03h and IRQ_ENABLE 0x%03h", events, one));
    apb.write_check(RegIrqEnable, EvAll, taps);

    // W1C of one bit leaves the others
    apb.write(RegIrqStatus, one);
    apb.expect_read(RegIrqStatus, events & ~one, 32'hFFFFFFFF, "after W1C of one bit");
  endtask

  // CTRL.FIR_RELOAD puts back the taps captured at the last read start,
  // which are the FIR_TAP values the firmware wrote
  task fir_reload_check();
    bit [31:0] data;
    int        moved;
    moved = 0;
    for (int i = 0; i < int'(taps); i++) begin
      apb.read(RegFirAdapt + 12'(4 * i), data);
      if ((data & 32'h3FF) != (fir_tap(i) & 32'h3FF)) moved++;
    end
    apb.write(RegCtrl, CtrlEnable | CtrlFirReload);
    repeat (64) @(posedge apb_vif.pclk);
    for (int i = 0; i < int'(taps); i++)
      apb.expect_read(RegFirAdapt + 12'(4 * i), fir_tap(i), 32'h3FF, "FIR_ADAPT after FIR_RELOAD");
    rfl_tb_log::info($sformatf("FIR_RELOAD checked, %0d adapted taps had moved", moved));
  endtask

  function bit [31:0] fir_tap(int i);
    bit [31:0] value;
    value = rfl_tb_regmap::reset_value(RegFirTap + 12'(4 * i), lanes, taps, depth);
    foreach (reg_addr[r]) if (reg_addr[r] == RegFirTap + 12'(4 * i)) value = reg_data[r];
    return value;
  endfunction

  // The APB reset clears the sector counters. A sector that left while it
  // was asserted may or may not be counted.
  task count_window(bit [11:0] addr, bit trunc_only, bit overflow_only, string name);
    bit [31:0] data;
    int        least;
    int        most;
    least = sb.sent_since(apb_reset_end + SlackClocks, trunc_only, overflow_only);
    most  = sb.sent_since(apb_reset_start, trunc_only, overflow_only);
    apb.read(addr, data);
    rfl_tb_log::check(int'(data) >= least && int'(data) <= most, $sformatf(
                      "%s %0d after the APB reset, expected %0d to %0d", name, data, least, most));
  endtask

  // ===========================================================================
  // Register checks
  // ===========================================================================

  task register_checks();
    bit         [31:0] data;
    bit         [31:0] value;
    bit         [11:0] addr;
    rfl_tb_desc        desc;
    int                bad_frag;
    bit                err;

    reset_sweep("after reset");

    // unmapped addresses
    unmapped(12'h038);
    unmapped(12'h050);
    unmapped(12'h0CC);
    unmapped(12'h300);
    unmapped(12'hFFC);
    if (taps < MaxTaps) begin
      unmapped(RegFirTap + 12'(4 * taps));
      unmapped(RegFirAdapt + 12'(4 * taps));
    end

    // read-write fields
    apb.write_check(RegSectorBits, 4096 + 16 * lanes, taps);
    apb.write_check(RegSyncPattern, 32'(rng.next64()), taps);
    apb.write_check(RegSyncCtrl, 32'h218, taps);
    apb.write_check(RegSyncWindow, 32'h03000120, taps);
    apb.write_check(RegAcqDft, {16'(32 * lanes), 16'(8 * lanes)}, taps);
    apb.write_check(RegAcqTrack, 40 * lanes, taps);
    apb.write_check(RegAcqLms, 80 * lanes, taps);
    apb.write_check(RegAcqTa, 12 * lanes, taps);
    apb.write_check(RegOmegaNom, 32'hFFFFFFFF, taps);
    apb.write_check(RegLoopGains, 32'hFFFF1234, taps);
    apb.write_check(RegLockCtrl, 32'hFFFF3020, taps);
    apb.write_check(RegZpsTrim, 32'hFFFFFF85, taps);
    apb.write_check(RegAgcTarget, 32'hFFFF0500, taps);
    apb.write_check(RegAgcCtrl, 32'hFFFFFFFF, taps);
    apb.write_check(RegDcCtrl, 32'hFFFFFF75, taps);
    apb.write_check(RegTaCtrl, 32'hFFFFFFFF, taps);
    apb.write_check(RegTaMax, 32'hFFFF0123, taps);
    apb.write_check(RegLmsMu, 32'hFFFFFFF6, taps);
    apb.write_check(RegTarget, 32'hFFFFFFFF, taps);
    apb.write_check(RegLlrScale, 32'hFFFFFFF5, taps);
    apb.write_check(RegTimNorm, 32'(rng.next64()), taps);
    apb.write_check(RegTimSnrThresh, 32'(rng.next64()), taps);
    apb.write_check(RegTimSnrGain, 32'(rng.next64()), taps);
    for (int r = 0; r < int'(TimSlopeRegs); r++)
      apb.write_check(RegTimSlope + 12'(4 * r), 32'(rng.next64()), taps);
    apb.write_check(RegIrqEnable, 32'hFFFFFFFF, taps);
    for (int i = 0; i < int'(taps); i++)
      apb.write_check(RegFirTap + 12'(4 * i), 32'(rng.next64()), taps);
    for (int c = 0; c < int'(PdnpClasses); c++) begin
      apb.write_check(RegPdnpPred + 12'(4 * c), 32'(rng.next64()), taps);
      apb.write_check(RegPdnpWeight + 12'(4 * c), 32'(rng.next64()), taps);
    end
    for (int t = 0; t < int'(Branches); t++)
      apb.write_check(RegBranchM + 12'(4 * t), 32'(rng.next64()), taps);
    rfl_tb_log::check(apb_vif.irq === 1'b0, "irq_o set with IRQ_STATUS clear");

    // byte strobes
    apb.write(RegSyncPattern, 32'h11223344);
    apb.write(RegSyncPattern, 32'hAABBCCDD, 0, 4'b0010);
    apb.expect_read(RegSyncPattern, 32'h1122CC44, 32'hFFFFFFFF, "pstrb 0010");

    // read-only and write-only
    refused_write(RegId, 32'h0, IdValue);
    refused_write(RegBuild, 32'h0, {8'd0, 8'(depth), 8'(taps), 8'(lanes)});
    refused_write(RegDescLevel, 32'h3, 32'h0);
    refused_write(RegCntSectors, 32'h5, 32'h0);
    refused_write(RegCntDiscard, 32'h5, 32'h0);
    refused_write(RegFirAdapt, 32'h5, 32'h0);
    apb.write(RegStatus, 32'h0, 1);
    apb.expect_read(RegDescPush, 32'h0, 32'hFFFFFFFF, "DESC_PUSH reads 0");

    // field checks, including a partial strobe checked on the merged value
    apb.write(RegSectorBits, 32'h1000);
    refused_write(RegSectorBits, 4096 - lanes, 32'h1000);
    refused_write(RegSectorBits, 40960 + lanes, 32'h1000);
    refused_write(RegSectorBits, 4096 + lanes / 2, 32'h1000);
    apb.write(RegSectorBits, 32'h00000001, 1, 4'b0001);
    apb.expect_read(RegSectorBits, 32'h1000, 32'hFFFF, "merged strobe refused");
    apb.write(RegSyncCtrl, 32'h110);
    refused_write(RegSyncCtrl, 32'h107, 32'h110);
    refused_write(RegSyncCtrl, 32'h121, 32'h110);
    refused_write(RegSyncCtrl, 32'h310, 32'h110);
    apb.write(RegSyncWindow, 32'h02400100);
    refused_write(RegSyncWindow, 32'h01000100, 32'h02400100);
    refused_write(RegSyncWindow, 32'h01000240, 32'h02400100);
    apb.write(RegAcqDft, 32'h00C00040);
    refused_write(RegAcqDft, 32'h00400040, 32'h00C00040);
    refused_write(RegAcqDft, 32'h00C00041, 32'h00C00040);
    apb.write(RegAcqTrack, 32'h100);
    refused_write(RegAcqTrack, 32'h100 + lanes / 2, 32'h100);
    apb.write(RegAcqLms, 32'h200);
    refused_write(RegAcqLms, 32'h201, 32'h200);
    apb.write(RegAcqTa, 32'h80);
    refused_write(RegAcqTa, 32'h83, 32'h80);
    apb.write_check(RegAcqGear, 32'h300, taps);
    refused_write(RegAcqGear, 32'h300 + lanes / 2, 32'h300);

    // commands read 0
    apb.write(RegCtrl, CtrlAbort | CtrlFirReload | CtrlCntClear);
    apb.expect_read(RegCtrl, 32'h0, 32'hFFFFFFFF, "CTRL pulses");

    apb.write(RegCtrl, CtrlEnable);
    apb.expect_read(RegCtrl, CtrlEnable, 32'hFFFFFFFF, "CTRL.ENABLE");
    apb.write(RegIrqStatus, EvAll);
    apb.expect_read(RegIrqStatus, 32'h0, 32'hFFFFFFFF, "IRQ_STATUS with no event");

    // refused descriptors
    bad_frag = lanes / 2;
    desc     = sc.new_desc(8 * lanes, 0, 0, 0);
    apb.write(RegDescPush, desc.word(), 1, 4'b0111);
    desc = sc.new_desc(0, 1, 1, 0);
    apb.write(RegDescPush, desc.word(), 1);
    desc = sc.new_desc(8 * lanes + bad_frag, 1, 1, 0);
    apb.write(RegDescPush, desc.word(), 1);
    desc = sc.new_desc(8 * lanes, 0, 1, 1);
    apb.write(RegDescPush, desc.word(), 1);
    apb.expect_read(RegDescLevel, 0, 32'hF, "DESC_LEVEL after refused pushes");

    // configuration lock from a first descriptor, FIFO full
    desc = sc.new_desc(8 * lanes, 1, 1, 0);
    push(desc);
    apb.read(RegStatus, data);
    rfl_tb_log::check(data[StatusCfgLocked], "CFG_LOCKED clear after a first descriptor");
    refused_write(RegSectorBits, 32'h2000, 32'h1000);
    apb.read(RegFirTap, value);
    refused_write(RegFirTap, ~value, value);
    apb.write_check(RegIrqEnable, 32'h3, taps);
    for (int i = 1; i < 8; i++) push(sc.new_desc(8 * lanes * (i + 1), 0, 0, 0));
    apb.expect_read(RegDescLevel, 8, 32'hF, "DESC_LEVEL full");
    apb.write(RegDescPush, sc.new_desc(8 * lanes, 0, 0, 0).word(), 1);
    apb.expect_read(RegDescLevel, 8, 32'hF, "DESC_LEVEL after a push to a full FIFO");

    // channel reset alone: FIFO flushed, lock counts cleared, push in the first cycle
    #(rng.below(2000) * 1ps);
    rst_vif.rst_n = 1'b0;
    wait_chan_reset_seen();
    apb.write(RegDescPush, sc.new_desc(8 * lanes, 0, 0, 0).word(), 1);
    apb.expect_read(RegDescLevel, 0, 32'hF, "DESC_LEVEL in channel reset");
    apb.expect_read(RegSectorBits, 32'h1000, 32'hFFFF, "SECTOR_BITS kept by the channel reset");
    repeat (20) @(posedge apb_vif.pclk);
    #(1ns);
    rst_vif.rst_n = 1'b1;
    push_first_cycle(sc.new_desc(8 * lanes, 0, 0, 0));
    apb.expect_read(RegDescLevel, 1, 32'hF, "DESC_LEVEL after the channel reset");
    wait_chan_ready();
    apb.read(RegStatus, data);
    rfl_tb_log::check(!data[StatusCfgLocked], "CFG_LOCKED set after the channel reset");
    repeat (64) @(posedge apb_vif.pclk);
    for (int i = 0; i < int'(taps); i++)
      apb.expect_read(RegFirAdapt + 12'(4 * i), rfl_tb_regmap::reset_value(
                      RegFirAdapt + 12'(4 * i), lanes, taps, depth), 32'h3FF,
                      "FIR_ADAPT after the channel reset");
    apb.write_check(RegSectorBits, 32'h2000, taps);

    // APB reset alone: registers to reset values, FIFO flushed
    @(posedge apb_vif.pclk);
    #(rng.below(2000) * 1ps);
    rst_vif.presetn = 1'b0;
    repeat (20) @(posedge apb_vif.pclk);
    #(1ns);
    rst_vif.presetn = 1'b1;
    first_cycle_write();
    apb.expect_read(RegSectorBits, 32'h8000, 32'hFFFF, "SECTOR_BITS after the APB reset");
    apb.expect_read(RegCtrl, 32'h0, 32'hFFFFFFFF, "CTRL after the APB reset");
    apb.expect_read(RegDescLevel, 0, 32'hF, "DESC_LEVEL after the APB reset");
    apb.write(RegIrqEnable, 32'h0);

    // APB reset alone again: an access whose setup phase follows the
    // refused edges is taken, and every register holds its reset value
    apb.write_check(RegSectorBits, 32'h2000, taps);
    apb.write_check(RegAcqGear, 32'h300, taps);
    apb.write_check(RegFirTap, 32'h3F, taps);
    @(posedge apb_vif.pclk);
    #(rng.below(2000) * 1ps);
    rst_vif.presetn = 1'b0;
    repeat (20) @(posedge apb_vif.pclk);
    #(1ns);
    rst_vif.presetn = 1'b1;
    repeat (ApbResetEdges) @(posedge apb_vif.pclk);
    #(1ns);
    apb.access(0, RegId, 32'h0, 4'h0, data, err, 1);
    rfl_tb_log::check(
        !err && data == IdValue, $sformatf(
        "ID read at the first edge after the APB reset: pslverr %0b, 0x%08h", err, data));
    reset_sweep("after the APB reset");

    afe.wait_clock(afe.length());
  endtask

  // Every mapped register against its reset value
  task reset_sweep(string where);
    bit [31:0] data;
    bit [31:0] value;
    bit [11:0] addr;
    for (int a = 0; a < 12'h300; a += 4) begin
      addr = 12'(a);
      if (!rfl_tb_regmap::mapped(addr, taps)) continue;
      apb.read(addr, data);
      if (addr == RegStatus) begin
        rfl_tb_log::check(data[StatusChanReset] == 0 && data[StatusCfgLocked] == 0, $sformatf(
                          "STATUS %s 0x%08h", where, data));
      end else if (addr >= RegBranchM && addr < RegBranchM + 4 * Branches) begin
        rfl_tb_log::check(data[31:8] == 0 && $signed(data[7:0]) inside {-32, -16, 0, 16, 32},
                          $sformatf("BRANCH_M at 0x%03h %s 0x%08h", addr, where, data));
      end else begin
        value = rfl_tb_regmap::reset_value(addr, lanes, taps, depth);
        rfl_tb_log::check(data == value, $sformatf(
                          "value at 0x%03h %s: 0x%08h, expected 0x%08h", addr, where, data, value));
      end
    end
  endtask

  task unmapped(bit [11:0] addr);
    bit [31:0] data;
    apb.read(addr, data, 1);
    apb.write(addr, 32'hFFFFFFFF, 1);
  endtask

  task refused_write(bit [11:0] addr, bit [31:0] data, bit [31:0] keep);
    apb.write(addr, data, 1);
    apb.expect_read(addr, keep, rfl_tb_regmap::read_mask(addr, taps), "after a refused write");
  endtask
endclass
