// =============================================================================
// rfl_tb_mark_check.svh : sync-mark distance from the framer's decisions
// =============================================================================

// Hard decisions of every accepted fragment at the framer input, from bit
// position 0 (lane 0 of the rise word) up to MaxBits
class rfl_tb_mark_log;
  localparam int MaxBits = 4096;

  static bit decision[$];
  static int start[$];

  static function void start_fragment();
    start.push_back(decision.size());
  endfunction

  static function void add(bit value);
    if (start.size() > 0 && decision.size() - start[$] < MaxBits) decision.push_back(value);
  endfunction
endclass

// =============================================================================
// Search of the specification on the recorded decisions
// =============================================================================

class rfl_tb_mark_check;
  rfl_tb_scenario sc;
  int             found;
  int             by_distance     [3];
  int             detector_errors;
  int             offset_min;
  int             offset_max;

  function new(rfl_tb_scenario sc);
    this.sc = sc;
  endfunction

  function int distance(int f, int last_bit, bit [31:0] mark);
    int lo;
    int count;
    lo    = rfl_tb_mark_log::start[f];
    count = 0;
    for (int i = 0; i < int'(sc.sync_len); i++)
    count += rfl_tb_mark_log::decision[lo+last_bit-i] != mark[i];
    return count;
  endfunction

  // Earliest match of fragment f inside the window, -1 for none
  function int match(int f);
    int lo;
    int hi;
    lo = rfl_tb_mark_log::start[f];
    hi = f + 1 < rfl_tb_mark_log::start.size() ? rfl_tb_mark_log::start[f+1] :
         rfl_tb_mark_log::decision.size();
    for (int b = int'(sc.win_start); b < int'(sc.win_end) && lo + b < hi; b++) begin
      if (b < int'(sc.sync_len) - 1) continue;
      if (distance(f, b, sc.sync_pattern) <= int'(sc.sync_tol)) return b;
    end
    return -1;
  endfunction

  // STATUS.SYNC_ERRS after the run: the distance of the last match, or the
  // given value when no fragment matched
  function int expected(int otherwise);
    int result;
    result          = otherwise;
    found           = 0;
    by_distance     = '{0, 0, 0};
    detector_errors = 0;
    offset_min      = 0;
    offset_max      = 0;
    foreach (rfl_tb_mark_log::start[f]) begin
      int b;
      int d;
      b = match(f);
      if (b < 0) continue;
      d = distance(f, b, sc.sync_pattern);
      found++;
      by_distance[d]++;
      if (f < sc.frags.size()) begin
        int offset;
        detector_errors += distance(f, b, sc.frags[f].mark());
        offset = b - int'(sc.frags[f].preamble_bits + sc.sync_len - 1);
        if (found == 1 || offset < offset_min) offset_min = offset;
        if (found == 1 || offset > offset_max) offset_max = offset;
      end
      result = d;
    end
    rfl_tb_log::info($sformatf(
                     {
                       "SYNC marks in the framer's decisions: %0d of %0d fragments, ",
                       "%0d/%0d/%0d at distance 0/1/2, %0d detector errors in them, ",
                       "preamble start at window bit %0d to %0d"
                     },
                     found,
                     rfl_tb_mark_log::start.size(),
                     by_distance[0],
                     by_distance[1],
                     by_distance[2],
                     detector_errors,
                     offset_min,
                     offset_max
                     ));
    return result;
  endfunction
endclass
