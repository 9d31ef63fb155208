// =============================================================================
// rfl_tb_scenario.svh : constrained-random read scenario and its file
// =============================================================================

typedef enum int {
  SyncFound,
  SyncAbsent,
  SyncEither
} rfl_tb_sync_e;

typedef enum int {
  AnchorStart,
  AnchorRise,
  AnchorFall,
  AnchorData
} rfl_tb_anchor_e;

// =============================================================================
// Fragment on the medium
// =============================================================================

class rfl_tb_frag;
  int unsigned         preamble_bits;
  int unsigned         sync_len;
  bit           [31:0] sync_medium;
  int unsigned         data_bits;
  int unsigned         pad_bits;
  int unsigned         gap_clocks;
  bit                  bits          [];
  int unsigned         ta_start      [$ ];
  int unsigned         ta_len        [$ ];
  int                  ta_amp        [$ ];
  bit                  ta_square     [$ ];

  // Samples per bit of the medium under this fragment
  real                 omega;

  // Amplitude drift over the data field, in dB
  real                 ramp_db             = 0.0;
  real                 step_db             = 0.0;

  // Sync outcome: found, absent (SYNC_TIMEOUT) or decided by the design
  rfl_tb_sync_e        sync_state          = SyncFound;
  bit                  rate_err            = 0;

  // Last data bits whose signs are not checked, for a pad below D + U
  int unsigned         free_tail           = 0;

  // Read gate edges found in the waveform
  int                  rise_clock          = -1;
  int                  fall_clock          = -1;

  function bit [31:0] mark();
    return sync_len == 32 ? sync_medium : sync_medium & ((32'h1 << sync_len) - 1);
  endfunction

  // Bit at index i from the first preamble bit, data included
  function bit medium_bit(int i);
    if (i < int'(preamble_bits)) return (i % 4) < 2;
    if (i < int'(preamble_bits + sync_len)) return sync_medium[sync_len-1-(i-preamble_bits)];
    return bits[i-preamble_bits-sync_len];
  endfunction
endclass

// =============================================================================
// Descriptor and timed actions
// =============================================================================

class rfl_tb_desc;
  int unsigned frag_bits;
  bit          first;
  bit          last;
  bit          restart;
  // SECTOR_BITS and OMEGA_NOM written before the push, zero for the
  // scenario's values
  int unsigned sector_bits;
  real         omega_nom;

  function bit [31:0] word();
    return {5'd0, restart, last, first, frag_bits[23:0]};
  endfunction

  function string image();
    return $sformatf("bits=%0d first=%0b last=%0b restart=%0b", frag_bits, first, last, restart);
  endfunction
endclass

class rfl_tb_action;
  rfl_tb_act_e    kind;
  rfl_tb_anchor_e anchor;
  int             frag;
  int             offset;
  int             hold;
  // pclk cycles of a short reset pulse, or from an ABORT write to its push
  int             cycles;
  // ps from the end of a push's access phase to the clk edge that first
  // samples the gate high, zero for an action timed in clocks only
  int             lead_ps;
  int             clock;
  rfl_tb_desc     desc;
  rfl_tb_desc     after   [$];

  function new(rfl_tb_act_e kind, rfl_tb_anchor_e anchor, int frag, int offset);
    this.kind    = kind;
    this.anchor  = anchor;
    this.frag    = frag;
    this.offset  = offset;
    this.hold    = 0;
    this.cycles  = 0;
    this.lead_ps = 0;
    this.clock   = -1;
  endfunction
endclass

// =============================================================================
// Scenario
// =============================================================================

class rfl_tb_scenario;
  rfl_tb_kind_e     kind;
  int unsigned      lanes;
  int unsigned      taps;
  int unsigned      depth;
  int unsigned      seed;
  real              snr_db;

  // Figures fixed by the case list, zero when free
  int unsigned      fix_sector_bits;
  int unsigned      fix_sectors;
  int unsigned      fix_bp_percent;
  bit               ta_erase;
  int               lms_mu;
  int               acq_lms;
  int unsigned      fix_preamble;
  int unsigned      tail_bits;
  int unsigned      mark_errors;
  int               ppm;
  int               omega_nom_ppm;
  real              amp_ramp_db;
  real              amp_step_db;
  int unsigned      read_count;
  int unsigned      max_run;
  bit               run_mix;
  bit               sync_either;
  int               fix_phase_milli;
  int unsigned      gain_init_percent;
  int unsigned      fix_stall_bits;
  int unsigned      fix_stall_clocks;
  string            drop_at;
  int               fix_dc;
  int unsigned      wander_lsb;
  int unsigned      wander_period;
  int               edge_first;
  int               edge_step;
  int unsigned      edge_rounds;
  int               fix_sync_tol;
  int               sync_errors;
  int unsigned      drop_sector;
  bit               restart_read;
  bit               abort_early;
  int unsigned      ta_preamble;
  int unsigned      ta_assert;
  bit               pr_channel;
  int               ta_level;
  int unsigned      ta_data_bit       [$];
  int unsigned      ta_data_words     [$];
  bit               ta_split;
  // Square asperities in the preamble, in bits from its first bit
  int unsigned      ta_pre_bit        [$];
  int unsigned      ta_pre_len        [$];
  bit               ta_align;
  int unsigned      rounds;
  int unsigned      restart_bits;
  real              rate_omega;
  bit               timeout_reads;
  bit               stall_reads;
  int unsigned      waiting;
  int unsigned      push_lead_ps;
  int unsigned      push_lead_step_ps;
  int unsigned      short_bits;
  int unsigned      format_changes;
  int unsigned      lead_sectors;
  int unsigned      read_bits;
  int unsigned      spare_frags;

  rand int unsigned sector_bits;
  rand int unsigned sectors;
  rand int unsigned preamble_bits;
  rand int unsigned lead_clocks;
  rand int unsigned gap_clocks;
  rand int unsigned phase_milli;
  rand int unsigned noise_seed;
  rand int unsigned bp_percent;
  rand int unsigned cut_permille;
  rand int unsigned hold_clocks;

  constraint c_sector {
    fix_sector_bits == 0 -> sector_bits inside {4096, 8192, 16384, 32768};
    fix_sector_bits != 0 -> sector_bits == fix_sector_bits;
    sectors inside {[1 : 64]};
    fix_sectors == 0 -> sectors inside {[2 : 8]};
    fix_sectors != 0 -> sectors == fix_sectors;
  }

  constraint c_medium {
    fix_preamble == 0 -> preamble_bits inside {[288 : 352]};
    fix_preamble != 0 -> preamble_bits == fix_preamble;
    preamble_bits % 4 == 0;
    lead_clocks inside {[64 : 256]};
    gap_clocks inside {[1500 : 2500]};
    phase_milli < 1000;
    fix_phase_milli >= 0 -> phase_milli == fix_phase_milli;
    noise_seed inside {[1 : 999999]};
  }

  constraint c_traffic {
    bp_percent inside {[10 : 40]};
    fix_bp_percent != 0 -> bp_percent == fix_bp_percent;
    cut_permille inside {[300 : 700]};
    hold_clocks inside {[100 : 300]};
  }

  // Channel and register figures
  real                 omega;
  real                 omega_nom;
  real                 pw50;
  real                 amp;
  real                 dc;
  int                  g0;
  int                  g1;
  int                  g2;
  int unsigned         agc_target;
  bit           [31:0] sync_pattern;
  int unsigned         sync_len;
  int unsigned         sync_tol;
  int unsigned         win_start;
  int unsigned         win_end;
  int unsigned         acq_ta;
  int unsigned         acq_dft_start;
  int unsigned         acq_dft_end;
  int unsigned         ta_thresh;
  int unsigned         ta_max;
  int                  dc_mu_pre;

  // Traffic
  rfl_tb_frag          frags            [$];
  rfl_tb_desc          start_descs      [$];
  rfl_tb_action        actions          [$];
  int unsigned         stall_budget;
  int                  stall_frag;
  int                  stall_offset;
  int                  stall_clocks;
  int                  stall_start;
  // Fragment whose gate fall, plus an offset, ends the stall, or -1
  int                  stall_end_frag;
  int                  stall_end_offset;
  int                  expect_sync_errs;

  // Mean of the P samples of every waveform word
  real                 word_mean        [$];

  rfl_tb_rng           rng;

  function new(rfl_tb_kind_e kind, int unsigned lanes, int unsigned taps, int unsigned depth,
               int unsigned seed);
    this.kind              = kind;
    this.lanes             = lanes;
    this.taps              = taps;
    this.depth             = depth;
    this.seed              = seed;
    this.snr_db            = 30;
    this.fix_sector_bits   = 0;
    this.fix_sectors       = 0;
    this.fix_bp_percent    = 0;
    this.ta_erase          = 0;
    this.lms_mu            = -1;
    this.acq_lms           = -1;
    this.fix_preamble      = 0;
    this.tail_bits         = 0;
    this.mark_errors       = 3;
    this.ppm               = 0;
    this.omega_nom_ppm     = 0;
    this.amp_ramp_db       = 0.0;
    this.amp_step_db       = 0.0;
    this.read_count        = 0;
    this.max_run           = 0;
    this.run_mix           = 0;
    this.sync_either       = 0;
    this.fix_phase_milli   = -1;
    this.gain_init_percent = 0;
    this.fix_stall_bits    = 0;
    this.fix_stall_clocks  = 0;
    this.drop_at           = "";
    this.fix_dc            = 0;
    this.wander_lsb        = 0;
    this.wander_period     = 8192;
    this.edge_first        = -4;
    this.edge_step         = 2;
    this.edge_rounds       = 5;
    this.fix_sync_tol      = -1;
    this.sync_errors       = 2;
    this.drop_sector       = 0;
    this.restart_read      = 1;
    this.abort_early       = 0;
    this.ta_preamble       = 0;
    this.ta_assert         = TaAssertWords;
    this.pr_channel        = 0;
    this.ta_level          = TaAmplitude;
    this.ta_split          = 0;
    this.rounds            = 1;
    this.restart_bits      = 8192;
    this.rate_omega        = 0.995;
    this.timeout_reads     = 0;
    this.stall_reads       = 0;
    this.waiting           = 1;
    this.push_lead_ps      = 0;
    this.push_lead_step_ps = 0;
    this.short_bits        = 0;
    this.format_changes    = 1;
    this.lead_sectors      = 1;
    this.read_bits         = 0;
    this.spare_frags       = 0;
    this.rng               = new(64'(seed) * 64'd1000003 + 64'd17);
  endfunction

  // ===========================================================================
  // Build
  // ===========================================================================

  function void build();
    omega_nom        = 1.0 + real'(omega_nom_ppm) * 1.0e-6;
    omega            = omega_nom * (1.0 + real'(ppm) * 1.0e-6);
    pw50             = 2.0;
    amp              = 16.0;
    dc               = real'(fix_dc);
    g0               = 8;
    g1               = 16;
    g2               = 8;
    agc_target       = 32'h200;
    sync_pattern     = 32'h0000A1B7;
    sync_len         = 16;
    sync_tol         = 1;
    win_start        = 256;
    win_end          = 576;
    acq_ta           = 32'h10;
    acq_dft_start    = 32'h10;
    acq_dft_end      = 32'h100;
    ta_thresh        = TaThreshold;
    ta_max           = TaMaxWords;
    dc_mu_pre        = -1;
    stall_budget     = 2 * sector_bits / lanes - 64;
    stall_frag       = -1;
    stall_clocks     = 0;
    stall_start      = -1;
    stall_end_frag   = -1;
    stall_end_offset = 0;
    expect_sync_errs = 0;
    if (fix_sync_tol >= 0) sync_tol = fix_sync_tol;
    case_knobs();

    case (kind)
      KindMain:        build_main();
      KindSplit:       build_split();
      KindSyncErr:     build_sync_err();
      KindOverflow:    build_overflow();
      KindRgDrop:      build_rg_drop();
      KindNoDesc:      build_no_desc();
      KindDiscard:     build_discard();
      KindRstChan:     build_reset(ActRstChan);
      KindRstApb:      build_reset(ActRstApb);
      KindAbort:       build_reset(ActAbort);
      KindTa:          build_ta();
      KindSyncTimeout: build_sync_timeout();
      KindRate:        build_rate();
      KindRstRise:     build_rst_rise();
      KindDc:          build_dc();
      KindTaSync:      build_ta_sync();
      KindLockFlush:   build_lock_flush();
      KindFormat:      build_format();
      KindAbortPush:   build_abort_push();
      KindDropPush:    build_drop_push();
      KindReads:       build_reads();
      KindRstDrain:    build_rst_drain();
      KindApbEdge:     build_reset_edge(ActRstApb);
      KindChanEdge:    build_reset_edge(ActRstChan);
      KindFifoFull:    build_fifo_full();
      KindChanDrain:   build_chan_drain();
      KindEnable:      build_enable();
      KindSplitReads:  build_split_reads();
      KindRateRestart: build_rate_restart();
      KindRstFormat:   build_rst_format();
      KindAbortRetry:  build_abort_retry();
      KindRstPulse:    build_rst_pulse();
      default:         ;
    endcase

    foreach (frags[k]) begin
      frags[k].ramp_db = amp_ramp_db;
      frags[k].step_db = amp_step_db;
    end

    foreach (frags[k]) begin
      if (frags[k].sync_state == SyncAbsent) begin
        if (!sync_absent(frags[k]))
          $fatal(1, "scenario: fragment %0d matches the mark inside the window", k);
      end else if (!sync_unique(frags[k])) begin
        $fatal(1, "scenario: sync mark of fragment %0d is not unique in the window", k);
      end
    end
  endfunction

  function rfl_tb_frag new_frag(int unsigned data_bits);
    rfl_tb_frag frag;
    frag               = new();
    frag.preamble_bits = preamble_bits;
    frag.sync_len      = sync_len;
    frag.sync_medium   = sync_pattern;
    frag.data_bits     = data_bits;
    frag.pad_bits      = depth + depth / 2 + 64;
    frag.gap_clocks    = gap_clocks;
    frag.omega         = omega;
    frag.bits          = new[data_bits];
    foreach (frag.bits[i]) frag.bits[i] = rng.coin();
    frags.push_back(frag);
    return frag;
  endfunction

  function rfl_tb_desc new_desc(int unsigned frag_bits, bit first, bit last, bit restart);
    rfl_tb_desc desc;
    desc             = new();
    desc.frag_bits   = frag_bits;
    desc.first       = first;
    desc.last        = last;
    desc.restart     = restart;
    desc.sector_bits = 0;
    desc.omega_nom   = 0.0;
    return desc;
  endfunction

  function void push_at(rfl_tb_desc desc, rfl_tb_anchor_e anchor, int frag, int offset);
    rfl_tb_action action;
    if (anchor == AnchorStart) begin
      start_descs.push_back(desc);
      return;
    end
    action      = new(ActPush, anchor, frag, offset);
    action.desc = desc;
    actions.push_back(action);
  endfunction

  function int unsigned round_lanes(int unsigned bits);
    return (bits / lanes) * lanes;
  endfunction

  // ===========================================================================
  // Case knobs
  // ===========================================================================

  // +ta_pre_square=<bit>:<bits>,... places square asperities of ta_level in
  // the preamble, +ta_align moves each data-field asperity to the next word
  // boundary, +sync_window=<start>:<end> sets SYNC_WINDOW and +amp=<LSB>
  // the largest signal level at the ADC
  function void case_knobs();
    string text;
    int    first [$];
    int    second[$];
    void'($value$plusargs("amp=%f", amp));
    ta_align = $test$plusargs("ta_align");
    if ($value$plusargs("ta_pre_square=%s", text)) begin
      number_pairs(text, first, second);
      foreach (first[t]) begin
        if (t > 0 && first[t] < first[t-1] + second[t-1])
          $fatal(1, "scenario: preamble asperities out of order or overlapping");
        ta_pre_bit.push_back(first[t]);
        ta_pre_len.push_back(second[t]);
      end
    end
    if ($value$plusargs("sync_window=%s", text)) begin
      number_pairs(text, first, second);
      if (first.size() != 1 || second[0] <= first[0])
        $fatal(1, "scenario: +sync_window needs <start>:<end>");
      win_start = first[0];
      win_end   = second[0];
    end
    if (ta_align && omega != 1.0) $fatal(1, "scenario: +ta_align needs the medium at omega 1");
    if ((ta_pre_bit.size() > 0 || ta_align) && kind != KindMain)
      $fatal(1, "scenario: +ta_pre_square and +ta_align need +kind=main");
  endfunction

  // Decimal pairs a:b separated by commas, appended to first and second
  static function void number_pairs(string text, ref int first[$], ref int second[$]);
    int start;
    int colon;
    first.delete();
    second.delete();
    start = 0;
    colon = -1;
    for (int i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] == ":") colon = i;
      if (i == text.len() || text[i] == ",") begin
        if (colon <= start || colon >= i - 1) $fatal(1, "scenario: bad list item in '%s'", text);
        first.push_back(text.substr(start, colon - 1).atoi());
        second.push_back(text.substr(colon + 1, i - 1).atoi());
        start = i + 1;
        colon = -1;
      end
    end
  endfunction

  // Bits from an asperity start to the next word boundary of the ADC stream.
  // At omega 1 the layout of the waveform generator puts the first preamble
  // bit on the rise word's first sample, or one sample later for a phase
  // strictly between 0 and 1/2, and bit b of the fragment on the first sample
  // at or after its cell start.
  function int unsigned word_lag(int unsigned start);
    int unsigned sample;
    sample = start + ((phase_milli > 0 && phase_milli < 500) ? 1 : 0);
    return (lanes - sample % lanes) % lanes;
  endfunction

  // ===========================================================================
  // Kinds
  // ===========================================================================

  function void build_main();
    rfl_tb_frag  frag;
    int unsigned total;
    total = sectors * sector_bits + round_lanes(tail_bits);
    frag  = new_frag(total);
    push_at(new_desc(total, 1, 1, 0), AnchorStart, 0, 0);

    // square asperities in the preamble
    foreach (ta_pre_bit[t]) begin
      if (ta_pre_bit[t] + ta_pre_len[t] > frag.preamble_bits)
        $fatal(1, "scenario: asperity at preamble bit %0d runs past the preamble", ta_pre_bit[t]);
      frag.ta_start.push_back(ta_pre_bit[t]);
      frag.ta_len.push_back(ta_pre_len[t]);
      frag.ta_amp.push_back(ta_level);
      frag.ta_square.push_back(1);
    end

    // square asperities in the data field
    foreach (ta_data_bit[t]) begin
      int unsigned start;
      start = frag.preamble_bits + frag.sync_len + ta_data_bit[t];
      if (ta_align) start += word_lag(start);
      if (start + ta_data_words[t] * lanes > frag.preamble_bits + frag.sync_len + total)
        $fatal(1, "scenario: asperity at data bit %0d runs past the data", ta_data_bit[t]);
      frag.ta_start.push_back(start);
      frag.ta_len.push_back(ta_data_words[t] * lanes);
      frag.ta_amp.push_back(ta_level);
      frag.ta_square.push_back(1);
    end
    ta_split = ta_data_bit.size() > 0;
  endfunction

  // Three fragments of one read, cut inside sectors
  function void build_split();
    int unsigned total;
    int unsigned cut[2];
    total = sectors * sector_bits;
    for (int i = 0; i < 2; i++) begin
      do begin
        cut[i] = round_lanes(rng.range(1024, total - 1024));
      end while (cut[i] % sector_bits < 512 || cut[i] % sector_bits > sector_bits - 512 ||
                 (i == 1 && (cut[1] < cut[0] + 1024 && cut[0] < cut[1] + 1024)));
    end
    if (cut[0] > cut[1]) begin
      int unsigned swap;
      swap   = cut[0];
      cut[0] = cut[1];
      cut[1] = swap;
    end
    void'(new_frag(cut[0]));
    void'(new_frag(cut[1] - cut[0]));
    void'(new_frag(total - cut[1]));
    push_at(new_desc(cut[0], 1, 0, 0), AnchorStart, 0, 0);
    push_at(new_desc(cut[1] - cut[0], 0, 0, 0), AnchorStart, 0, 0);
    push_at(new_desc(total - cut[1], 0, 1, 0), AnchorStart, 0, 0);
  endfunction

  // Bit errors in the mark, two by default with tolerance 2
  function void build_sync_err();
    rfl_tb_frag frag;
    int         flips[$];
    sync_tol = fix_sync_tol >= 0 ? fix_sync_tol : 2;
    if (sync_errors < 0 || sync_errors > int'(sync_tol))
      $fatal(1, "scenario: %0d mark errors with SYNC_TOL %0d", sync_errors, sync_tol);
    frag = new_frag(sectors * sector_bits);
    for (int attempt = 0; attempt < 64; attempt++) begin
      frag.sync_medium = sync_pattern;
      flips.delete();
      while (flips.size() < sync_errors) begin
        int position;
        position = rng.range(0, sync_len - 1);
        if (!(position inside {flips})) begin
          flips.push_back(position);
          frag.sync_medium ^= 32'h1 << position;
        end
      end
      if (sync_unique(frag)) break;
    end
    expect_sync_errs = sync_errors;
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
  endfunction

  // LDPC stalled for longer than the buffer holds. With a drop sector the
  // read gate falls halfway through that sector while the stall lasts.
  function void build_overflow();
    if (drop_sector > 0) void'(new_frag(drop_sector * sector_bits + round_lanes(sector_bits / 2)));
    else void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    stall_budget = 0;
    stall_frag   = 0;
    stall_offset = 8 * (LatencyMax + 600);
    stall_clocks = 7000;
    if (fix_stall_bits != 0) stall_offset = fix_stall_bits;
    if (fix_stall_clocks != 0) stall_clocks = fix_stall_clocks;
  endfunction

  // Read gate falls inside a sector of fragment 1, firmware goes on pushing.
  // With drop_at "mark" the fragment holds one word of data after its mark.
  // With "pad" or "short_pad" all its data arrive and the gate falls D + U
  // bits or one word into the pad, which is no error.
  function void build_rg_drop();
    rfl_tb_frag  frag;
    int unsigned half;
    int unsigned short_bits;
    half       = round_lanes(sector_bits / 2);
    short_bits = round_lanes(half + sector_bits * cut_permille / 1000);
    if (drop_at == "mark") short_bits = lanes;
    if (drop_at inside {"pad", "short_pad"}) short_bits = sector_bits + half;
    void'(new_frag(sector_bits + half));
    frag = new_frag(short_bits);
    if (drop_at == "pad") frag.pad_bits = depth + depth / 2;
    if (drop_at == "short_pad") begin
      frag.pad_bits  = lanes;
      frag.free_tail = depth + depth / 2;
    end
    void'(new_frag(sector_bits));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sector_bits + half, 1, 0, 0), AnchorStart, 0, 0);
    push_at(new_desc(sector_bits + half, 0, 0, 0), AnchorStart, 0, 0);
    push_at(new_desc(sector_bits, 0, 1, 0), AnchorFall, 1, LatencyMax + 200);
    push_at(new_desc(sectors * sector_bits, 1, 1, 1), AnchorFall, 2, LatencyMax + 200);
  endfunction

  // Gate with no descriptor, alone and inside a read
  function void build_no_desc();
    int unsigned half;
    half = round_lanes(sector_bits / 2);
    void'(new_frag(sector_bits));
    void'(new_frag(sector_bits + half));
    void'(new_frag(sector_bits + half));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sector_bits + half, 1, 0, 0), AnchorFall, 0, LatencyMax);
    push_at(new_desc(sectors * sector_bits, 1, 1, 1), AnchorFall, 2, LatencyMax + 200);
  endfunction

  // Continuation descriptor with no read active
  function void build_discard();
    void'(new_frag(sector_bits));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sector_bits, 0, 1, 0), AnchorStart, 0, 0);
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
  endfunction

  // One reset or abort inside a sector, then a restart read
  function void build_reset(rfl_tb_act_e act);
    rfl_tb_action action;
    int           lead_bits;
    int           tail_bits;
    int           sector;
    int           cut;
    lead_bits = (LatencyMax + SlackClocks) * lanes + lanes;
    tail_bits = SlackClocks * lanes + lanes;
    if (sector_bits <= lead_bits + tail_bits)
      $fatal(1, "scenario: sector of %0d bits too short for a timed abort", sector_bits);
    sector = sectors / 2;
    cut    = lead_bits + (sector_bits - lead_bits - tail_bits) * cut_permille / 1000;
    void'(new_frag(sectors * sector_bits));
    void'(new_frag(2 * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    if (act == ActRstChan) stall_budget = 256;
    action = new(act, AnchorData, 0, sector * sector_bits + cut);
    // In the preamble, one clock after the rise, while the first fragment
    // is still queued ahead of the framer
    if (abort_early) action.offset = int'(lanes) - int'(preamble_bits + sync_len);
    action.hold = hold_clocks;
    if (restart_read) action.after.push_back(new_desc(2 * sector_bits, 1, 1, 1));
    actions.push_back(action);
  endfunction

  // Thermal asperity early in a sector, so its recovery stays inside it
  function void build_ta();
    rfl_tb_frag  frag;
    int unsigned start;
    frag  = new_frag(sectors * sector_bits);
    start = (sectors / 2) * sector_bits + sector_bits / 8;
    frag.ta_start.push_back(frag.preamble_bits + frag.sync_len + start);
    frag.ta_len.push_back(TaBits);
    frag.ta_amp.push_back(TaAmplitude);
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
  endfunction

  // Fragment 1 of a split read carries a mark with more errors than SYNC_TOL.
  // A read without restart pushed after the abort is discarded, a restart
  // read follows.
  function void build_sync_timeout();
    rfl_tb_frag  frag;
    int unsigned cut;
    int          flips[$];
    cut = round_lanes(sector_bits + sector_bits * cut_permille / 1000);
    void'(new_frag(cut));
    frag = new_frag(2 * sector_bits - cut);
    for (int attempt = 0; attempt < 256; attempt++) begin
      frag.sync_medium = sync_pattern;
      flips.delete();
      while (flips.size() < int'(mark_errors)) begin
        int position;
        position = rng.range(0, sync_len - 1);
        if (!(position inside {flips})) begin
          flips.push_back(position);
          frag.sync_medium ^= 32'h1 << position;
        end
      end
      if (sync_absent(frag)) break;
      foreach (frag.bits[i]) frag.bits[i] = rng.coin();
    end
    frag.sync_state = SyncAbsent;
    void'(new_frag(sector_bits));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(cut, 1, 0, 0), AnchorStart, 0, 0);
    push_at(new_desc(2 * sector_bits - cut, 0, 1, 0), AnchorStart, 0, 0);
    push_at(new_desc(sector_bits, 1, 1, 0), AnchorFall, 1, LatencyMax + 200);
    push_at(new_desc(sectors * sector_bits, 1, 1, 1), AnchorFall, 2, LatencyMax + 200);
  endfunction

  // Medium sampled below the bit rate, so the repacker must overflow
  function void build_rate();
    rfl_tb_frag frag;
    omega_nom     = 1.0;
    omega         = 0.995;
    frag          = new_frag(sectors * sector_bits);
    frag.rate_err = 1;
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
  endfunction

  // Channel reset between reads, released one clock before a gate rise
  function void build_rst_rise();
    rfl_tb_action action;
    void'(new_frag(sectors * sector_bits));
    void'(new_frag(sector_bits));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    action      = new(ActRstRise, AnchorFall, 0, LatencyMax + 600);
    action.hold = 0;
    actions.push_back(action);
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorFall, 1, LatencyMax + 200);
  endfunction

  // DC offset above TA_THRESH from the gate rise. The DC loop is slowed and
  // TA detection starts at the rise, so ta must assert in the preamble and
  // only TA_MAX can release it. The DFT window starts after that release.
  function void build_dc();
    dc            = 14.0;
    ta_thresh     = 8;
    acq_ta        = 0;
    ta_max        = 4;
    dc_mu_pre     = 8;
    acq_dft_start = 96;
    acq_dft_end   = 224;
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
  endfunction

  // Thermal asperity over the sync mark of a one-fragment read. The design
  // may find the mark or time out; a restart read follows either way.
  function void build_ta_sync();
    rfl_tb_frag frag;
    frag = new_frag(sectors * sector_bits);
    frag.ta_start.push_back(frag.preamble_bits + 4);
    frag.ta_len.push_back(64);
    frag.ta_amp.push_back(TaAmplitude);
    frag.sync_state = SyncEither;
    for (int attempt = 0; attempt < 256 && !sync_alone(frag); attempt++)
    foreach (frag.bits[i]) frag.bits[i] = rng.coin();
    if (!sync_alone(frag)) $fatal(1, "scenario: no data without a second match in the window");
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    push_at(new_desc(sectors * sector_bits, 1, 1, 1), AnchorFall, 0, LatencyMax + 200);
  endfunction

  // Mark of a fragment written with mark_errors bit errors, so that no
  // position of the search window matches
  function void spoil_mark(rfl_tb_frag frag);
    int flips[$];
    for (int attempt = 0; attempt < 256; attempt++) begin
      frag.sync_medium = sync_pattern;
      flips.delete();
      while (flips.size() < int'(mark_errors)) begin
        int position;
        position = rng.range(0, sync_len - 1);
        if (!(position inside {flips})) begin
          flips.push_back(position);
          frag.sync_medium ^= 32'h1 << position;
        end
      end
      if (sync_absent(frag)) break;
      foreach (frag.bits[i]) frag.bits[i] = rng.coin();
    end
    frag.sync_state = SyncAbsent;
  endfunction

  // Clock offset from a gate rise by which a timed-out search has aborted
  function int timeout_offset();
    return int'(win_end / lanes) + 1 + LatencyMax + SlackClocks;
  endfunction

  function void add_action(rfl_tb_act_e act, rfl_tb_anchor_e anchor, int frag, int offset,
                           rfl_tb_desc desc);
    rfl_tb_action action;
    action      = new(act, anchor, frag, offset);
    action.desc = desc;
    actions.push_back(action);
  endfunction

  // Read A of two fragments and read B are pushed before A starts. A's first
  // mark times out, so the abort flushes A's second descriptor and B's. The
  // lock must then open with no read left, a CFG write is taken, and a
  // restart read follows.
  function void build_lock_flush();
    rfl_tb_frag  frag;
    int unsigned cut;
    cut  = round_lanes(sector_bits + sector_bits * cut_permille / 1000);
    frag = new_frag(cut);
    spoil_mark(frag);
    void'(new_frag(2 * sector_bits - cut));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(cut, 1, 0, 0), AnchorStart, 0, 0);
    push_at(new_desc(2 * sector_bits - cut, 0, 1, 0), AnchorStart, 0, 0);
    push_at(new_desc(sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    add_action(ActCfgUnlock, AnchorRise, 0, timeout_offset() + SlackClocks, null);
    push_at(new_desc(sectors * sector_bits, 1, 1, 1), AnchorFall, 1, LatencyMax + 200);
  endfunction

  // Read A in SECTOR_BITS S1 while the LDPC stalls, so that its sectors sit
  // in the buffer after its last framed bit. CFG writes are refused until
  // they have left, then SECTOR_BITS is set to S2 for read B.
  function void build_format();
    rfl_tb_desc  desc;
    int unsigned other_bits;
    other_bits = sector_bits == 4096 ? 8192 : 4096;
    gap_clocks = 6000;
    void'(new_frag(sectors * sector_bits));
    void'(new_frag(sectors * other_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    stall_budget = 0;
    stall_frag   = 0;
    stall_offset = 0;
    stall_clocks = int'(sectors * sector_bits / lanes) + LatencyMax + 600;
    add_action(ActCfgLocked, AnchorFall, 0, LatencyMax, null);
    desc             = new_desc(sectors * other_bits, 1, 1, 0);
    desc.sector_bits = other_bits;
    add_action(ActCfgUnlock, AnchorFall, 0, LatencyMax + 400, desc);
  endfunction

  // Read A of three fragments, the first of which times out. Read B's first
  // descriptor, without restart, is pushed while A's second fragment is
  // still to come: it is discarded there, A's third fragment finds no
  // descriptor, and a restart read follows.
  function void build_abort_push();
    rfl_tb_frag  frag;
    int unsigned cut  [2];
    cut[0] = round_lanes(sector_bits / 2 + sector_bits * cut_permille / 2000);
    cut[1] = round_lanes(sector_bits + sector_bits * cut_permille / 1000);
    frag   = new_frag(cut[0]);
    spoil_mark(frag);
    void'(new_frag(cut[1] - cut[0]));
    void'(new_frag(2 * sector_bits - cut[1]));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(cut[0], 1, 0, 0), AnchorStart, 0, 0);
    push_at(new_desc(cut[1] - cut[0], 0, 0, 0), AnchorStart, 0, 0);
    push_at(new_desc(2 * sector_bits - cut[1], 0, 1, 0), AnchorStart, 0, 0);
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorRise, 0,
            timeout_offset() + SlackClocks);
    push_at(new_desc(sectors * sector_bits, 1, 1, 1), AnchorFall, 2, LatencyMax + 200);
  endfunction

  // The read gate falls inside fragment 1 while firmware keeps pushing the
  // read: a continuation pushed during that fragment is flushed by the
  // abort, one pushed after it is discarded, then a retry read with restart
  function void build_drop_push();
    int unsigned half;
    int unsigned short_bits;
    half       = round_lanes(sector_bits / 2);
    short_bits = round_lanes(half + sector_bits * cut_permille / 1000);
    void'(new_frag(sector_bits + half));
    void'(new_frag(short_bits));
    void'(new_frag(sector_bits));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sector_bits + half, 1, 0, 0), AnchorStart, 0, 0);
    push_at(new_desc(sector_bits + half, 0, 0, 0), AnchorStart, 0, 0);
    push_at(new_desc(half, 0, 0, 0), AnchorRise, 1, 64);
    push_at(new_desc(sector_bits, 0, 1, 0), AnchorFall, 1, LatencyMax + 200);
    push_at(new_desc(sectors * sector_bits, 1, 1, 1), AnchorFall, 2, LatencyMax + 200);
  endfunction

  // Gate fall to the rise of a spare fragment of reads, long enough for the
  // first read's sector to leave once a stall that ends 600 clocks after
  // the fall is over
  localparam int SpareGapClocks = 3000;

  // Back-to-back one-sector reads, each with its own acquisition. Every
  // descriptor is pushed in the gap before its read and carries restart
  // unless restart_read is clear, so a read that loses its mark at low SNR
  // aborts only itself. With timeout_reads every read after the first has
  // its mark spoiled and ends with SYNC_TIMEOUT.
  //
  // Read 0 holds lead_sectors sectors and every later read read_bits data
  // bits, a whole sector unless set. Spare fragments at the end have no
  // descriptor of their own and rise SpareGapClocks after the gate before.
  function void build_reads();
    int unsigned longest;
    int unsigned bits;
    longest = 0;
    for (int r = 0; r < int'(read_count); r++) begin
      rfl_tb_frag frag;
      rfl_tb_desc desc;
      bits = sector_bits;
      if (r == 0) bits = lead_sectors * sector_bits;
      else if (read_bits != 0) bits = round_lanes(read_bits);
      frag = new_frag(bits);
      // past the latency, so that without backpressure a sector leaves before the next rise
      frag.gap_clocks = sync_either ? rng.range(LatencyMax + 32, LatencyMax + 192) :
          rng.range(96, 256);
      if (max_run > 0) write_runs(frag);
      if (ta_preamble > 0) begin
        frag.ta_start.push_back(ta_preamble);
        frag.ta_len.push_back(TaPreambleBits);
        frag.ta_amp.push_back(TaAmplitude);
      end
      if (sync_either) begin
        frag.sync_state = SyncEither;
        for (int attempt = 0; attempt < 1024 && !sync_alone(frag); attempt++)
        foreach (frag.bits[i]) frag.bits[i] = rng.coin();
        if (!sync_alone(frag)) $fatal(1, "scenario: no data without a second match in the window");
      end
      if (timeout_reads && r > 0) spoil_mark(frag);
      if (max_run == 0 && longest_run(frag) > longest) longest = longest_run(frag);
      desc = new_desc(bits, 1, 1, restart_read);
      if (r == 0) push_at(desc, AnchorStart, 0, 0);
      else push_at(desc, AnchorFall, r - 1, 8);
    end
    for (int s = 0; s < int'(spare_frags); s++) begin
      frags[$].gap_clocks = SpareGapClocks;
      void'(new_frag(bits));
    end
    if (max_run == 0)
      rfl_tb_log::info($sformatf("longest run in the random data fields: %0d bits", longest));

    // LDPC stall in the first read from the plusargs, which can hold its
    // sector past the next gate rise
    if (fix_stall_clocks != 0) begin
      stall_budget = 0;
      stall_frag   = 0;
      stall_offset = fix_stall_bits;
      stall_clocks = fix_stall_clocks;
    end

    // LDPC stalled from the first data bit until every read has reached the
    // buffer
    if (stall_reads) begin
      stall_budget     = 0;
      stall_frag       = 0;
      stall_offset     = 0;
      stall_end_frag   = read_count - 1;
      stall_end_offset = LatencyMax + 200;
    end
    if (timeout_reads && (!restart_read || sync_either))
      $fatal(1, "scenario: timed-out reads need restart and a certain mark");
  endfunction

  // Reads of one sector in two fragments of half a sector, so that the
  // second fragment starts its acquisition with the taps that the LMS left
  // at the end of the first. Each read is pushed in the gap before it, with
  // restart, so that a read that loses its mark aborts only itself.
  function void build_split_reads();
    int unsigned half;
    half = round_lanes(sector_bits / 2);
    for (int r = 0; r < int'(read_count); r++) begin
      rfl_tb_frag frag;
      rfl_tb_desc head;
      rfl_tb_desc tail;
      frag            = new_frag(half);
      frag.gap_clocks = rng.range(96, 256);
      frag            = new_frag(sector_bits - half);
      frag.gap_clocks = rng.range(96, 256);
      head            = new_desc(half, 1, 0, 1);
      tail            = new_desc(sector_bits - half, 0, 1, 0);
      if (r == 0) begin
        push_at(head, AnchorStart, 0, 0);
        push_at(tail, AnchorStart, 0, 0);
      end else begin
        push_at(head, AnchorFall, 2 * r - 1, 8);
        push_at(tail, AnchorFall, 2 * r - 1, 8);
      end
    end
  endfunction

  // Rounds of a read at rate_omega, with OMEGA_NOM set to match, aborted by
  // the repacker overflow, then two restart reads at ω 1.0. OMEGA_NOM and
  // SECTOR_BITS are written once every pushed read has finished, and the
  // medium changes its rate in the gap before the next fragment.
  function void build_rate_restart();
    rfl_tb_desc desc;
    omega_nom = rate_omega;
    omega     = rate_omega;
    for (int r = 0; r < int'(rounds); r++) begin
      rfl_tb_frag frag;
      frag            = new_frag(sector_bits);
      frag.omega      = rate_omega;
      frag.rate_err   = 1;
      frag.gap_clocks = 2000;
      if (r == 0) begin
        push_at(new_desc(sector_bits, 1, 1, 0), AnchorStart, 0, 0);
      end else begin
        desc             = new_desc(sector_bits, 1, 1, 0);
        desc.sector_bits = sector_bits;
        desc.omega_nom   = rate_omega;
        add_action(ActCfgUnlock, AnchorFall, 3 * r - 1, LatencyMax + SlackClocks, desc);
      end

      for (int i = 0; i < 2; i++) begin
        frag            = new_frag(sectors * restart_bits);
        frag.omega      = 1.0;
        frag.gap_clocks = i == 0 ? 400 : 2000;
      end
      desc             = new_desc(sectors * restart_bits, 1, 1, 1);
      desc.sector_bits = restart_bits;
      desc.omega_nom   = 1.0;
      add_action(ActCfgUnlock, AnchorFall, 3 * r, LatencyMax + SlackClocks, desc);
      desc             = new_desc(sectors * restart_bits, 1, 1, 1);
      desc.sector_bits = restart_bits;
      push_at(desc, AnchorFall, 3 * r + 1, 8);
    end
  endfunction

  // Runs of max_run bits of alternating sign, over the whole field or, with
  // run_mix, as one pair at the start of every 128 random bits
  function void write_runs(rfl_tb_frag frag);
    bit level;
    level = rng.coin();
    foreach (frag.bits[i]) begin
      int place;
      place = run_mix ? i % 128 : i % (2 * int'(max_run));
      if (place < 2 * int'(max_run)) frag.bits[i] = (place < int'(max_run)) ? level : !level;
    end
  endfunction

  function int unsigned longest_run(rfl_tb_frag frag);
    int unsigned run;
    int unsigned longest;
    run     = 0;
    longest = 0;
    foreach (frag.bits[i]) begin
      run = (i > 0 && frag.bits[i] == frag.bits[i-1]) ? run + 1 : 1;
      if (run > longest) longest = run;
    end
    return longest;
  endfunction

  // Read A stalls in the buffer after its last framed bit while presetn_ni
  // alone is pulsed. Read B is pushed after the reset, before A's sectors
  // leave, so A's finish must not open the lock that B holds.
  function void build_rst_drain();
    rfl_tb_action action;
    gap_clocks = 9000;
    void'(new_frag(sectors * sector_bits));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    stall_budget = 0;
    stall_frag   = 0;
    stall_offset = 0;
    stall_clocks = int'(sectors * sector_bits / lanes) + LatencyMax + 4000;
    action       = new(ActRstApb, AnchorFall, 0, LatencyMax);
    action.hold  = hold_clocks;
    action.after.push_back(new_desc(sectors * sector_bits, 1, 1, 1));
    actions.push_back(action);
  endfunction

  // The same with rst_ni alone, which drops read A's sectors from the
  // buffer. Read B is pushed from the first cycle after the reset.
  function void build_chan_drain();
    rfl_tb_action action;
    gap_clocks = 6000;
    void'(new_frag(sectors * sector_bits));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    stall_budget = 0;
    stall_frag   = 0;
    stall_offset = 0;
    stall_clocks = int'(sectors * sector_bits / lanes) + LatencyMax + 1500;
    action       = new(ActRstChan, AnchorFall, 0, LatencyMax);
    action.hold  = hold_clocks;
    action.after.push_back(new_desc(sectors * sector_bits, 1, 1, 1));
    actions.push_back(action);
  endfunction

  // Read A overflows the sector queue in a stall and ends before presetn_ni
  // alone is pulsed. SECTOR_BITS is then changed for read B, whose sectors
  // reach the buffer while A's still fill the queue. With more than one
  // format change every read after A gets its own pulse and a SECTOR_BITS
  // of 2, 3, 4 and more times A's, all under the same stall.
  function void build_rst_format();
    rfl_tb_action action;
    rfl_tb_desc   desc;
    int unsigned  other_bits;
    gap_clocks = 9000;
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    for (int c = 1; c <= int'(format_changes); c++) begin
      other_bits = sector_bits == 4096 ? 8192 : 4096;
      if (format_changes > 1) other_bits = (c + 1) * sector_bits;
      if (other_bits > 40960) $fatal(1, "scenario: format change %0d beyond 40,960 bits", c);
      void'(new_frag(2 * other_bits));
      action           = new(ActRstApb, AnchorFall, c - 1, LatencyMax);
      action.hold      = 20;
      desc             = new_desc(2 * other_bits, 1, 1, 1);
      desc.sector_bits = other_bits;
      action.after.push_back(desc);
      actions.push_back(action);
    end
    stall_budget     = 0;
    stall_frag       = 0;
    stall_offset     = 0;
    stall_end_frag   = format_changes;
    stall_end_offset = LatencyMax + 200;
  endfunction

  // A first descriptor waits with no read active while CTRL.ABORT is
  // written. A restart read is pushed a set number of pclk cycles after the
  // ABORT write, one more in every round, and must take the fragment that
  // rises 300 clocks after the abort.
  function void build_abort_retry();
    rfl_tb_action action;
    if (push_lead_ps > 0) begin
      build_abort_rise();
      return;
    end
    if (edge_first < 0 || edge_first + edge_step * (int'(edge_rounds) - 1) < 0)
      $fatal(1, "scenario: negative delay from the ABORT write to the push");
    gap_clocks = 1000;
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    for (int r = 0; r < int'(edge_rounds); r++) begin
      void'(new_frag(sectors * sector_bits));
      push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorRise, r + 1, -400);
      action        = new(ActAbortPush, AnchorRise, r + 1, -300);
      action.cycles = edge_first + r * edge_step;
      action.after.push_back(new_desc(sectors * sector_bits, 1, 1, 1));
      actions.push_back(action);
    end
  endfunction

  // Rounds in which a number of first descriptors (waiting) sit in the FIFO
  // with no read active while CTRL.ABORT is written, and a restart read is pushed in the next
  // access. The push ends push_lead_ps before the clk edge that first
  // samples fragment A's gate high, push_lead_step_ps more in every round,
  // so the rise meets the abort or its flush. Fragment B rises 300 clocks
  // after A's gate falls and has no descriptor. With short_bits, A's gate
  // falls that many data bits after its mark.
  function void build_abort_rise();
    rfl_tb_action action;
    rfl_tb_frag   frag;
    int unsigned  bits;
    bits = sectors * sector_bits;
    if (short_bits >= bits)
      $fatal(1, "scenario: short fragment of %0d bits is not short", short_bits);
    for (int r = 0; r < int'(rounds); r++) begin
      frag            = new_frag(short_bits > 0 ? round_lanes(short_bits) : bits);
      frag.gap_clocks = 300;
      frag            = new_frag(bits);
      frag.gap_clocks = 1000;
      for (int i = 0; i < int'(waiting); i++)
      push_at(new_desc(bits, 1, 1, 0), r == 0 ? AnchorStart : AnchorRise, 2 * r, -400);
      action         = new(ActAbortPush, AnchorRise, 2 * r, -64);
      action.lead_ps = push_lead_ps + r * push_lead_step_ps;
      action.after.push_back(new_desc(bits, 1, 1, 1));
      actions.push_back(action);
    end
  endfunction

  // Two reads move the descriptor FIFO's pointers, then presetn_ni alone is
  // pulsed for two pclk cycles between clk edges, and a restart read follows
  function void build_rst_pulse();
    rfl_tb_action action;
    void'(new_frag(sectors * sector_bits));
    void'(new_frag(sectors * sector_bits));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorFall, 0, LatencyMax + 200);
    action        = new(ActRstApb, AnchorFall, 1, LatencyMax + 200);
    action.cycles = 2;
    action.after.push_back(new_desc(sectors * sector_bits, 1, 1, 1));
    actions.push_back(action);
  endfunction

  // One reset per round at a clock offset from the rise of read A's gate,
  // where its descriptor is popped, then read B pushed from the first cycle
  // after the reset. A's descriptor may be popped or flushed, B must be intact.
  function void build_reset_edge(rfl_tb_act_e act);
    rfl_tb_action action;
    gap_clocks = 4000;
    for (int r = 0; r < int'(edge_rounds); r++) begin
      void'(new_frag(sector_bits));
      void'(new_frag(sectors * sector_bits));
      if (r == 0) push_at(new_desc(sector_bits, 1, 1, 0), AnchorStart, 0, 0);
      else push_at(new_desc(sector_bits, 1, 1, 0), AnchorFall, 2 * r - 1, LatencyMax + 200);
      action      = new(act, AnchorRise, 2 * r, edge_first + r * edge_step);
      action.hold = hold_clocks;
      action.after.push_back(new_desc(sectors * sector_bits, 1, 1, 1));
      actions.push_back(action);
    end
  endfunction

  // One read of eight fragments fills the descriptor FIFO before it starts,
  // so a ninth push is refused. A second read is pushed once it has drained.
  function void build_fifo_full();
    int unsigned half;
    half = round_lanes(sector_bits / 2);
    for (int i = 0; i < DescDepth; i++) begin
      void'(new_frag(half));
      push_at(new_desc(half, i == 0, i == DescDepth - 1, 0), AnchorStart, 0, 0);
    end
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorFall, DescDepth - 1, LatencyMax + 200);
  endfunction

  // Read A, then CTRL.ENABLE cleared and read B pushed. The next fragment
  // rises with ENABLE clear and must be ignored with B's descriptor kept.
  // ENABLE is set again after its gate falls, and read B takes the fragment
  // after it.
  function void build_enable();
    void'(new_frag(sectors * sector_bits));
    void'(new_frag(sector_bits));
    void'(new_frag(sectors * sector_bits));
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorStart, 0, 0);
    add_action(ActDisable, AnchorFall, 0, LatencyMax + 100, null);
    push_at(new_desc(sectors * sector_bits, 1, 1, 0), AnchorFall, 0, LatencyMax + 200);
    add_action(ActEnable, AnchorFall, 1, 200, null);
  endfunction

  // Drift of the baseline at a word, DC offset included, in ADC LSB. It is
  // the same sine the waveform generator adds, at the word's middle sample.
  function real baseline(int word);
    real t;
    if (wander_lsb == 0) return 0.0;
    t = (real'(word * int'(lanes)) + real'(lanes - 1) / 2.0) / omega + real'(phase_milli) / 1000.0;
    return dc + real'(wander_lsb) * $sin(2.0 * 3.14159265358979 * t / real'(wander_period));
  endfunction

  // ===========================================================================
  // Sync mark search on the written bits
  // ===========================================================================

  function int distance(rfl_tb_frag frag, int last_index);
    bit [31:0] window;
    bit [31:0] mark;
    int        count;
    window = 32'h0;
    for (int i = 0; i < int'(sync_len); i++) window[i] = frag.medium_bit(last_index - i);
    mark  = sync_len == 32 ? sync_pattern : sync_pattern & ((32'h1 << sync_len) - 1);
    count = $countones(window ^ mark);
    return count;
  endfunction

  // The framer's bit count differs from the medium index by -2 to P+2
  function bit sync_unique(rfl_tb_frag frag);
    int true_end;
    int first_end;
    true_end  = int'(frag.preamble_bits + sync_len) - 1;
    first_end = int'(win_start) - int'(lanes) - 2;
    if (first_end < int'(sync_len) - 1) first_end = int'(sync_len) - 1;
    if (true_end - 2 < int'(win_start) || true_end + int'(lanes) + 2 > int'(win_end)) return 0;
    for (int e = first_end; e < true_end; e++) begin
      if (distance(frag, e) <= int'(sync_tol)) return 0;
    end
    return distance(frag, true_end) <= int'(sync_tol);
  endfunction

  // No later position comes within two errors of a match, so a design that
  // misses the mark under an asperity and its tail can only time out
  function bit sync_alone(rfl_tb_frag frag);
    int true_end;
    true_end = int'(frag.preamble_bits + sync_len) - 1;
    for (int e = true_end + 1; e <= int'(win_end) + int'(lanes) + 2; e++) begin
      if (distance(frag, e) <= int'(sync_tol) + 2) return 0;
    end
    return sync_unique(frag);
  endfunction

  // No position of the search window matches, whatever the framer's offset
  function bit sync_absent(rfl_tb_frag frag);
    int first_end;
    int last_end;
    first_end = int'(win_start) - int'(lanes) - 2;
    if (first_end < int'(sync_len) - 1) first_end = int'(sync_len) - 1;
    last_end = int'(win_end) + int'(lanes) + 2;
    for (int e = first_end; e <= last_end; e++) begin
      if (distance(frag, e) <= int'(sync_tol)) return 0;
    end
    return 1;
  endfunction

  // ===========================================================================
  // Scenario file
  // ===========================================================================

  function void write(string path);
    int fd;
    bit mixed;
    mixed = 0;
    foreach (frags[k]) mixed |= frags[k].omega != omega;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    $fdisplay(fd, "# %s seed %0d", kind.name(), seed);
    $fdisplay(fd, "lanes %0d", lanes);
    $fdisplay(fd, "omega %0.9f", omega);
    $fdisplay(fd, "phase %0.3f", real'(phase_milli) / 1000.0);
    $fdisplay(fd, "pw50 %0.3f", pw50);
    $fdisplay(fd, "snr_db %0.2f", snr_db);
    $fdisplay(fd, "jitter 0.0");
    $fdisplay(fd, "ctf 0.0");
    $fdisplay(fd, "ac 0.0");
    $fdisplay(fd, "dc %0.3f", dc);
    if (wander_lsb != 0) $fdisplay(fd, "wander %0d %0d", wander_lsb, wander_period);
    $fdisplay(fd, "amp %0.1f", amp);
    $fdisplay(fd, "target %0d %0d %0d", g0, g1, g2);
    if (pr_channel) $fdisplay(fd, "pr %0d %0d %0d", g0, g1, g2);
    $fdisplay(fd, "taps %0d", taps);
    $fdisplay(fd, "agc_target %0d", agc_target);
    $fdisplay(fd, "noise_seed %0d", noise_seed);
    $fdisplay(fd, "lead %0d", lead_clocks);
    foreach (frags[k]) begin
      rfl_tb_frag frag;
      frag = frags[k];
      $fdisplay(fd, "frag %0d %0d %08h %0d %0d %0d", frag.preamble_bits, frag.sync_len,
                frag.sync_medium, frag.data_bits, frag.pad_bits, frag.gap_clocks);
      $fwrite(fd, "bits ");
      for (int i = 0; i < int'(frag.data_bits); i += 4)
      $fwrite(fd, "%1h", {frag.bits[i], frag.bits[i+1], frag.bits[i+2], frag.bits[i+3]});
      $fwrite(fd, "\n");
      if (mixed) $fdisplay(fd, "omega %0.9f", frag.omega);
      foreach (frag.ta_start[t])
      $fdisplay(
          fd,
          "ta %0d %0d %0d%s",
          frag.ta_start[t],
          frag.ta_len[t],
          frag.ta_amp[t],
          t < frag.ta_square.size() && frag.ta_square[t] ? " square" : ""
      );
      if (frag.ramp_db != 0.0)
        $fdisplay(
            fd,
            "amp_ramp %0d %0d %0.3f",
            frag.preamble_bits + frag.sync_len,
            frag.data_bits,
            frag.ramp_db
        );
      if (frag.step_db != 0.0)
        $fdisplay(
            fd,
            "amp_step %0d %0.3f",
            frag.preamble_bits + frag.sync_len + frag.data_bits / 2,
            frag.step_db
        );
    end
    $fclose(fd);
  endfunction
endclass
