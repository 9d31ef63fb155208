// =============================================================================
// rfl_tb_timing_check.svh : sampling phase against the true bit instants
// =============================================================================

// Interpolant positions from the timing probe, in ADC samples after the first
// sample of the fragment's rise word, in output bit order
class rfl_tb_timing_log;
  static real position[$];
  static int start[$];
  static realtime start_time[$];

  static function void start_fragment();
    start.push_back(position.size());
    start_time.push_back($realtime);
  endfunction

  static function void add(real value);
    if (start.size() > 0) position.push_back(value);
  endfunction
endclass

// =============================================================================
// Per-read figures and the target checks
// =============================================================================

class rfl_tb_timing_read;
  int  frag;
  bit  complete;
  bit  slipped;
  int  slips;
  real offset;
  real peak;
  int  peak_bit;
  real jitter;
  real jump_error;
  real sum_square;
  int  data_count;
  // mean error over the last DriftBits of the data field less that from
  // data bit DriftStart on
  real drift;
  real data_peak;
  // last bit before the first break, from the first preamble bit
  int  slip_bit;
  bit  preset_known;
  real preset_ppm;
endclass

class rfl_tb_timing_check;
  // Lock window and jitter limit in T, first checked preamble bit
  localparam real LockWindow = 0.10;
  localparam real JitterMax = 0.03;
  localparam int LockBit = 256;
  localparam int DriftBits = 2048;
  localparam int DriftStart = 4096;
  // Instants read for the frequency preset, in words after the end of the
  // DFT span. The two words after the jump are skipped, and the window ends
  // before the first loop correction can land.
  localparam int PresetFirstWord = 2;
  localparam int PresetWords = 12;
  // Clocks from a gate rise within which its word reaches the NCO
  localparam int StartClocks = 64;

  rfl_tb_scenario    sc;
  real               omega;
  real               phase;
  int                dft_end;
  rfl_tb_timing_read reads   [ $];
  // Probe start of every fragment, -1 where the probe saw none
  int                start_of[];

  function new(rfl_tb_scenario sc);
    string        text;
    bit    [31:0] value;
    this.sc = sc;
    // the generator reads omega and phase back from the scenario file
    text = $sformatf("%0.9f", sc.omega);
    void'($sscanf(text, "%f", omega));
    text = $sformatf("%0.3f", real'(sc.phase_milli) / 1000.0);
    void'($sscanf(text, "%f", phase));
    dft_end = int'(sc.acq_dft_end);
    if ($value$plusargs("acq_dft=%h", value)) dft_end = int'(value[31:16]);
  endfunction

  static function bit wanted();
    return $test$plusargs("check_lock") || $test$plusargs("check_jitter") ||
        $test$plusargs("check_slips") || $test$plusargs("timing_report") ||
        $test$plusargs("phase_drift_max") || $test$plusargs("phase_window");
  endfunction

  // Sample nearest to time t, and the first preamble bit of a fragment whose
  // gate rises on word rise, both by the waveform generator's placement rule
  function longint nearest_sample(real t);
    return longint'($floor((t - phase) * omega + 0.5));
  endfunction

  function longint first_bit(int rise);
    longint k;
    k = longint'($ceil((real'(rise * sc.lanes) - 0.5) / omega + phase + 0.5)) - 4;
    while (nearest_sample(real'(k) - 0.5) < longint'(rise * sc.lanes)) k++;
    return k;
  endfunction

  // ===========================================================================
  // Figures
  // ===========================================================================

  // Each probe start goes to the last fragment whose gate rose at most
  // StartClocks before it, so that a fragment the sequencer ignored leaves
  // the others measurable
  function void place_starts(rfl_tb_afe_driver afe);
    start_of = new[sc.frags.size()];
    foreach (start_of[f]) start_of[f] = -1;
    if (rfl_tb_timing_log::start.size() == sc.frags.size()) begin
      foreach (start_of[f]) start_of[f] = f;
      return;
    end
    if (afe == null || afe.period <= 0) return;
    foreach (rfl_tb_timing_log::start_time[s]) begin
      int clock;
      int owner;
      clock = int'((rfl_tb_timing_log::start_time[s] - afe.first_edge) / afe.period);
      owner = -1;
      foreach (sc.frags[f]) if (sc.frags[f].rise_clock <= clock) owner = f;
      if (owner < 0 || clock - sc.frags[owner].rise_clock > StartClocks ||
          start_of[owner] >= 0) begin
        rfl_tb_log::error($sformatf("timing: probe start %0d at clock %0d has no fragment", s, clock
                          ));
        continue;
      end
      start_of[owner] = s;
    end
  endfunction

  function rfl_tb_timing_read measure(int f);
    rfl_tb_frag        frag;
    rfl_tb_timing_read read;
    longint            k0;
    int                lo;
    int                hi;
    int                data_lo;
    int                data_hi;
    real               time_of [$];
    real               guess;
    int                count;
    longint            last;
    bit                first;

    frag      = sc.frags[f];
    read      = new();
    read.frag = f;
    k0        = first_bit(frag.rise_clock);
    if (nearest_sample(real'(k0) - 0.5) / sc.lanes != frag.rise_clock)
      rfl_tb_log::error(
          $sformatf(
          "timing: fragment %0d, no first bit found for the rise at %0d", f, frag.rise_clock));
    lo = rfl_tb_timing_log::start[start_of[f]];
    hi = start_of[f] + 1 < rfl_tb_timing_log::start.size() ?
        rfl_tb_timing_log::start[start_of[f]+1] : rfl_tb_timing_log::position.size();
    data_lo = int'(frag.preamble_bits + frag.sync_len);
    data_hi = data_lo + int'(frag.data_bits);

    // time of every interpolant in T after the fragment's first preamble bit
    for (int n = lo; n < hi; n++)
    time_of.push_back(
        (real'(frag.rise_clock * sc.lanes) + rfl_tb_timing_log::position[n]) /
                        omega + phase - real'(k0));

    // centre the rounding on a first estimate of the static offset, so that an
    // offset near half a bit does not count as slips
    guess = 0.0;
    count = 0;
    foreach (time_of[n]) begin
      longint bit_index;
      bit_index = longint'($floor(time_of[n] + 0.5));
      if (bit_index >= data_lo && bit_index < data_hi) begin
        guess += time_of[n] - real'(bit_index);
        count++;
      end
    end
    if (count == 0) begin
      rfl_tb_log::error($sformatf("timing: fragment %0d has no interpolant in its data field", f));
      return read;
    end
    guess /= real'(count);

    read.offset = 0.0;
    count       = 0;
    foreach (time_of[n]) begin
      longint bit_index;
      bit_index = longint'($floor(time_of[n] - guess + 0.5));
      if (bit_index >= data_lo && bit_index < data_hi) begin
        read.offset += time_of[n] - real'(bit_index);
        count++;
      end
    end
    read.offset /= real'(count);

    // from the lock bit to the end of the data field
    read.peak       = 0.0;
    read.peak_bit   = -1;
    read.sum_square = 0.0;
    read.data_count = 0;
    read.slips      = 0;
    read.drift      = 0.0;
    read.data_peak  = 0.0;
    read.slip_bit   = -1;
    first           = 1;
    foreach (time_of[n]) begin
      longint bit_index;
      real    error;
      bit_index = longint'($floor(time_of[n] - guess + 0.5));
      if (time_of[n] - guess <= real'(LockBit) - 0.5 || bit_index >= data_hi) continue;
      error = time_of[n] - real'(bit_index) - read.offset;
      if (first) begin
        if (bit_index != LockBit) begin
          read.slips++;
          read.slip_bit = LockBit;
        end
        read.jump_error = error;
      end else if (bit_index != last + 1) begin
        read.slips++;
        if (read.slip_bit < 0) read.slip_bit = int'(last);
      end
      first = 0;
      last  = bit_index;
      if ((error < 0.0 ? -error : error) > read.peak) begin
        read.peak     = (error < 0.0 ? -error : error);
        read.peak_bit = int'(bit_index);
      end
      if (bit_index >= data_lo) begin
        read.sum_square += error * error;
        read.data_count++;
        if ((error < 0.0 ? -error : error) > read.data_peak)
          read.data_peak = error < 0.0 ? -error : error;
      end
      if (frag.data_bits >= DriftStart + 2 * DriftBits) begin
        if (bit_index >= data_lo + DriftStart && bit_index < data_lo + DriftStart + DriftBits)
          read.drift -= error / real'(DriftBits);
        if (bit_index >= data_hi - DriftBits) read.drift += error / real'(DriftBits);
      end
    end
    read.complete = !first && last == data_hi - 1;
    read.slipped  = read.slips > 0 || !read.complete;
    read.jitter   = read.data_count > 0 ? $sqrt(read.sum_square / real'(read.data_count)) : 1.0;
    if (read.slipped && read.slip_bit < 0) read.slip_bit = first ? LockBit : int'(last);
    preset(read, lo, hi);
    return read;
  endfunction

  // Interpolant spacing between the phase jump and the first loop
  // correction, which is the preset step of the NCO. A window that is not
  // straight within the 1/256-sample truncation leaves the preset unknown.
  function void preset(rfl_tb_timing_read read, int lo, int hi);
    real first;
    real last;
    real sum_n;
    real sum_p;
    real sum_nn;
    real sum_np;
    real slope;
    real intercept;
    real worst;
    int  count;

    first             = real'(dft_end + PresetFirstWord * int'(sc.lanes));
    last              = first + real'(PresetWords * int'(sc.lanes));
    read.preset_known = 0;
    count             = 0;
    sum_n             = 0.0;
    sum_p             = 0.0;
    sum_nn            = 0.0;
    sum_np            = 0.0;
    for (int n = lo; n < hi; n++) begin
      real position;
      position = rfl_tb_timing_log::position[n];
      if (position < first || position >= last) continue;
      sum_n += real'(n - lo);
      sum_p += position;
      sum_nn += real'(n - lo) * real'(n - lo);
      sum_np += real'(n - lo) * position;
      count++;
    end
    if (count < 2 * int'(sc.lanes)) return;
    slope     = (real'(count) * sum_np - sum_n * sum_p) / (real'(count) * sum_nn - sum_n * sum_n);
    intercept = (sum_p - slope * sum_n) / real'(count);

    worst     = 0.0;
    for (int n = lo; n < hi; n++) begin
      real position;
      real residual;
      position = rfl_tb_timing_log::position[n];
      if (position < first || position >= last) continue;
      residual = position - intercept - slope * real'(n - lo);
      if ((residual < 0.0 ? -residual : residual) > worst)
        worst = residual < 0.0 ? -residual : residual;
    end
    if (worst > 2.0 / 256.0) return;
    read.preset_known = 1;
    read.preset_ppm   = (slope / omega - 1.0) * 1.0e6;
  endfunction

  function string preset_text(rfl_tb_timing_read read);
    if (!read.preset_known) return "preset error unknown";
    return $sformatf(
        "preset error %s%0.0f ppm",
        read.preset_ppm < 0.0 ? "-" : "+",
        read.preset_ppm < 0.0 ? -read.preset_ppm : read.preset_ppm
    );
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function void check(rfl_tb_afe_driver afe = null);
    int  locked;
    int  slips;
    int  required;
    int  pooled_count;
    int  slipped;
    real pooled_square;
    real all_square;
    real worst_jitter;
    real worst_drift;
    real worst_data_peak;
    int  window;
    real jitter;
    real all_jitter;
    int  all_count;
    int  drift_bound;
    real preset_square;
    int  preset_count;

    if (rfl_tb_timing_log::start.size() != sc.frags.size()) begin
      rfl_tb_log::error($sformatf(
                        "timing probe saw %0d fragment starts, the waveform has %0d",
                        rfl_tb_timing_log::start.size(),
                        sc.frags.size()
                        ));
    end
    place_starts(afe);

    locked          = 0;
    slips           = 0;
    pooled_count    = 0;
    pooled_square   = 0.0;
    all_square      = 0.0;
    all_count       = 0;
    slipped         = 0;
    worst_jitter    = 0.0;
    worst_drift     = 0.0;
    worst_data_peak = 0.0;
    preset_square   = 0.0;
    preset_count    = 0;
    foreach (sc.frags[f]) begin
      rfl_tb_timing_read read;
      if (start_of[f] < 0) begin
        rfl_tb_log::info($sformatf("timing read %0d: no fragment start seen, not measured", f));
        continue;
      end
      read = measure(f);
      reads.push_back(read);
      if (!read.slipped && read.peak <= LockWindow) locked++;
      slips += read.slips;
      all_square += read.sum_square;
      all_count += read.data_count;
      if (read.slipped) begin
        slipped++;
      end else begin
        pooled_square += read.sum_square;
        pooled_count += read.data_count;
        if (read.jitter > worst_jitter) worst_jitter = read.jitter;
        if (read.data_peak > worst_data_peak) worst_data_peak = read.data_peak;
        if ((read.drift < 0.0 ? -read.drift : read.drift) > worst_drift)
          worst_drift = read.drift < 0.0 ? -read.drift : read.drift;
      end
      if (read.preset_known) begin
        preset_square += read.preset_ppm * read.preset_ppm;
        preset_count++;
      end
      rfl_tb_log::info($sformatf(
                       {
                         "timing read %0d: offset %0.4f T, peak %0.4f T at bit %0d, ",
                         "jitter %0.4f T, drift %0.4f T, %0d slips, %s"
                       },
                       f,
                       read.offset,
                       read.peak,
                       read.peak_bit,
                       read.jitter,
                       read.drift,
                       read.slips,
                       preset_text(
                           read
                       )
                       ));
    end

    // slipped reads, for the slip lists of the maximum-run targets
    foreach (reads[r]) begin
      if (!reads[r].slipped) continue;
      rfl_tb_log::info($sformatf(
                       "TIMING slip in read %0d after bit %0d, %s",
                       reads[r].frag,
                       reads[r].slip_bit,
                       preset_text(
                           reads[r]
                       )
                       ));
    end
    rfl_tb_log::info($sformatf(
                     "TIMING preset error %0.0f ppm RMS over %0d reads, unknown in %0d",
                     preset_count > 0 ? $sqrt(
                         preset_square / real'(preset_count)
                     ) : 0.0,
                     preset_count,
                     sc.frags.size() - preset_count
                     ));
    jitter     = pooled_count > 0 ? $sqrt(pooled_square / real'(pooled_count)) : 1.0;
    all_jitter = all_count > 0 ? $sqrt(all_square / real'(all_count)) : 1.0;
    required   = sc.frags.size() - sc.frags.size() / 100;

    rfl_tb_log::info($sformatf(
                     "TIMING locked %0d of %0d, %0d required", locked, sc.frags.size(), required));
    rfl_tb_log::info($sformatf(
                     "TIMING jitter %0.4f T over %0d reads without slip, worst read %0.4f T, %0.4f T over all",
                     jitter,
                     reads.size() - slipped,
                     worst_jitter,
                     all_jitter
                     ));
    rfl_tb_log::info($sformatf("TIMING slips %0d in %0d reads", slips, slipped));
    rfl_tb_log::info($sformatf(
                     "TIMING drift over the data field at most %0.4f T, peak %0.4f T",
                     worst_drift,
                     worst_data_peak
                     ));

    if ($test$plusargs("check_lock"))
      rfl_tb_log::check(locked >= required, $sformatf(
                        "lock target missed: %0d of %0d reads within %0.2f T from bit %0d",
                        locked,
                        sc.frags.size(),
                        LockWindow,
                        LockBit
                        ));
    // Jitter is taken over the reads that kept their bit mapping. It stands
    // for the loop only while slips are as rare as the lock target allows.
    if ($test$plusargs("check_jitter")) begin
      rfl_tb_log::check(
          slipped <= sc.frags.size() / 100, $sformatf(
          "jitter: %0d of %0d reads slipped, so the figure does not stand", slipped, sc.frags.size()
          ));
      rfl_tb_log::check(jitter < JitterMax, $sformatf("jitter target missed: %0.4f T RMS", jitter));
    end
    if ($value$plusargs("phase_window=%d", window))
      rfl_tb_log::check(worst_data_peak <= real'(window) / 1000.0 && slipped == 0, $sformatf(
                        "phase error over the data field %0.4f T, bound %0.3f T, %0d reads slipped",
                        worst_data_peak,
                        real'(window) / 1000.0,
                        slipped
                        ));
    if ($value$plusargs("phase_drift_max=%d", drift_bound))
      rfl_tb_log::check(worst_drift <= real'(drift_bound) / 1000.0 && slipped == 0, $sformatf(
                        "phase drift %0.4f T, bound %0.3f T, %0d reads slipped",
                        worst_drift,
                        real'(drift_bound) / 1000.0,
                        slipped
                        ));
    if ($test$plusargs("check_slips")) rfl_tb_log::check(slips == 0, $sformatf("%0d slips", slips));
  endfunction
endclass
