// =============================================================================
// rfl_tb_scoreboard.svh : checks observed sectors against the model
// =============================================================================

typedef class rfl_tb_timing_check;

class rfl_tb_scoreboard;
  // Shape of a pulse asperity in the waveform generator: rise in T, and the
  // decay constants after which it is cut
  localparam real TaRiseBits = 4.0;
  localparam real TaTailLengths = 12.0;

  rfl_tb_model      model;
  rfl_tb_coverage   cov;
  int unsigned      lanes;

  int               read_index;
  int               sector_index;
  int               obs_sectors;
  int               obs_overflow;
  int               counted_sectors;
  int               counted_overflow;
  int               bit_errors;
  // Bit errors counted for a BER figure instead of failing the test
  bit               count_errors;
  int               checked_bits;
  int               dump_fd;
  int               latency_max;
  rfl_tb_exp_sector previous;

  // Sectors of a fragment whose mark was settled only after the next gate
  // rise, and whether the case must show one
  int               held_sectors;
  bit               expect_held;

  // Open marks settled as missed by a sector of a later fragment
  bit               either_missed[int];

  // Sectors seen since the last channel reset, for counters cleared by the
  // APB reset at a clock the port cannot see
  int               sent_clock         [$];
  bit               sent_trunc         [$];
  bit               sent_overflow      [$];

  // Clock of every sector's tlast, for the configuration lock
  int               left_clock         [$];

  // Every data bit from the mark on is checked, also the bits that the model
  // leaves unchecked after an asperity in the preamble
  bit               check_from_mark;

  // Unchecked data bits of each fragment's data-field asperities
  int               span_lo[int]           [$];
  int               span_hi[int]           [$];

  function new(rfl_tb_model model, rfl_tb_coverage cov, int unsigned lanes);
    this.model            = model;
    this.cov              = cov;
    this.lanes            = lanes;
    this.read_index       = 0;
    this.sector_index     = 0;
    this.obs_sectors      = 0;
    this.obs_overflow     = 0;
    this.counted_sectors  = 0;
    this.counted_overflow = 0;
    this.bit_errors       = 0;
    this.count_errors     = $test$plusargs("count_errors");
    this.checked_bits     = 0;
    this.dump_fd          = 0;
    this.latency_max      = 0;
    this.previous         = null;
    this.held_sectors     = 0;
    this.expect_held      = $test$plusargs("expect_held");
    this.check_from_mark  = $test$plusargs("check_from_mark");
    // a short pad frees bits through the same span as an asperity
    foreach (model.sc.frags[k]) begin
      if (check_from_mark && model.sc.frags[k].free_tail > 0)
        $fatal(1, "+check_from_mark with a short pad");
    end
  endfunction

  // Observed and expected bits of every sector, for debug
  function void open_dump(string path);
    dump_fd = $fopen(path, "w");
  endfunction

  function void dump(rfl_tb_obs_sector obs, rfl_tb_exp_sector exp);
    if (dump_fd == 0) return;
    $fwrite(dump_fd, "%s\nobs ", exp.image());
    foreach (obs.llr[i])
    $fwrite(dump_fd, "%s", obs.llr[i] == 0 ? "z" : (obs.llr[i] < 0 ? "1" : "0"));
    $fwrite(dump_fd, "\nexp ");
    foreach (exp.bits[i]) $fwrite(dump_fd, "%0d", exp.bits[i]);
    $fwrite(dump_fd, "\nllr");
    foreach (obs.llr[i]) $fwrite(dump_fd, " %0d", obs.llr[i]);
    $fwrite(dump_fd, "\n");
  endfunction

  // Reads aborted before their first sector send nothing
  function bit complete();
    while (read_index < model.reads.size() && sector_index == 0 &&
           model.reads[read_index].sectors.size() == 0)
    read_index++;
    return read_index >= model.reads.size();
  endfunction

  // ===========================================================================
  // Sector stream
  // ===========================================================================

  function void sector(rfl_tb_obs_sector obs);
    rfl_tb_exp_read   read;
    rfl_tb_exp_sector exp;
    obs_sectors++;
    counted_sectors++;
    if (obs.overflow) begin
      obs_overflow++;
      counted_overflow++;
    end
    left_clock.push_back(obs.end_clock);
    sent_clock.push_back(obs.end_clock);
    sent_trunc.push_back(obs.trunc);
    sent_overflow.push_back(obs.overflow);
    decide_sync(obs);
    if (complete()) begin
      rfl_tb_log::error($sformatf("sector %0d sent with no read expected", obs_sectors));
      return;
    end
    read = model.reads[read_index];
    exp  = read.sectors[sector_index];
    if (read.ending == EndChanReset && exp.data_known < exp.len_bits)
      rfl_tb_log::error($sformatf("%s completed after the channel reset", exp.image()));
    dump(obs, exp);
    compare(obs, exp);
    if (model.sc.stall_budget == 0 && model.sc.stall_clocks == 0) throughput(obs, exp);
    previous = exp;
    cov.sample_sector(obs, exp, read.ending);
    sector_index++;
    if (sector_index >= read.sectors.size()) begin
      if (read.ending == EndChanReset)
        rfl_tb_log::error($sformatf("read %0d: every sector sent, a channel reset expected", read.id
                          ));
      next_read();
    end
  endfunction

  // A fragment whose mark the design may or may not find is settled by the
  // sectors seen. Sectors leave in order and never before the last data bit
  // they hold reached the ADC, but LDPC backpressure can hold one past later
  // gate rises. The sector is therefore weighed against a sector still due
  // from an earlier fragment and against the first sector of every later
  // fragment it can hold, by the hard decisions that agree with the written
  // bits. Open marks before the winner were missed. When the winner is an
  // open mark, it was found and the model is replayed.
  function void decide_sync(rfl_tb_obs_sector obs);
    int               first;
    int               best;
    int               best_match;
    rfl_tb_exp_sector due;

    first = -1;
    foreach (model.sc.frags[k])
    if (first < 0 && model.sc.frags[k].sync_state == SyncEither && !model.either_found.exists(
            k
        ) && !either_missed.exists(
            k
        ))
      first = k;
    if (first < 0) return;

    best       = -1;
    best_match = -1;
    due        = null;
    for (int r = read_index; r < model.reads.size() && due == null; r++) begin
      int index;
      index = r == read_index ? sector_index : 0;
      if (index < model.reads[r].sectors.size()) due = model.reads[r].sectors[index];
    end
    if (due != null && due.first_frag < first) best_match = agree(obs, due.bits);

    for (int k = first; k < model.sc.frags.size(); k++) begin
      int last;
      int match;
      if (model.sc.frags[k].sync_state == SyncAbsent) continue;
      last = (obs.llr.size() < int'(model.sc.frags[k].data_bits) ? obs.llr.size() :
              int'(model.sc.frags[k].data_bits)) - 1;
      if (last < 0 || obs.end_clock <= model.data_clock(k, last)) break;
      match = agree(obs, model.sc.frags[k].bits);
      if (match > best_match) begin
        best       = k;
        best_match = match;
      end
    end
    if (best < 0) return;

    for (int k = first; k < best; k++)
    if (model.sc.frags[k].sync_state == SyncEither && !model.either_found.exists(k))
      either_missed[k] = 1;
    if (model.sc.frags[best].sync_state != SyncEither) return;

    rfl_tb_log::info($sformatf(
                     "fragment %0d: mark found, %0d of %0d bits agree, sector ended at clock %0d, gate rose at %0d",
                     best,
                     best_match,
                     obs.llr.size(),
                     obs.end_clock,
                     model.sc.frags[best].rise_clock
                     ));
    if (best + 1 < model.sc.frags.size() && obs.end_clock > model.sc.frags[best+1].rise_clock)
      held_sectors++;
    model.either_found[best] = 1;
    model.predict();
  endfunction

  // Non-erased LLRs whose sign agrees with the written bit
  function int agree(rfl_tb_obs_sector obs, bit bits[$]);
    int count;
    count = 0;
    for (int i = 0; i < obs.llr.size() && i < bits.size(); i++)
    if (obs.llr[i] != 0 && (obs.llr[i] < 0) == bits[i]) count++;
    return count;
  endfunction

  function int sent_since(int clock, bit trunc_only, bit overflow_only);
    int count;
    count = 0;
    foreach (sent_clock[i]) begin
      if (sent_clock[i] < clock) continue;
      if (trunc_only && !sent_trunc[i]) continue;
      if (overflow_only && !sent_overflow[i]) continue;
      count++;
    end
    return count;
  endfunction

  function void channel_reset(rfl_tb_obs_sector partial);
    rfl_tb_exp_read read;
    counted_sectors  = 0;
    counted_overflow = 0;
    sent_clock.delete();
    sent_trunc.delete();
    sent_overflow.delete();
    read = complete() ? null : model.reads[read_index];
    if (read == null || read.ending != EndChanReset) begin
      if (partial != null) rfl_tb_log::error("sector cut by a channel reset that was not planned");
      return;
    end
    if (sector_index < read.count_min)
      rfl_tb_log::error($sformatf(
                        "read %0d: %0d sectors before the channel reset, at least %0d",
                        read.id,
                        sector_index,
                        read.count_min
                        ));
    if (partial != null) begin
      if (sector_index >= read.sectors.size())
        rfl_tb_log::error($sformatf("read %0d: partial sector beyond the data", read.id));
      else compare_bits(partial, read.sectors[sector_index], partial.llr.size());
    end
    next_read();
  endfunction

  function void next_read();
    read_index++;
    sector_index = 0;
  endfunction

  // ===========================================================================
  // Sector compare
  // ===========================================================================

  function void compare(rfl_tb_obs_sector obs, rfl_tb_exp_sector exp);
    int tail;
    int zero_min;
    int zero_max;
    string name;
    name = exp.image();

    rfl_tb_log::check(obs.llr.size() == exp.len_bits, $sformatf(
                      "%s: %0d bits, expected %0d", name, obs.llr.size(), exp.len_bits));
    rfl_tb_log::check(obs.bad_sos == 0, $sformatf("%s: sos wrong on %0d beats", name, obs.bad_sos));
    rfl_tb_log::check(obs.bad_user == 0, $sformatf(
                      "%s: flags set on %0d beats before tlast", name, obs.bad_user));
    rfl_tb_log::check(obs.trunc == exp.trunc, $sformatf(
                      "%s: TRUNCATED %0b, expected %0b", name, obs.trunc, exp.trunc));
    if (!exp.ta_may)
      rfl_tb_log::check(obs.ta == exp.ta, $sformatf("%s: TA %0b, expected %0b", name, obs.ta, exp.ta
                        ));
    if (exp.ovf == OvfNever)
      rfl_tb_log::check(!obs.overflow, $sformatf("%s: OVERFLOW not expected", name));
    if (exp.ovf == OvfMust)
      rfl_tb_log::check(obs.overflow, $sformatf("%s: OVERFLOW expected", name));

    // zero tail: padding after a close or a refusal
    tail = obs.llr.size();
    while (tail > 0 && obs.llr[tail-1] == 0) tail--;
    // OVERFLOW only on a sector that lost beats, refused from a beat onwards
    if (obs.overflow && !obs.trunc)
      rfl_tb_log::check(tail <= obs.llr.size() - int'(lanes) && tail % int'(lanes) == 0, $sformatf(
                        "%s: OVERFLOW with data up to bit %0d", name, tail));
    zero_min = obs.overflow ? 0 : exp.zero_min;
    zero_max = exp.zero_max;
    rfl_tb_log::check(
        tail >= zero_min && tail <= zero_max, $sformatf(
        "%s: zero padding from bit %0d, expected from %0d to %0d", name, tail, zero_min, zero_max));
    compare_bits(obs, exp, tail > exp.guard ? tail - exp.guard : 0);
  endfunction

  function void compare_bits(rfl_tb_obs_sector obs, rfl_tb_exp_sector exp, int count);
    int errors;
    int erasures;
    int missed;
    int first_error;
    int free_lo     [$];
    int free_hi     [$];
    errors      = 0;
    erasures    = 0;
    missed      = 0;
    first_error = -1;
    sector_spans(exp, free_lo, free_hi);
    for (int i = 0; i < count && i < obs.llr.size(); i++) begin
      if (exp.must_erase(i)) begin
        if (obs.llr[i] != 0) begin
          missed++;
          if (first_error < 0) first_error = i;
        end
      end else if (obs.llr[i] == 0) begin
        if (!(i >= exp.erase_lo && i <= exp.erase_hi)) begin
          erasures++;
          if (first_error < 0) first_error = i;
        end
      end else if (inside_span(i, free_lo, free_hi)) begin
        continue;
      end else if (i < exp.data_known && i < exp.bits.size()) begin
        checked_bits++;
        if ((obs.llr[i] < 0) != exp.bits[i]) begin
          errors++;
          if (first_error < 0) first_error = i;
        end
      end
    end
    bit_errors += errors;
    if ((errors != 0 && !count_errors) || erasures != 0 || missed != 0)
      rfl_tb_log::error($sformatf(
                        "%s: %0d bit errors, %0d erasures, %0d LLRs not erased under TA in %0d bits, first at bit %0d",
                        exp.image(),
                        errors,
                        erasures,
                        missed,
                        count,
                        first_error
                        ));
  endfunction

  // ===========================================================================
  // Unchecked spans
  // ===========================================================================

  function bit inside_span(int index, ref int lo[$], ref int hi[$]);
    foreach (lo[r]) if (index >= lo[r] && index <= hi[r]) return 1;
    return 0;
  endfunction

  // Sector bits left unchecked. The spans of data-field asperities replace
  // the model's span where every asperity of the read lies in the data
  // field. Otherwise the model's span holds, unless +check_from_mark.
  function void sector_spans(rfl_tb_exp_sector exp, ref int lo[$], ref int hi[$]);
    bit in_field;
    bit in_front;
    lo.delete();
    hi.delete();
    in_field = 0;
    in_front = 0;
    foreach (model.frag_read[k]) begin
      rfl_tb_frag f;
      int         shift;
      if (model.frag_read[k] == null || model.frag_read[k].id != exp.read_id) continue;
      f = model.sc.frags[k];
      foreach (f.ta_start[t]) begin
        if (f.ta_start[t] >= f.preamble_bits + f.sync_len) in_field = 1;
        else in_front = 1;
      end
      if (!span_lo.exists(k)) asperity_spans(k);
      shift = model.frag_read_offset[k] - exp.read_offset;
      foreach (span_lo[k][t]) begin
        int first;
        int last;
        first = span_lo[k][t] + shift;
        last  = span_hi[k][t] + shift;
        if (last < 0 || first >= exp.len_bits) continue;
        lo.push_back(first < 0 ? 0 : first);
        hi.push_back(last >= exp.len_bits ? exp.len_bits - 1 : last);
      end
    end
    if (exp.free_lo >= 0 && !check_from_mark && !(in_field && !in_front)) begin
      lo.push_back(exp.free_lo);
      hi.push_back(exp.free_hi);
    end
  endfunction

  // An asperity that starts in the data field may leave wrong bits from
  // C + 3 bits before the word that holds its first sample to 256 words
  // after its last word with ta, or after its own last word when it raised
  // no ta. The start moves back to the first bit of an alternating run of
  // written bits that ends there, because the target's null at half the bit
  // rate lets the detector shift such a run by one bit. The ports do not
  // show ta word by word, so its last word is taken
  // from the detection rule on the waveform's word means, at every threshold
  // of the model's margin: one word past the last flagged word, which for a
  // square asperity is its last word over the threshold plus TA_RELEASE.
  function void asperity_spans(int k);
    rfl_tb_timing_check place;
    rfl_tb_frag         f;
    bit                 any    [];
    longint             k0;
    int                 field;
    int                 cursor;
    f          = model.sc.frags[k];
    place      = new(model.sc);
    k0         = place.first_bit(f.rise_clock);
    field      = int'(f.preamble_bits + f.sync_len);
    cursor     = int'(model.sc.taps) / 2 - 1;
    span_lo[k] = {};
    span_hi[k] = {};
    ta_flags(k, any);

    foreach (f.ta_start[t]) begin
      real start;
      real stop;
      int  first_word;
      int  last_word;
      int  ta_last;
      int  end_word;
      if (f.ta_start[t] < field) continue;

      // words of the pulse
      start = real'(k0 + longint'(f.ta_start[t])) - 0.5;
      stop  = start + real'(f.ta_len[t]);
      if (!(t < f.ta_square.size() && f.ta_square[t]))
        stop = start + TaRiseBits + TaTailLengths * tail_decay(f.ta_len[t]);
      first_word = word_of(sample_at(place, start));
      last_word  = word_of(sample_at(place, stop) - 1);

      // last word with ta
      ta_last    = -1;
      for (int w = first_word; w <= last_word + int'(model.sc.ta_assert) && w < any.size(); w++)
      if (any[w]) ta_last = w;
      if (ta_last >= 0) while (ta_last + 1 < any.size() && any[ta_last+1]) ta_last++;
      end_word = ta_last >= 0 ? ta_last + 1 : last_word;

      span_lo[k].push_back(run_start(f, bit_after(place, first_word, k0) - (cursor + 3)) - field);
      span_hi[k].push_back(bit_after(place, end_word + TaRecoveryWords + 1, k0) - 1 - field);
      rfl_tb_log::info($sformatf(
                       "fragment %0d asperity %0d: words %0d to %0d, last ta word %0d, data bits %0d to %0d unchecked",
                       k,
                       t,
                       first_word,
                       last_word,
                       ta_last >= 0 ? ta_last + 1 : -1,
                       span_lo[k][$],
                       span_hi[k][$]
                       ));
    end
  endfunction

  // First bit of the alternating run of written bits that ends at a bit,
  // counted from the first preamble bit
  static function int run_start(rfl_tb_frag f, int index);
    int total;
    total = int'(f.preamble_bits + f.sync_len) + f.bits.size();
    if (index <= 0 || index >= total) return index;
    while (index > 0 && f.medium_bit(index - 1) != f.medium_bit(index)) index--;
    return index;
  endfunction

  // Words that may carry ta at some threshold of the model's margin
  function void ta_flags(int k, ref bit any[]);
    bit  flags [];
    real means [];
    int  steps;
    any   = new[model.sc.word_mean.size()];
    steps = int'(2.0 * TaMargin / TaStep);
    for (int i = 0; i <= steps; i++) begin
      real level;
      level = real'(model.sc.ta_thresh) - TaMargin + real'(i) * TaStep;
      void'(model.ta_detect(k, level, flags, means));
      foreach (flags[w]) any[w] |= flags[w];
    end
  endfunction

  // First sample at or after a time in T
  static function longint sample_at(rfl_tb_timing_check place, real t);
    return longint'($ceil((t - place.phase) * place.omega));
  endfunction

  function int word_of(longint sample);
    return int'(sample / longint'(lanes));
  endfunction

  // First bit, counted from the first preamble bit, whose instant lies at or
  // after the first sample of a word
  function int bit_after(rfl_tb_timing_check place, int word, longint k0);
    real t;
    t = real'(longint'(word) * longint'(lanes)) / place.omega + place.phase;
    return int'($ceil(t - real'(k0)));
  endfunction

  // Decay constant in T of a pulse asperity of a given length
  static function real tail_decay(int unsigned length);
    real rest;
    rest = real'(length) - TaRiseBits;
    return (rest > 1.0 ? rest : 1.0) / $ln(20.0);
  endfunction

  // With the LDPC always ready: no idle clock inside a sector of one fragment,
  // at most one between sectors of one fragment, latency within the budget
  function void throughput(rfl_tb_obs_sector obs, rfl_tb_exp_sector exp);
    int latency;
    if (exp.split || exp.trunc) return;
    rfl_tb_log::check(obs.bubbles == 0, $sformatf(
                      "%s: %0d idle clocks inside the sector", exp.image(), obs.bubbles));
    if (previous != null && previous.read_id == exp.read_id && !previous.trunc &&
        previous.first_frag == exp.first_frag)
      rfl_tb_log::check(obs.gap <= 1, $sformatf(
                        "%s: %0d idle clocks after the previous sector", exp.image(), obs.gap));
    latency = obs.end_clock - exp.last_clock;
    if (latency > latency_max) latency_max = latency;
    rfl_tb_log::check(latency <= LatencyBudget + LatencySlack, $sformatf(
                      "%s: last beat %0d clocks after its last ADC word, budget %0d",
                      exp.image(),
                      latency,
                      LatencyBudget
                      ));
  endfunction

  function void final_check();
    if (!complete()) begin
      rfl_tb_exp_read read;
      read = model.reads[read_index];
      rfl_tb_log::error($sformatf(
                        "read %0d stopped at sector %0d of %0d; %0d reads expected",
                        read.id,
                        sector_index,
                        read.sectors.size(),
                        model.reads.size()
                        ));
    end
    if (expect_held)
      rfl_tb_log::check(held_sectors > 0, "no sector was held past the next gate rise");
    rfl_tb_log::check(
        obs_overflow >= model.ovf_must, $sformatf(
        "%0d sectors with OVERFLOW, at least %0d expected", obs_overflow, model.ovf_must));
  endfunction
endclass
