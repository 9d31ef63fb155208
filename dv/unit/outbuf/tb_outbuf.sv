// =============================================================================
// tb_outbuf.sv : unit testbench of the output buffer
// =============================================================================

module tb_outbuf;
  import rfl_pkg::*;

  parameter int unsigned Lanes = 8;
  parameter int unsigned RandomReads = 60;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  localparam rfl_cfg_t Cfg = rfl_cfg_make(Lanes, 12, 32);
  localparam int unsigned BeatWidth = Lanes * LlrWidth;
  localparam int unsigned SectorBeatsMax = Cfg.sector_bits_max / Lanes;
  localparam int unsigned SectorBeatsMin = 4096 / Lanes;
  localparam int unsigned Capacity = 2 * SectorBeatsMax;
  localparam int unsigned QueueDepth = Cfg.sector_queue_depth;
  localparam int unsigned ReadsWaiting = Cfg.reads_waiting;
  localparam int unsigned MaxErrors = 20;

  typedef logic [BeatWidth-1:0] beat_t;

  typedef struct packed {
    logic                           tvalid;
    logic [Lanes-1:0][LlrWidth-1:0] tdata;
    logic                           tlast;
    logic [TuserWidth-1:0]          tuser;
  } axis_req_t;

  typedef struct {
    bit          valid;
    rfl_ob_ctl_t ctl;
    beat_t       data;
  } op_t;

  typedef struct {
    int first_id;
    int last_id;
    int len;
  } entry_t;

  // A read end is reported once position sectors have left
  typedef struct {
    int     position;
    bit     aborted;
    longint op_cycle;
  } end_t;

  class sector_c;
    int     len;
    int     stored;
    bit     refusing;
    bit     first_refused;
    bit     closed;
    longint close_cycle;
    bit     overflow;
    bit     ta;
    bit     trunc;
    beat_t  data          [$];
  endclass

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                       clk;
  logic                                       rst_n;
  logic                                       ob_valid;
  rfl_ob_ctl_t                                ob_ctl;
  logic             [Lanes-1:0][LlrWidth-1:0] ob_data;
  axis_req_t                                  axis_req;
  rfl_axis_rsp_t                              axis_rsp;
  logic                                       read_end;
  logic                                       read_end_aborted;
  logic                                       overflow;
  rfl_sector_stat_t                           stat;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  rfl_outbuf #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(rfl_axis_rsp_t)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ob_valid_i        (ob_valid),
      .ob_ctl_i          (ob_ctl),
      .ob_data_i         (ob_data),
      .axis_req_o        (axis_req),
      .axis_rsp_i        (axis_rsp),
      .read_end_o        (read_end),
      .read_end_aborted_o(read_end_aborted),
      .overflow_o        (overflow),
      .stat_o            (stat)
  );

  // ===========================================================================
  // AXI4-Stream rules
  // ===========================================================================

  axis_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      axis_req.tvalid && !axis_rsp.tready |=> axis_req.tvalid);

  axis_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axis_req.tvalid && !axis_rsp.tready |=> $stable(
      axis_req
  ));

  axis_flags_on_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      axis_req.tvalid && !axis_req.tlast |-> axis_req.tuser[TuserWidth-1:1] == '0);

  axis_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axis_req.tvalid && !read_end && !overflow);

  // ===========================================================================
  // Stimulus and sink
  // ===========================================================================

  op_t    ops        [$];
  longint cycle;
  int     ready_pct;
  longint stall_from;
  longint stall_to;
  int     errors;

  // An operation that would open one read more than Cfg.reads_waiting is held
  // back, as the sequencer holds back the rise of such a read
  always @(negedge clk) begin
    op_t op;
    if (rst_n && (ops.size() != 0) && !(ops[0].valid && read_held())) begin
      op = ops.pop_front();
      ob_valid <= op.valid;
      ob_ctl   <= op.ctl;
      ob_data  <= op.data;
    end else begin
      ob_valid <= 1'b0;
      ob_ctl   <= '0;
      ob_data  <= '0;
    end
    axis_rsp.tready <= !((cycle + 1 >= stall_from) && (cycle + 1 < stall_to)) && ($urandom_range(
        99
    ) < ready_pct);
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic beat_t random_beat();
    beat_t beat;
    for (int lane = 0; lane < Lanes; lane++) begin
      beat[lane*LlrWidth+:LlrWidth] = LlrWidth'($urandom_range(62) - 31);
    end
    if (beat[LlrWidth-1:0] == '0) begin
      beat[LlrWidth-1:0] = LlrWidth'(1);
    end
    return beat;
  endfunction

  function automatic void add_idle(int count);
    op_t op;
    op = '{valid: 1'b0, ctl: '0, data: '0};
    repeat (count) ops.push_back(op);
  endfunction

  // One sector of len beats, of which the first stop are written. A short
  // sector is closed by ObClose.
  function automatic void add_sector(int len, int stop, int gap_pct, int split_at, int split_gap,
                                     bit ta, bit read_end_flag, bit aborted);
    op_t op;
    for (int beat = 0; beat < stop; beat++) begin
      if ((beat != 0) && (gap_pct != 0) && ($urandom_range(99) < gap_pct)) begin
        add_idle($urandom_range(1, 3));
      end
      if (beat == split_at) begin
        add_idle(split_gap);
      end
      op.valid         = 1'b1;
      op.ctl           = '0;
      op.ctl.kind      = ObBeat;
      op.ctl.sos       = beat == 0;
      op.ctl.eos       = beat == len - 1;
      op.ctl.len_beats = SectorBitsWidth'(len);
      op.ctl.ta        = op.ctl.eos && ta;
      op.ctl.read_end  = op.ctl.eos && read_end_flag;
      op.ctl.aborted   = op.ctl.eos && read_end_flag && aborted;
      op.data          = random_beat();
      ops.push_back(op);
    end
    if (stop < len) begin
      op.valid        = 1'b1;
      op.ctl          = '0;
      op.ctl.kind     = ObClose;
      op.ctl.trunc    = 1'b1;
      op.ctl.ta       = ta;
      op.ctl.read_end = 1'b1;
      op.ctl.aborted  = aborted;
      op.data         = '0;
      ops.push_back(op);
    end
  endfunction

  function automatic void add_end(bit aborted);
    op_t op;
    op.valid       = 1'b1;
    op.ctl         = '0;
    op.ctl.kind    = ObEnd;
    op.ctl.aborted = aborted;
    op.data        = '0;
    ops.push_back(op);
  endfunction

  // A read of sectors with random gaps, TA, split sectors and an optional abort
  function automatic void add_read(int sectors, int len, int gap_pct, int abort_pct);
    int split_at;
    for (int s = 0; s < sectors; s++) begin
      split_at = ($urandom_range(99) < 10) ? int'($urandom_range(1, len - 1)) : -1;
      if ($urandom_range(999) < abort_pct * 10 / sectors) begin
        if ($urandom_range(1) == 0) begin
          add_sector(len, $urandom_range(1, len - 1), gap_pct, split_at, $urandom_range(20, 200),
                     $urandom_range(3) == 0, 1'b1, $urandom_range(3) != 0);
        end else begin
          add_idle($urandom_range(0, 30));
          add_end(1'b1);
        end
        return;
      end
      add_sector(len, len, gap_pct, split_at, $urandom_range(20, 200), $urandom_range(7) == 0,
                 s == sectors - 1, 1'b0);
    end
  endfunction

  // ===========================================================================
  // Reference model and scoreboard
  // ===========================================================================

  sector_c sectors                 [$];
  entry_t  entries                 [$];
  end_t    ends                    [$];
  int      ends_at_start;
  bit      read_in_progress;
  int      occupancy;
  int      open_id;
  int      out_id;
  int      out_beat;
  int      sent;
  longint  last_end_cycle;
  bit      expect_overflow;
  bit      stall_prev;
  bit      last_was_tlast;
  bit      idle_prev;

  // Burst checks
  bit      burst_check;
  bit      burst_started;
  longint  burst_first_op;
  int      burst_sectors;

  // Coverage of the scenarios that the checks need
  int      count_sectors;
  int      count_partial_overflow;
  int      count_first_refused;
  int      count_run_trunc;
  int      count_trunc;
  int      count_ta;
  int      count_read_end;
  int      count_aborted;
  int      count_obend;
  int      count_bubble_checked;
  int      count_latency_checked;
  int      count_ram_used;
  int      count_zero_before_close;
  int      count_queue_full;
  int      count_spill;
  int      count_burst_idle;
  int      count_sustained;
  int      most_spill;
  int      most_run_truncs;
  int      most_reads_open;
  bit      sustain_check;

  function automatic void model_reset();
    sectors.delete();
    entries.delete();
    ends.delete();
    read_in_progress = 1'b0;
    occupancy        = 0;
    open_id          = -1;
    out_id           = 0;
    out_beat         = 0;
    sent             = 0;
    last_end_cycle   = -1;
    expect_overflow  = 1'b0;
    stat_expected    = '0;
    stall_prev       = 1'b0;
    last_was_tlast   = 1'b1;
    idle_prev        = 1'b0;
  endfunction

  function automatic bit model_idle();
    return (ops.size() == 0) && (open_id < 0) && (out_id == sectors.size()) &&
        (ends.size() == 0) && !axis_req.tvalid;
  endfunction

  // A read is open from its first operation until its end is reported
  function automatic bit read_held();
    return !read_in_progress && (ends.size() >= ReadsWaiting);
  endfunction

  function automatic void add_read_end(bit aborted);
    ends.push_back('{position: int'(sectors.size()), aborted: aborted, op_cycle: cycle});
  endfunction

  // Refused sectors that are truncated and still to leave
  function automatic int run_truncs_waiting();
    int count;
    count = 0;
    for (int i = out_id; i < sectors.size(); i++) begin
      count += int'(sectors[i].first_refused && sectors[i].trunc);
    end
    return count;
  endfunction

  // Statistics and read ends follow a tlast handshake by one clock
  rfl_sector_stat_t stat_expected;
  int               sent_before;

  function automatic void close_sector(rfl_ob_ctl_t ctl);
    sector_c sector;
    sector             = sectors[open_id];
    sector.closed      = 1'b1;
    sector.close_cycle = cycle;
    sector.ta          = ctl.ta && !sector.first_refused;
    sector.trunc       = ctl.trunc;
    if (ctl.read_end) begin
      add_read_end(ctl.aborted);
    end
    open_id = -1;
  endfunction

  // Port side: beats are checked when first presented
  function automatic void model_port();
    sector_c                  sector;
    beat_t                    expected;
    bit                       handshake;
    bit                       due;
    logic    [TuserWidth-1:0] flags;

    if (axis_req.tvalid && !stall_prev) begin
      if (out_id >= sectors.size()) begin
        fail("beat presented with no open sector");
      end else begin
        sector = sectors[out_id];
        if (out_beat < sector.stored) begin
          expected = sector.data[out_beat];
          occupancy--;
        end else begin
          expected = '0;
          if (!sector.closed && !sector.refusing) begin
            fail($sformatf("zero beat %0d of sector %0d before it was final", out_beat, out_id));
          end
          if (!sector.closed) begin
            count_zero_before_close++;
          end
        end
        if (axis_req.tdata != expected) begin
          fail($sformatf(
               "sector %0d beat %0d: tdata %h, expected %h",
               out_id,
               out_beat,
               axis_req.tdata,
               expected
               ));
        end
        if (axis_req.tlast != (out_beat == sector.len - 1)) begin
          fail($sformatf("sector %0d beat %0d: tlast %b", out_id, out_beat, axis_req.tlast));
        end
        if (axis_req.tuser[TuserSos] != (out_beat == 0)) begin
          fail($sformatf("sector %0d beat %0d: sos %b", out_id, out_beat, axis_req.tuser[TuserSos]
               ));
        end
        flags = '0;
        if (out_beat == sector.len - 1) begin
          flags[TuserOverflow] = sector.overflow;
          flags[TuserTrunc]    = sector.trunc;
          flags[TuserTa]       = sector.ta;
          if (!sector.closed || (cycle < sector.close_cycle + 2)) begin
            fail($sformatf("sector %0d: tlast before its close", out_id));
          end
        end
        if (axis_req.tuser[TuserWidth-1:1] != flags[TuserWidth-1:1]) begin
          fail($sformatf(
               "sector %0d beat %0d: flags %b, expected %b",
               out_id,
               out_beat,
               axis_req.tuser[TuserWidth-1:1],
               flags[TuserWidth-1:1]
               ));
        end
        if (burst_check && burst_started) begin
          if (idle_prev && (out_beat != 0)) begin
            fail("idle clock inside a sector");
          end
          count_bubble_checked++;
        end
        if (burst_check && !burst_started) begin
          burst_started = 1'b1;
          if (cycle != burst_first_op + 2) begin
            fail($sformatf("cut-through latency %0d", cycle - burst_first_op));
          end
          count_latency_checked++;
        end
        last_was_tlast = axis_req.tlast;
        if (axis_req.tlast) begin
          if ((entries.size() == 0) || (entries[0].first_id > out_id)) begin
            fail("sector left with no queue entry");
          end else if (entries[0].last_id == out_id) begin
            void'(entries.pop_front());
          end
          out_id++;
          out_beat = 0;
        end else begin
          out_beat++;
        end
      end
    end

    // Bubbles in a burst: at most one idle clock, and only between sectors
    if (burst_check && burst_started && !axis_req.tvalid && (out_id < burst_sectors)) begin
      if (idle_prev || !last_was_tlast) begin
        fail("bubble in a back-to-back burst");
      end
      count_burst_idle++;
    end
    idle_prev = !axis_req.tvalid;

    // After a stall with continuous input the port runs at one beat per clock
    if (sustain_check && (cycle > stall_to + 2) && (out_id < sectors.size())) begin
      if (!axis_req.tvalid) begin
        fail("idle clock while draining after a stall");
      end
      count_sustained++;
    end

    handshake   = axis_req.tvalid && axis_rsp.tready && axis_req.tlast;
    sent_before = sent;
    if (handshake) begin
      sent++;
      count_sectors++;
    end
    if (stat != stat_expected) begin
      fail("stat_o does not match the tlast handshake of the clock before");
    end
    stat_expected.sent = handshake;
    stat_expected.overflow = handshake && axis_req.tuser[TuserOverflow];
    stat_expected.trunc = handshake && axis_req.tuser[TuserTrunc];

    // Read ends in order, at most one per clock
    ends_at_start = ends.size();
    due = (ends.size() != 0) && (sent_before >= ends[0].position) &&
        (cycle > ends[0].op_cycle) && (cycle > last_end_cycle);
    if (read_end != due) begin
      fail($sformatf("read_end_o %b, expected %b", read_end, due));
    end else if (due) begin
      if (read_end_aborted != ends[0].aborted) begin
        fail("read_end_aborted_o mismatch");
      end
      count_read_end++;
      count_aborted += int'(ends[0].aborted);
      last_end_cycle = cycle;
      void'(ends.pop_front());
    end
    if (!read_end && read_end_aborted) begin
      fail("read_end_aborted_o without read_end_o");
    end

    if (overflow != expect_overflow) begin
      fail($sformatf("overflow_o %b, expected %b", overflow, expect_overflow));
    end
    expect_overflow = 1'b0;
    stall_prev = axis_req.tvalid && !axis_rsp.tready;
  endfunction

  // Write side: the admission rules of the datasheet
  function automatic void model_input();
    sector_c sector;
    bit      refuse;
    if (!ob_valid) begin
      return;
    end

    // The stimulus keeps to the bound on open reads, counting the read whose
    // end is reported in this clock
    if (!read_in_progress) begin
      if (ends_at_start >= ReadsWaiting) begin
        fail("stimulus: more than Cfg.reads_waiting reads open");
      end
      most_reads_open = (ends_at_start + 1 > most_reads_open) ? ends_at_start + 1 : most_reads_open;
    end
    read_in_progress = !((ob_ctl.kind == ObEnd) ||
                         (((ob_ctl.kind == ObClose) || ob_ctl.eos) && ob_ctl.read_end));

    if (ob_ctl.kind == ObEnd) begin
      add_read_end(ob_ctl.aborted);
      count_obend++;
      return;
    end
    if (ob_ctl.kind == ObClose) begin
      if (open_id < 0) begin
        fail("stimulus: close with no open sector");
        return;
      end
      if (sectors[open_id].first_refused) begin
        count_run_trunc++;
      end
      count_trunc++;
      close_sector(ob_ctl);
      return;
    end
    if (ob_ctl.sos) begin
      sector     = new();
      sector.len = int'(ob_ctl.len_beats);
      if (burst_check && (sectors.size() == 0)) begin
        burst_first_op = cycle;
      end
      refuse = (occupancy == Capacity) || (entries.size() >= QueueDepth);
      if (entries.size() >= QueueDepth) begin
        count_queue_full++;
      end
      if (!refuse) begin
        sector.stored = 1;
        sector.data.push_back(beat_t'(ob_data));
        occupancy++;
        entries.push_back('{first_id: int'(sectors.size()), last_id: int'(sectors.size()),
                          len: sector.len});
      end else begin
        sector.refusing      = 1'b1;
        sector.first_refused = 1'b1;
        sector.overflow      = 1'b1;
        expect_overflow      = 1'b1;
        count_first_refused++;
        if ((entries.size() != 0) && (entries[$].len == sector.len)) begin
          entries[$].last_id = int'(sectors.size());
        end else begin
          if (entries.size() >= QueueDepth) begin
            count_spill++;
          end
          entries.push_back('{first_id: int'(sectors.size()), last_id: int'(sectors.size()),
                            len: sector.len});
          if (entries.size() > int'(QueueDepth) + most_spill) begin
            most_spill = entries.size() - int'(QueueDepth);
          end
        end
      end
      sectors.push_back(sector);
      open_id = sectors.size() - 1;
    end else begin
      if (open_id < 0) begin
        fail("stimulus: beat with no open sector");
        return;
      end
      sector = sectors[open_id];
      if (!sector.refusing) begin
        if (occupancy == Capacity) begin
          sector.refusing = 1'b1;
          sector.overflow = 1'b1;
          expect_overflow = 1'b1;
          count_partial_overflow++;
        end else begin
          sector.stored++;
          sector.data.push_back(beat_t'(ob_data));
          occupancy++;
        end
      end
    end
    if (ob_ctl.eos) begin
      if (ob_ctl.ta && !sectors[open_id].first_refused) begin
        count_ta++;
      end
      close_sector(ob_ctl);
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
      if ((stat != '0) || read_end_aborted) begin
        fail("report outputs active in reset");
      end
    end else begin
      if (dut.u_data.ram_words_q != '0) begin
        count_ram_used++;
      end
      model_port();
      model_input();
      if (run_truncs_waiting() > most_run_truncs) begin
        most_run_truncs = run_truncs_waiting();
      end
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic wait_drain(int timeout);
    int waited;
    waited = 0;
    while (!model_idle()) begin
      @(posedge clk);
      waited++;
      if (waited > timeout) begin
        fail($sformatf(
             "no drain after %0d clocks: %0d of %0d sectors out, %0d ends pending",
             timeout,
             out_id,
             sectors.size(),
             ends.size()
             ));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_ends_below(int limit);
    while (ends.size() >= limit) begin
      @(posedge clk);
    end
  endtask

  // Holds tready low from now until every queued operation has been written
  task automatic stall_until_written(int extra);
    stall_from = cycle;
    stall_to   = cycle + 1_000_000;
    while (ops.size() != 0) begin
      @(posedge clk);
    end
    repeat (extra) @(posedge clk);
    stall_to = cycle;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    ops.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Back-to-back sectors, tready always high
  task automatic phase_burst(int sector_count, int len);
    $display("phase burst: %0d sectors of %0d beats", sector_count, len);
    apply_reset();
    ready_pct     = 100;
    stall_from    = -1;
    stall_to      = -1;
    burst_check   = 1'b1;
    burst_started = 1'b0;
    burst_sectors = sector_count;
    for (int s = 0; s < sector_count; s++) begin
      add_sector(len, len, 0, -1, 0, 1'b0, s == sector_count - 1, 1'b0);
    end
    wait_drain(sector_count * len + 100);
    burst_check = 1'b0;
  endtask

  // ObClose padding, ObEnd and read-end reporting
  task automatic phase_close_end();
    int len;
    len = SectorBeatsMin;
    $display("phase close and end");
    apply_reset();
    ready_pct  = 100;
    stall_from = -1;
    stall_to   = -1;
    add_end(1'b1);
    add_idle(5);
    add_end(1'b0);
    add_end(1'b1);
    add_sector(len, len, 5, -1, 0, 1'b1, 1'b0, 1'b0);
    add_sector(len, 77, 5, -1, 0, 1'b0, 1'b1, 1'b1);
    add_end(1'b1);
    add_sector(len, len, 0, 100, 300, 1'b0, 1'b0, 1'b0);
    add_sector(len, 1, 0, -1, 0, 1'b1, 1'b1, 1'b0);
    add_sector(1, 1, 0, -1, 0, 1'b1, 1'b0, 1'b0);
    add_sector(1, 1, 0, -1, 0, 1'b0, 1'b1, 1'b0);
    wait_drain(20 * len);

    // The same with the sink stalled, so that ends wait for their sectors
    ready_pct  = 100;
    stall_from = cycle + 10;
    stall_to   = cycle + 6 * len;
    add_sector(len, len, 0, -1, 0, 1'b0, 1'b0, 1'b0);
    add_sector(len, 200, 0, -1, 0, 1'b0, 1'b1, 1'b1);
    add_end(1'b1);
    add_end(1'b0);
    add_sector(len, len, 0, -1, 0, 1'b1, 1'b1, 1'b0);
    add_end(1'b1);
    wait_drain(20 * len);

    // Ends queued ahead of a very short sector delay its tlast
    stall_from = cycle + 10;
    stall_to   = cycle + 2 * len;
    add_sector(len, len, 0, -1, 0, 1'b0, 1'b1, 1'b0);
    repeat (3) add_end(1'b1);
    add_sector(2, 2, 0, -1, 0, 1'b0, 1'b1, 1'b0);
    add_sector(2, 1, 0, -1, 0, 1'b0, 1'b1, 1'b1);
    add_end(1'b0);
    wait_drain(20 * len);
  endtask

  // A long read with stalls longer than the buffer
  task automatic phase_overflow(int sector_count, int len, int stall_start, int stall_length,
                                int pct, int gap_pct);
    $display("phase overflow: %0d sectors of %0d beats, stall %0d clocks, ready %0d%%, gaps %0d%%",
             sector_count, len, stall_length, pct, gap_pct);
    apply_reset();
    ready_pct = pct;
    stall_from = cycle + stall_start;
    stall_to = cycle + stall_start + stall_length;
    sustain_check = (pct == 100) && (gap_pct == 0);
    for (int s = 0; s < sector_count - 1; s++) begin
      add_sector(len, len, gap_pct, -1, 0, s % 5 == 2, 1'b0, 1'b0);
    end
    // The read is aborted in its last sector while that sector is refused
    add_sector(len, len / 2, gap_pct, -1, 0, 1'b1, 1'b1, 1'b1);
    add_end(1'b1);
    wait_drain(sector_count * len * 4 + stall_length + 1000);
    sustain_check = 1'b0;
  endtask

  // Runs of refused sectors across read ends and a length change
  task automatic phase_runs();
    int short_len;
    short_len = SectorBeatsMin;
    $display("phase runs across read ends");
    apply_reset();
    ready_pct  = 100;
    stall_from = cycle + 5;
    stall_to   = cycle + 40 * short_len;
    for (int r = 0; r < 3; r++) begin
      for (int s = 0; s < 6; s++) begin
        add_sector(short_len, short_len, 0, -1, 0, s == 3, s == 5, 1'b0);
      end
      add_idle(50);
    end
    add_sector(short_len, 10, 0, -1, 0, 1'b0, 1'b1, 1'b1);
    add_end(1'b1);
    add_end(1'b0);
    wait_drain(60 * short_len);

    // Two long sectors fill the RAM, then a shorter format is refused
    stall_from = cycle + 5;
    stall_to   = cycle + 10 * SectorBeatsMax;
    for (int s = 0; s < 3; s++) begin
      add_sector(SectorBeatsMax, SectorBeatsMax, 0, -1, 0, 1'b0, s == 2, 1'b0);
    end
    for (int s = 0; s < 4; s++) begin
      add_sector(short_len, short_len, 0, -1, 0, s < 2, s == 3, 1'b0);
    end
    wait_drain(20 * SectorBeatsMax);

    // The port catches up with a refused sector that is split across fragments
    stall_from = cycle + 5;
    stall_to   = cycle + 3 * SectorBeatsMax;
    add_sector(SectorBeatsMax, SectorBeatsMax, 0, -1, 0, 1'b0, 1'b0, 1'b0);
    add_sector(SectorBeatsMax, SectorBeatsMax, 0, -1, 0, 1'b0, 1'b0, 1'b0);
    add_sector(SectorBeatsMax, SectorBeatsMax, 0, SectorBeatsMax / 2, 3 * SectorBeatsMax, 1'b1,
               1'b1, 1'b0);
    wait_drain(20 * SectorBeatsMax);
  endtask

  // Read ends held back by a stalled port, up to Cfg.reads_waiting of them
  task automatic phase_stalled_ends();
    int len;
    len = SectorBeatsMin;
    $display("phase read ends under a stall");

    // Ten reads of one sector, the last two refused
    apply_reset();
    ready_pct = 100;
    for (int r = 0; r < 10; r++) begin
      add_sector(len, len, 0, -1, 0, 1'b0, 1'b1, 1'b0);
      add_idle($urandom_range(200, 400));
    end
    stall_until_written(50);
    wait_drain(40 * len);

    // One stalled sector, then reads that end with no sector
    apply_reset();
    add_sector(len, len, 0, -1, 0, 1'b0, 1'b0, 1'b0);
    for (int r = 0; r < ReadsWaiting; r++) begin
      add_idle($urandom_range(5, 60));
      add_end(r % 3 != 1);
    end
    stall_until_written(50);
    wait_drain(40 * len);

    // Reads aborted inside their only sector, later ones refused from the
    // start, then reads whose second sector is cut short
    apply_reset();
    for (int r = 0; r < ReadsWaiting / 2; r++) begin
      add_sector(len, len / 2, 0, -1, 0, r % 4 == 1, 1'b1, r % 5 != 2);
      add_idle($urandom_range(100, 300));
    end
    for (int r = 0; r < ReadsWaiting / 4; r++) begin
      add_sector(len, len, 0, -1, 0, 1'b0, 1'b0, 1'b0);
      add_sector(len, len - 3, 0, -1, 0, 1'b0, 1'b1, 1'b1);
      add_end(1'b0);
    end
    stall_until_written(50);
    wait_drain(80 * len);

    // The same ends under light random backpressure
    apply_reset();
    ready_pct  = 30;
    stall_from = -1;
    stall_to   = -1;
    for (int r = 0; r < 24; r++) begin
      add_sector(len, len, 0, -1, 0, 1'b0, 1'b1, r % 6 == 0);
      if ((r % 4) == 0) begin
        add_end(1'b1);
      end
    end
    wait_drain(200 * len);
  endtask

  // A new sector length while the queue is full of the previous length
  task automatic phase_length_change();
    int short_len;
    short_len = SectorBeatsMin;
    $display("phase length change with a full queue");
    apply_reset();
    ready_pct = 100;
    for (int s = 0; s < 12; s++) begin
      add_sector(short_len, short_len, 0, -1, 0, 1'b0, s == 11, 1'b0);
    end
    add_idle(300);
    for (int s = 0; s < 2; s++) begin
      add_sector(2 * short_len, 2 * short_len, 0, -1, 0, 1'b0, s == 1, 1'b0);
    end
    add_idle(300);
    add_sector(short_len, short_len, 0, -1, 0, 1'b0, 1'b0, 1'b0);
    add_sector(short_len, 40, 0, -1, 0, 1'b0, 1'b1, 1'b1);
    stall_until_written(50);
    wait_drain(80 * short_len);

    // The same with a longer format first and the shortest last
    apply_reset();
    for (int s = 0; s < 8; s++) begin
      add_sector(short_len, short_len, 0, -1, 0, 1'b0, s == 7, 1'b0);
    end
    add_sector(SectorBeatsMax, SectorBeatsMax, 0, -1, 0, 1'b0, 1'b1, 1'b0);
    add_sector(3, 3, 0, -1, 0, 1'b0, 1'b0, 1'b0);
    add_sector(3, 3, 0, -1, 0, 1'b0, 1'b1, 1'b0);
    stall_until_written(50);
    wait_drain(80 * short_len);
  endtask

  // Restart reads in a new length after each of three resets of the register
  // side, all behind a full queue, then one new length for every other read
  // that may be open
  task automatic phase_length_changes();
    int short_len;
    short_len = SectorBeatsMin;
    $display("phase length changes behind a full queue");
    apply_reset();
    ready_pct = 100;
    for (int s = 0; s < 12; s++) begin
      add_sector(short_len, short_len, 0, -1, 0, 1'b0, s == 11, 1'b0);
    end
    for (int change = 2; change <= 4; change++) begin
      add_idle(300);
      for (int s = 0; s < 2; s++) begin
        add_sector(change * short_len, change * short_len, 0, -1, 0, 1'b0, s == 1, 1'b0);
      end
    end
    stall_until_written(50);
    wait_drain(200 * short_len);

    apply_reset();
    for (int s = 0; s < 12; s++) begin
      add_sector(short_len, short_len, 0, -1, 0, 1'b0, s == 11, 1'b0);
    end
    for (int r = 1; r < ReadsWaiting; r++) begin
      add_idle($urandom_range(20, 100));
      if ((r % 3) == 0) begin
        add_sector(((r % 2) + 1) * short_len, short_len / 2, 0, -1, 0, 1'b0, 1'b1, 1'b0);
      end else begin
        add_sector(((r % 2) + 1) * short_len, ((r % 2) + 1) * short_len, 0, -1, 0, 1'b0, 1'b1,
                   1'b0);
      end
    end
    stall_until_written(50);
    wait_drain(200 * short_len);
  endtask

  // Reads that end inside their refused second sector, each truncated
  // sector apart from the others
  task automatic phase_trunc_runs();
    int len;
    len = SectorBeatsMin;
    $display("phase truncated refused sectors apart");
    apply_reset();
    ready_pct = 100;
    for (int s = 0; s < 10; s++) begin
      add_sector(len, len, 0, -1, 0, 1'b0, s == 9, 1'b0);
    end
    for (int r = 1; r <= 10; r++) begin
      add_idle($urandom_range(50, 200));
      add_sector(len, len, 0, -1, 0, 1'b0, 1'b0, 1'b0);
      add_sector(len, len / 2, 0, -1, 0, 1'b0, 1'b1, 1'b0);
    end
    stall_until_written(50);
    wait_drain(80 * len);
  endtask

  // Random reads under random backpressure
  task automatic phase_random(int reads);
    int len;
    int mode;
    $display("phase random: %0d reads", reads);
    apply_reset();
    len = SectorBeatsMin;
    for (int r = 0; r < reads; r++) begin
      if ((r % 10) == 0) begin
        // Drain at a fixed rate, because a batch of long sectors behind a
        // rate of a few percent takes millions of clocks
        ready_pct = 80;
        wait_drain(100 * SectorBeatsMax);
        len = ($urandom_range(3) == 0) ? int'($urandom_range(SectorBeatsMin, SectorBeatsMax)) :
            int'($urandom_range(SectorBeatsMin, 2 * SectorBeatsMin));
      end
      // Few reads wait at once, as firmware waits for its read ends
      wait_ends_below(ReadsWaiting / 4);
      while (ops.size() > 64) begin
        @(posedge clk);
      end
      mode = $urandom_range(3);
      case (mode)
        0: ready_pct = 100;
        1: ready_pct = $urandom_range(50, 99);
        2: ready_pct = $urandom_range(5, 50);
        default: begin
          ready_pct  = 90;
          stall_from = cycle + $urandom_range(0, 2 * len);
          stall_to   = stall_from + $urandom_range(len, 6 * len);
        end
      endcase
      add_read($urandom_range(1, 8), len, $urandom_range(0, 2) * 5, 15);
      add_idle($urandom_range(0, 400));
    end
    ready_pct = 80;
    wait_drain(200 * SectorBeatsMax);
  endtask

  // Reset in the middle of traffic
  task automatic phase_reset();
    $display("phase reset under traffic");
    apply_reset();
    ready_pct  = 60;
    stall_from = -1;
    stall_to   = -1;
    add_read(6, SectorBeatsMin, 5, 0);
    repeat (3 * SectorBeatsMin) @(posedge clk);
    apply_reset();
    add_read(3, SectorBeatsMin, 5, 0);
    wait_drain(40 * SectorBeatsMin);
  endtask

  function automatic void require(string name, int count);
    require_at_least(name, count, 1);
  endfunction

  function automatic void require_at_least(string name, int count, int least);
    $display("  %-32s %0d", name, count);
    if (count < least) begin
      fail($sformatf("scenario not reached: %s, %0d of %0d", name, count, least));
    end
  endfunction

  initial begin
    int    seed;
    string trace_file;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if ($value$plusargs("trace=%s", trace_file)) begin
      $dumpfile(trace_file);
      $dumpvars(0, tb_outbuf);
    end
    errors          = 0;
    cycle           = 0;
    most_spill      = 0;
    most_run_truncs = 0;
    most_reads_open = 0;
    rst_n           = 1'b0;
    ready_pct       = 100;
    stall_from      = -1;
    stall_to        = -1;
    burst_check     = 1'b0;
    sustain_check   = 1'b0;
    burst_started   = 1'b0;
    burst_first_op  = 0;
    burst_sectors   = 0;
    axis_rsp.tready = 1'b0;
    ob_valid        = 1'b0;
    ob_ctl          = '0;
    ob_data         = '0;
    model_reset();

    phase_burst(64, SectorBeatsMin);
    phase_burst(6, SectorBeatsMax);
    phase_burst(40, 3);
    phase_close_end();
    phase_overflow(12, SectorBeatsMax, 20, 4 * SectorBeatsMax, 100, 0);
    phase_overflow(64, SectorBeatsMin, 100, 24 * SectorBeatsMin, 100, 0);
    phase_overflow(24, SectorBeatsMax / 2, 50, 8 * SectorBeatsMax, 70, 0);
    phase_overflow(12, SectorBeatsMax, 20, 5 * SectorBeatsMax, 100, 40);
    phase_runs();
    phase_stalled_ends();
    phase_length_change();
    phase_length_changes();
    phase_trunc_runs();
    phase_random(RandomReads);
    phase_reset();

    $display("idle clocks between burst sectors: %0d", count_burst_idle);
    $display("coverage:");
    require("sectors sent", count_sectors);
    require("partial overflow sectors", count_partial_overflow);
    require("sectors refused from start", count_first_refused);
    require("refused sectors truncated", count_run_trunc);
    require("queue full at sector start", count_queue_full);
    require("spill entries used", count_spill);
    require_at_least("most spill entries in use", most_spill, ReadsWaiting - 1);
    require_at_least("most truncated refused sectors", most_run_truncs, 10);
    require_at_least("most reads open", most_reads_open, ReadsWaiting);
    require("truncated sectors", count_trunc);
    require("TA sectors", count_ta);
    require("read ends", count_read_end);
    require("aborted read ends", count_aborted);
    require("ObEnd operations", count_obend);
    require("burst beats checked", count_bubble_checked);
    require("cut-through latency", count_latency_checked);
    require("clocks with RAM in use", count_ram_used);
    require("zero beats before close", count_zero_before_close);
    require("clocks at sustained rate", count_sustained);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS after %0d clocks", cycle);
    $finish;
  end

endmodule
