// =============================================================================
// rfl_tb_gain_check.svh : frontend gain figures and bounds
// =============================================================================

// Gain and pre of every word from the gain probe, fragment by fragment
class rfl_tb_gain_log;
  static int gain [$];
  static bit pre  [$];
  static int start[$];

  static function void start_fragment();
    start.push_back(gain.size());
  endfunction

  static function void add(int value, bit pre_bit);
    gain.push_back(value);
    pre.push_back(pre_bit);
  endfunction

  static function int words(int f);
    return (f + 1 < start.size() ? start[f+1] : gain.size()) - start[f];
  endfunction

  static function int at(int f, int word);
    return gain[start[f]+word];
  endfunction

  // Equalizer output y of every lane, fragment by fragment
  static int y[$];
  static int y_start[$];

  static function void start_level_fragment();
    y_start.push_back(y.size());
  endfunction

  static function void add_y(int value);
    y.push_back(value);
  endfunction

  static function int y_count(int f);
    return (f + 1 < y_start.size() ? y_start[f+1] : y.size()) - y_start[f];
  endfunction
endclass

// =============================================================================
// Figures and checks
// =============================================================================

class rfl_tb_gain_check;
  // The preamble loop takes its last input ACQ_TRACK bits after the rise.
  // The gain is read SettleWords later, which leaves the loop's own pipeline
  // time to land its last update, and still comes before the slicer error of
  // the first word after the preamble can return to the frontend (35 clocks
  // by the latency table).
  localparam int SettleWords = 24;
  localparam real GainOne = 256.0;

  // Level scale: data bits left out after the sync mark, the bound around 1.0
  // and the lags of y behind the interpolant of its main cursor bit
  localparam int LevelSkipBits = 8192;
  localparam real LevelBound = 0.02;
  localparam int LevelLagMax = 20;

  // Step bounds
  localparam int StepBeforeBits = 2048;
  localparam int StepEarlyBits = 2048;
  localparam real StepEarlyPart = 0.5;
  localparam int StepLateBits = 8192;
  localparam real StepLateDb = 0.2;

  rfl_tb_scenario     sc;
  rfl_tb_timing_check place;
  int unsigned        acq_track;
  string              trace_path;

  function new(rfl_tb_scenario sc, int unsigned acq_track, string trace_path);
    this.sc         = sc;
    this.place      = new(sc);
    this.acq_track  = acq_track;
    this.trace_path = trace_path;
  endfunction

  static function real db(real ratio);
    return 20.0 * $log10(ratio);
  endfunction

  // Word after the rise that carries bit b of fragment f, counted from its
  // first preamble bit
  function int word_of_bit(int f, int b);
    longint k0;
    longint sample;
    k0     = place.first_bit(sc.frags[f].rise_clock);
    sample = place.nearest_sample(real'(k0 + longint'(b)));
    return int'(sample / longint'(sc.lanes)) - sc.frags[f].rise_clock;
  endfunction

  function real gain_at_bit(int f, int b);
    return real'(rfl_tb_gain_log::at(f, word_of_bit(f, b))) / GainOne;
  endfunction

  function real mean_gain(int f, int first_word, int last_word);
    real sum;
    sum = 0.0;
    for (int w = first_word; w <= last_word; w++) sum += real'(rfl_tb_gain_log::at(f, w));
    return sum / real'(last_word - first_word + 1) / GainOne;
  endfunction

  // ===========================================================================
  // Trace file
  // ===========================================================================

  function void write_trace();
    int fd;
    fd = $fopen(trace_path, "w");
    if (fd == 0) begin
      rfl_tb_log::error($sformatf("gain probe: cannot write %s", trace_path));
      return;
    end
    $fdisplay(fd, "# fragment word gain pre");
    foreach (rfl_tb_gain_log::start[f])
    for (int w = 0; w < rfl_tb_gain_log::words(f); w++)
    $fdisplay(
        fd,
        "%0d %0d %0d %0d",
        f,
        w,
        rfl_tb_gain_log::at(
            f, w
        ),
        rfl_tb_gain_log::pre[rfl_tb_gain_log::start[f]+w]
    );
    $fclose(fd);
  endfunction

  // ===========================================================================
  // Preamble
  // ===========================================================================

  // Pre must fall at ACQ_TRACK, or the figure is not the one the loop left
  function void preamble(int f);
    int  end_word;
    int  base;
    real settled;
    end_word = int'(acq_track / sc.lanes);
    base     = rfl_tb_gain_log::start[f];
    if (rfl_tb_gain_log::words(f) <= end_word + SettleWords) begin
      rfl_tb_log::info($sformatf(
                       "GAIN preamble fragment %0d: none, %0d words in the fragment",
                       f,
                       rfl_tb_gain_log::words(
                           f
                       )
                       ));
      return;
    end
    rfl_tb_log::check(end_word == 0 || rfl_tb_gain_log::pre[base+end_word-1], $sformatf(
                      "gain probe: fragment %0d, pre clear at word %0d", f, end_word - 1));
    rfl_tb_log::check(
        !rfl_tb_gain_log::pre[base+end_word], $sformatf(
        "gain probe: fragment %0d, pre set at word %0d (ACQ_TRACK %0d)", f, end_word, acq_track));
    settled = real'(rfl_tb_gain_log::at(f, end_word + SettleWords)) / GainOne;
    rfl_tb_log::info($sformatf(
                     "GAIN preamble fragment %0d: %0.5f at bit %0d, %0.5f at bit %0d",
                     f,
                     settled,
                     (end_word + SettleWords) * int'(sc.lanes),
                     real'(rfl_tb_gain_log::at(
                         f, end_word
                     )) / GainOne,
                     acq_track
                     ));
  endfunction

  // ===========================================================================
  // Amplitude step
  // ===========================================================================

  function void step(int f);
    rfl_tb_frag frag;
    int         data_lo;
    int         data_hi;
    int         step_bit;
    int         step_word;
    int         late_word;
    int         last_word;
    real        gain_before;
    real        expected;
    real        early;
    real        part;
    real        worst;
    int         worst_word;
    int         worst_bit;
    bit         checked;
    int         offsets     [$];

    frag     = sc.frags[f];
    data_lo  = int'(frag.preamble_bits + frag.sync_len);
    data_hi  = data_lo + int'(frag.data_bits);
    step_bit = data_lo + int'(frag.data_bits / 2);
    checked  = $test$plusargs("check_gain_step");
    if (rfl_tb_gain_log::words(
            f
        ) <= word_of_bit(
            f, data_hi - 1
        ) || step_bit - StepBeforeBits < data_lo || step_bit + StepLateBits >= data_hi) begin
      if (checked)
        rfl_tb_log::error($sformatf("gain step: fragment %0d too short for the step figures", f));
      return;
    end

    step_word   = word_of_bit(f, step_bit);
    late_word   = word_of_bit(f, step_bit + StepLateBits);
    last_word   = word_of_bit(f, data_hi - 1);
    gain_before = mean_gain(f, word_of_bit(f, step_bit - StepBeforeBits), step_word - 1);
    expected    = gain_before * $pow(10.0, -frag.step_db / 20.0);
    early       = gain_at_bit(f, step_bit + StepEarlyBits);
    part        = db(gain_before / early) / frag.step_db;
    worst       = 0.0;
    worst_word  = late_word;
    for (int w = late_word; w <= last_word; w++) begin
      real away;
      away = db(real'(rfl_tb_gain_log::at(f, w)) / GainOne / expected);
      if (away < 0.0) away = -away;
      if (away > worst) begin
        worst      = away;
        worst_word = w;
      end
    end
    worst_bit = (worst_word - step_word) * int'(sc.lanes);

    offsets = '{
        -2048,
        -1024,
        -256,
        0,
        256,
        512,
        1024,
        1536,
        2048,
        3072,
        4096,
        6144,
        8192,
        12288,
        16384
    };
    foreach (offsets[i]) begin
      if (step_bit + offsets[i] >= data_hi) continue;
      rfl_tb_log::info($sformatf(
                       "GAIN step trace %6d bits: %0.5f, %0.4f dB",
                       offsets[i],
                       gain_at_bit(
                           f, step_bit + offsets[i]
                       ),
                       db(
                           gain_at_bit(f, step_bit + offsets[i]) / gain_before
                       )
                       ));
    end
    rfl_tb_log::info($sformatf(
                     "GAIN step trace   end: %0.5f, %0.4f dB",
                     gain_at_bit(
                         f, data_hi - 1
                     ),
                     db(
                         gain_at_bit(f, data_hi - 1) / gain_before
                     )
                     ));
    rfl_tb_log::info($sformatf(
                     "GAIN step %0.2f dB at bit %0d: %0.5f before, %0.5f expected after, %0.3f of the step made up at %0d bits",
                     frag.step_db,
                     step_bit,
                     gain_before,
                     expected,
                     part,
                     StepEarlyBits
                     ));
    rfl_tb_log::info($sformatf(
                     "GAIN step settled from %0d bits to the end within %0.4f dB of the expected gain, worst at %0d bits",
                     StepLateBits,
                     worst,
                     worst_bit
                     ));

    if (checked) begin
      rfl_tb_log::check(part >= StepEarlyPart, $sformatf(
                        "gain step: %0.3f of the step made up at %0d bits, bound %0.2f",
                        part,
                        StepEarlyBits,
                        StepEarlyPart
                        ));
      rfl_tb_log::check(worst <= StepLateDb, $sformatf(
                        "gain step: %0.4f dB from the expected gain at %0d bits after the step, bound %0.2f dB",
                        worst,
                        worst_bit,
                        StepLateDb
                        ));
    end
  endfunction

  // ===========================================================================
  // Amplitude ramp
  // ===========================================================================

  // The gain is compared with the inverse of the ramp from the gain at the
  // start of the data field. No bound is stated for it.
  function void ramp(int f);
    rfl_tb_frag frag;
    int         data_lo;
    int         data_hi;
    real        start;
    real        worst;
    int         worst_bit;

    frag    = sc.frags[f];
    data_lo = int'(frag.preamble_bits + frag.sync_len);
    data_hi = data_lo + int'(frag.data_bits);
    if (rfl_tb_gain_log::words(f) <= word_of_bit(f, data_hi - 1)) return;
    start     = gain_at_bit(f, data_lo);
    worst     = 0.0;
    worst_bit = data_lo;
    for (int b = data_lo; b < data_hi; b += int'(sc.lanes)) begin
      real expected;
      real away;
      expected = start *
          $pow(10.0, -frag.ramp_db * real'(b - data_lo) / real'(frag.data_bits) / 20.0);
      away = db(gain_at_bit(f, b) / expected);
      if ((away < 0.0 ? -away : away) > (worst < 0.0 ? -worst : worst)) begin
        worst     = away;
        worst_bit = b - data_lo;
      end
    end
    for (int i = 0; i <= 4; i++) begin
      int b;
      b = data_lo + (i == 4 ? int'(frag.data_bits) - 1 : i * int'(frag.data_bits) / 4);
      rfl_tb_log::info($sformatf(
                       "GAIN ramp trace data bit %5d: %0.5f, %0.4f dB",
                       b - data_lo,
                       gain_at_bit(
                           f, b
                       ),
                       db(
                           gain_at_bit(f, b) / start
                       )
                       ));
    end
    rfl_tb_log::info($sformatf(
                     "GAIN ramp %0.2f dB: gain moved %0.4f dB over the data field, tracking error at most %0.4f dB at data bit %0d",
                     frag.ramp_db,
                     db(
                         gain_at_bit(f, data_hi - 1) / start
                     ),
                     worst,
                     worst_bit
                     ));
  endfunction

  // ===========================================================================
  // Level scale
  // ===========================================================================

  // Least-squares scale of y against the target levels of the written bits.
  // Each interpolant takes its nearest bit, so a slip carries the bits along.
  function void level(int f);
    rfl_tb_frag frag;
    longint     k0;
    int         lo;
    int         count;
    int         data_lo;
    int         data_hi;
    int         bit_of     [$];
    real        time_of    [$];
    real        guess;
    real        best_corr;
    real        best_scale;
    int         best_lag;
    int         best_count;
    bit         checked;

    frag    = sc.frags[f];
    checked = $test$plusargs("check_level");
    data_lo = int'(frag.preamble_bits + frag.sync_len);
    data_hi = data_lo + int'(frag.data_bits);
    if (f >= rfl_tb_timing_log::start.size() || f >= rfl_tb_gain_log::y_start.size() ||
        data_hi - data_lo <= LevelSkipBits) begin
      if (checked) rfl_tb_log::error($sformatf("level scale: fragment %0d has no figure", f));
      return;
    end

    // nearest bit of every interpolant, rounded about the mean offset
    k0 = place.first_bit(frag.rise_clock);
    lo = rfl_tb_timing_log::start[f];
    count = (f + 1 < rfl_tb_timing_log::start.size() ? rfl_tb_timing_log::start[f+1] :
             rfl_tb_timing_log::position.size()) - lo;
    if (count > rfl_tb_gain_log::y_count(f)) count = rfl_tb_gain_log::y_count(f);
    guess = 0.0;
    for (int n = 0; n < count; n++) begin
      real t;
      t = (real'(frag.rise_clock * sc.lanes) + rfl_tb_timing_log::position[lo+n]) / place.omega +
          place.phase - real'(k0);
      time_of.push_back(t);
      guess += t - $floor(t + 0.5);
    end
    if (count > 0) guess /= real'(count);
    foreach (time_of[n]) bit_of.push_back(int'($floor(time_of[n] - guess + 0.5)));

    // lag of best correlation
    best_corr  = 0.0;
    best_scale = 0.0;
    best_lag   = -1;
    best_count = 0;
    for (int lag = 0; lag <= LevelLagMax; lag++) begin
      real sum_yl;
      real sum_ll;
      real sum_yy;
      int  used;
      sum_yl = 0.0;
      sum_ll = 0.0;
      sum_yy = 0.0;
      used   = 0;
      for (int n = lag; n < count; n++) begin
        int  k;
        real target_level;
        real y;
        k = bit_of[n-lag];
        if (k - 1 < data_lo + LevelSkipBits || k + 1 >= data_hi) continue;
        target_level = real'(sc.g0) * (frag.medium_bit(k + 1) ? 1.0 : -1.0) + real'(sc.g1) * (
            frag.medium_bit(k) ? 1.0 : -1.0) + real'(sc.g2) * (frag.medium_bit(k - 1) ? 1.0 : -1.0);
        y = real'(rfl_tb_gain_log::y[rfl_tb_gain_log::y_start[f]+n]);
        sum_yl += y * target_level;
        sum_ll += target_level * target_level;
        sum_yy += y * y;
        used++;
      end
      if (used > 0 && sum_ll > 0.0 && sum_yy > 0.0 && sum_yl / $sqrt(
              sum_ll * sum_yy
          ) > best_corr) begin
        best_corr  = sum_yl / $sqrt(sum_ll * sum_yy);
        best_scale = sum_yl / sum_ll;
        best_lag   = lag;
        best_count = used;
      end
    end

    rfl_tb_log::info($sformatf(
                     "GAIN level scale fragment %0d: %0.4f over %0d data bits from bit %0d, lag %0d, correlation %0.4f",
                     f,
                     best_scale,
                     best_count,
                     LevelSkipBits,
                     best_lag,
                     best_corr
                     ));
    if (checked) begin
      rfl_tb_log::check(best_count >= (data_hi - data_lo - LevelSkipBits) / 2, $sformatf(
                        "level scale: fragment %0d, only %0d data bits matched", f, best_count));
      rfl_tb_log::check(
          best_scale >= 1.0 - LevelBound && best_scale <= 1.0 + LevelBound, $sformatf(
          "level scale: fragment %0d, %0.4f outside 1.0 +- %0.2f", f, best_scale, LevelBound));
    end
  endfunction

  // ===========================================================================
  // Asperities in the data field
  // ===========================================================================

  // The loops are loaded back when ta rises and hold while it is set, so the
  // mean gain after the last ta word of an asperity stays at the mean before
  // its pulse
  function void asperities(rfl_tb_model model);
    if (model.ta_frag.size() == 0) begin
      rfl_tb_log::error("asperity gain: no asperity in the data field");
      return;
    end
    if (rfl_tb_gain_log::start.size() != sc.frags.size()) begin
      rfl_tb_log::error("asperity gain: fragment count differs, no figure taken");
      return;
    end
    foreach (model.ta_frag[t]) begin
      int  f;
      int  held_word;
      int  next_word;
      real held;
      real later;
      real moved;
      f         = model.ta_frag[t];
      held_word = model.ta_before[t] - sc.frags[f].rise_clock;
      next_word = model.ta_after[t] - sc.frags[f].rise_clock;
      if (held_word < TaGainWords || next_word + TaGainWords > rfl_tb_gain_log::words(f)) begin
        rfl_tb_log::error(
            $sformatf(
            "asperity gain: asperity %0d of fragment %0d has no word before or after it", t, f));
        continue;
      end
      held  = mean_gain(f, held_word - TaGainWords + 1, held_word);
      later = mean_gain(f, next_word, next_word + TaGainWords - 1);
      moved = db(later / held);
      rfl_tb_log::info($sformatf(
                       "GAIN asperity %0d: %0.5f up to word %0d, %0.5f from word %0d, %0.3f dB",
                       t,
                       held,
                       held_word,
                       later,
                       next_word,
                       moved
                       ));
      rfl_tb_log::check((moved < 0.0 ? -moved : moved) <= TaGainDb, $sformatf(
                        "asperity gain: asperity %0d moved the gain by %0.3f dB, bound %0.1f dB",
                        t,
                        moved,
                        TaGainDb
                        ));
    end
  endfunction

  // ===========================================================================
  // All fragments
  // ===========================================================================

  function void check();
    write_trace();
    if (rfl_tb_gain_log::start.size() != sc.frags.size()) begin
      rfl_tb_log::info($sformatf(
                       "GAIN probe saw %0d fragment starts, the waveform has %0d",
                       rfl_tb_gain_log::start.size(),
                       sc.frags.size()
                       ));
      if ($test$plusargs("check_gain_step"))
        rfl_tb_log::error("gain step: fragment count differs, no figure taken");
      if ($test$plusargs("check_level"))
        rfl_tb_log::error("level scale: fragment count differs, no figure taken");
      return;
    end
    foreach (sc.frags[f]) begin
      preamble(f);
      if ($test$plusargs("check_level") || $test$plusargs("level_report")) level(f);
      if (sc.frags[f].step_db != 0.0) step(f);
      if (sc.frags[f].ramp_db != 0.0) ramp(f);
    end
    if ($test$plusargs("check_gain_step") && sc.amp_step_db == 0.0)
      rfl_tb_log::error("gain step: no amplitude step in the scenario");
  endfunction
endclass
