// =============================================================================
// tb_timing.sv : timing-recovery unit testbench
// =============================================================================

module tb_timing;

  import rfl_pkg::*;

  // ===========================================================================
  // Parameters
  // ===========================================================================

  parameter int unsigned Lanes = 8;

  localparam rfl_cfg_t Cfg = rfl_cfg_make(Lanes, 12, 32);
  localparam int unsigned Outs = Lanes + 1;
  localparam int EqLatency = 5;
  localparam int LatencyBudget = 18;
  localparam int LoopLatency = 16;
  localparam int PdLatency = 3;

  // Clocks from the last word of a pattern block at the detector output to
  // the first word sum there that takes the block's code
  localparam int CodeLag = 3;
  localparam longint One = 64'sd1 <<< 24;

  // Sampling phase limits in bit periods
  localparam real JumpTolerance = 0.04;
  localparam real HoldTolerance = 0.06;
  localparam real PresetTolerance = 20.0;
  localparam real PullTolerance = 0.3;
  localparam int GearStepBits = 256;
  localparam int SettleCycles = 150;

  // Single correction after the jump: lock window, words watched after the
  // jump, largest move there as a part of the jump, smallest jump that the
  // bound can judge, and the NCO phase step seen by the probe
  localparam real LockWindow = 0.10;
  localparam int WatchWords = 32;
  localparam real SecondFraction = 0.25;
  localparam real JumpMin = 0.2;
  localparam real ProbeStep = 1.0 / 256.0;

  // Zero-phase start under hold: words before a hold word that are dirty
  // (the reset TA_ASSERT), the shortest clean run that
  // is fitted, and the clocks from the cycle the last word of the window is
  // fed to the cycle the NCO applies the jump
  localparam int TaLookahead = 4;
  localparam int ZpsMinRun = 6;
  localparam int ZpsJumpLag = 20;

  // Hang-up move after a zero jump: words of the span from the first word
  // the loop takes, lanes that make a word hung, hung words in the span that
  // move the NCO, words the loop leaves out after the last of them, and the
  // clocks from that word at the detector input to the move request
  localparam int HangSpan = 32 / int'(Lanes) + 1;
  localparam int HangLanes = int'(Lanes) / 4 + 1;
  localparam int HangNeed = 3;
  localparam int HangBlank = 16;
  localparam int HangLag = 1;
  localparam real HangNoise = 3.5;

  // FIR response angle out of the CORDIC: its tag and the tolerance in
  // 2^-16 turn (about twice the residual of 11 iterations)
  localparam logic [1:0] ZpsTagEq = 2'd2;
  localparam int FirAngleTolerance = 24;

  // The longest passing run is about 14,000 clocks (P = 4)
  localparam int WatchdogCycles = 100_000;

  // Target (8, 16, 8): noiseless levels of the ideal equalizer output
  localparam int G0 = 8;
  localparam int G1 = 16;
  localparam int G2 = 8;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                      clk;
  logic                                      rst_n;
  logic                                      valid_in;
  logic         [Lanes-1:0][SampleWidth-1:0] data_in;
  rfl_side_t                                 side_in;
  rfl_run_cfg_t                              cfg;
  logic                                      eq_valid;
  logic         [Lanes-1:0][     YWidth-1:0] eq_y;
  logic         [Lanes-1:0][     YWidth-1:0] eq_yhat;
  rfl_side_t                                 eq_side;
  logic                                      valid_out;
  logic         [Lanes-1:0][SampleWidth-1:0] data_out;
  rfl_side_t                                 side_out;
  logic                                      lock;
  logic                                      rate_err;

  rfl_timing #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .valid_i   (valid_in),
      .data_i    (data_in),
      .side_i    (side_in),
      .cfg_i     (cfg),
      .eq_valid_i(eq_valid),
      .eq_y_i    (eq_y),
      .eq_yhat_i (eq_yhat),
      .eq_side_i (eq_side),
      .taps_i    (cfg.fir_tap),
      .valid_o   (valid_out),
      .data_o    (data_out),
      .side_o    (side_out),
      .lock_o    (lock),
      .rate_err_o(rate_err)
  );

  initial clk = 1'b0;
  always #1ns clk = ~clk;

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  // ===========================================================================
  // Lagrange reference
  // ===========================================================================

  // basis[i][k]: coefficient of mu^k in 6 * L_i(mu), nodes -1, 0, 1, 2
  longint basis[4][4];

  function automatic void build_basis();
    int nodes[4] = '{-1, 0, 1, 2};
    for (int i = 0; i < 4; i++) begin
      longint poly[4] = '{1, 0, 0, 0};
      longint denom = 1;
      for (int j = 0; j < 4; j++) begin
        if (j == i) continue;
        for (int k = 3; k >= 0; k--) begin
          poly[k] = (k > 0 ? poly[k-1] : 0) - nodes[j] * poly[k];
        end
        denom *= nodes[i] - nodes[j];
      end
      for (int k = 0; k < 4; k++) begin
        if ((6 * poly[k]) % denom != 0) $fatal(1, "basis not a multiple of 1/6");
        basis[i][k] = 6 * poly[k] / denom;
      end
    end
  endfunction

  function automatic longint floor_div(longint num, longint den);
    longint q = num / den;
    if ((num % den != 0) && ((num < 0) != (den < 0))) q--;
    return q;
  endfunction

  function automatic longint sat(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit - 1) return -limit - 1;
    return value;
  endfunction

  // Exact coefficients, each rounded half up to half an LSB, then Horner
  // with rounding to half an LSB and saturation to 10 bits
  function automatic int lagrange(int x[4], int mu);
    longint c [4];
    longint v;
    for (int k = 0; k < 4; k++) begin
      longint six_c = 0;
      for (int i = 0; i < 4; i++) six_c += basis[i][k] * x[i];
      c[k] = floor_div(2 * six_c + 6 / 2, 6);
    end
    v = sat(floor_div(c[3] * mu + c[2] * 256 + 128, 256), 511);
    v = sat(floor_div(v * mu + c[1] * 256 + 128, 256), 511);
    return int'(sat(floor_div(v * mu + x[1] * 512 + 256, 512), 127));
  endfunction

  // ===========================================================================
  // Stimulus store
  // ===========================================================================

  int        samples  [$];
  rfl_side_t word_side[$];

  // Interpolants expected at the output, with the NCO cycle of each
  typedef struct {
    int value;
    bit check;
    int cycle;
  } expect_t;
  expect_t expected[$];

  function automatic expect_t model_at(longint pos, int cycle);
    expect_t e;
    longint base;
    int mu;
    int x[4];
    base    = pos >>> 24;
    mu      = int'((pos >>> 16) & 255);
    e.cycle = cycle;
    e.check = base >= 1 && base + 2 < samples.size();
    e.value = 0;
    if (e.check) begin
      int first = int'(base) - 1;
      for (int i = 0; i < 4; i++) x[i] = samples[first+i];
      e.value = lagrange(x, mu);
    end
    return e;
  endfunction

  // ===========================================================================
  // Waveform
  // ===========================================================================

  real pulse_taps[3] = '{real'(G0), real'(G1), real'(G2)};

  function automatic real raised_cosine(real t);
    real beta = 0.5;
    real pi = 3.14159265358979;
    real sinc;
    real den;
    if (t < 1e-9 && t > -1e-9) return 1.0;
    sinc = $sin(pi * t) / (pi * t);
    den  = 1.0 - (2.0 * beta * t) ** 2;
    if (den < 1e-6 && den > -1e-6)
      return (pi / 4.0) * $sin(pi / (2.0 * beta)) / (pi / (2.0 * beta));
    return sinc * $cos(pi * beta * t) / den;
  endfunction

  function automatic real pulse(real t);
    return pulse_taps[0] * raised_cosine(t) + pulse_taps[1] * raised_cosine(t - 1.0) +
        pulse_taps[2] * raised_cosine(t - 2.0);
  endfunction

  int bits[$];
  real noise_sigma = 0.0;
  real case_noise = 0.0;

  // Box-Muller on two uniform draws
  function automatic real gaussian();
    real u1 = (real'($urandom_range(1_000_000)) + 1.0) / 1_000_001.0;
    real u2 = real'($urandom_range(1_000_000)) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  // Sample m is taken at t = (m - offset) / omega bit periods
  function automatic int sample_at(int m, real offset, real omega);
    real t = (real'(m) - offset) / omega;
    int  centre = $rtoi(t);
    real acc = 0.0;
    for (int n = centre - 12; n <= centre + 12; n++) begin
      if (n >= 0 && n < bits.size()) acc += real'(bits[n]) * pulse(t - real'(n));
    end
    if (noise_sigma > 0.0) acc += noise_sigma * gaussian();
    return int'(sat(longint'($rtoi(acc + (acc >= 0 ? 0.5 : -0.5))), 127));
  endfunction

  // ===========================================================================
  // Equalizer model
  // ===========================================================================

  typedef struct {
    bit                                valid;
    logic [Lanes-1:0][SampleWidth-1:0] data;
    rfl_side_t                         side;
  } word_t;
  word_t out_words[$];

  bit ideal_eq = 0;
  int marked_word = -1;
  int out_count = 0;
  int eq_index = 0;
  int feed_index = 0;
  int latency_from = -1;

  // Slicer of the equalizer: the sign of y and the nearest level magnitude,
  // the smaller one at a tie
  function automatic int slice(int y);
    int magnitude = y < 0 ? -y : y;
    int best = -1;
    for (int a = 0; a < 8; a++) begin
      int level = ((a & 4) != 0 ? G0 : -G0) + ((a & 2) != 0 ? G1 : -G1) + ((a & 1) != 0 ? G2 : -G2);
      int candidate = level < 0 ? -level : level;
      int distance = magnitude > candidate ? magnitude - candidate : candidate - magnitude;
      int best_distance = magnitude > best ? magnitude - best : best - magnitude;
      if (best < 0 || distance < best_distance || (distance == best_distance && candidate < best))
        best = candidate;
    end
    return y < 0 ? -best : best;
  endfunction

  // Decision used by the phase detector: a y exactly midway between two
  // different levels stands for itself, any other y takes the slicer's level
  function automatic int pd_decision(int y, int yhat);
    int nearest = 1 << 20;
    int found = 0;
    int first_level = 0;
    for (int a = 0; a < 8; a++) begin
      int level = ((a & 4) != 0 ? G0 : -G0) + ((a & 2) != 0 ? G1 : -G1) + ((a & 1) != 0 ? G2 : -G2);
      int distance = y > level ? y - level : level - y;
      if (distance < nearest) begin
        nearest     = distance;
        found       = 1;
        first_level = level;
      end else if (distance == nearest && level != first_level) begin
        found++;
      end
    end
    return found > 1 ? y : yhat;
  endfunction

  // ===========================================================================
  // Probes
  // ===========================================================================

  int     cycle = 0;
  int     nco_words = 0;
  int     jump_cycles                  [$];
  int     omega_changes                [$];
  longint last_omega = -1;
  real    offset_now = 0.0;
  real    omega_now = 1.0;
  bit     probe_positions = 1;
  longint open_omega = One;
  longint open_next = 0;
  real    max_err_after = 0.0;
  real    jump_err = 1.0;
  real    preset_ppm = 1.0e6;
  int     presets = 0;
  int     hold_from = -1;
  int     checked = 0;
  int     mismatches = 0;
  int     slips = 0;
  longint last_bit = 0;
  bit     last_bit_known = 0;
  real    preset_offset = 0.0;
  int     ta_from_bit = 0;
  int     ta_bits = 0;
  int     jump_words                   [$];
  int     zps_run_seen = -1;
  int     zps_last_seen = -1;
  bit     zps_reject_seen = 0;
  bit     zps_reject_case = 0;
  bit     zps_short_case = 0;
  int     zps_retry_case = -1;
  longint zps_jump_seen = 0;
  longint zps_rho_seen = 0;
  int     tie_period = 0;
  int     settle_cycles = SettleCycles;
  string  hold_xfail = "";
  string  lock_xfail = "";
  real    max_err_pull = 0.0;
  int     rate_errs = 0;
  bit     overflowed = 0;
  bit     gear_check = 0;
  int     pd_last_y = 0;
  int     pd_last_decision = 0;
  int     pd_ref_cycle                 [$];
  longint pd_ref_value                 [$];
  bit     pd_ref_tie                   [$];
  int     pd_ref_bit                   [$];
  int     eq_rise_index = -1;
  int     pd_checked = 0;
  int     pd_mismatches = 0;
  int     pd_ties = 0;
  int     gear_errors = 0;
  int     gear_acq_words = 0;
  int     gear_mid_words = 0;
  int     gear_trk_words = 0;
  int     gear_zero_words = 0;
  int     gear_short_words = 0;
  int     gear_want_kp = 0;
  int     gear_want_ki = 0;
  int     pd_ref_weight                [$];
  bit     pd_ref_rise                  [$];
  bit     pd_ref_taken                 [$];
  bit     pd_ref_hung                  [$];
  int     pd_ref_vote                  [$];
  int     hang_back                    [2] = '{0, 0};
  int     hang_span = 0;
  int     hang_count = 0;
  int     hang_vote = 0;
  bit     hang_done = 0;
  int     hang_blank = 0;
  int     hang_want                    [$];
  bit     hang_want_late               [$];
  int     hang_seen                    [$];
  longint hang_seen_jump               [$];
  longint hang_seen_omega              [$];
  int     hang_moves = 0;
  longint hang_omega_last = 0;
  bit     hang_prev = 0;
  bit     hang_case = 0;
  int     pat_last_slot = 0;
  int     pd_last_slot = 0;
  bit     pd_mask = 1;
  int     pd_masked = 0;

  // FIR response angle of the last zero-phase start
  int     fir_angle_checks = 0;
  int     fir_angle_seen = 0;
  real    fir_angle_want = 0.0;

  // ===========================================================================
  // Normalization reference
  // ===========================================================================

  // Expected loop filter inputs of one word
  typedef struct {
    int     cycle;
    longint err;
    int     kp;
    int     ki;
  } loop_ref_t;
  loop_ref_t loop_ref[$];

  bit norm_check = 0;
  int frag_snr_code[$];
  int frag_index = -1;
  int pat_code_ref = 0;
  int pat_block_words = 0;
  int pat_block_sum = 0;
  int pat_block_ref[$];
  bit pat_end_seen = 0;
  int pat_blocks_checked = 0;
  int pat_codes_seen[int];
  int loop_checked = 0;
  int loop_mismatches = 0;
  int loop_shifted = 0;
  int snr_checked = 0;
  int pat_next_code[$];
  int pat_next_cycle[$];
  int frag_snr_value[$];
  int slips_first = -1;
  int norm_low = 0;
  int norm_high = 0;
  int norm_empty = 0;

  // 16 floor(log2 v) plus the next four bits, 0 for v < 1
  function automatic int log16(longint v);
    int     e = 0;
    longint top;
    if (v < 1) return 0;
    while ((v >> (e + 1)) != 0) e++;
    top = longint'(1) << e;
    return 16 * e + int'(((v - top) * 16) / top);
  endfunction

  function automatic int clamp_int(int v, int low, int high);
    return v < low ? low : v > high ? high : v;
  endfunction

  function automatic int level_index(int magnitude);
    int levels[4];
    levels[0] = G0 + G1 + G2;
    levels[1] = G0 + G1 - G2;
    levels[2] = G0 - G1 + G2;
    levels[3] = -G0 + G1 + G2;
    for (int m = 0; m < 4; m++) begin
      if (magnitude == (levels[m] < 0 ? -levels[m] : levels[m])) return m;
    end
    return 3;
  endfunction

  function automatic int slot_of(int yhat);
    return (yhat < 0 ? 4 : 0) + level_index(yhat < 0 ? -yhat : yhat);
  endfunction

  // 1 when the detector keeps the lane of this level pair
  function automatic int pd_kept(logic [YWidth-1:0] now, logic [YWidth-1:0] previous);
    int pair = 8 * slot_of(int'($signed(now))) + slot_of(int'($signed(previous)));
    return cfg.pd_mask_en && cfg.slope[pair] == 0 ? 0 : 1;
  endfunction

  // SNR code of the fragment from the samples of its DFT window
  function automatic int snr_reference(int rise_word, output int snr);
    int     first = rise_word * int'(Lanes) + int'(cfg.acq_dft_start);
    int     count = int'(cfg.acq_dft_end) - int'(cfg.acq_dft_start);
    longint energy = 0;
    longint dft_i = 0;
    longint dft_q = 0;
    longint tone;
    longint noise;
    bit     frozen = 0;
    int     code = 0;
    if (count % 16 != 0 || count < 32 || count > 512) begin
      fail($sformatf("DFT window of %0d samples is not 2 to 32 sub-windows", count));
    end
    for (int n = 0; n < count; n++) begin
      int x = samples[first+n];
      energy += longint'(x * x);
      case (n % 4)
        0: dft_i += x;
        1: dft_q -= x;
        2: dft_i -= x;
        default: dft_q += x;
      endcase
    end
    for (int w = first / int'(Lanes); w < (first + count) / int'(Lanes); w++) begin
      if (word_side[w].hold) frozen = 1;
    end
    tone  = 2 * (dft_i * dft_i + dft_q * dft_q);
    noise = longint'(count) * energy - tone;
    snr   = noise <= 0 ? 255 : clamp_int(log16(tone) - log16(noise), 0, 255);
    for (int i = 0; i < 4; i++) begin
      if (snr >= int'(cfg.snr_thresh[i])) code = int'($signed(cfg.snr_gain[i]));
    end
    return frozen ? 0 : code;
  endfunction

  // Pattern code of a finished block
  function automatic int pattern_reference(int sum, int words);
    longint expected = longint'(cfg.pat_ref) * Lanes * words / 16;
    int     low = int'($signed(cfg.pat_min));
    int     high = int'($signed(cfg.pat_max));
    int     difference = log16(expected) - log16(sum);
    if (sum == 0) return high;
    return clamp_int((difference + 2) >>> 2, low, high);
  endfunction

  // Code, scaled sum and shifts of a word the loop takes, then its block
  function automatic void norm_word(longint err, int weight);
    loop_ref_t r;
    int snr_term = cfg.snr_norm_en && frag_index >= 0 && frag_index < frag_snr_code.size() ?
        frag_snr_code[frag_index] : 0;
    int pat_term;
    int code;
    int shift;
    int frac;
    int words = 32 << cfg.pat_window;
    while (pat_next_cycle.size() > 0 && cycle >= pat_next_cycle[0]) begin
      void'(pat_next_cycle.pop_front());
      pat_code_ref = pat_next_code.pop_front();
    end
    pat_term = cfg.pat_norm_en ? pat_code_ref : 0;
    code     = clamp_int(snr_term + pat_term, -32, 31);
    shift    = code >= 0 ? code / 4 : -((3 - code) / 4);
    frac     = code - 4 * shift;
    r.err    = (4 + frac) * err;
    r.kp     = clamp_int(gear_want_kp - shift, 0, 15);
    r.ki     = clamp_int(gear_want_ki - shift, 0, 15);
    r.cycle  = cycle;
    if (code != 0) loop_shifted++;
    if (snr_term + pat_term < -32) norm_low++;
    if (snr_term + pat_term > 31) norm_high++;
    loop_ref.push_back(r);
    pat_block_sum += weight;
    pat_block_words++;
    if (pat_block_words == words) begin
      if (pat_block_sum == 0) norm_empty++;
      pat_next_code.push_back(pattern_reference(pat_block_sum, words));
      pat_next_cycle.push_back(cycle + CodeLag);
      pat_block_ref.push_back(pat_next_code[$]);
      pat_block_words = 0;
      pat_block_sum   = 0;
    end
  endfunction

  // Oldest phase detector reference, every field at once
  function automatic void pd_ref_drop();
    void'(pd_ref_cycle.pop_front());
    void'(pd_ref_value.pop_front());
    void'(pd_ref_tie.pop_front());
    void'(pd_ref_bit.pop_front());
    void'(pd_ref_weight.pop_front());
    void'(pd_ref_rise.pop_front());
    void'(pd_ref_taken.pop_front());
    void'(pd_ref_hung.pop_front());
    void'(pd_ref_vote.pop_front());
  endfunction

  // Hang-up rule after a zero jump. The span opens at the first word the
  // loop takes and counts every later word of the fragment. At its
  // HangNeed-th hung word the NCO moves 3/8 of a bit later, or 5/8 when the
  // zero decisions of the hung words so far mostly have the sign of the
  // level before them, and the loop leaves out the next HangBlank words. A
  // span that closes short of it moves nothing, and a fragment has one span.
  function automatic void hang_word(bit taken, bit hung, int vote);
    if (!zps_reject_case || hang_done || (hang_span == 0 && !taken)) return;
    hang_span++;
    if (taken && hung) begin
      hang_count++;
      hang_vote += vote;
    end
    if (hang_span == HangSpan) hang_done = 1;
    if (!taken || !hung || hang_count < HangNeed) return;
    hang_want.push_back(pd_ref_cycle[0] + HangLag);
    hang_want_late.push_back(hang_vote > 0);
    hang_done  = 1;
    hang_blank = HangBlank;
    for (int i = 1; i < pd_ref_taken.size() && hang_blank > 0; i++) begin
      pd_ref_taken[i] = 0;
      hang_blank--;
    end
  endfunction

  function automatic void norm_rise();
    frag_index++;
    pat_code_ref = 0;
    pat_next_code.delete();
    pat_next_cycle.delete();
    pat_block_words = 0;
    pat_block_sum   = 0;
  endfunction

  // Gear rule of the datasheet: the sum of a word at bit b after the rise
  // takes the acquisition gains below ACQ_GEAR, then step
  // n = 1 + (b - ACQ_GEAR) / 256 with the shifts min(KP_ACQ + n / 2, KP_TRK)
  // and min(KI_ACQ + n, KI_TRK). A fragment with a zero jump takes KP_TRK
  // and KI_TRK throughout, and one with a phase-only jump takes n of at
  // least 1. The gains are read where the loop filter takes the sum.
  task automatic check_gear(int bit_count);
    int steps = 0;
    int want_kp;
    int want_ki;
    if (bit_count < 0) begin
      fail("phase detector sum ahead of the first rise");
      return;
    end
    if (bit_count >= int'(cfg.acq_gear)) begin
      steps = 1 + (bit_count - int'(cfg.acq_gear)) / GearStepBits;
    end
    if (zps_short_case && steps == 0) begin
      steps = 1;
      gear_short_words++;
    end
    want_kp = int'(cfg.kp_acq);
    want_ki = int'(cfg.ki_acq);
    if (steps > 0) begin
      want_kp = int'(cfg.kp_acq) + steps / 2;
      want_ki = int'(cfg.ki_acq) + steps;
      if (want_kp > int'(cfg.kp_trk)) want_kp = int'(cfg.kp_trk);
      if (want_ki > int'(cfg.ki_trk)) want_ki = int'(cfg.ki_trk);
    end
    if (zps_reject_case) begin
      want_kp = int'(cfg.kp_trk);
      want_ki = int'(cfg.ki_trk);
      gear_zero_words++;
    end
    gear_want_kp = want_kp;
    gear_want_ki = want_ki;
    if (int'(u_dut.gear_kp_q) != want_kp || int'(u_dut.gear_ki_q) != want_ki) begin
      gear_errors++;
      if (gear_errors < 4) begin
        fail($sformatf(
             "bit %0d: gains KP %0d KI %0d, expected %0d %0d",
             bit_count,
             u_dut.gear_kp_q,
             u_dut.gear_ki_q,
             want_kp,
             want_ki
             ));
      end
    end
    if (steps == 0) gear_acq_words++;
    else if (want_kp == int'(cfg.kp_trk) && want_ki == int'(cfg.ki_trk)) gear_trk_words++;
    else gear_mid_words++;
  endtask

  // Angle of H = sum of w_i (-j)^i in 2^-16 turn, from the taps in floating
  // point
  function automatic void fir_angle_check();
    real re = 0.0;
    real im = 0.0;
    int  error;
    for (int i = 0; i < MaxTaps; i++) begin
      real w = real'($signed(cfg.fir_tap[i]));
      case (i % 4)
        0: re += w;
        1: im -= w;
        2: re -= w;
        default: im += w;
      endcase
    end
    fir_angle_want = $atan2(im, re) / (2.0 * 3.141592653589793) * 65536.0;
    if (fir_angle_want < 0.0) fir_angle_want += 65536.0;
    fir_angle_seen = int'(u_dut.u_zps.angle);
    error = int'($signed(16'(fir_angle_seen - int'($floor(fir_angle_want + 0.5)))));
    fir_angle_checks++;
    if (error > FirAngleTolerance || error < -FirAngleTolerance) begin
      fail($sformatf("FIR angle %0d, expected %0.1f (2^-16 turn)", fir_angle_seen, fir_angle_want));
    end
  endfunction

  function automatic real phase_error(longint pos);
    real t = (real'(pos) / real'(One) - offset_now) / omega_now;
    return t - $floor(t + 0.5);
  endfunction

  // Inputs change at the falling edge, outputs and probes are read there
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;

      // Phase detector word sums against the reference
      while (pd_ref_cycle.size() > 0 && pd_ref_cycle[0] < cycle - PdLatency) begin
        if (pd_ref_rise[0]) begin
          norm_rise();
          hang_done  = 0;
          hang_span  = 0;
          hang_count = 0;
          hang_vote  = 0;
        end
        hang_word(0, 0, 0);
        pd_ref_drop();
      end
      if (u_dut.u_pd.err_valid_o) begin
        if (pd_ref_cycle.size() == 0 || pd_ref_cycle[0] != cycle - PdLatency) begin
          fail("phase detector output with no equalizer word behind it");
        end else begin
          pd_checked++;
          if (pd_ref_tie[0]) pd_ties++;
          if (pd_ref_rise[0]) fail("phase detector sum of a rise word");
          if (!pd_ref_taken[0])
            fail("phase detector sum of a word outside rg, under hold or blanked");
          if (gear_check) check_gear(pd_ref_bit[0]);
          if (longint'(u_dut.u_pd.err_o) != pd_ref_value[0]) begin
            pd_mismatches++;
            if (pd_mismatches < 5) begin
              fail($sformatf(
                   "phase detector sum %0d, expected %0d", u_dut.u_pd.err_o, pd_ref_value[0]));
            end
          end
          if (norm_check) norm_word(pd_ref_value[0], pd_ref_weight[0]);
          hang_word(1, pd_ref_hung[0], pd_ref_vote[0]);
          pd_ref_drop();
        end
      end

      // Loop filter inputs against the normalization reference
      if (pat_end_seen) begin
        if (pat_block_ref.size() == 0) begin
          fail("pattern block ended with no reference block");
        end else begin
          automatic int want = pat_block_ref.pop_front();
          pat_blocks_checked++;
          pat_codes_seen[want] = 1;
          if (int'(u_dut.u_pattern.code_o) != want) begin
            fail($sformatf("pattern code %0d, expected %0d", u_dut.u_pattern.code_o, want));
          end
        end
      end
      pat_end_seen = norm_check && u_dut.u_pattern.end3_q && !u_dut.u_pattern.rise3_q;
      if (norm_check && u_dut.u_loop.err_valid_i) begin
        if (loop_ref.size() == 0) begin
          fail("loop filter input with no reference word");
        end else begin
          automatic loop_ref_t r = loop_ref.pop_front();
          loop_checked++;
          if (cycle != r.cycle) begin
            fail($sformatf("loop filter input %0d clocks after the detector sum", cycle - r.cycle));
          end
          if (longint'(u_dut.u_loop.err_i) != r.err || int'(u_dut.u_loop.kp_i) != r.kp ||
              int'(u_dut.u_loop.ki_i) != r.ki) begin
            loop_mismatches++;
            if (loop_mismatches < 5) begin
              fail($sformatf(
                   "loop input err %0d KP %0d KI %0d, expected %0d %0d %0d",
                   u_dut.u_loop.err_i,
                   u_dut.u_loop.kp_i,
                   u_dut.u_loop.ki_i,
                   r.err,
                   r.kp,
                   r.ki
                   ));
            end
          end
        end
      end

      // NCO instants
      if (u_dut.u_nco.valid_i) begin
        automatic int  count = int'(u_dut.u_nco.inst_count);
        automatic real worst = 0.0;
        for (int k = 0; k < count; k++) begin
          longint pos;
          real err;
          if (probe_positions) begin
            pos = longint'(nco_words) * Lanes * One + longint'(u_dut.u_nco.inst_pos[k]);
          end else begin
            pos = open_next;
            open_next += open_omega;
          end
          expected.push_back(model_at(pos, cycle));
          err = phase_error(pos);

          // After the jump every instant must sample the next bit
          if (jump_cycles.size() > 0 && cycle > jump_cycles[0]) begin
            automatic real    t = (real'(pos) / real'(One) - offset_now) / omega_now;
            automatic longint bit_index = longint'($floor(t + 0.5));
            if (last_bit_known && bit_index != last_bit + 1) slips++;
            last_bit       = bit_index;
            last_bit_known = 1;
          end
          if ((err < 0 ? -err : err) > worst) worst = err < 0 ? -err : err;
        end
        if (u_dut.u_nco.step_jump_q && hang_prev) begin
          hang_moves++;
          if (hang_case) begin
            max_err_after = 0.0;
            hold_from     = cycle + settle_cycles;
          end
        end else if (u_dut.u_nco.step_jump_q) begin
          if (jump_cycles.size() == 1) slips_first = slips;
          jump_cycles.push_back(cycle);
          jump_words.push_back(nco_words);
          jump_err  = worst;
          hold_from = cycle + settle_cycles;
        end
        if (hold_from >= 0 && cycle >= hold_from && worst > max_err_after) max_err_after = worst;
        if (hold_from >= 0 && cycle < hold_from && !u_dut.u_nco.step_jump_q && !hang_case &&
            worst > max_err_pull)
          max_err_pull = worst;
        nco_words++;
      end
      if (longint'(u_dut.u_nco.nco_omega_q) != last_omega) begin
        omega_changes.push_back(cycle);
        last_omega = longint'(u_dut.u_nco.nco_omega_q);
      end
      // SNR measure and code of the fragment at its jump
      if (norm_check && u_dut.zps_jump_valid) begin
        if (snr_checked >= frag_snr_code.size()) begin
          fail("zero-phase start with no reference fragment");
        end else begin
          automatic int code = int'($signed(u_dut.u_snr.slot_q[u_dut.u_snr.frag_q]));
          if (int'(u_dut.u_snr.snr_q) != frag_snr_value[snr_checked] ||
              code != frag_snr_code[snr_checked]) begin
            fail($sformatf(
                 "fragment %0d: SNR %0d code %0d, expected %0d %0d",
                 snr_checked,
                 u_dut.u_snr.snr_q,
                 code,
                 frag_snr_value[snr_checked],
                 frag_snr_code[snr_checked]
                 ));
          end
        end
        snr_checked++;
      end
      if (u_dut.u_zps.solve_start) begin
        zps_run_seen  = int'(u_dut.u_zps.best_len_q);
        zps_last_seen = int'(u_dut.u_zps.best_last_q);
      end
      if (u_dut.u_zps.fire_q) begin
        zps_reject_seen = u_dut.u_zps.reject_q;
        zps_rho_seen    = longint'(u_dut.u_zps.u_lsq.rho_q);
      end
      if (u_dut.u_zps.jump_valid_o) zps_jump_seen = longint'(u_dut.u_zps.jump_o);
      if (u_dut.u_zps.angle_valid && u_dut.u_zps.angle_tag[2:1] == ZpsTagEq) fir_angle_check();
      if (u_dut.u_loop.preset_i) begin
        presets++;
        preset_ppm = ((real'(cfg.omega_nom) + real'(u_dut.u_loop.preset_freq_i)) / real'(One)
                      / omega_now - 1.0) * 1.0e6;
      end
      if (u_dut.u_repack.overflow) overflowed = 1;

      // Hang-up moves against the reference, which knows of a move only
      // once the detector sums of its word are out. The move is sized from
      // omega one clock old.
      if (u_dut.hang) begin
        hang_seen.push_back(cycle);
        hang_seen_jump.push_back(longint'(u_dut.nco_jump));
        hang_seen_omega.push_back(hang_omega_last);
      end
      hang_prev       = u_dut.hang;
      hang_omega_last = longint'(u_dut.omega);
      while (hang_want.size() > 0 && hang_seen.size() > 0) begin
        automatic int want = hang_want.pop_front();
        automatic bit late = hang_want_late.pop_front();
        automatic int seen = hang_seen.pop_front();
        automatic longint omega = hang_seen_omega.pop_front();
        automatic longint jump = hang_seen_jump.pop_front();
        automatic
        longint
        move = late ? (omega >>> 1) + (omega >>> 3) : (omega >>> 2) + (omega >>> 3);
        if (seen != want) fail($sformatf("hang-up move at cycle %0d, expected %0d", seen, want));
        if (jump != move) fail($sformatf("hang-up move of %0d, expected %0d", jump, move));
      end
      if (hang_seen.size() > 0 && hang_seen[0] < cycle - PdLatency) begin
        fail($sformatf("hang-up move at cycle %0d with none in the reference", hang_seen[0]));
        void'(hang_seen.pop_front());
        void'(hang_seen_jump.pop_front());
        void'(hang_seen_omega.pop_front());
      end
      if (rate_err) rate_errs++;

      // Output words against the model
      if (valid_out) begin
        word_t w;
        for (int j = 0; j < Lanes; j++) begin
          expect_t e;
          if (expected.size() == 0) begin
            fail("output word with no expected interpolant");
            break;
          end
          e = expected.pop_front();
          if (e.check && !overflowed) begin
            checked++;
            if (int'($signed(data_out[j])) != e.value) begin
              mismatches++;
              if (mismatches < 10) begin
                fail($sformatf(
                     "interpolant %0d lane %0d: got %0d, expected %0d",
                     out_count,
                     j,
                     $signed(
                         data_out[j]
                     ),
                     e.value
                     ));
              end
            end
          end
          if (j == 0 && out_count == marked_word) latency_from = e.cycle;
        end
        w.valid = 1;
        w.data  = data_out;
        w.side  = side_out;
        out_words.push_back(w);
        out_count++;
      end else begin
        word_t w;
        w.valid = 0;
        w.data  = '0;
        w.side  = '0;
        out_words.push_back(w);
      end

      // Equalizer: identity FIR and slicer, EqLatency cycles
      if (out_words.size() > EqLatency) begin
        automatic word_t w = out_words.pop_front();
        eq_valid = w.valid;
        eq_side  = w.side;
        for (int j = 0; j < Lanes; j++) begin
          automatic int y = int'($signed(w.data[j]));
          automatic int yhat = slice(y);
          eq_yhat[j] = YWidth'(yhat);
          eq_y[j]    = YWidth'(ideal_eq ? yhat : y);
        end
        if (w.valid) begin
          eq_index++;
          if (w.side.rise) eq_rise_index = eq_index;
          // Move one sample onto the midpoint above its level, where the
          // slicer has a tie
          if (tie_period > 0 && !ideal_eq && eq_index % tie_period == 0) begin
            automatic int lane = (eq_index / tie_period) % Lanes;
            automatic int yhat = int'($signed(eq_yhat[lane]));
            automatic
            int
            y = yhat >= G0 + G1 + G2 ? yhat - G0 : yhat <= -(G0 + G1 + G2) ? yhat + G0 : yhat + G0;
            eq_y[lane]    = YWidth'(y);
            eq_yhat[lane] = YWidth'(slice(y));
          end
          // Disturb one lane whose neighbours differ, so the PD sum is not
          // zero. Under PD_MASK a neighbour counts only if its lane is kept.
          if (eq_index == marked_word + 1 && marked_word >= 0) begin
            for (int j = 1; j < Lanes - 1; j++) begin
              if (pd_kept(
                      eq_yhat[j], eq_yhat[j-1]
                  ) * int'($signed(
                      eq_yhat[j-1]
                  )) != pd_kept(
                      eq_yhat[j+1], eq_yhat[j]
                  ) * int'($signed(
                      eq_yhat[j+1]
                  ))) begin
                eq_y[j] = YWidth'(int'($signed(eq_yhat[j])) + 12);
                break;
              end
            end
          end

          begin
            automatic longint sum = 0;
            automatic bit tie = 0;
            automatic int weight = 0;
            // A lane whose slicer level pair has weight 0 is dropped
            // under PD_MASK, a tie by the pair of its slicer level
            for (int j = 0; j < Lanes; j++) begin
              automatic int y = int'($signed(eq_y[j]));
              automatic int yhat = int'($signed(eq_yhat[j]));
              automatic int decision = pd_decision(y, yhat);
              automatic int slot = slot_of(yhat);
              automatic longint term = longint'(y * pd_last_decision - pd_last_y * decision);
              if (decision != yhat) tie = 1;
              if (cfg.pd_mask_en && cfg.slope[8*slot+pd_last_slot] == 0) begin
                if (term != 0) pd_masked++;
                term = 0;
              end
              sum += term;
              pd_last_y        = y;
              pd_last_decision = decision;
              pd_last_slot     = slot;
            end
            for (int j = 0; j < Lanes; j++) begin
              automatic int slot = slot_of(int'($signed(eq_yhat[j])));
              weight += int'(cfg.slope[8*slot+pat_last_slot]);
              pat_last_slot = slot;
            end
            pd_ref_cycle.push_back(cycle);
            pd_ref_value.push_back(sum);
            pd_ref_tie.push_back(tie);
            pd_ref_weight.push_back(weight);
            pd_ref_rise.push_back(w.side.rise);
            pd_ref_taken.push_back(w.side.rg && !w.side.hold && hang_blank == 0);
            if (hang_blank > 0) hang_blank--;
            if (w.side.rise) hang_blank = 0;

            // Hang-up pattern: a lane keeps it when its level is the negated
            // one two lanes back and is zero exactly when the one before is
            // not, and a word is hung when HangLanes of its lanes do. A
            // zero level votes +1 when y has the sign of the level before it.
            begin
              automatic int kept = 0;
              automatic bit hung;
              automatic int vote = 0;
              for (int j = 0; j < Lanes; j++) begin
                automatic int now = int'($signed(eq_yhat[j]));
                if (now == -hang_back[1] && (now == 0) != (hang_back[0] == 0)) kept++;
                if (now == 0) vote += (int'($signed(eq_y[j])) < 0) == (hang_back[0] < 0) ? 1 : -1;
                hang_back[1] = hang_back[0];
                hang_back[0] = now;
              end
              hung = kept >= HangLanes;
              pd_ref_hung.push_back(hung);
              pd_ref_vote.push_back(vote);
            end
            pd_ref_bit.push_back(eq_rise_index < 0 ? -1 : (eq_index - eq_rise_index) * Lanes);
          end
        end
      end else begin
        eq_valid = 0;
      end

      // Next input word
      if (feed_index < word_side.size()) begin
        valid_in = 1'b1;
        side_in  = word_side[feed_index];
        for (int j = 0; j < Lanes; j++) data_in[j] = SampleWidth'(samples[feed_index*Lanes+j]);
        feed_index++;
      end else begin
        // The frontend never stops, so idle words follow the stimulus
        valid_in = 1'b1;
        side_in  = '0;
        data_in  = '0;
      end
    end
  end

  // ===========================================================================
  // Timing probe
  // ===========================================================================

  // Sampling positions from the probe signals of rfl_timing, per instant, in
  // ADC samples after the first sample of the rise word. The NCO outputs of
  // a cycle belong to the word that entered in the cycle before.
  bit  trace_on = 0;
  bit  probe_word_q = 0;
  bit  probe_rise_q = 0;
  int  probe_word = -1;
  real trace_pos        [$];
  int  trace_word       [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_word_q <= 1'b0;
      probe_rise_q <= 1'b0;
    end else begin
      if (probe_word_q) begin
        automatic int word = probe_rise_q ? 0 : (probe_word >= 0 ? probe_word : -1);
        if (trace_on && word >= 0) begin
          for (int k = 0; k <= int'(Lanes); k++) begin
            if (u_dut.inst_valid[k]) begin
              trace_pos.push_back(
                  real'(word * int'(Lanes)) + real'(u_dut.inst_base[k]) - 1.0 +
                                  real'(u_dut.inst_mu[k]) / 256.0);
              trace_word.push_back(word);
            end
          end
        end
        probe_word <= word >= 0 ? word + 1 : -1;
      end
      probe_word_q <= u_dut.word_valid;
      probe_rise_q <= u_dut.word_valid && u_dut.word_side.rise;
    end
  end

  // ===========================================================================
  // Scenario helpers
  // ===========================================================================

  task automatic reset_dut();
    rst_n    = 1'b0;
    valid_in = 1'b0;
    data_in  = '0;
    side_in  = '0;
    eq_valid = 1'b0;
    eq_y     = '0;
    eq_yhat  = '0;
    eq_side  = '0;
    samples.delete();
    word_side.delete();
    expected.delete();
    out_words.delete();
    bits.delete();
    jump_cycles.delete();
    jump_words.delete();
    omega_changes.delete();
    pd_ref_cycle.delete();
    pd_ref_value.delete();
    pd_ref_tie.delete();
    pd_ref_bit.delete();
    pd_ref_weight.delete();
    pd_ref_rise.delete();
    pd_ref_taken.delete();
    pd_ref_hung.delete();
    pd_ref_vote.delete();
    hang_want.delete();
    hang_want_late.delete();
    hang_seen.delete();
    hang_seen_jump.delete();
    hang_seen_omega.delete();
    hang_back  = '{0, 0};
    hang_count = 0;
    hang_vote  = 0;
    hang_span  = 0;
    hang_done  = 0;
    hang_blank = 0;
    hang_moves = 0;
    hang_prev  = 0;
    loop_ref.delete();
    frag_snr_code.delete();
    pat_block_ref.delete();
    pat_codes_seen.delete();
    frag_index         = -1;
    pat_code_ref       = 0;
    pat_block_words    = 0;
    pat_block_sum      = 0;
    pat_end_seen       = 0;
    pat_last_slot      = 0;
    pat_blocks_checked = 0;
    loop_checked       = 0;
    loop_mismatches    = 0;
    loop_shifted       = 0;
    snr_checked        = 0;
    frag_snr_value.delete();
    slips_first = -1;
    noise_sigma = 0.0;
    norm_check  = 0;
    pat_next_code.delete();
    pat_next_cycle.delete();
    pd_last_y        = 0;
    pd_last_decision = 0;
    pd_last_slot     = 0;
    cycle            = 0;
    nco_words        = 0;
    feed_index       = 0;
    eq_index         = 0;
    out_count        = 0;
    marked_word      = -1;
    latency_from     = -1;
    ideal_eq         = 0;
    last_omega       = -1;
    max_err_after    = 0.0;
    jump_err         = 1.0;
    preset_ppm       = 1.0e6;
    presets          = 0;
    slips            = 0;
    last_bit_known   = 0;
    max_err_pull     = 0.0;
    hold_from        = -1;
    checked          = 0;
    mismatches       = 0;
    rate_errs        = 0;
    overflowed       = 0;
    open_next        = 0;
    gear_check       = 0;
    eq_rise_index    = -1;
    gear_errors      = 0;
    gear_acq_words   = 0;
    gear_mid_words   = 0;
    gear_trk_words   = 0;
    fir_angle_checks = 0;
    trace_pos.delete();
    trace_word.delete();
    probe_word = -1;
    trace_on   = 0;
    repeat (4) @(posedge clk);
    #0.5ns rst_n = 1'b1;
  endtask

  // Sideband of a square asperity whose words first .. first + over - 1 are
  // over the threshold, in the fragment that rises at rise_word. Its words
  // form one run from ACQ_TA bits after the rise on. By the frontend's rule
  // hold covers the run from its TA_ASSERT-th word to the TA_RELEASE-th word
  // after its last one, and ta rises one word after hold and falls with it.
  function automatic void flag_asperity(int rise_word, int first, int over);
    int needed = cfg.ta_assert == 0 ? 1 : int'(cfg.ta_assert);
    int tail = cfg.ta_release == 0 ? 1 : int'(cfg.ta_release);
    int watched = rise_word + (int'(cfg.acq_ta) + int'(Lanes) - 1) / int'(Lanes);
    int start = first > watched ? first : watched;
    if (first + over - start < needed) return;
    for (int w = start + needed - 1; w < first + over + tail; w++) begin
      word_side[w].hold = 1'b1;
      if (w >= start + int'(cfg.ta_assert)) word_side[w].ta = 1'b1;
    end
  endfunction

  // Sideband of a word from its bit count since the rise
  function automatic rfl_side_t side_for(int word, int rise_word, int end_word, bit first);
    rfl_side_t s = '0;
    int count = (word - rise_word) * Lanes;
    if (word >= rise_word && word < end_word) begin
      s.rg    = 1'b1;
      s.rise  = word == rise_word;
      s.first = first;
      s.pre   = count < int'(cfg.acq_track);
      s.dft   = count >= int'(cfg.acq_dft_start) && count < int'(cfg.acq_dft_end);
      s.lms   = count >= int'(cfg.acq_lms);
    end
    return s;
  endfunction

  task automatic run_until_drained(int extra);
    wait (feed_index >= word_side.size());
    repeat (extra) @(posedge clk);
  endtask

  // ===========================================================================
  // Test 1: Farrow output against the Lagrange model, open loop
  // ===========================================================================

  task automatic test_farrow(real omega, int words, bit gate, int expect_rate_errs);
    int rise_word = 8;
    reset_dut();
    cfg.omega_nom   = OmegaWidth'($rtoi(omega * real'(One)));
    open_omega      = longint'(cfg.omega_nom);
    probe_positions = 0;
    for (int i = 0; i < words * Lanes; i++) samples.push_back($urandom_range(255) - 128);
    for (int w = 0; w < words; w++) begin
      rfl_side_t s = '0;
      if (gate && w >= rise_word) begin
        s.rg = 1'b1;
        s.rise = w == rise_word;
        s.first = 1'b1;
      end
      word_side.push_back(s);
    end
    run_until_drained(40);
    $display("farrow omega %f: %0d interpolants checked, %0d mismatches, %0d rate errors", omega,
             checked, mismatches, rate_errs);
    if (checked < words * Lanes / 2 && !overflowed) fail("too few interpolants checked");
    if (checked < 100) fail("too few interpolants checked");
    if (rate_errs != expect_rate_errs) begin
      fail($sformatf("%0d rate errors, expected %0d", rate_errs, expect_rate_errs));
    end
    probe_positions = 1;
  endtask

  // A fragment at omega_first below one overflows the repacker. The next one
  // must start as after reset, with fewer than P held interpolants before its
  // rise word and at most P after it. It gains fewer interpolants at
  // omega_second than the hold has room for, so it must give no rate error.
  // omega_second applies once the NCO is in the gap.
  task automatic test_rate_restart(real omega_first, real omega_second, int frag_bits);
    int lead_words = 8;
    int gap_words = 64;
    int frag_words = frag_bits / Lanes;
    int rise_first = lead_words;
    int end_first = rise_first + frag_words;
    int rise_second = end_first + gap_words;
    int end_second = rise_second + frag_words;
    int total_words = end_second + 16;
    int gained = int'($ceil(real'(frag_bits) * (1.0 / omega_second - 1.0))) + 1;
    int rate_first;
    int fill_at_rise;
    reset_dut();
    cfg.omega_nom = OmegaWidth'($rtoi(omega_first * real'(One)));
    for (int i = 0; i < total_words * Lanes; i++) samples.push_back($urandom_range(255) - 128);
    for (int w = 0; w < total_words; w++) begin
      rfl_side_t s = '0;
      if ((w >= rise_first && w < end_first) || (w >= rise_second && w < end_second)) begin
        s.rg    = 1'b1;
        s.rise  = w == rise_first || w == rise_second;
        s.first = 1'b1;
      end
      word_side.push_back(s);
    end
    if (int'(Lanes) - 1 + gained > 2 * int'(Lanes)) fail("second fragment gains too much");

    wait (feed_index >= end_first + 24);
    rate_first    = rate_errs;
    cfg.omega_nom = OmegaWidth'($rtoi(omega_second * real'(One)));
    @(posedge clk iff u_dut.u_repack.in_side_i.rise);
    @(negedge clk);
    fill_at_rise = int'(u_dut.u_repack.fill_q);
    run_until_drained(40);
    cfg.omega_nom = OmegaWidth'(One);

    $display("rate restart omega %f then %f: %0d rate errors, then %0d, %0d held after the rise",
             omega_first, omega_second, rate_first, rate_errs - rate_first, fill_at_rise);
    if (rate_first != 1)
      fail($sformatf("%0d rate errors at omega %f, expected 1", rate_first, omega_first));
    if (rate_errs != rate_first) fail("rate error in the fragment after the overflow");
    if (fill_at_rise > int'(Lanes)) begin
      fail($sformatf(
           "%0d interpolants held after the rise, expected at most %0d", fill_at_rise, Lanes));
    end
  endtask

  // ===========================================================================
  // Test 2: zero-phase start and hold, closed loop
  // ===========================================================================

  task automatic test_zps(real offset, real omega, int preamble_bits, int data_bits,
                          bit measure_latency);
    int  lead_words = 24;
    int  rise_word;
    int  end_word;
    int  total_words;
    int  run_subs;
    int  run_best;
    int  run_last;
    real fit_slope;
    real fit_spread;
    real preset_limit = PresetTolerance;
    int  window_first;
    int  window_subs;
    bit  window_retry;
    int  window_last;
    reset_dut();
    noise_sigma   = case_noise;
    cfg.omega_nom = OmegaWidth'(One);
    offset_now    = offset;
    omega_now     = omega;
    rise_word     = lead_words;
    end_word      = rise_word + (preamble_bits + data_bits) / Lanes;
    total_words   = end_word + 16;

    // Bits in the order they are written, the preamble NRZ 1100 from the rise
    for (int n = 0; n < total_words * Lanes + 64; n++) begin
      int rel = n - rise_word * Lanes;
      if (rel >= 0 && rel < preamble_bits) bits.push_back((rel % 4) < 2 ? 1 : -1);
      else bits.push_back($urandom_range(1) ? 1 : -1);
    end
    for (int m = 0; m < total_words * Lanes; m++) samples.push_back(sample_at(m, offset, omega));
    for (int w = 0; w < total_words; w++) word_side.push_back(side_for(w, rise_word, end_word, 1));
    // ta_from_bit and ta_bits give the words held. The asperity starts
    // TA_ASSERT - 1 words ahead of them and is held for at least TA_RELEASE
    // words after the TA_ASSERT-th.
    if (ta_bits > 0) begin
      int needed = cfg.ta_assert == 0 ? 1 : int'(cfg.ta_assert);
      int tail = cfg.ta_release == 0 ? 1 : int'(cfg.ta_release);
      int held = rise_word + (ta_from_bit + int'(Lanes) - 1) / int'(Lanes);
      int last = rise_word + (ta_from_bit + ta_bits - 1) / int'(Lanes);
      int first = held - needed + 1;
      int over = last - tail - first + 1;
      flag_asperity(rise_word, first, over < needed ? needed : over);
    end
    zps_run_seen     = -1;
    zps_last_seen    = -1;
    zps_reject_seen  = 0;
    zps_jump_seen    = -1;
    gear_check       = 1;
    gear_zero_words  = 0;
    gear_short_words = 0;
    norm_check       = 1;
    begin
      int value;
      frag_snr_code.push_back(snr_reference(rise_word, value));
      frag_snr_value.push_back(value);
    end

    // A forced preset error replaces the measured preset by the true
    // frequency offset moved by preset_offset ppm
    if (preset_offset != 0.0) begin
      force
          u_dut.zps_freq = 24'($rtoi((omega * (1.0 + preset_offset * 1.0e-6) - 1.0) * real'(One)));
    end

    if (measure_latency) begin
      // Zero PD output after lock, then one word with an error
      wait (lock === 1'b1 && jump_cycles.size() > 0);
      repeat (200) @(posedge clk);
      ideal_eq = 1;
      repeat (60) @(posedge clk);
      marked_word = out_count + 4;
    end
    run_until_drained(40);
    release u_dut.zps_freq;

    $display(
        "zps offset %f omega %f: jump at cycle %p, error after jump %f T, preset %0.1f ppm off, peak before hold %f T, worst hold error %f T, lock %0d",
        offset, omega, jump_cycles, jump_err, preset_ppm, max_err_pull, max_err_after, lock);

    // The fitted sub-windows measure the slope sqrt(Sxx(K) / Sxx) times less
    // precisely than the whole window, with Sxx the sum of their squared
    // distances from their mean, so the preset tolerance grows by that factor
    $display("zps FIR angle: %0d against %0.1f (2^-16 turn)", fir_angle_seen, fir_angle_want);

    // The jump lands on the last word of the solved window, ZpsJumpLag
    // clocks after that word is fed. A first window dropped for the retry
    // has had its target and FIR angles taken already.
    zps_window(rise_word, window_first, window_subs, window_retry);
    window_last = window_first + window_subs * 16 / int'(Lanes) - 1;
    $display("zps window: %0d sub-windows from word %0d, retry %0d, jump on word %p at cycle %p",
             window_subs, window_first, window_retry, jump_words, jump_cycles);
    if (zps_retry_case >= 0 && int'(window_retry) != zps_retry_case) begin
      fail($sformatf(
           "retry window %0d in the reference, the case needs %0d", window_retry, zps_retry_case));
    end
    if (fir_angle_checks != 1 + int'(window_retry)) begin
      fail($sformatf(
           "%0d FIR angles checked, expected %0d", fir_angle_checks, 1 + int'(window_retry)));
    end
    if (jump_cycles.size() != 1) begin
      fail($sformatf("%0d jumps, expected 1", jump_cycles.size()));
    end else if (jump_words[0] != window_last || jump_cycles[0] != window_last + 1 + ZpsJumpLag) begin
      fail($sformatf(
           "jump on word %0d at cycle %0d, expected word %0d at cycle %0d",
           jump_words[0],
           jump_cycles[0],
           window_last,
           window_last + 1 + ZpsJumpLag
           ));
    end

    zps_run_reference(rise_word, run_subs, run_best, run_last);
    zps_fit_reference(rise_word, fit_slope, fit_spread);
    if (run_best >= 2 && fit_spread > 0.0) begin
      preset_limit = PresetTolerance *
          $sqrt(real'(run_subs) * real'(run_subs * run_subs - 1) / 12.0 / fit_spread);
    end

    // The CORDIC's phase error moves the slope in inverse proportion to the
    // root of the spread, so a window of fewer than 15 sub-windows, such as
    // a second window, gets the slope check's allowance as well
    if (run_subs < 15 && fit_spread > 0.0) preset_limit = preset_limit * $sqrt(280.0 / fit_spread);

    // Clean run of 2 to 5: no preset, and a jump on the last clean phase
    // carried to the jump at omega_nom. Its residual is the slope error over
    // that distance, taken from the reference slope of the clean set.
    if (zps_short_case) begin
      int last_clean = zps_last_clean(rise_word);
      int distance = 16 * (run_subs - 1 - last_clean) + 9 - int'(Lanes);
      real residual = (fit_slope - real'(One - longint'(cfg.omega_nom))) * real'(distance)
                      / real'(One);
      if (residual < 0.0) residual = -residual;
      $display(
          "zps phase-only jump: last clean sub-window %0d, %0d samples, error %f T against %f T, %0d sums at step 1",
          last_clean, distance, jump_err, residual, gear_short_words);
      if (presets != 0) fail("frequency preset with a short clean run");
      if (zps_jump_seen == 0) fail("zero jump with a clean run of 2");
      if (jump_err > residual + JumpTolerance || jump_err < residual - JumpTolerance) begin
        fail($sformatf(
             "phase error %f T after the phase-only jump, expected %f T", jump_err, residual));
      end
      if (gear_short_words == 0) fail("no word sum checked at step 1 after the phase-only jump");
      zps_run_check(rise_word);
      return;
    end

    // No clean run of 2: no preset, a zero jump and the tracking shifts, the
    // loop is not judged
    if (zps_reject_case) begin
      if (presets != 0) fail("frequency preset with no clean run");
      if (zps_jump_seen != 0) fail($sformatf("jump of %0d with no clean run", zps_jump_seen));
      $display("zps zero jump: %0d word sums checked at the tracking shifts, %0d hang-up moves",
               gear_zero_words, hang_moves);
      if (gear_zero_words == 0) fail("no word sum checked after the zero jump");
      if (hang_want.size() != 0 || hang_seen.size() != 0) begin
        fail($sformatf(
             "%0d hang-up moves left in the reference, %0d seen and not expected",
             hang_want.size(),
             hang_seen.size()
             ));
      end
      zps_run_check(rise_word);

      // Started where the word sum is 0, the loop must leave that phase on
      // the preamble and hold the bit centre from settle_cycles after the move
      if (hang_case) begin
        $display("zps hang-up: worst phase error %f T in hold, lock %0d", max_err_after, lock);
        if (hang_moves == 0) fail("no hang-up move from a phase where the word sum is 0");
        if (max_err_after > HoldTolerance)
          fail($sformatf("phase error %f T in hold", max_err_after));
        if (lock_xfail == "") begin
          if (!lock) fail("no lock at the end of the fragment");
        end else if (!lock) begin
          $display("XFAIL unit-timing: %s, no lock at the end of the fragment", lock_xfail);
        end else begin
          fail($sformatf("XPASS %s: locked at the end, remove the expected failure", lock_xfail));
        end
      end
      return;
    end
    if (presets != 1) fail($sformatf("%0d frequency presets, expected 1", presets));
    if (preset_offset == 0.0 && (preset_ppm > preset_limit || preset_ppm < -preset_limit)) begin
      fail($sformatf("frequency preset %0.1f ppm off", preset_ppm));
    end
    zps_slope_check(fit_slope, window_subs);
    if (slips != 0) fail($sformatf("%0d slips after the jump", slips));
    if (max_err_pull > PullTolerance) begin
      fail($sformatf("phase error %f T while pulling in", max_err_pull));
    end
    if (jump_err > JumpTolerance) fail($sformatf("phase error %f T after the jump", jump_err));
    if (hold_xfail != "") begin
      if (max_err_after > HoldTolerance) begin
        $display("XFAIL unit-timing: %s, phase error %f T in hold against %f T", hold_xfail,
                 max_err_after, HoldTolerance);
      end else begin
        fail($sformatf(
             "XPASS %s: phase error %f T in hold, remove the expected failure",
             hold_xfail,
             max_err_after
             ));
      end
    end else if (max_err_after > HoldTolerance) begin
      fail($sformatf("phase error %f T in hold", max_err_after));
    end
    if (!lock) fail("no lock at the end of the fragment");
    if (rate_errs != 0) fail("rate error at omega = 1");
    if (mismatches != 0) fail($sformatf("%0d Farrow mismatches", mismatches));
    if (checked < (preamble_bits + data_bits) / 2) fail("too few interpolants checked");
    if (snr_checked != 1) fail($sformatf("%0d SNR codes checked, expected 1", snr_checked));
    if (pat_block_ref.size() != 0) fail("pattern block reference left over");
    if (loop_checked < (preamble_bits + data_bits) / Lanes / 2 || loop_ref.size() != 0) begin
      fail($sformatf("%0d loop inputs checked, %0d left", loop_checked, loop_ref.size()));
    end
    if (gear_acq_words == 0 || gear_mid_words == 0 || gear_trk_words == 0) begin
      fail($sformatf(
           "%0d words with acquisition gains, %0d between, %0d with tracking gains",
           gear_acq_words,
           gear_mid_words,
           gear_trk_words
           ));
    end

    if (measure_latency) begin
      int latency = -1;
      foreach (omega_changes[i]) begin
        if (latency < 0 && latency_from >= 0 && omega_changes[i] > latency_from) begin
          latency = omega_changes[i] - latency_from;
        end
      end
      $display("loop latency: %0d clocks from NCO decision to correction (budget %0d)", latency,
               LatencyBudget);
      if (latency < 0) fail("no correction seen for the marked word");
      else if (latency > LatencyBudget) fail("loop latency over budget");
      else if (latency != LoopLatency)
        fail($sformatf("loop latency of %0d clocks, expected %0d", latency, LoopLatency));
    end
    zps_run_check(rise_word);
  endtask

  // Sub-window j of a window is dirty with hold on one of its words or on one
  // of the TaLookahead words after it
  function automatic bit zps_dirty(int first_word, int j);
    int words = 16 / int'(Lanes);
    for (int w = first_word + j * words; w < first_word + (j + 1) * words + TaLookahead; w++) begin
      if (word_side[w].hold) return 1;
    end
    return 0;
  endfunction

  // Longest clean run of a window, the later one of two equal runs
  function automatic void zps_runs(int first_word, int subs, output int best, output int last);
    int length = 0;
    best = 0;
    last = -1;
    for (int j = 0; j < subs; j++) begin
      bit dirty = zps_dirty(first_word, j);
      length = dirty ? 0 : length + 1;
      if (!dirty && length >= best) begin
        best = length;
        last = j;
      end
    end
  endfunction

  // Window that is solved: the first one from ACQ_DFT_START, or the retry
  // window 16K + 5P bits after it when the first one is not fitted and at
  // least two sub-windows fit from there to SYNC_WIN_START
  function automatic void zps_window(int rise_word, output int first_word, output int subs,
                                     output bit retry);
    int origin;
    int retry_subs;
    int best;
    int last;
    first_word = rise_word + int'(cfg.acq_dft_start) / int'(Lanes);
    subs = (int'(cfg.acq_dft_end) - int'(cfg.acq_dft_start)) / 16;
    if (subs > 32) subs = 32;
    retry = 0;
    zps_runs(first_word, subs, best, last);
    origin = int'(cfg.acq_dft_start) + 16 * subs + TaLookahead * int'(Lanes);
    retry_subs = int'(cfg.sync_win_start) > origin ? (int'(cfg.sync_win_start) - origin) / 16 : 0;
    if (retry_subs > subs) retry_subs = subs;
    if (best != subs && best < ZpsMinRun && retry_subs >= ZpsMinRun) begin
      first_word = rise_word + origin / int'(Lanes);
      subs       = retry_subs;
      retry      = 1;
    end
  endfunction

  function automatic void zps_run_reference(int rise_word, output int subs, output int best,
                                            output int last);
    int first_word;
    bit retry;
    zps_window(rise_word, first_word, subs, retry);
    zps_runs(first_word, subs, best, last);
  endfunction

  // Last clean sub-window of the window, -1 for none
  function automatic int zps_last_clean(int rise_word);
    int first_word;
    int subs;
    bit retry;
    int last = -1;
    zps_window(rise_word, first_word, subs, retry);
    for (int j = 0; j < subs; j++) begin
      if (!zps_dirty(first_word, j)) last = j;
    end
    return last;
  endfunction

  // Least-squares slope in 2^-24 UI per sample of the phases of the clean
  // sub-windows, from the input samples in floating point. A clean phase is
  // unwrapped from the clean one before it. spread is the sum of the squared
  // distances of the clean sub-windows from their mean, in sub-windows.
  function automatic void zps_fit_reference(int rise_word, output real slope, output real spread);
    int  lanes = int'(Lanes);
    int  words = 16 / lanes;
    int  first_word;
    int  subs;
    bit  retry;
    int  count = 0;
    real last = 0.0;
    real phase;
    real sum_x = 0.0;
    real sum_xx = 0.0;
    real sum_p = 0.0;
    real sum_xp = 0.0;
    zps_window(rise_word, first_word, subs, retry);
    for (int j = 0; j < subs; j++) begin
      real dft_i = 0.0;
      real dft_q = 0.0;
      real psi;
      if (zps_dirty(first_word, j)) continue;
      for (int n = 0; n < 16; n++) begin
        int  base = (first_word + j * words) * lanes;
        real x = real'(samples[base+n]);
        case (n % 4)
          0: dft_i += x;
          1: dft_q -= x;
          2: dft_i -= x;
          default: dft_q += x;
        endcase
      end
      psi = 4.0 * $atan2(dft_q, dft_i) / (2.0 * 3.141592653589793);
      psi -= $floor(psi + 0.5);
      if (count == 0) begin
        phase = psi;
      end else begin
        real step = psi - last;
        phase += step - $floor(step + 0.5);
      end
      last = psi;
      count++;
      sum_x += real'(j);
      sum_xx += real'(j) * real'(j);
      sum_p += phase;
      sum_xp += real'(j) * phase;
    end
    spread = count > 1 ? sum_xx - sum_x * sum_x / real'(count) : 0.0;
    slope = spread > 0.0 ? (sum_xp - sum_x * sum_p / real'(count)) / spread / 16.0 * 16777216.0 : 0.0;
  endfunction

  // Fitted slope against the reference: 2^-9 of it for the scale tables and
  // reciprocal, and 64 LSB (4 ppm) for the CORDIC in a window of 15 or more
  // sub-windows. The CORDIC part grows as the window's spread falls below
  // that of 15.
  task automatic zps_slope_check(real slope, int subs);
    real error = real'(zps_rho_seen) - slope;
    real spread = real'(subs) * real'(subs * subs - 1) / 12.0;
    real cordic = subs >= 15 ? 64.0 : 64.0 * $sqrt(280.0 / spread);
    real limit = (slope < 0.0 ? -slope : slope) / 512.0 + cordic;
    $display("zps slope: %0d against %0.1f (2^-24 UI per sample)", zps_rho_seen, slope);
    if (error > limit || error < -limit) begin
      fail($sformatf("fitted slope %0d, reference %0.1f", zps_rho_seen, slope));
    end
  endtask

  task automatic zps_run_check(int rise_word);
    int subs;
    int best;
    int last;
    bit reject;
    zps_run_reference(rise_word, subs, best, last);
    reject = best != subs && best < ZpsMinRun;
    $display("zps run: %0d of %0d sub-windows ending at %0d, reject %0d (seen %0d %0d %0d)", best,
             subs, last, reject, zps_run_seen, zps_last_seen, zps_reject_seen);
    if (zps_run_seen != best || (best > 0 && zps_last_seen != last) || zps_reject_seen != reject) begin
      fail("zero-phase start fitted another run of sub-windows");
    end
  endtask

  // ===========================================================================
  // Test 3: one correction after the jump
  // ===========================================================================

  // On the noiseless 2T preamble the detector slope is 256π per lane and T,
  // so at KP 5 each word that reaches the loop moves the phase by up to 0.2
  // (P = 8) or 0.1 (P = 4) of its error. The 16 words still in the loop at
  // the jump would repeat much of the jump if they were not blanked. A
  // blanked loop only pulls towards the phase of the cubic Farrow at
  // 1/(4T), at most 0.018 T off the bit instant, and overshoots it by a few
  // hundredths of T. A quarter of the jump over the next 32 words parts the
  // two for jumps of 0.2 T and more.
  task automatic test_single_correction(real offset, real omega);
    int lead_words = 24;
    int preamble_bits;
    int rise_word;
    int end_word;
    int total_words;
    int jump_word;
    real phase_of[$];
    real prior;
    real landing;
    real predicted;
    real jump;
    real peak;
    real final_move;
    real open_peak;
    int first_of_jump;
    int watched;

    reset_dut();
    cfg.omega_nom = OmegaWidth'(One);
    offset_now    = offset;
    omega_now     = omega;
    jump_word     = int'(cfg.acq_dft_end) / Lanes - 1;
    preamble_bits = int'(cfg.acq_dft_end) + 64;
    rise_word     = lead_words;
    end_word      = rise_word + (preamble_bits + 1024) / Lanes;
    total_words   = end_word + 16;
    trace_on      = 1;

    for (int n = 0; n < total_words * Lanes + 64; n++) begin
      int rel = n - rise_word * Lanes;
      if (rel >= 0 && rel < preamble_bits) bits.push_back((rel % 4) < 2 ? 1 : -1);
      else bits.push_back($urandom_range(1) ? 1 : -1);
    end
    for (int m = 0; m < total_words * Lanes; m++) samples.push_back(sample_at(m, offset, omega));
    for (int w = 0; w < total_words; w++) word_side.push_back(side_for(w, rise_word, end_word, 1));
    run_until_drained(40);
    trace_on = 0;

    // Error of every instant against the nearest bit, unwrapped along the trace
    foreach (trace_pos[i]) begin
      real t = (real'(rise_word * int'(Lanes)) + trace_pos[i] - offset) / omega;
      real e = t - $floor(t + 0.5);
      if (i > 0) e += $floor(phase_of[i-1] - e + 0.5);
      phase_of.push_back(e);
    end

    first_of_jump = -1;
    foreach (trace_word[i]) if (first_of_jump < 0 && trace_word[i] == jump_word) first_of_jump = i;
    if (first_of_jump < 1 || trace_word[$] < jump_word + WatchWords) begin
      fail($sformatf("phase trace ends before word %0d", jump_word + WatchWords));
      return;
    end

    // Loop open before the jump: every step is omega_nom
    open_peak = 0.0;
    for (int i = 1; i < first_of_jump; i++) begin
      real step = phase_of[i] - phase_of[i-1] - (1.0 / omega - 1.0);
      if ((step < 0 ? -step : step) > open_peak) open_peak = step < 0 ? -step : step;
    end

    // Jump: the error the next open step would have had, less the landing
    prior      = phase_of[first_of_jump-1];
    predicted  = prior + (1.0 / omega - 1.0);
    jump       = predicted - phase_of[first_of_jump];
    landing    = phase_of[first_of_jump] - $floor(phase_of[first_of_jump] + 0.5);

    // Move of the first instant of each watched word from the landing
    peak       = 0.0;
    final_move = 0.0;
    watched    = 0;
    for (int i = first_of_jump + 1; i < trace_word.size(); i++) begin
      if (trace_word[i] > jump_word + WatchWords) break;
      if (trace_word[i] != trace_word[i-1]) begin
        real move = phase_of[i] - phase_of[first_of_jump];
        if ((move < 0 ? -move : move) > peak) peak = move < 0 ? -move : move;
        final_move = move;
        watched++;
      end
    end

    $display(
        "single correction offset %f omega %f: jump %f T in word %0d, landing %f T, open-loop step error %f T, largest move over %0d words %f T, last %f T",
        offset, omega, jump, jump_word, landing, open_peak, watched, peak, final_move);
    if ((jump < 0 ? -jump : jump) < JumpMin) begin
      fail($sformatf("jump of %f T too small to show a second correction", jump));
    end
    if (open_peak > 2.0 * ProbeStep) begin
      fail($sformatf("loop moved the phase by %f T before the jump", open_peak));
    end
    if (landing > LockWindow || landing < -LockWindow) begin
      fail($sformatf("jump landed %f T from the bit instant", landing));
    end
    if (watched != WatchWords) fail($sformatf("%0d words watched after the jump", watched));
    if (peak > SecondFraction * (jump < 0 ? -jump : jump)) begin
      fail($sformatf(
           "phase moved %f T within %0d words of a %f T jump, a second correction",
           peak,
           WatchWords,
           jump
           ));
    end
  endtask

  // ===========================================================================
  // Test 4: loop normalization, two fragments of one read
  // ===========================================================================

  typedef enum {
    DataRandom,
    DataMaxRun
  } data_e;

  // Each fragment has its own noise level, so the SNR code and the pattern
  // blocks must restart at the second jump. A frozen window word forces the
  // SNR code of the first fragment to 0, and frozen data words in the second
  // fragment must stay out of the blocks.
  task automatic test_norm(real sigma_first, real sigma_second, real omega, data_e data,
                           int data_bits, bit frozen_window, bit frozen_data);
    int lead_words = 24;
    int preamble_bits = 320;
    int gap_words = 6;
    int frag_words = (preamble_bits + data_bits) / Lanes;
    int rise_first = lead_words;
    int end_first = rise_first + frag_words;
    int rise_second = end_first + gap_words;
    int end_second = rise_second + frag_words;
    int total_words = end_second + 16;
    int frozen_from = rise_second + frag_words / 2;
    int value;
    int nonzero_codes = 0;
    string codes = "";

    reset_dut();
    cfg.omega_nom = OmegaWidth'(One);
    offset_now    = 0.4;
    omega_now     = omega;
    for (int n = 0; n < total_words * Lanes + 64; n++) begin
      int rel = n - rise_first * Lanes;
      if (n >= rise_second * Lanes) rel = n - rise_second * Lanes;
      if (rel >= 0 && rel < preamble_bits) bits.push_back((rel % 4) < 2 ? 1 : -1);
      else if (data == DataMaxRun) bits.push_back(((rel / 16) % 2) == 0 ? 1 : -1);
      else bits.push_back($urandom_range(1) ? 1 : -1);
    end
    for (int m = 0; m < total_words * Lanes; m++) begin
      noise_sigma = m < end_first * Lanes ? sigma_first : sigma_second;
      samples.push_back(sample_at(m, offset_now, omega));
    end
    noise_sigma = 0.0;
    for (int w = 0; w < total_words; w++) begin
      rfl_side_t side = side_for(
          w, rise_first, end_first, 1
      ) | side_for(
          w, rise_second, end_second, 0
      );
      word_side.push_back(side);
    end
    if (frozen_window) begin
      flag_asperity(rise_first, rise_first + int'(cfg.acq_dft_start) / int'(Lanes) + 3,
                    int'(cfg.ta_assert));
    end
    if (frozen_data) flag_asperity(rise_second, frozen_from, 20);
    frag_snr_code.push_back(snr_reference(rise_first, value));
    frag_snr_value.push_back(value);
    frag_snr_code.push_back(snr_reference(rise_second, value));
    frag_snr_value.push_back(value);
    gear_check = 1;
    norm_check = 1;
    run_until_drained(40);

    foreach (pat_codes_seen[code]) begin
      codes = {codes, $sformatf(" %0d", code)};
      if (code != 0) nonzero_codes++;
    end
    $display(
        "norm %s omega %f SNR_EN %0d PAT_EN %0d window %0d: SNR %0d %0d, codes %0d %0d, %0d loop inputs checked (%0d with a code), %0d blocks, pattern codes%s, slips %0d %0d",
        data == DataMaxRun ? "max-run" : "random", omega, cfg.snr_norm_en, cfg.pat_norm_en,
        cfg.pat_window, frag_snr_value[0], frag_snr_value[1], frag_snr_code[0], frag_snr_code[1],
        loop_checked, loop_shifted, pat_blocks_checked, codes, slips_first, slips - slips_first);
    if (snr_checked != 2) fail($sformatf("%0d SNR codes checked, expected 2", snr_checked));
    if (jump_cycles.size() != 2) fail($sformatf("%0d jumps, expected 2", jump_cycles.size()));
    if (loop_checked < frag_words || loop_ref.size() != 0) begin
      fail($sformatf("%0d loop inputs checked, %0d left", loop_checked, loop_ref.size()));
    end
    if (pat_blocks_checked == 0 || pat_block_ref.size() != 0) begin
      fail($sformatf(
           "%0d pattern blocks checked, %0d left", pat_blocks_checked, pat_block_ref.size()));
    end
    if (cfg.pat_norm_en && nonzero_codes == 0) fail("no block gave a pattern code other than 0");
    if ((cfg.snr_norm_en || cfg.pat_norm_en) && loop_shifted == 0) fail("no word had a code");
    if (frozen_window && frag_snr_code[0] != 0) fail("frozen window with an SNR code");
  endtask

  // Register values of the normalization runs. The slope weight of a level
  // pair is a quarter of the level step, at most 15. With zero_only set,
  // only pairs with a zero level keep their weight, and maximum-run data
  // then gives S = 0.
  task automatic set_norm(bit snr_en, bit pat_en, int window, bit zero_only);
    int levels[4];
    levels[0]       = G0 + G1 + G2;
    levels[1]       = G0 + G1 - G2;
    levels[2]       = G0 - G1 + G2;
    levels[3]       = -G0 + G1 + G2;
    cfg.snr_norm_en = snr_en;
    cfg.pat_norm_en = pat_en;
    cfg.pd_mask_en  = pd_mask;
    cfg.pat_window  = 2'(window);
    cfg.pat_ref     = 8'h30;
    cfg.pat_min     = -8'sd6;
    cfg.pat_max     = 8'sd8;
    cfg.snr_thresh  = {8'd176, 8'd128, 8'd96, 8'd80};
    cfg.snr_gain    = {-8'sd5, -8'sd2, 8'sd0, 8'sd1};
    for (int i = 0; i < 64; i++) begin
      int now = (i & 32) != 0 ? -levels[(i>>3)&3] : levels[(i>>3)&3];
      int previous = (i & 4) != 0 ? -levels[i&3] : levels[i&3];
      int step = now > previous ? now - previous : previous - now;
      cfg.slope[i] = 4'(step / 4 > 15 ? 15 : step / 4);
      if (zero_only && ((i >> 3) & 3) != 2 && (i & 3) != 2) cfg.slope[i] = '0;
    end
  endtask

  // ===========================================================================
  // Test 5: zero-phase start with negative tap class sums
  // ===========================================================================

  logic [MaxTaps-1:0][TapWidth-1:0] reset_taps;

  // Classes 2 and 3 negative, then classes 0 and 1. arg H lies within a
  // quarter of a degree of that of the reset taps, modulo 180 degrees, so the
  // jump must land on the bit instants as with the reset taps.
  task automatic test_tap_classes();
    cfg.fir_tap[Cfg.fir_taps/2]   = 10'h3FF;
    cfg.fir_tap[Cfg.fir_taps/2+1] = 10'h3FF;
    test_zps(0.3, 1.0, 320, 1600, 0);
    cfg.fir_tap                   = reset_taps;
    cfg.fir_tap[Cfg.fir_taps/2-1] = '0;
    cfg.fir_tap[Cfg.fir_taps/2-2] = 10'h3FF;
    cfg.fir_tap[Cfg.fir_taps/2-5] = 10'h300;
    test_zps(0.6, 1.0, 320, 1600, 0);
    cfg.fir_tap = reset_taps;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  rfl_run_cfg_t reset_cfg;
  int           retry_origin;

  initial begin
    build_basis();
    if ($value$plusargs("pd_mask=%d", pd_mask)) $display("PD_MASK %0d", pd_mask);
    cfg = rfl_reg_pkg::run_cfg_reset(Cfg.fir_taps);
    reset_cfg = cfg;
    reset_taps = cfg.fir_tap;
    cfg.pd_mask_en = pd_mask;

    test_farrow(1.0, 300, 0, 0);
    test_farrow(1.0012, 300, 0, 0);
    test_farrow(1.37, 300, 0, 0);
    test_farrow(0.998, 1600, 1, 1);

    test_zps(0.0, 1.0, 320, 4000, 1);
    test_zps(0.25, 1.0, 320, 1600, 0);
    test_zps(0.49, 1.0, 320, 1600, 0);
    test_zps(0.51, 1.0, 320, 1600, 0);
    test_zps(0.73, 1.0, 320, 1600, 0);
    for (int trial = 0; trial < 3; trial++) begin
      test_zps(real'($urandom_range(999)) / 1000.0 + 3.0, 1.0, 320, 1600, 0);
    end

    // Frequency offsets of +-1,000 ppm against omega_nom = 1
    test_zps(0.3, 1.001, 320, 1600, 0);
    test_zps(0.8, 0.999, 320, 1600, 0);
    test_zps(0.55, 1.001, 320, 1600, 0);
    test_zps(0.05, 0.999, 320, 1600, 0);

    // One correction after jumps of 0.24 to 0.38 T, two at each offset
    test_single_correction(0.275, 1.001);
    test_single_correction(0.325, 1.001);
    test_single_correction(0.675, 0.999);
    test_single_correction(0.725, 0.999);

    // Pull-in of a forced preset error of +-750 ppm, held from 400 clocks
    // after the jump, at the reset loop shifts alone and with the reset
    // normalization. The normalization halves the gain of a noiseless
    // preamble, so at P = 4 the hold error exceeds its tolerance. PD_MASK
    // drops the equal-level pairs, which carry slope on noiseless data, and
    // at P = 4 the hold error then exceeds it without the factors as well.
    settle_cycles = 400;
    for (int norm = 0; norm < 2; norm++) begin
      if (norm == 0) set_norm(0, 0, 0, 0);
      else begin
        cfg = rfl_reg_pkg::run_cfg_reset(Cfg.fir_taps);
        cfg.pd_mask_en = pd_mask;
      end
      if (norm == 1 && Lanes == 4)
        hold_xfail = "preset pull-in of 750 ppm with the reset normalization";
      else if (pd_mask && Lanes == 4)
        hold_xfail = "preset pull-in of 750 ppm with PD_MASK and no normalization factor";
      preset_offset = 750.0;
      test_zps(0.3, 1.001, 320, 4000, 0);
      preset_offset = -750.0;
      test_zps(0.8, 0.999, 320, 4000, 0);
      hold_xfail = "";
    end
    preset_offset = 0.0;
    settle_cycles = SettleCycles;

    // Slicer ties in the words the loop uses
    tie_period = 16;
    test_zps(0.25, 1.0, 320, 1600, 0);
    tie_period = 0;

    // Normalization: noise levels from about 15 to 35 dB, random and
    // maximum-run data, every block size, and each factor on its own
    set_norm(1, 1, 0, 0);
    cfg.pat_min = 8'sd0;
    test_norm(1.5, 0.4, 1.001, DataRandom, 2048, 0, 1);
    set_norm(1, 1, 1, 0);
    cfg.pat_max = 8'sd5;
    test_norm(3.0, 0.0, 0.999, DataMaxRun, 2048, 1, 0);
    set_norm(1, 0, 2, 0);
    test_norm(0.8, 1.5, 1.0, DataRandom, 4096, 0, 0);
    set_norm(0, 1, 3, 0);
    test_norm(0.0, 0.8, 1.001, DataMaxRun, 4096, 0, 1);

    // Combined code beyond both limits, then blocks with S = 0
    set_norm(1, 1, 0, 0);
    cfg.snr_gain = {-8'sd5, -8'sd2, 8'sd28, -8'sd40};
    test_norm(1.5, 0.4, 1.001, DataMaxRun, 2048, 0, 0);
    set_norm(1, 1, 0, 1);
    test_norm(0.4, 0.4, 0.999, DataMaxRun, 2048, 0, 0);

    // Latency with both factors on, at a combined code of 0 and of 3
    set_norm(1, 1, 0, 0);
    cfg.snr_gain = '0;
    cfg.pat_min  = '0;
    cfg.pat_max  = '0;
    test_zps(0.0, 1.0, 320, 4000, 1);
    cfg.snr_thresh = '0;
    cfg.snr_gain   = {4{8'sd3}};
    test_zps(0.0, 1.0, 320, 4000, 1);
    set_norm(0, 0, 0, 0);

    // Hold in the window: an asperity held from bit 176 for 32 bits, which
    // leaves clean sub-windows on both sides, and one held from the end of
    // the window, whose look-ahead reaches into it
    ta_from_bit = 176;
    ta_bits     = 32;
    test_zps(0.3, 1.001, 320, 1600, 0);
    test_zps(0.8, 0.999, 320, 1600, 0);
    ta_from_bit = 256;
    ta_bits     = 8;
    test_zps(0.55, 1.001, 320, 1600, 0);

    // Hold over the first sub-windows, so that the clean ones end the window
    ta_from_bit = 24;
    ta_bits     = 24;
    test_zps(0.65, 0.999, 320, 1600, 0);

    // Hold over most of the window leaves runs of at most 2 sub-windows, the
    // last one at the end of the window, then hold from bit 112 to past the
    // end leaves one run of 3 or 4 sub-windows, 12 or 11 before the end
    ta_from_bit    = 64;
    ta_bits        = 160;
    zps_short_case = 1;
    test_zps(0.3, 1.001, 320, 1600, 0);
    ta_from_bit = 112;
    ta_bits     = 160;
    test_zps(0.45, 1.001, 320, 1600, 0);
    test_zps(0.7, 0.999, 320, 1600, 0);
    zps_short_case  = 0;

    // Hold over the whole window leaves no clean sub-window
    ta_from_bit     = 16;
    ta_bits         = 256;
    zps_reject_case = 1;
    test_zps(0.3, 1.001, 320, 1600, 0);

    // The same with the loop closed 0.4 T late and 0.35 T early, where the
    // preamble decides (L, 0, -L, 0) and the word sum is 0
    hang_case = 1;
    test_zps(0.6, 1.0, 1024, 1600, 0);
    test_zps(0.35, 1.0, 1024, 1600, 0);

    // The same 0.3 T late with noise on the samples, which breaks the
    // pattern on some lanes of most words. At this noise the lock metric of
    // the data field passes its threshold on about a quarter of the seeds at
    // P = 8, and on this one too late in the fragment to lock again.
    case_noise = HangNoise;
    if (Lanes == 8) lock_xfail = "noisy hang-up run, lock lost to noise in the data field";
    test_zps(0.7, 1.0, 1024, 1600, 0);
    lock_xfail         = "";
    case_noise         = 0.0;
    hang_case          = 0;
    zps_reject_case    = 0;

    // Retry window. Hold over the first 184 bits leaves clean runs of at most
    // 3 sub-windows and over 240 bits none, and SYNC_WIN_START at 700 leaves
    // room for a retry window as long as the first one. At 400, as in the
    // top-level setup with a 520-bit preamble, 56 bits over the threshold
    // from bit 120 leave runs of 4 or 5 on either side and room for 6 or 7
    // sub-windows.
    retry_origin       = (int'(cfg.acq_dft_end) - int'(cfg.acq_dft_start)) / 16;
    retry_origin       = int'(cfg.acq_dft_start) + 16 * retry_origin + TaLookahead * int'(Lanes);

    cfg.sync_win_end   = 16'd1000;
    cfg.sync_win_start = 16'd700;
    zps_retry_case     = 1;
    ta_from_bit        = 16;
    ta_bits            = 184;
    test_zps(0.5, 1.001, 640, 1600, 0);
    ta_bits = 240;
    test_zps(0.45, 0.999, 640, 1600, 0);
    cfg.sync_win_start = 16'd400;
    ta_from_bit        = 120;
    ta_bits            = 56;
    test_zps(0.5, 1.0, 520, 1600, 0);
    test_zps(0.3, 1.001, 520, 1600, 0);

    // Room for exactly 6 sub-windows is a retry, room for 5 leaves the first
    // window to be solved as before, here with its phase-only jump
    cfg.sync_win_start = BitCountWidth'(retry_origin + 96);
    test_zps(0.6, 0.999, 520, 1600, 0);
    cfg.sync_win_start = BitCountWidth'(retry_origin + 95);
    zps_retry_case     = 0;
    zps_short_case     = 1;
    test_zps(0.5, 1.001, 520, 1600, 0);
    zps_short_case     = 0;
    zps_retry_case     = -1;
    cfg.sync_win_start = reset_cfg.sync_win_start;
    cfg.sync_win_end   = reset_cfg.sync_win_end;
    ta_bits            = 0;

    // Restart after a rate error
    test_rate_restart(0.995, 0.9995, 4000);

    // FIR tap classes with negative sums
    test_tap_classes();

    $display("normalization: %0d words clamped low, %0d clamped high, %0d blocks with S = 0",
             norm_low, norm_high, norm_empty);
    if (norm_low == 0 || norm_high == 0 || norm_empty == 0)
      fail("a limit of the codes not reached");
    $display(
        "phase detector: %0d word sums checked, %0d mismatches, %0d with a slicer tie, PD_MASK %0d dropped %0d lane terms",
        pd_checked, pd_mismatches, pd_ties, pd_mask, pd_masked);
    if (pd_checked < 1000) fail("too few phase detector sums checked");
    if (pd_mask && pd_masked == 0) fail("PD_MASK set and no nonzero lane term dropped");
    if (pd_ties == 0) fail("no slicer tie reached the phase detector");
    if (errors != 0) $fatal(1, "tb_timing: %0d errors", errors);
    $display("tb_timing: PASS");
    $finish;
  end

  // ===========================================================================
  // Cycle watchdog
  // ===========================================================================

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_timing: watchdog after %0d clocks", WatchdogCycles);
  end

endmodule
