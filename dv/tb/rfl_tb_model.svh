// =============================================================================
// rfl_tb_model.svh : transaction-level reference model of a read
// =============================================================================

// =============================================================================
// Expected sector and read
// =============================================================================

class rfl_tb_exp_sector;
  int          read_id;
  int          index;
  int          len_bits;
  bit          bits        [$];
  int          data_known;
  int          zero_min;
  int          zero_max;
  bit          trunc;
  bit          ta;
  bit          ta_may;
  int          guard;
  rfl_tb_ovf_e ovf;
  bit          split;
  int          first_frag;
  int          first_clock;
  int          last_clock;
  int          read_offset;

  // Bits whose sign is not checked, erasures allowed, erasures required
  int          free_lo          = -1;
  int          free_hi          = -1;
  int          erase_lo         = -1;
  int          erase_hi         = -1;
  int          must_lo     [$];
  int          must_hi     [$];

  function string image();
    return $sformatf("read %0d sector %0d", read_id, index);
  endfunction

  function bit must_erase(int index);
    foreach (must_lo[r]) if (index >= must_lo[r] && index <= must_hi[r]) return 1;
    return 0;
  endfunction
endclass

class rfl_tb_exp_read;
  int               id;
  int               sector_total;
  rfl_tb_exp_sector sectors      [$];
  rfl_tb_end_e      ending;
  int               count_min;
  int               sector_bits;
  // Gate rise that started the read, and the earliest and latest clocks of
  // its end at the framer
  int               start_clock;
  int               end_lo;
  int               end_clock;
endclass

// A read that counts as finished for the configuration lock: between two
// clocks, and once the first `after` sectors of the stream have left
class rfl_tb_finish;
  int lo;
  int hi;
  int after;
  int epoch;
endclass

// =============================================================================
// Model
// =============================================================================

class rfl_tb_model;
  // Reads that may be open at once at the default build
  localparam int ReadsWaiting = 16;
  // Clocks after a gate rise at which DESC_LEVEL is read
  localparam int LevelClocks = 2 * SlackClocks;

  rfl_tb_scenario          sc;
  rfl_tb_exp_read          reads                 [        $];

  bit               [31:0] events;
  int                      cnt_sectors;
  int                      cnt_trunc;
  int                      cnt_sync_timeout;
  int                      cnt_ta;
  int                      cnt_discard;
  int                      sync_errs;
  int                      desc_level;
  int                      ovf_must;
  int                      ta_count_min;
  int                      ta_count_max;

  // Words of every asperity of a scenario that places them in the data
  // field: its fragment, a word before its pulse and the first word after
  // its last possible ta word
  int                      ta_frag               [        $];
  int                      ta_before             [        $];
  int                      ta_after              [        $];

  // Sequencer state
  bit                      active;
  bit                      enabled;
  bit                      discard;
  rfl_tb_desc              fifo                  [        $];
  rfl_tb_exp_read          current;
  rfl_tb_exp_sector        open;
  int                      read_sector_bits;
  rfl_tb_action            pending               [        $];
  int                      read_offset;
  int                      frag_read_offset[int];
  rfl_tb_exp_read          frag_read[int];
  bit                      frag_accepted[int];
  bit                      either_found[int];
  int                      apb_reset_clock;
  bit               [31:0] events_may;

  // Instances of every event, for firmware that clears each one it sees
  int                      ev_count              [EventBits];

  // Clocks of the APB resets alone, which clear both lock counts
  int                      apb_resets            [        $];

  // DESC_LEVEL a little after each gate rise, and the last clock to which
  // it holds
  int                      rise_level[int];
  int                      level_until[int];
  int                      chan_reset_clock;

  // Configuration lock
  rfl_tb_finish            finishes              [        $];
  int                      abort_lo;
  int                      abort_hi;
  int                      stream_sectors;

  function new(rfl_tb_scenario sc);
    this.sc = sc;
  endfunction

  // ===========================================================================
  // Timing on the medium
  // ===========================================================================

  function int data_clock(int frag, int bit_index);
    rfl_tb_frag f;
    f = sc.frags[frag];
    return f.rise_clock + int'($floor(
        real'(f.preamble_bits + f.sync_len + bit_index) / (sc.lanes * f.omega)
    ));
  endfunction

  function int data_bit_at(int frag, int clock);
    rfl_tb_frag f;
    f = sc.frags[frag];
    return int'($floor(
        real'(clock - f.rise_clock) * sc.lanes * f.omega
    )) - int'(f.preamble_bits + f.sync_len);
  endfunction

  // Wave clock of an anchored action
  function int resolve(rfl_tb_anchor_e anchor, int frag, int offset);
    case (anchor)
      AnchorRise: return sc.frags[frag].rise_clock + offset;
      AnchorFall: return sc.frags[frag].fall_clock + offset;
      AnchorData: return data_clock(frag, offset);
      default:    return -1;
    endcase
  endfunction

  // ===========================================================================
  // Prediction
  // ===========================================================================

  function void predict();
    events           = 32'h0;
    cnt_sectors      = 0;
    cnt_trunc        = 0;
    cnt_sync_timeout = 0;
    cnt_ta           = 0;
    cnt_discard      = 0;
    sync_errs        = 0;
    ovf_must         = 0;
    ta_count_min     = 0;
    ta_count_max     = 0;
    ta_frag.delete();
    ta_before.delete();
    ta_after.delete();
    active           = 0;
    enabled          = 1;
    discard          = 0;
    open             = null;
    current          = null;
    apb_reset_clock  = -1;
    events_may       = 32'h0;
    abort_lo         = 0;
    abort_hi         = 0;
    stream_sectors   = 0;
    chan_reset_clock = -1;
    foreach (ev_count[e]) ev_count[e] = 0;
    apb_resets.delete();
    finishes.delete();
    reads.delete();
    fifo.delete();
    frag_read.delete();
    frag_read_offset.delete();
    frag_accepted.delete();
    rise_level.delete();
    level_until.delete();

    foreach (sc.actions[i])
    sc.actions[i].clock = resolve(sc.actions[i].anchor, sc.actions[i].frag, sc.actions[i].offset);
    pending = sc.actions;
    pending.sort(a) with (a.clock);
    if (sc.stall_frag >= 0) sc.stall_start = data_clock(sc.stall_frag, sc.stall_offset);
    if (sc.stall_end_frag >= 0)
      sc.stall_clocks = sc.frags[sc.stall_end_frag].fall_clock + sc.stall_end_offset - sc.stall_start;

    foreach (sc.start_descs[i]) fifo.push_back(sc.start_descs[i]);

    foreach (sc.frags[k]) begin
      run_until(sc.frags[k].rise_clock);
      fragment(k);
      rise_level[k]  = fifo.size();
      level_until[k] = level_end(k);
    end
    run_until(32'h7FFFFFFF);

    desc_level = fifo.size();
    classify_overflow();
    foreach (sc.frags[k]) thermal_asperity(k);
  endfunction

  // DESC_LEVEL holds until the next action or the gate fall. A fragment
  // that can abort inside its gate flushes the FIFO at a clock the model
  // does not know, so its level holds only at the rise.
  function int level_end(int k);
    rfl_tb_frag f;
    int         last;
    f    = sc.frags[k];
    last = f.fall_clock;
    if (pending.size() > 0 && pending[0].clock < last) last = pending[0].clock;
    if (f.sync_state != SyncFound || f.rate_err) last = f.rise_clock;
    return last;
  endfunction

  // Pushes and out-of-fragment actions before a clock
  function void run_until(int clock);
    while (pending.size() > 0 && pending[0].clock < clock && !edge_action(
        pending[0]
    )) begin
      rfl_tb_action action;
      action = pending.pop_front();
      case (action.kind)
        ActPush:    fifo.push_back(action.desc);
        ActCfgLocked: ;
        ActCfgUnlock: if (action.desc != null) fifo.push_back(action.desc);
        ActDisable:   enabled = 0;
        ActEnable:    enabled = 1;
        ActRstChan, ActRstRise: begin
          chan_reset(action, -1);
          foreach (action.after[i]) fifo.push_back(action.after[i]);
        end
        default: begin
          abort_at(action, -1);
          foreach (action.after[i]) fifo.push_back(action.after[i]);
        end
      endcase
    end
  endfunction

  // A reset a few clocks from a gate rise, which may meet the descriptor pop
  function bit edge_action(rfl_tb_action action);
    return action.kind inside {ActRstApb, ActRstChan} && action.anchor == AnchorRise &&
        action.offset >= -EdgeClocks && action.offset <= EdgeClocks;
  endfunction

  function rfl_tb_action take_edge(int frag);
    foreach (pending[i]) begin
      if (edge_action(pending[i]) && pending[i].frag == frag) begin
        rfl_tb_action action;
        action = pending[i];
        pending.delete(i);
        return action;
      end
    end
    return null;
  endfunction

  // The fragment's descriptor is popped and its read aborted, or flushed
  // before the pop. Either way nothing of the fragment is sent. After the
  // APB reset the event may be ABORT, NO_DESC or none, since CTRL.ENABLE
  // returns to 0 with it and a rise seen without ENABLE pops nothing.
  function void reset_edge(int k, rfl_tb_action action);
    if (action.kind == ActRstChan) begin
      chan_reset(action, -1);
    end else begin
      apb_reset(action);
      events_may[EvNoDesc] = 1;
      events_may[EvAbort]  = 1;
      set_abort(action.clock, action.clock + LatencyMax + SlackClocks);
      fifo.delete();
      discard = 1;
      active  = 0;
      apb_resets.push_back(action.clock);
    end
    open    = null;
    current = null;
    foreach (action.after[i]) fifo.push_back(action.after[i]);
  endfunction

  function void raise(int event_bit);
    events[event_bit] = 1;
    ev_count[event_bit]++;
  endfunction

  function rfl_tb_action take_action(int frag);
    foreach (pending[i]) begin
      if (pending[i].kind inside {ActRstChan, ActRstApb, ActAbort} &&
          pending[i].anchor == AnchorData && pending[i].frag == frag)
      begin
        rfl_tb_action action;
        action = pending[i];
        pending.delete(i);
        return action;
      end
    end
    return null;
  endfunction

  // ===========================================================================
  // Front half and framer, one fragment
  // ===========================================================================

  function void fragment(int k);
    rfl_tb_frag   f;
    rfl_tb_desc   desc;
    rfl_tb_action action;
    int           frag_bits;
    f = sc.frags[k];

    action = take_edge(k);
    if (action != null) begin
      reset_edge(k, action);
      return;
    end

    // a rise with CTRL.ENABLE clear pops nothing and raises nothing
    if (!enabled) return;

    // With every read slot open the rise is taken as one without a
    // descriptor, and the descriptor that would start a read stays queued
    if (fifo.size() > 0 && starts_read(fifo[0]) && reads_full(k)) begin
      raise(EvNoDesc);
      if (active) begin
        set_abort(f.rise_clock, f.rise_clock + LatencyMax + SlackClocks);
        abort_exact();
      end
      return;
    end

    if (fifo.size() == 0) begin
      if (after_reset_rise(k)) events_may[EvNoDesc] = 1;
      else raise(EvNoDesc);
      if (active) begin
        set_abort(f.rise_clock, f.rise_clock + LatencyMax + SlackClocks);
        abort_exact();
      end
      return;
    end
    desc = fifo.pop_front();
    if (discard) begin
      if (!desc.restart) begin
        raise(EvDiscard);
        cnt_discard++;
        if (desc.first) add_finish(f.rise_clock, f.rise_clock + SlackClocks, 0);
        return;
      end
      discard = 0;
    end else if (!desc.first && !active) begin
      raise(EvDiscard);
      cnt_discard++;
      return;
    end
    if (desc.first) start_read(desc, f.rise_clock);
    frag_accepted[k] = 1;

    if (f.sync_state == SyncAbsent || (f.sync_state == SyncEither && !either_found.exists(k))) begin
      raise(EvSyncTimeout);
      cnt_sync_timeout++;
      set_abort(f.rise_clock, f.rise_clock + sc.timeout_offset());
      abort_exact();
      return;
    end
    if (f.sync_state == SyncFound) sync_errs = sc.distance(f, f.preamble_bits + f.sync_len - 1);
    frag_bits = desc.frag_bits;

    if (f.rate_err) begin
      rate_error(k, frag_bits);
      return;
    end

    action = take_action(k);
    if (action != null) begin
      if (action.kind == ActRstChan) chan_reset(action, k);
      else abort_at(action, k);
      foreach (action.after[i]) fifo.push_back(action.after[i]);
      return;
    end

    if (int'(f.data_bits) < frag_bits) begin
      add_bits(k, 0, f.data_bits);
      if (open == null) $fatal(1, "model: read gate drop on a sector boundary");
      open.data_known = open.bits.size();
      open.zero_min   = open.bits.size();
      open.zero_max   = open.bits.size() + f.pad_bits + 2 * sc.lanes;
      if (open.zero_max >= open.len_bits)
        $fatal(1, "model: read gate drop too close to sector end");
      raise(EvRgDrop);
      set_abort(f.fall_clock, f.fall_clock + LatencyMax + SlackClocks);
      abort_close();
      return;
    end

    add_bits(k, 0, frag_bits);
    frag_read[k] = current;
    if (f.free_tail > 0) free_bits(current, read_offset - int'(f.free_tail), read_offset - 1);
    if (desc.last) begin
      if (open != null) begin
        open.trunc    = 1;
        open.zero_min = open.bits.size();
        open.zero_max = open.bits.size();
        close_sector();
      end
      raise(EvReadDone);
      current.ending    = EndFull;
      current.end_lo    = data_clock(k, frag_bits - 1);
      current.end_clock = data_clock(k, frag_bits - 1);
      active            = 0;
      add_finish(data_clock(k, frag_bits - 1), data_clock(k, frag_bits - 1), stream_sectors);
    end
  endfunction

  // Repacker overflow at a time the specification leaves open: the open
  // sector is cut anywhere, and the bits just before its zero tail are free
  function void rate_error(int k, int frag_bits);
    add_bits(k, 0, 1);
    for (int i = 1; i < open.len_bits && i < frag_bits; i++) begin
      open.bits.push_back(sc.frags[k].bits[i]);
      open.last_clock = data_clock(k, i);
    end
    frag_read[k]    = current;
    open.data_known = open.bits.size();
    open.zero_min   = 0;
    open.zero_max   = open.len_bits;
    open.guard      = 2 * SlackClocks * int'(sc.lanes) + RateGuardBits;
    raise(EvRateErr);
    set_abort(sc.frags[k].rise_clock, sc.frags[k].fall_clock + LatencyMax + SlackClocks);
    abort_close();
  endfunction

  // Whether a rise one clock after rst_ni ends is seen by the synchronized
  // channel reset is not specified, so its NO_DESC may be missing
  function bit after_reset_rise(int k);
    foreach (sc.actions[i]) begin
      if (sc.actions[i].kind == ActRstRise && sc.actions[i].frag + 1 == k) return 1;
    end
    return 0;
  endfunction

  // Read bit indices whose signs are not checked, clipped to every sector
  function void free_bits(rfl_tb_exp_read read, int first, int last);
    foreach (read.sectors[s]) begin
      rfl_tb_exp_sector e;
      int               base;
      int               top;
      e    = read.sectors[s];
      base = e.read_offset;
      top  = base + e.len_bits - 1;
      if (first <= top && last >= base) begin
        e.free_lo = (first > base ? first : base) - base;
        e.free_hi = (last < top ? last : top) - base;
      end
    end
  endfunction

  // A read still active ends as aborted at the rise
  function void start_read(rfl_tb_desc desc, int clock);
    if (active && current != null) begin
      current.end_lo    = clock;
      current.end_clock = clock + LatencyMax + SlackClocks;
    end
    current             = new();
    current.id          = reads.size();
    current.ending      = EndFull;
    current.start_clock = clock;
    current.end_lo      = 32'h3FFFFFFF;
    current.end_clock   = 32'h3FFFFFFF;
    current.count_min   = 0;
    current.sector_bits = desc.sector_bits != 0 ? desc.sector_bits : sc.sector_bits;
    read_sector_bits    = current.sector_bits;
    read_offset         = 0;
    reads.push_back(current);
    active = 1;
    open   = null;
  endfunction

  // ===========================================================================
  // Sectors
  // ===========================================================================

  function void add_bits(int k, int from, int to);
    rfl_tb_frag f;
    f = sc.frags[k];
    for (int i = from; i < to; i++) begin
      if (open == null) begin
        open             = new();
        open.read_id     = current.id;
        open.index       = current.sectors.size();
        open.len_bits    = read_sector_bits;
        open.trunc       = 0;
        open.ta          = 0;
        open.ta_may      = 0;
        open.guard       = 0;
        open.ovf         = OvfNever;
        open.split       = 0;
        open.first_frag  = k;
        open.first_clock = data_clock(k, i);
        open.zero_min    = read_sector_bits;
        open.zero_max    = read_sector_bits;
        open.read_offset = read_offset;
        current.sectors.push_back(open);
        stream_sectors++;
      end
      if (open.first_frag != k) open.split = 1;
      if (i == from) frag_read_offset[k] = read_offset - i;
      read_offset++;
      open.bits.push_back(f.bits[i]);
      open.last_clock = data_clock(k, i);
      if (open.bits.size() == read_sector_bits) begin
        open.data_known = read_sector_bits;
        close_sector();
      end
    end
  endfunction

  function void close_sector();
    cnt_sectors++;
    if (open.trunc) cnt_trunc++;
    open = null;
  endfunction

  // Abort with the open sector closed where it stands
  function void abort_exact();
    if (open != null) begin
      open.data_known = open.bits.size();
      open.zero_min   = open.bits.size();
      open.zero_max   = open.bits.size();
    end
    abort_close();
  endfunction

  function void abort_close();
    push_until(abort_lo, abort_hi);
    if (open != null) begin
      open.trunc = 1;
      close_sector();
    end
    if (active) add_finish(abort_lo, abort_hi, stream_sectors);
    if (active && current != null) begin
      current.end_lo    = abort_lo;
      current.end_clock = abort_hi;
    end
    if (current != null) current.ending = EndCut;
    foreach (fifo[i]) if (fifo[i].first) add_finish(abort_lo, abort_hi, 0);
    fifo.delete();
    discard = 1;
    active  = 0;
  endfunction

  // CTRL.ABORT or the APB reset alone, at a known clock with latency unknown
  function void abort_at(rfl_tb_action action, int k);
    int lo;
    int hi;
    int base;
    if (action.kind == ActRstApb) apb_reset(action);
    set_abort(action.clock, action.clock + LatencyMax + SlackClocks);
    if (k < 0 || !active) begin
      if (active) begin
        raise(EvAbort);
        abort_exact();
      end else begin
        // With no read in progress CTRL.ABORT is taken for certain only
        // when a descriptor waits, because the sectors of an ended read may
        // or may not still be in the buffer
        if (fifo.size() > 0 && action.kind != ActRstApb) raise(EvAbort);
        else events_may[EvAbort] = 1;
        foreach (fifo[i]) if (fifo[i].first) add_finish(abort_lo, abort_hi, 0);
        fifo.delete();
        discard = 1;
      end
      if (action.kind == ActRstApb) apb_resets.push_back(action.clock);
      return;
    end
    raise(EvAbort);
    lo = data_bit_at(k, action.clock - LatencyMax - SlackClocks);
    hi = data_bit_at(k, action.clock + SlackClocks);
    if (lo < 0) lo = 0;
    // aborted before its first data bit, so the read sends nothing
    if (hi <= 0) begin
      abort_close();
      return;
    end
    add_bits(k, 0, lo);
    if (open == null || (open.bits.size() + (hi - lo)) >= open.len_bits)
      $fatal(1, "model: abort window [%0d, %0d] crosses a sector boundary", lo, hi);
    base            = open.bits.size();
    open.data_known = base + (hi - lo);
    for (int i = lo; i < hi; i++) open.bits.push_back(sc.frags[k].bits[i]);
    open.zero_min = base;
    open.zero_max = base + (hi - lo);
    abort_close();
    if (action.kind == ActRstApb) apb_resets.push_back(action.clock);
  endfunction

  // Registers, events and the pclk counters return to reset. A read that
  // ended before the reset raises READ_DONE when its last sector leaves,
  // which under a stall that covers the reset is after it.
  function void apb_reset(rfl_tb_action action);
    bit done_after;
    bit done_may;
    done_after = 0;
    done_may   = 0;
    if (current != null && !active && current.ending == EndFull && current.sectors.size() > 0) begin
      if (sc.stall_clocks > 0 && action.clock >= sc.stall_start &&
          action.clock < sc.stall_start + sc.stall_clocks)
        done_after = 1;
      else if (current.sectors[$].last_clock + LatencyMax + SlackClocks >= action.clock)
        done_may = 1;
    end
    events = 32'h0;
    foreach (ev_count[e]) ev_count[e] = 0;
    apb_reset_clock  = action.clock;
    cnt_sync_timeout = 0;
    cnt_ta           = 0;
    cnt_discard      = 0;
    if (done_after) raise(EvReadDone);
    if (done_may) events_may[EvReadDone] = 1;
  endfunction

  // Channel reset alone: the output is cut wherever it stands
  function void chan_reset(rfl_tb_action action, int k);
    int hi;
    int limit;
    int count;
    // A read that ended and sits in a buffer stalled over the reset is
    // dropped whole, so it never raises READ_DONE
    if (k < 0 && !active && current != null && current.ending == EndFull &&
        sc.stall_clocks > 0 && action.clock >= sc.stall_start &&
        action.clock < sc.stall_start + sc.stall_clocks) begin
      current.ending    = EndChanReset;
      current.count_min = 0;
      foreach (current.sectors[i]) current.sectors[i].data_known = 0;
      ev_count[EvReadDone]--;
      if (ev_count[EvReadDone] == 0) events[EvReadDone] = 0;
    end
    if (k >= 0 && active) begin
      hi = data_bit_at(k, action.clock + SlackClocks);
      add_bits(k, 0, hi);
      limit = action.clock - LatencyMax - SlackClocks - int'(sc.stall_budget);
      count = 0;
      foreach (current.sectors[i]) begin
        if (current.sectors[i].data_known == current.sectors[i].len_bits &&
            current.sectors[i].last_clock < limit)
          count++;
      end
      current.ending    = EndChanReset;
      current.count_min = count;
      if (open != null) open.data_known = open.bits.size();
    end
    open             = null;
    active           = 0;
    discard          = 0;
    chan_reset_clock = action.clock;
    cnt_sectors      = 0;
    cnt_trunc        = 0;
    cnt_sync_timeout = 0;
    cnt_ta           = 0;
    cnt_discard      = 0;
    sync_errs        = 0;
    fifo.delete();
  endfunction

  // ===========================================================================
  // Configuration lock
  // ===========================================================================

  function void set_abort(int lo, int hi);
    abort_lo = lo;
    abort_hi = hi;
  endfunction

  function void add_finish(int lo, int hi, int after);
    rfl_tb_finish finish;
    finish       = new();
    finish.lo    = lo;
    finish.hi    = hi;
    finish.after = after;
    finish.epoch = apb_resets.size();
    finishes.push_back(finish);
  endfunction

  // Pushes made while a fragment was on the medium and before its abort
  // could act are flushed with it. A push inside the abort window could go
  // either way, so a scenario must not place one there.
  function void push_until(int lo, int hi);
    while (pending.size() > 0 && pending[0].kind == ActPush && pending[0].clock < lo)
    fifo.push_back(pending.pop_front().desc);
    foreach (pending[i]) begin
      if (pending[i].kind == ActPush && pending[i].clock >= lo && pending[i].clock <= hi)
        $fatal(
            1,
            "model: push at clock %0d inside the abort window [%0d, %0d]",
            pending[i].clock,
            lo,
            hi
        );
    end
  endfunction

  // Reads finished for certain and at most, at a clock, given the clocks at
  // which the sectors of the stream were seen to leave the port. The finished
  // count reaches the pclk side through the snapshot within SlackClocks.
  // APB resets alone before a clock. Reads begun before the last of them
  // are not counted.
  function int epoch_at(int clock);
    int count;
    count = 0;
    foreach (apb_resets[i]) if (apb_resets[i] <= clock) count++;
    return count;
  endfunction

  function int finished_min(int clock, ref int sent_clock[$]);
    int count;
    count = 0;
    foreach (finishes[i]) begin
      if (finishes[i].epoch != epoch_at(clock)) continue;
      if (finishes[i].hi + SlackClocks > clock) continue;
      if (finishes[i].after > 0 && (sent_clock.size() < finishes[i].after ||
                                     sent_clock[finishes[i].after-1] + SlackClocks > clock))
        continue;
      count++;
    end
    return count;
  endfunction

  function int finished_max(int clock, ref int sent_clock[$]);
    int count;
    count = 0;
    foreach (finishes[i]) begin
      if (finishes[i].epoch != epoch_at(clock)) continue;
      if (finishes[i].lo > clock) continue;
      if (finishes[i].after > 0 && sent_clock.size() < finishes[i].after) continue;
      count++;
    end
    return count;
  endfunction

  // ===========================================================================
  // Thermal asperity
  // ===========================================================================

  // The detection rule is applied to the waveform's own word means, less a DC
  // estimate that is zero at the rise and reloaded from the word mean when
  // TA_MAX forces ta off after a run of words that were all over. A word is
  // over when the magnitude of its corrected mean is above the threshold. Word
  // means near the threshold may go either way, so the rule is run at every
  // TaStep from TaMargin below the threshold to TaMargin above it. A word
  // flagged in every run is sure to carry ta, a word flagged in any run may.
  //
  // The count of rises is not monotonic in the threshold. A tail that hovers
  // near it can fall and rise again at one level and not at the levels on
  // either side, so three levels do not bound the count.
  function int ta_detect(int k, real level, ref bit flags[], ref real corrected[]);
    rfl_tb_frag f;
    bit         on;
    bit         over;
    bit         steady;
    int         run;
    int         held;
    int         count;
    real        estimate;
    real        value;
    f         = sc.frags[k];
    on        = 0;
    steady    = 0;
    run       = 0;
    held      = 0;
    count     = 0;
    estimate  = 0.0;
    flags     = new[sc.word_mean.size()];
    corrected = new[sc.word_mean.size()];
    foreach (corrected[w]) corrected[w] = sc.word_mean[w];
    for (int w = f.rise_clock + int'(sc.acq_ta / sc.lanes); w < f.fall_clock; w++) begin
      value        = sc.word_mean[w] - estimate - sc.baseline(w);
      corrected[w] = value;
      over         = (value > level) || (-value > level);
      if (!on) begin
        run = over ? run + 1 : 0;
        if (run == int'(sc.ta_assert)) begin
          on     = 1;
          steady = 1;
          run    = 0;
          held   = 0;
          count++;
        end
      end else begin
        held++;
        run    = over ? 0 : run + 1;
        steady = steady && over;
        if (run == TaReleaseWords) begin
          on  = 0;
          run = 0;
        end else if (held == int'(sc.ta_max)) begin
          on  = 0;
          run = 0;
          if (steady) estimate = sc.word_mean[w];
        end
      end
      flags[w] = on;
    end
    return count;
  endfunction

  function int word_to_bit(int k, int word);
    rfl_tb_frag f;
    f = sc.frags[k];
    return (word - f.rise_clock) * int'(sc.lanes) - int'(f.preamble_bits + f.sync_len) +
        frag_read_offset[k];
  endfunction

  function void thermal_asperity(int k);
    bit flags[];
    bit every[];
    bit any[];
    real means[];
    real mid_mean[];
    int steps;
    int count;
    int count_min;
    int count_max;
    int bounds[$];
    if (!frag_accepted.exists(k)) return;

    // Threshold sweep
    steps = int'(2.0 * TaMargin / TaStep);
    for (int i = 0; i <= steps; i++) begin
      count = ta_detect(k, real'(sc.ta_thresh) - TaMargin + real'(i) * TaStep, flags, means);
      if (i == 0) begin
        if (count == 0) return;
        every     = flags;
        any       = flags;
        count_min = count;
        count_max = count;
      end else begin
        foreach (flags[w]) begin
          every[w] &= flags[w];
          any[w] |= flags[w];
        end
        if (count < count_min) count_min = count;
        if (count > count_max) count_max = count;
      end
      if (i == steps / 2) mid_mean = means;
      if (i == steps && count == 0)
        $fatal(1, "model: asperity near TA_THRESH, its detection cannot be predicted");
    end
    ta_count_min += count_min;
    ta_count_max += count_max;
    cnt_ta += count_max;
    events[EvTa] = 1;
    ev_count[EvTa] += count_max;
    if (!frag_read.exists(k)) return;
    if (!sc.ta_split) begin
      ta_span(k, 0, any.size(), every, any, mid_mean);
      return;
    end

    // One span per planned asperity, the words split halfway between them
    bounds.push_back(0);
    for (int t = 1; t < sc.frags[k].ta_start.size(); t++)
    bounds.push_back((asperity_word(k, t - 1) + asperity_word(k, t)) / 2);
    bounds.push_back(any.size());
    for (int t = 0; t + 1 < bounds.size(); t++)
    ta_span(k, bounds[t], bounds[t+1], every, any, mid_mean);
  endfunction

  // Waveform word that holds the first bit of planned asperity t
  function int asperity_word(int k, int t);
    rfl_tb_frag f;
    f = sc.frags[k];
    return f.rise_clock + int'($floor(real'(f.ta_start[t]) / (real'(sc.lanes) * f.omega)));
  endfunction

  // Sector flags and unchecked bits of the ta words between two words
  function void ta_span(int k, int lo, int hi, ref bit every[], ref bit any[], ref real mid_mean[]);
    int  run_lo;
    int  any_lo;
    int  data_lo;
    int  sure_first[$];
    int  sure_last [$];
    int  maybe_lo;
    int  maybe_hi;
    int  free_lo;
    int  free_hi;
    real average;

    // A level at which ta falls and rises again leaves a gap between sure runs
    maybe_lo = -1;
    maybe_hi = -1;
    run_lo   = -1;
    any_lo   = -1;
    data_lo  = -1;
    for (int w = lo; w < hi; w++) begin
      if (any[w]) begin
        if (maybe_lo < 0) maybe_lo = w;
        if (maybe_lo == w || maybe_hi != w - 1) any_lo = w;
        if (data_lo < 0 && word_to_bit(k, w + int'(sc.ta_assert)) >= 0) data_lo = any_lo;
        maybe_hi = w;
      end
      if (every[w] && run_lo < 0) run_lo = w;
      if (run_lo >= 0 && (!every[w] || w + 1 == hi)) begin
        sure_first.push_back(word_to_bit(k, run_lo + 2));
        sure_last.push_back(word_to_bit(k, every[w] ? w - 1 : w - 2) - 1);
        run_lo = -1;
      end
    end
    if (maybe_lo < 0) return;

    // Bits of an asperity pulse are unreliable from its first word until its
    // tail has decayed below an eighth of the threshold over 16 words, and
    // for at least TaRecoveryWords after the last ta word. A plain DC offset
    // leaves nothing to follow once TA_MAX has reloaded the estimate, so a
    // run whose last words end in the preamble frees no data bit and the
    // range starts at the first run that reaches the data.
    free_lo = maybe_lo - int'(sc.ta_assert) - 2;
    if (data_lo >= 0) free_lo = data_lo - int'(sc.ta_assert) - 2;
    free_hi = maybe_hi;
    if (sc.frags[k].ta_start.size() == 0) begin
      free_hi = maybe_hi + int'(sc.ta_assert);
    end else begin
      do begin
        free_hi++;
        average = 0.0;
        for (int w = free_hi; w < free_hi + 16 && w < sc.word_mean.size(); w++)
        average += mid_mean[w] / 16.0;
      end while (average > real'(sc.ta_thresh) / 8.0 && free_hi < sc.frags[k].fall_clock);
      if (free_hi < maybe_hi + TaRecoveryWords) free_hi = maybe_hi + TaRecoveryWords;
      free_hi += 64;
    end

    if (sc.ta_split) begin
      ta_frag.push_back(k);
      ta_before.push_back(free_lo);
      ta_after.push_back(maybe_hi + 1);
    end
    mark_ta(k, word_to_bit(k, free_lo), word_to_bit(k, free_hi), word_to_bit(k, maybe_lo - 1),
            word_to_bit(k, maybe_hi + 3) - 1, sure_first, sure_last);
  endfunction

  // Ranges are read bit indices, clipped to every sector they touch
  function void mark_ta(int k, int free_first, int free_last, int maybe_first, int maybe_last,
                        int sure_first[$], int sure_last[$]);
    foreach (frag_read[k].sectors[s]) begin
      rfl_tb_exp_sector e;
      int               base;
      int               top;
      int               lo;
      int               hi;
      bit               sure;
      bit               joined;
      e    = frag_read[k].sectors[s];
      base = e.read_offset;
      top  = base + e.len_bits - 1;
      sure = 0;
      foreach (sure_first[r]) begin
        if (sure_first[r] <= sure_last[r] && sure_first[r] <= top && sure_last[r] >= base) sure = 1;
      end
      if (maybe_first <= top && maybe_last >= base) begin
        if (sure) e.ta = 1;
        else e.ta_may = 1;
      end
      // Spans of several asperities in one sector are joined
      if (free_first <= top && free_last >= base) begin
        joined    = sc.ta_split && e.free_lo >= 0;
        lo        = (free_first > base ? free_first : base) - base;
        hi        = (free_last < top ? free_last : top) - base;
        e.free_lo = joined && e.free_lo < lo ? e.free_lo : lo;
        e.free_hi = joined && e.free_hi > hi ? e.free_hi : hi;
      end
      if (sc.ta_erase && maybe_first <= top && maybe_last >= base) begin
        joined     = sc.ta_split && e.erase_lo >= 0;
        lo         = (maybe_first > base ? maybe_first : base) - base;
        hi         = (maybe_last < top ? maybe_last : top) - base;
        e.erase_lo = joined && e.erase_lo < lo ? e.erase_lo : lo;
        e.erase_hi = joined && e.erase_hi > hi ? e.erase_hi : hi;
        foreach (sure_first[r]) begin
          if (sure_first[r] <= sure_last[r] && sure_first[r] <= top && sure_last[r] >= base) begin
            e.must_lo.push_back((sure_first[r] > base ? sure_first[r] : base) - base);
            e.must_hi.push_back((sure_last[r] < top ? sure_last[r] : top) - base);
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Open reads
  // ===========================================================================

  function bit starts_read(rfl_tb_desc desc);
    return discard ? desc.restart : desc.first;
  endfunction

  // Whether every read slot is open at the gate rise of fragment k. A read
  // is open from its rise until its end is reported, one clock after the
  // tlast of its last sector. A read whose last sector holds data from
  // within the long stall stays open at least until the stall ends, and at
  // most until every sector held by the stall up to its own has left. A
  // count that may fall on either side of the limit stops the model.
  function bit reads_full(int k);
    int clock;
    int least;
    int most;
    int stall_end;
    int held;
    int lo;
    int hi;
    clock     = sc.frags[k].rise_clock;
    stall_end = sc.stall_start + sc.stall_clocks;
    least     = 0;
    most      = 0;
    held      = 0;
    foreach (reads[r]) begin
      rfl_tb_exp_read read;
      read = reads[r];
      if (sc.stall_clocks > 0)
        foreach (read.sectors[s])
        if (read.sectors[s].last_clock + LatencyMax + SlackClocks >= sc.stall_start)
          held += read.sectors[s].len_bits / int'(sc.lanes) + 1;
      if (read.start_clock < chan_reset_clock) continue;
      if (read == current && active) begin
        least++;
        most++;
        continue;
      end
      lo = read.end_lo;
      hi = read.end_clock + LatencyMax + SlackClocks + int'(sc.stall_budget);
      if (sc.stall_clocks > 0 && read.sectors.size() > 0) begin
        if (read.sectors[$].last_clock >= sc.stall_start && lo < stall_end) lo = stall_end;
        if (hi >= sc.stall_start && hi < stall_end + held + LatencyMax + SlackClocks)
          hi = stall_end + held + LatencyMax + SlackClocks + int'(sc.stall_budget);
      end
      if (lo > clock) least++;
      if (hi + SlackClocks > clock) most++;
    end
    if (least >= ReadsWaiting) return 1;
    if (most >= ReadsWaiting)
      $fatal(1, "model: %0d to %0d reads open at the gate rise of fragment %0d", least, most, k);
    return 0;
  endfunction

  // ===========================================================================
  // Overflow bounds from the stall window
  // ===========================================================================

  function void classify_overflow();
    int ts;
    int te;
    int beats;
    int cap_min;
    int cap_max;
    int ram_beats;
    int backlog;
    int held_beats;
    int entered;
    if (sc.stall_clocks == 0) return;
    ts         = sc.stall_start;
    te         = ts + sc.stall_clocks;
    backlog    = 0;
    held_beats = 0;
    entered    = 0;
    foreach (reads[r]) begin
      foreach (reads[r].sectors[s]) begin
        rfl_tb_exp_sector e;
        e = reads[r].sectors[s];
        beats = e.len_bits / sc.lanes;
        ram_beats = 2 * 40960 / sc.lanes;
        cap_min = 2 * beats;
        cap_max   = (SectorQueueSize * beats < ram_beats ? SectorQueueSize * beats : ram_beats) +
            StagingBeats;
        // sectors that may still be in the buffer when the stall begins
        if (e.last_clock + LatencyMax + SlackClocks >= ts) begin
          backlog++;
          held_beats += beats;
        end
        if (e.last_clock + LatencyMax + SlackClocks - ts < cap_min || backlog <= 2)
          e.ovf = OvfNever;
        else if (backlog <= SectorQueueSize && held_beats <= ram_beats) e.ovf = OvfNever;
        // No entry leaves the queue while the stall lasts, so a sector that
        // follows a full queue of sectors begun in the stall is refused from
        // its first beat and leaves as zero beats
        else if (entered >= SectorQueueSize && e.first_clock + LatencyMax + SlackClocks < te) begin
          e.ovf      = OvfMust;
          e.zero_max = 0;
          ovf_must++;
        end else if (e.first_clock - ts > cap_max + reads[r].sectors.size() + SlackClocks &&
                 e.first_clock + LatencyMax + SlackClocks < te) begin
          e.ovf = OvfMust;
          ovf_must++;
        end else e.ovf = OvfMay;
        if (e.first_clock >= ts) entered++;
      end
    end
  endfunction
endclass
